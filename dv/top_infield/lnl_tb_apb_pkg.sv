// APB4 driver with the one-wait-state check, and register operations from case files.
package lnl_tb_apb_pkg;

  import lnl_tb_pkg::*;

  localparam realtime DRIVE_DELAY = 0.2ns;
  // Outputs are read late in the cycle, so a combinational path from psel still counts
  localparam realtime SAMPLE_DELAY = 2.4ns;
  localparam int unsigned READY_LIMIT = 8;
  localparam int unsigned POLL_LIMIT = 400;
  // Junk on the APB inputs between two clk edges, restored before the sample
  localparam realtime GLITCH_FROM = 0.4ns;
  localparam realtime GLITCH_LENGTH = 1.2ns;

  typedef struct {
    bit          error;
    logic [31:0] data;
    int          ready_cycle;
  } apb_result_t;

  class lnl_tb_apb;
    virtual lnl_tb_infield_if pins;
    int unsigned accesses = 0;
    // Set while the test program holds rst_n low; a transfer then stops at once
    bit abandon = 0;
    // Glitch the inputs in every cycle of a transfer. A synchronous slave
    // ignores them, and an output with a path from an input changes off the edge.
    bit glitch = 0;

    function new(virtual lnl_tb_infield_if pins);
      this.pins = pins;
      idle_bus();
    endfunction

    function void idle_bus();
      pins.psel = 1'b0;
      pins.penable = 1'b0;
      pins.pwrite = 1'b0;
      pins.paddr = '0;
      pins.pwdata = '0;
      pins.pstrb = '0;
      pins.pprot = '0;
    endfunction

    // Step to the drive point of the next cycle
    task next_cycle();
      @(posedge pins.clk);
      #(DRIVE_DELAY);
    endtask

    // The controls toggle, the address, data and strobes take random values
    task glitch_inputs();
      logic [52:0] saved;
      saved = {pins.psel, pins.penable, pins.pwrite, pins.paddr, pins.pwdata, pins.pstrb};
      #(GLITCH_FROM);
      {pins.psel, pins.penable, pins.pwrite, pins.paddr, pins.pwdata, pins.pstrb} =
          saved ^ {3'b111, 14'($urandom()), 32'($urandom()), 4'($urandom())};
      #(GLITCH_LENGTH);
      {pins.psel, pins.penable, pins.pwrite, pins.paddr, pins.pwdata, pins.pstrb} = saved;
    endtask

    // Wait from the drive point to the sample point of a cycle
    task to_sample_point();
      if (glitch) begin
        glitch_inputs();
        #(SAMPLE_DELAY - DRIVE_DELAY - GLITCH_FROM - GLITCH_LENGTH);
      end else begin
        #(SAMPLE_DELAY - DRIVE_DELAY);
      end
    endtask

    task to_cycle(int target);
      while (pins.cycle < target) next_cycle();
    endtask

    // One transfer with its setup phase in cycle setup_cycle (or the next
    // cycle if negative). The access phase follows, and pready must be low in
    // its first cycle and high in the second.
    task transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                  input logic [3:0] strb, input int setup_cycle, output apb_result_t result);
      int access_cycle;
      bit ready;
      if (setup_cycle < 0) next_cycle();
      else to_cycle(setup_cycle);
      if (setup_cycle >= 0 && pins.cycle != setup_cycle) begin
        fail($sformatf(
             "APB setup phase wanted in cycle %0d, driver is in %0d", setup_cycle, pins.cycle));
      end
      accesses++;
      pins.psel = 1'b1;
      pins.penable = 1'b0;
      pins.pwrite = write;
      pins.paddr = {addr, 2'b00};
      pins.pwdata = write ? data : 32'($urandom());
      pins.pstrb = write ? strb : 4'h0;
      pins.pprot = 3'($urandom());
      if (glitch) glitch_inputs();
      next_cycle();
      pins.penable = 1'b1;
      access_cycle = pins.cycle;
      result = '{error: 1'b0, data: '0, ready_cycle: -1};
      for (int n = 0; n < READY_LIMIT; n++) begin
        to_sample_point();
        ready = pins.pready === 1'b1;
        if (ready) begin
          result.ready_cycle = pins.cycle;
          result.error = pins.pslverr === 1'b1;
          result.data = pins.prdata;
        end
        check_count++;
        if (n == 0 && ready) begin
          fail($sformatf(
               "APB %s 0x%03h: pready in cycle %0d, the first cycle of the access phase",
               write ? "write" : "read",
               addr,
               pins.cycle
               ));
        end
        // Under a reset the transfer may end unanswered
        if (n == 1 && !ready && !abandon) begin
          fail($sformatf(
               "APB %s 0x%03h: no pready in cycle %0d, one wait state after the access phase in %0d",
               write ? "write" : "read",
               addr,
               pins.cycle,
               access_cycle
               ));
        end
        @(posedge pins.clk);
        #(DRIVE_DELAY);
        if (ready || abandon) break;
      end
      if (result.ready_cycle < 0 && !abandon)
        fail($sformatf("APB 0x%03h: pready never came", addr));
      if (result.error && !write && result.data !== '0) begin
        fail($sformatf("APB read 0x%03h: prdata %h with pslverr, expected zero", addr, result.data
             ));
      end
      idle_bus();
    endtask

    task write_reg(input logic [11:0] addr, input logic [31:0] data, output apb_result_t result);
      transfer(1'b1, addr, data, 4'hF, -1, result);
    endtask

    task read_reg(input logic [11:0] addr, output apb_result_t result);
      transfer(1'b0, addr, '0, 4'h0, -1, result);
    endtask

    task run_op(reg_op_t op);
      apb_result_t result;
      case (op.kind)
        OP_WRITE, OP_REFUSED: begin
          write_reg(op.addr, op.data, result);
          check_count++;
          if (result.error != (op.kind == OP_REFUSED)) begin
            fail($sformatf(
                 "write 0x%03h = %08h: %s",
                 op.addr,
                 op.data,
                 result.error ? "refused" : "accepted, expected a refusal"
                 ));
          end
        end
        OP_READ: begin
          read_reg(op.addr, result);
          check_count++;
          if (result.error) fail($sformatf("read 0x%03h: error response", op.addr));
          else if ((result.data & op.mask) !== (op.data & op.mask)) begin
            fail($sformatf(
                 "read 0x%03h: expected %08h under %08h, seen %08h",
                 op.addr,
                 op.data,
                 op.mask,
                 result.data
                 ));
          end
        end
        OP_POLL: begin
          for (int poll = 0;; poll++) begin
            read_reg(op.addr, result);
            if (!result.error && (result.data & op.mask) == (op.data & op.mask)) break;
            if (poll == POLL_LIMIT) begin
              fail($sformatf(
                   "poll 0x%03h: %08h under %08h not seen, last %08h",
                   op.addr,
                   op.data,
                   op.mask,
                   result.data
                   ));
              break;
            end
          end
          check_count++;
        end
        default: ;
      endcase
    endtask

    task run_ops(ref reg_op_t ops[$]);
      foreach (ops[n]) run_op(ops[n]);
    endtask
  endclass

endpackage
