// Profile tables unit testbench, driven by an operation script
module tb_profile_tables;
  import lnl_pkg::*;

  // Script operations
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_COMMIT = 3;
  localparam int OP_ACTIVATE = 4;
  localparam int OP_WAIT_COMMIT = 5;
  localparam int OP_SWAP_REQ = 6;
  localparam int OP_SESSION = 7;
  localparam int OP_STATUS = 8;
  localparam int OP_TABLE = 9;
  localparam int OP_FAIL_CODES = 10;
  localparam int OP_ACTIVE_FIELD = 11;
  localparam int OP_IDLE = 12;
  localparam int OP_RESET = 13;
  localparam int OP_DOUBLE = 14;

  // Active profile fields for OP_ACTIVE_FIELD
  localparam int FIELD_LEN_COUNT = 0;
  localparam int FIELD_CELL = 1;
  localparam int FIELD_LOG2_LEN = 2;
  localparam int FIELD_DICT = 3;
  localparam int FIELD_FAIL_CLUSTER = 4;
  localparam int FIELD_FAIL_BLOCK = 5;
  localparam int FIELD_CHAIN_COUNT = 6;
  localparam int FIELD_CHAIN_LENGTH = 7;
  localparam int FIELD_HOLD_BLOCK = 8;
  localparam int FIELD_HOLD_BLOCK_ENABLE = 9;

  logic clk;
  logic rst;

  lnl_session_if session ();
  lnl_profile_cfg_if cfg ();
  lnl_profile_if prof ();

  lnl_profile_tables u_dut (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .cfg    (cfg.tables),
      .prof   (prof.tables)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic [63:0] op;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  logic [63:0] d;
  logic [63:0] e;
  logic [63:0] f;

  int fd;
  int fields;
  int line;
  int commit_cycles;
  logic bank_before;
  logic [31:0] field_value;
  string path;

  task automatic fail(string reason);
    $display("TEST FAILED: line %0d: %s", line, reason);
    $fatal(1, reason);
  endtask

  task automatic expect_value(string what, logic [63:0] got, logic [63:0] want);
    if (got !== want) begin
      fail($sformatf("%s is %h, expected %h", what, got, want));
    end
  endtask

  task automatic idle_inputs();
    cfg.write = 1'b0;
    cfg.commit = 1'b0;
    cfg.activate = 1'b0;
    prof.swap_req = 1'b0;
  endtask

  function automatic logic [31:0] active_field(int kind, int index);
    case (kind)
      FIELD_LEN_COUNT: return 32'(prof.active.len_count[index]);
      FIELD_CELL: return 32'(prof.active.cells[index]);
      FIELD_LOG2_LEN: return 32'(prof.active.log2_len[index]);
      FIELD_DICT: return 32'(prof.active.dict[index]);
      FIELD_FAIL_CLUSTER: return 32'(prof.active.fail_cluster);
      FIELD_FAIL_BLOCK: return 32'(prof.active.fail_block);
      FIELD_CHAIN_COUNT: return 32'(prof.active.geometry.chain_count);
      FIELD_HOLD_BLOCK: return 32'(prof.active.hold_block);
      FIELD_HOLD_BLOCK_ENABLE: return 32'(prof.active.hold_block_enable);
      default: return 32'(prof.active.geometry.chain_length);
    endcase
  endfunction

  initial begin
    line = 0;
    if (!$value$plusargs("script=%s", path)) begin
      fail("no +script= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end

    rst = 1'b1;
    idle_inputs();
    cfg.addr = '0;
    cfg.wdata = '0;
    session.phase = '0;
    session.armed = 1'b0;
    session.start = 1'b0;
    session.running = 1'b0;
    session.stop = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_geometry = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h\n", op, a, b, c, d, e, f);
      if (fields != 7) begin
        break;
      end
      line++;
      idle_inputs();
      case (int'(op))
        OP_WRITE: begin
          cfg.write = 1'b1;
          cfg.addr  = a[11:0];
          cfg.wdata = b[31:0];
          #1 expect_value("write accepted", 64'(cfg.accepted), c);
          @(negedge clk);
        end
        OP_READ: begin
          cfg.addr = a[11:0];
          #1 expect_value($sformatf("read of %h", a[11:0]), 64'(cfg.rdata), b);
          @(negedge clk);
        end
        OP_COMMIT: begin
          cfg.commit = 1'b1;
          #1 expect_value("commit accepted", 64'(cfg.accepted), c);
          @(negedge clk);
          if (c[0]) begin
            expect_value("state after commit", 64'(cfg.shadow_state), 64'(LNL_SHADOW_COMMITTING));
          end
        end
        OP_ACTIVATE: begin
          bank_before  = cfg.active_bank;
          cfg.activate = 1'b1;
          #1 expect_value("activate accepted", 64'(cfg.accepted), c);
          @(negedge clk);
          expect_value("bank after activate", 64'(cfg.active_bank), 64'(bank_before ^ c[0]));
        end
        OP_WAIT_COMMIT: begin
          // With d set we request a swap in every committing cycle, the last included
          commit_cycles = 0;
          bank_before   = cfg.active_bank;
          while (cfg.shadow_state == LNL_SHADOW_COMMITTING) begin
            prof.swap_req = d[0];
            #1 expect_value("swap_ok while committing", 64'(prof.swap_ok), 0);
            @(negedge clk);
            commit_cycles++;
            if (commit_cycles > LNL_COMMIT_CYCLES_MAX) begin
              fail("commit longer than the limit");
            end
          end
          prof.swap_req = 1'b0;
          expect_value("bank after commit", 64'(cfg.active_bank), 64'(bank_before));
          expect_value("state after commit", 64'(cfg.shadow_state), a);
          expect_value("commit error", 64'(cfg.commit_error), b);
          expect_value("commit reason", 64'(cfg.commit_reason), c);
        end
        OP_SWAP_REQ: begin
          bank_before   = cfg.active_bank;
          prof.swap_req = 1'b1;
          #1 expect_value("swap_ok", 64'(prof.swap_ok), a);
          @(negedge clk);
          expect_value("bank after swap request", 64'(cfg.active_bank), 64'(bank_before ^ a[0]));
          if (a[0]) begin
            expect_value("state after swap", 64'(cfg.shadow_state), 64'(LNL_SHADOW_EMPTY));
          end
        end
        OP_SESSION: begin
          session.armed   = a[0];
          session.running = b[0];
        end
        OP_STATUS: begin
          #1;
          expect_value("shadow state", 64'(cfg.shadow_state), a);
          expect_value("active bank", 64'(cfg.active_bank), b);
          expect_value("active valid", 64'(cfg.active_valid), c);
          expect_value("commit error", 64'(cfg.commit_error), d);
          expect_value("commit reason", 64'(cfg.commit_reason), e);
          @(negedge clk);
        end
        OP_TABLE: begin
          #1;
          expect_value($sformatf("limit of length %0d", a + 1),
                       64'(prof.table_active.limit[a[3:0]]), b);
          expect_value($sformatf("delta of length %0d", a + 1),
                       64'(prof.table_active.delta[a[3:0]]), c);
          @(negedge clk);
        end
        OP_FAIL_CODES: begin
          #1;
          expect_value("fail cluster code", 64'(prof.table_active.fail_cluster_code), a);
          expect_value("fail cluster mask", 64'(prof.table_active.fail_cluster_mask), b);
          expect_value("fail cluster length", 64'(prof.table_active.fail_cluster_len), c);
          expect_value("fail block code", 64'(prof.table_active.fail_block_code), d);
          expect_value("fail block mask", 64'(prof.table_active.fail_block_mask), e);
          expect_value("fail block length", 64'(prof.table_active.fail_block_len), f);
          @(negedge clk);
        end
        OP_ACTIVE_FIELD: begin
          #1;
          field_value = active_field(int'(a), int'(b));
          expect_value($sformatf("active field %0d[%0d]", a, b), 64'(field_value), c);
          @(negedge clk);
        end
        OP_IDLE: begin
          repeat (int'(a)) @(negedge clk);
        end
        OP_RESET: begin
          rst = 1'b1;
          repeat (int'(a)) @(negedge clk);
          rst = 1'b0;
        end
        OP_DOUBLE: begin
          // Two requests in one cycle are refused together
          cfg.write = a[0];
          cfg.commit = b[0];
          cfg.activate = c[0];
          cfg.addr = LNL_REG_PROF_FAIL;
          cfg.wdata = '0;
          #1 expect_value("double request accepted", 64'(cfg.accepted), 0);
          @(negedge clk);
        end
        default: fail($sformatf("unknown operation %0d", op));
      endcase
    end
    $fclose(fd);

    if (line < 50) begin
      fail($sformatf("only %0d operations read", line));
    end
    $display("%0d operations checked", line);
    $display("TEST PASSED");
    $finish;
  end

endmodule
