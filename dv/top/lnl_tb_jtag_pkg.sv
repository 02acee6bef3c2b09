// IEEE 1149.1 driver and register access through REG_ACCESS.
package lnl_tb_jtag_pkg;

  import lnl_tb_pkg::*;

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_REG_ACCESS = 4'b1000;
  localparam int unsigned POLL_LIMIT = 200;

  // tck cycles from Run-Test/Idle to the rising edge that leaves Update-DR
  localparam int unsigned UPDATE_STEPS = REG_DR_W + 5;

  typedef struct {
    bit          refused;
    bit          error;
    logic [31:0] data;
    int          polls;
  } access_t;

  class lnl_tb_jtag;
    virtual lnl_tb_if pins;
    logic [3:0] instruction = IR_IDCODE;
    int unsigned accesses = 0;

    function new(virtual lnl_tb_if pins);
      this.pins = pins;
      pins.tms = 1'b1;
      pins.tdi = 1'b0;
      pins.trst_n = 1'b0;
    endfunction

    // One tck cycle: drive on the falling edge, sample tdo on the rising edge
    task step(input bit tms_value, input bit tdi_value, output bit tdo_value);
      @(negedge pins.tck);
      pins.tms = tms_value;
      pins.tdi = tdi_value;
      @(posedge pins.tck);
      tdo_value = pins.tdo;
    endtask

    function void drive(bit tms_value, bit tdi_value);
      pins.tms = tms_value;
      pins.tdi = tdi_value;
    endfunction

    task idle(int unsigned cycles);
      bit ignored;
      repeat (cycles) step(1'b0, 1'b0, ignored);
    endtask

    task reset_tms();
      bit ignored;
      repeat (5) step(1'b1, 1'b0, ignored);
      instruction = IR_IDCODE;
    endtask

    // trst_n low for a few tck periods; the TAP stays in Test-Logic-Reset
    task reset_trst(int unsigned cycles = 3);
      @(negedge pins.tck);
      pins.trst_n = 1'b0;
      pins.tms = 1'b1;
      repeat (cycles) @(negedge pins.tck);
      pins.trst_n = 1'b1;
      instruction = IR_IDCODE;
    endtask

    // Shift from Run-Test/Idle or Test-Logic-Reset back to Run-Test/Idle; bit 0 first
    task shift(input bit is_instruction, input int unsigned width, input logic [63:0] data_in,
               output logic [63:0] data_out);
      bit seen;
      data_out = '0;
      step(1'b0, 1'b0, seen);
      step(1'b1, 1'b0, seen);
      if (is_instruction) step(1'b1, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
        step(bit_index == width - 1, data_in[bit_index], seen);
        data_out[bit_index] = seen;
      end
      step(1'b1, 1'b0, seen);
      step(1'b0, 1'b0, seen);
    endtask

    task ir_scan(input logic [3:0] code, output logic [3:0] captured);
      logic [63:0] out;
      shift(1'b1, 4, 64'(code), out);
      captured = out[3:0];
      instruction = code;
    endtask

    task dr_scan(input int unsigned width, input logic [63:0] data_in,
                 output logic [63:0] data_out);
      shift(1'b0, width, data_in, data_out);
    endtask

    task read_idcode(output logic [31:0] idcode);
      logic [ 3:0] captured;
      logic [63:0] out;
      if (instruction != IR_IDCODE) ir_scan(IR_IDCODE, captured);
      dr_scan(32, '0, out);
      idcode = out[31:0];
    endtask

    task select_reg_access();
      logic [3:0] captured;
      if (instruction != IR_REG_ACCESS) begin
        ir_scan(IR_REG_ACCESS, captured);
        expect_equal("IR capture", 64'(captured), 64'(4'b0001));
      end
    endtask

    // Shift a request and park in Pause-DR, leaving its Update-DR to the caller
    task shift_request_to_pause(input logic [REG_DR_W-1:0] request);
      bit seen;
      select_reg_access();
      step(1'b0, 1'b0, seen);
      step(1'b1, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      for (int unsigned n = 0; n < REG_DR_W; n++) step(n == REG_DR_W - 1, request[n], seen);
      step(1'b0, 1'b0, seen);
    endtask

    // Hand one request to the core and poll until it completes or is refused
    task request(input bit write, input logic [11:0] addr, input logic [31:0] data,
                 output access_t result);
      logic [63:0] out;
      select_reg_access();
      dr_scan(REG_DR_W, 64'({data, addr, write, 1'b1}), out);
      poll_request(write, addr, result);
    endtask

    // Hand one request to the core so that the core performs it in clk cycle
    // target, as the tester counts cycles, and poll it to completion. The low
    // phase of tck in Update-DR is stretched to place the edge that leaves it.
    task timed_request(input bit write, input logic [11:0] addr, input logic [31:0] data,
                       input int target, output access_t result);
      logic [REG_DR_W-1:0] request;
      realtime update_time;
      bit seen;
      request = {data, addr, write, 1'b1};
      select_reg_access();
      step(1'b0, 1'b0, seen);
      update_time = edge_time(target - CROSSING_CYCLES) - update_lead;
      if (update_time < $realtime + UPDATE_STEPS * TCK_PERIOD) begin
        fail($sformatf(
             "request to 0x%03h for cycle %0d comes too late (now cycle %0d)",
             addr,
             target,
             pins.cycle
             ));
      end
      while (update_time >= $realtime + (UPDATE_STEPS + 1) * TCK_PERIOD) step(1'b0, 1'b0, seen);

      // Select-DR, Capture-DR, Shift-DR, the request, Exit1-DR and Update-DR
      step(1'b1, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      step(1'b0, 1'b0, seen);
      for (int unsigned n = 0; n < REG_DR_W; n++) step(n == REG_DR_W - 1, request[n], seen);
      step(1'b1, 1'b0, seen);

      // Leave Update-DR for Run-Test/Idle at update_time
      @(negedge pins.tck);
      pins.tms = 1'b0;
      tck_low_until = update_time;
      @(posedge pins.tck);
      check_count++;
      if ($realtime > update_time + 1ps || $realtime < update_time - 1ps) begin
        fail($sformatf("Update-DR left at %0t, planned %0t", $realtime, update_time));
      end
      $display("request 0x%03h: Update-DR left at %0t, %0.1f ns before edge %0d, for cycle %0d",
               addr, $realtime, (edge_time(target - CROSSING_CYCLES) - $realtime) / 1ns,
               target - CROSSING_CYCLES, target);
      poll_request(write, addr, result);
    endtask

    // Busy polling after Update-DR
    task poll_request(input bit write, input logic [11:0] addr, output access_t result);
      logic [63:0] out;
      accesses++;
      result = '{refused: 1'b0, error: 1'b0, data: '0, polls: 0};
      forever begin
        dr_scan(REG_DR_W, '0, out);
        result.polls++;
        if (out[2]) begin
          result.refused = 1'b1;
          return;
        end
        if (!out[0]) begin
          result.error = out[1];
          result.data  = out[45:14];
          return;
        end
        if (result.polls >= POLL_LIMIT) begin
          fail($sformatf(
               "register %s 0x%03h still busy after %0d polls",
               write ? "write" : "read",
               addr,
               result.polls
               ));
          return;
        end
      end
    endtask

    task write_reg(input logic [11:0] addr, input logic [31:0] data, output bit error);
      access_t result;
      request(1'b1, addr, data, result);
      if (result.refused) fail($sformatf("write 0x%03h refused by the TAP", addr));
      error = result.error;
    endtask

    task read_reg(input logic [11:0] addr, output logic [31:0] data, output bit error);
      access_t result;
      request(1'b0, addr, '0, result);
      if (result.refused) fail($sformatf("read 0x%03h refused by the TAP", addr));
      data  = result.data;
      error = result.error;
    endtask

    // One operation of a case file
    task run_op(reg_op_t op);
      logic [31:0] data;
      bit error;
      access_t result;
      case (op.kind)
        OP_WRITE: begin
          write_reg(op.addr, op.data, error);
          if (error) fail($sformatf("write 0x%03h = 0x%08h answered with error", op.addr, op.data));
        end
        OP_READ: begin
          read_reg(op.addr, data, error);
          if (error) fail($sformatf("read 0x%03h answered with error", op.addr));
          expect_equal($sformatf("register 0x%03h", op.addr), 64'(data & op.mask),
                       64'(op.data & op.mask));
        end
        OP_POLL: begin
          for (int attempt = 0;; attempt++) begin
            read_reg(op.addr, data, error);
            if ((data & op.mask) == (op.data & op.mask)) break;
            if (attempt == POLL_LIMIT) begin
              fail($sformatf(
                   "register 0x%03h never showed 0x%08h under mask 0x%08h (last 0x%08h)",
                   op.addr,
                   op.data,
                   op.mask,
                   data
                   ));
              break;
            end
          end
        end
        OP_REFUSED: begin
          request(1'b1, op.addr, op.data, result);
          if (result.refused || !result.error) begin
            fail($sformatf(
                 "write 0x%03h = 0x%08h: refused %0d, error %0d, expected an error answer",
                 op.addr,
                 op.data,
                 result.refused,
                 result.error
                 ));
          end
        end
        default: ;
      endcase
    endtask

    // One operation that the core must perform in clk cycle target
    task run_timed_op(reg_op_t op, int target);
      access_t result;
      timed_request(op.kind == OP_WRITE, op.addr, op.data, target, result);
      check_count++;
      if (result.refused || result.error) begin
        fail($sformatf(
             "timed access to 0x%03h: refused %0d, error %0d", op.addr, result.refused, result.error
             ));
      end
      if (op.kind == OP_READ) begin
        expect_equal($sformatf("register 0x%03h read in cycle %0d", op.addr, target),
                     64'(result.data & op.mask), 64'(op.data & op.mask));
      end
    endtask

    task run_ops(reg_op_t ops[$]);
      foreach (ops[n]) run_op(ops[n]);
    endtask
  endclass

endpackage
