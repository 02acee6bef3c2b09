// Decode controller unit testbench with a token-level decoder model
module tb_decode_controller;
  import lnl_pkg::*;

  localparam int MaxTokens = 1 << 18;
  localparam int MaxItems = 1 << 16;

  // Token roles, numbered as in controller_stream.py
  localparam int RoleNone = 0;
  localparam int RoleHeader = 1;
  localparam int RoleMask = 2;
  localparam int RoleContinue = 3;
  localparam int RoleCell = 4;
  localparam int RoleLength = 5;
  localparam int RoleBlock = 6;
  localparam int RoleExpect = 7;
  localparam int RoleInvalid = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  lnl_session_if session ();
  lnl_dec_if dec ();
  lnl_profile_if prof ();
  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();

  lnl_cfg_t cfg;
  logic error_valid;
  lnl_error_e error_code;

  lnl_decode_controller dut (
      .clk        (clk),
      .rst        (rst),
      .session    (session),
      .cfg        (cfg),
      .dec        (dec),
      .prof       (prof),
      .cmd        (cmd),
      .rec        (rec),
      .expect_q   (expect_q),
      .error_valid(error_valid),
      .error_code (error_code)
  );

  // Case data
  int tok_role[MaxTokens];
  logic [63:0] tok_a[MaxTokens];
  int tok_b[MaxTokens];
  int tok_c[MaxTokens];
  int exp_kind[MaxItems];
  int exp_count[MaxItems];
  int exp_cell[MaxItems];
  int exp_cc[MaxItems];
  int exp_cl[MaxItems];
  logic [63:0] exp_literal[MaxItems];
  int rec_pattern[MaxItems];
  int rec_seq[MaxItems];
  int rec_capture[MaxItems];
  int rec_compare[MaxItems];
  int rec_last[MaxItems];
  int rec_cc[MaxItems];
  int rec_cl[MaxItems];
  logic [255:0] rec_mask[MaxItems];
  logic [31:0] exp_word[MaxItems];

  int n_tokens;
  int n_cmds;
  int n_records;
  int n_expects;
  int exp_error;
  int exp_error_token;
  int lbist_patterns;
  int swap_ready_init;
  int swap_rearm;
  logic [255:0] static_mask;
  lnl_profile_t profile_init[2];

  int avail_pct = 70;
  int cmd_pop_pct = 60;
  int rec_pop_pct = 50;
  int exp_pop_pct = 50;
  int reset_at = -1;
  int restart_at = -1;
  int max_cycles = 2000000;

  string case_dir;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic load_case();
    int fd;
    int n;
    int role;
    logic [63:0] a;
    int b;
    int c;
    logic [733:0] packed_profile;
    logic [255:0] mask;

    fd = $fopen({case_dir, "/config.txt"}, "r");
    if (fd == 0) fail("no config.txt");
    n = $fscanf(fd, "%h", n_tokens);
    n = $fscanf(fd, "%h", n_cmds);
    n = $fscanf(fd, "%h", n_records);
    n = $fscanf(fd, "%h", n_expects);
    n = $fscanf(fd, "%h", exp_error);
    n = $fscanf(fd, "%h", exp_error_token);
    n = $fscanf(fd, "%h", lbist_patterns);
    n = $fscanf(fd, "%h", swap_ready_init);
    n = $fscanf(fd, "%h", swap_rearm);
    n = $fscanf(fd, "%h", static_mask);
    n = $fscanf(fd, "%h", packed_profile);
    profile_init[0] = packed_profile;
    n = $fscanf(fd, "%h", packed_profile);
    profile_init[1] = packed_profile;
    $fclose(fd);

    fd = $fopen({case_dir, "/tokens.txt"}, "r");
    for (int i = 0; i < n_tokens; i++) begin
      n = $fscanf(fd, "%d %h %h %h", role, a, b, c);
      if (n != 4) fail("short tokens.txt");
      tok_role[i] = role;
      tok_a[i] = a;
      tok_b[i] = b;
      tok_c[i] = c;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/cmds.txt"}, "r");
    for (int i = 0; i < n_cmds; i++) begin
      n = $fscanf(fd, "%d %h %h %h %h %h", exp_kind[i], exp_count[i], exp_cell[i], exp_cc[i],
                  exp_cl[i], a);
      if (n != 6) fail("short cmds.txt");
      exp_literal[i] = a;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/records.txt"}, "r");
    for (int i = 0; i < n_records; i++) begin
      n = $fscanf(
          fd,
          "%h %h %h %d %d %h %h %h",
          rec_pattern[i],
          rec_seq[i],
          rec_capture[i],
          rec_compare[i],
          rec_last[i],
          rec_cc[i],
          rec_cl[i],
          mask
      );
      if (n != 8) fail("short records.txt");
      rec_mask[i] = mask;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/expects.txt"}, "r");
    for (int i = 0; i < n_expects; i++) begin
      n = $fscanf(fd, "%h", a);
      exp_word[i] = a[31:0];
    end
    $fclose(fd);
  endtask

  // Session and configuration
  logic start;
  logic stop;

  always_comb begin
    session.phase = '0;
    session.armed = 1'b0;
    session.start = start;
    session.running = !rst;
    session.stop = stop;
    session.lbist_active = 1'b0;
    session.lbist_patterns = 16'(lbist_patterns);
    session.lbist_geometry = '0;
    cfg = '0;
    cfg.static_mask = static_mask;
  end

  // Profile banks
  lnl_profile_t active_profile;
  lnl_profile_t shadow_profile;
  logic shadow_ready;

  assign prof.active = active_profile;
  assign prof.table_active = '0;
  assign prof.swap_ok = shadow_ready;

  // Decoder model
  int   tp;
  int   role;
  logic avail;
  logic op_match;
  logic junk;

  function automatic lnl_dec_op_e role_op(int r, int replaced);
    case (r)
      RoleHeader, RoleExpect: return LNL_DEC_RAW32;
      RoleMask: return LNL_DEC_RAW64;
      RoleCell, RoleLength: return LNL_DEC_CODE;
      RoleBlock: return LNL_DEC_BLOCK;
      RoleInvalid: return role_op(replaced, 0);
      default: return LNL_DEC_NONE;
    endcase
  endfunction

  always_comb begin
    role = (tp < n_tokens) ? tok_role[tp] : RoleNone;
    op_match = (role != RoleNone) && (role_op(role, tok_b[tp]) == dec.op);
    dec.raw = tok_a[tp];
    dec.raw_block = tok_a[tp][7:0];
    dec.index = tok_b[tp][LNL_INDEX_W-1:0];
    dec.fail_cluster = 1'b0;
    dec.fail_block = 1'b0;
    dec.invalid = 1'b0;
    if (role == RoleCell) dec.fail_cluster = tok_c[tp][0];
    if (role == RoleLength) dec.fail_cluster = junk;
    if (role == RoleBlock) dec.fail_block = tok_c[tp][0];
    if (role == RoleInvalid && op_match) dec.invalid = 1'b1;
    dec.take = dec.go && avail && op_match && (role != RoleInvalid) && (role != RoleContinue);
  end

  // Queue takers
  logic cmd_want;
  logic rec_want;
  logic exp_want;

  assign cmd.pop = cmd_want && cmd.valid && !start;
  assign rec.pop = rec_want && rec.valid && !start;
  assign expect_q.pop = exp_want && expect_q.valid && !start;

  // Conditions of the expected action
  function automatic logic role_ready(int r, int b, int c);
    case (r)
      RoleHeader: return (dut.rec_count < 3) && (dut.cmd_count < 64);
      RoleContinue, RoleLength: return dut.cmd_count < 64;
      RoleBlock: return c[1] ? (dut.cmd_count < 64) : 1'b1;
      RoleExpect: return dut.expect_count < 4;
      RoleInvalid: return role_ready(b, 0, c[0] ? 2 : 0);
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [6:0] role_fire(int r);
    case (r)
      RoleHeader: return 7'b0000001;
      RoleMask: return 7'b0000010;
      RoleContinue: return 7'b0000100;
      RoleCell: return 7'b0001000;
      RoleLength: return 7'b0010000;
      RoleBlock: return 7'b0100000;
      RoleExpect: return 7'b1000000;
      default: return 7'b0000000;
    endcase
  endfunction

  int   ci;
  int   ri;
  int   ei;
  int   cycle;
  int   quiet;
  logic error_seen;
  logic did_reset;
  logic did_restart;
  logic restarting;
  logic from_reset;
  int   reset_hold;
  int   takes;
  logic debug = 1'b0;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "build/decode/case";
    void'($value$plusargs("avail=%d", avail_pct));
    void'($value$plusargs("cmd_pop=%d", cmd_pop_pct));
    void'($value$plusargs("rec_pop=%d", rec_pop_pct));
    void'($value$plusargs("exp_pop=%d", exp_pop_pct));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("restart_at=%d", restart_at));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    debug = $test$plusargs("debug");
    load_case();
    if (n_tokens == 0) fail("empty case");
  end

  // Stimulus, monitor and scoreboard
  logic [6:0] fired;
  lnl_cmd_t got_cmd;
  lnl_record_t got_rec;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    avail <= ($urandom_range(99) < avail_pct);
    junk <= 1'($urandom_range(1));
    cmd_want <= ($urandom_range(99) < cmd_pop_pct);
    rec_want <= ($urandom_range(99) < rec_pop_pct);
    exp_want <= ($urandom_range(99) < exp_pop_pct);
    start <= 1'b0;
    stop <= 1'b0;

    if (cycle == 0) begin
      rst <= 1'b1;
      reset_hold <= 4;
      did_reset <= 1'b0;
      did_restart <= 1'b0;
      restarting <= 1'b0;
    end else if (reset_hold > 0 || restarting) begin
      // Out of reset, or one cycle after a stop, the session starts again
      reset_hold <= reset_hold - 1;
      if (reset_hold == 1 || restarting) begin
        rst   <= 1'b0;
        start <= 1'b1;
      end
      from_reset <= !restarting;
      restarting <= 1'b0;
      tp <= 0;
      ci <= 0;
      ri <= 0;
      ei <= 0;
      quiet <= 0;
      takes <= 0;
      error_seen <= 1'b0;
      active_profile <= profile_init[0];
      shadow_profile <= profile_init[1];
      shadow_ready <= 1'(swap_ready_init);
    end else if (start) begin
      // First cycle after reset: nothing may be visible yet
      if (from_reset && (cmd.valid || rec.valid || expect_q.valid))
        fail("queue visible after reset");
      if (dec.go) fail("decoder request in the start cycle");
    end else begin
      if (cycle > max_cycles) fail("timeout");

      if (!did_restart && restart_at >= 0 && takes == restart_at) begin
        stop <= 1'b1;
        restarting <= 1'b1;
        did_restart <= 1'b1;
      end

      if (!did_reset && reset_at >= 0 && takes == reset_at) begin
        rst <= 1'b1;
        reset_hold <= 3;
        did_reset <= 1'b1;
      end

      // Profile swap
      if (prof.swap_req && shadow_ready) begin
        active_profile <= shadow_profile;
        shadow_profile <= active_profile;
        shadow_ready   <= 1'(swap_rearm);
      end

      // Actions
      fired = {
        dut.fire_expect,
        dut.fire_block,
        dut.fire_length,
        dut.fire_cell,
        dut.fire_continue,
        dut.fire_mask,
        dut.fire_header
      };
      if (debug) begin
        $display(
            "cycle %0d tp %0d role %0d state %0d go %0b op %0d take %0b fired %b cmd %0d left %0d placed %0d",
            cycle, tp, role, dut.state, dec.go, dec.op, dec.take, fired, dut.cmd_count,
            dut.group_left, dut.placed);
      end
      if (error_valid) begin
        if (error_seen) fail("second error");
        if (exp_error == 0) fail($sformatf("unexpected error %0d at token %0d", error_code, tp));
        if (int'(error_code) != exp_error || tp != exp_error_token) begin
          fail($sformatf(
               "error %0d at token %0d, expected %0d at %0d",
               error_code,
               tp,
               exp_error,
               exp_error_token
               ));
        end
        error_seen <= 1'b1;
        stop <= 1'b1;
      end else if (!error_seen && role == RoleInvalid && role_ready(
              tok_b[tp], 0, tok_c[tp][0] ? 2 : 0
          )) begin
        fail($sformatf(
             "invalid codeword at token %0d not flagged (go %0b op %0d)", tp, dec.go, dec.op));
      end
      if (fired != '0) begin
        if (error_seen) fail("action after error");
        if (fired != role_fire(role)) begin
          fail($sformatf("action %b at token %0d, expected role %0d", fired, tp, role));
        end
        if (!role_ready(role, tok_b[tp], tok_c[tp])) begin
          fail($sformatf("action at token %0d without its conditions", tp));
        end
        tp <= tp + 1;
        takes <= takes + 1;
      end else if (!error_valid && !error_seen && role != RoleNone && role != RoleInvalid &&
                   role_ready(
              role, tok_b[tp], tok_c[tp]
          ) && (avail || role == RoleContinue)) begin
        fail($sformatf("action for token %0d (role %0d) not taken", tp, role));
      end
      if ((error_seen || tp >= n_tokens) && dec.go) fail("decoder request after the stream");

      // Command FIFO head
      if (cmd.pop) begin
        got_cmd = cmd.cmd;
        if (ci >= n_cmds) fail("extra command");
        if (int'(got_cmd.kind) != exp_kind[ci]) fail($sformatf("command %0d kind", ci));
        case (got_cmd.kind)
          LNL_CMD_PATTERN: begin
            if (int'(got_cmd.geometry.chain_count) != exp_cc[ci] ||
                int'(got_cmd.geometry.chain_length) != exp_cl[ci]) begin
              fail($sformatf(
                   "pattern command %0d geometry %0d x %0d",
                   ci,
                   got_cmd.geometry.chain_count,
                   got_cmd.geometry.chain_length
                   ));
            end
          end
          LNL_CMD_GROUP: begin
            if (int'(got_cmd.count) != exp_count[ci] || int'(got_cmd.cell_sel) != exp_cell[ci]) begin
              fail($sformatf(
                   "group command %0d: %0d clusters cell %h, expected %0d cell %h",
                   ci,
                   got_cmd.count,
                   got_cmd.cell_sel,
                   exp_count[ci],
                   exp_cell[ci]
                   ));
            end
          end
          default: begin
            if (cmd.literal != exp_literal[ci]) begin
              fail($sformatf("literal %0d: %h, expected %h", ci, cmd.literal, exp_literal[ci]));
            end
          end
        endcase
        ci <= ci + 1;
      end

      // Record queue head
      if (rec.pop) begin
        got_rec = rec.record;
        if (ri >= n_records) fail("extra record");
        if (int'(got_rec.pattern) != rec_pattern[ri] || int'(got_rec.seq) != rec_seq[ri] ||
            int'(got_rec.capture_code) != rec_capture[ri] ||
            int'(got_rec.compare) != rec_compare[ri] || int'(got_rec.last) != rec_last[ri] ||
            got_rec.lbist || int'(got_rec.geometry.chain_count) != rec_cc[ri] ||
            int'(got_rec.geometry.chain_length) != rec_cl[ri]) begin
          fail($sformatf("record %0d fields", ri));
        end
        if (got_rec.mask != rec_mask[ri]) begin
          fail($sformatf("record %0d mask %h, expected %h", ri, got_rec.mask, rec_mask[ri]));
        end
        ri <= ri + 1;
      end

      // Expect queue head
      if (expect_q.pop) begin
        if (ei >= n_expects) fail("extra expect word");
        if (expect_q.word != exp_word[ei]) fail($sformatf("expect word %0d", ei));
        ei <= ei + 1;
      end

      // End of case
      if ((tp >= n_tokens || error_seen) && !cmd.valid && !rec.valid && !expect_q.valid) begin
        quiet <= quiet + 1;
        if (quiet == 16) begin
          if (ci != n_cmds || ri != n_records || ei != n_expects) begin
            fail(
                $sformatf(
                "popped %0d/%0d/%0d, expected %0d/%0d/%0d", ci, ri, ei, n_cmds, n_records, n_expects
                ));
          end
          if ((exp_error != 0) != error_seen) fail("expected error not seen");
          if (reset_at >= 0 && !did_reset) fail("reset point never reached");
          if (restart_at >= 0 && !did_restart) fail("restart point never reached");
          $display("tokens %0d commands %0d records %0d expects %0d cycles %0d", n_tokens, ci, ri,
                   ei, cycle);
          $display("TEST PASSED");
          $finish;
        end
      end else begin
        quiet <= 0;
      end
    end
  end

endmodule
