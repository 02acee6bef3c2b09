// Decode controller unit testbench: a row-rule decoder model on the decoder
// side, queue takers on the other, and port-level checks of every request,
// room flag, push cycle and queue head
module tb_decode_controller;
  import lnl_pkg::*;

  localparam int MaxTokens = 1 << 18;
  localparam int MaxItems = 1 << 16;

  // Token roles and flags, numbered as in controller_stream.py
  localparam int RoleNone = 0;
  localparam int RoleHeader = 1;
  localparam int RoleMask = 2;
  localparam int RoleContinue = 3;
  localparam int RoleCell = 4;
  localparam int RoleLength = 5;
  localparam int RoleBlock = 6;
  localparam int RoleExpect = 7;
  localparam int RoleInvalid = 8;

  localparam int FlagFail = 1;
  localparam int FlagCommand = 2;
  localparam int FlagRecord = 4;
  localparam int FlagExpect = 8;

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

  // Controller, command formation and queues, connected as in the core
  lnl_stage_t stage;
  logic rec_push;
  lnl_record_t rec_data;
  logic header_accept;
  logic expect_push;
  logic [LNL_EXPECT_BITS-1:0] expect_data;
  logic [LNL_CMD_CNT_W-1:0] cmd_count;
  logic [LNL_REC_CNT_W-1:0] rec_count;
  logic [LNL_EXPECT_CNT_W-1:0] expect_count;
  logic cmd_push;
  logic literal_push;

  lnl_decode_controller dut (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (cfg.static_mask),
      .dec          (dec),
      .prof         (prof),
      .stage        (stage),
      .rec_push     (rec_push),
      .rec_data     (rec_data),
      .header_accept(header_accept),
      .expect_push  (expect_push),
      .expect_data  (expect_data),
      .cmd_pop      (cmd.pop),
      .rec_pop      (rec.pop),
      .expect_pop   (expect_q.pop),
      .cmd_count    (cmd_count),
      .rec_count    (rec_count),
      .expect_count (expect_count),
      .error_valid  (error_valid),
      .error_code   (error_code)
  );

  lnl_unit_decode_queues u_queues (
      .clk          (clk),
      .rst          (rst),
      .clear        (session.start),
      .stage        (stage),
      .rec_push     (rec_push),
      .rec_data     (rec_data),
      .header_accept(header_accept),
      .expect_push  (expect_push),
      .expect_data  (expect_data),
      .cmd_count    (cmd_count),
      .rec_count    (rec_count),
      .expect_count (expect_count),
      .prof         (prof),
      .cmd          (cmd),
      .rec          (rec),
      .expect_q     (expect_q),
      .cmd_push     (cmd_push),
      .literal_push (literal_push)
  );

  // Case data
  int tok_role[MaxTokens];
  logic [63:0] tok_a[MaxTokens];
  int tok_b[MaxTokens];
  int tok_flags[MaxTokens];
  int tok_bits[MaxTokens];
  int tok_aux[MaxTokens];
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
  int rec_diagnose[MaxItems];
  int rec_last[MaxItems];
  int rec_cc[MaxItems];
  int rec_cl[MaxItems];
  logic [255:0] rec_mask[MaxItems];
  int rec_entry[MaxItems];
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

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  task automatic load_case();
    int fd;
    int n;
    logic [63:0] a;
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
    if (n_tokens > MaxTokens || n_cmds > MaxItems || n_expects > MaxItems) fail("case too large");

    fd = $fopen({case_dir, "/tokens.txt"}, "r");
    for (int i = 0; i < n_tokens; i++) begin
      n = $fscanf(fd, "%d %h %h %h %h %h", tok_role[i], a, tok_b[i], tok_flags[i], tok_bits[i],
                  tok_aux[i]);
      if (n != 6) fail("short tokens.txt");
      tok_a[i] = a;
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
          "%h %h %h %d %d %d %h %h %h %h",
          rec_pattern[i],
          rec_seq[i],
          rec_capture[i],
          rec_compare[i],
          rec_diagnose[i],
          rec_last[i],
          rec_cc[i],
          rec_cl[i],
          mask,
          rec_entry[i]
      );
      if (n != 10) fail("short records.txt");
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
    // The controller acts on the stop alone
    session.halt = 1'b0;
    session.ended = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = 16'(lbist_patterns);
    session.lbist_only = 1'b0;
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

  // Stream position and the bits the window holds this cycle
  int   tp;
  int   view_bits;
  logic halted;

  // Row-rule decoder model. It groups the tokens from tp into one row for the
  // controller's request and reports what the row takes.
  int   row_tokens;
  logic row_invalid;
  logic row_command;
  logic row_record;
  logic row_expect;
  logic row_error;

  function automatic logic is_code(int role);
    return role == RoleCell || role == RoleLength || role == RoleBlock;
  endfunction

  function automatic int slot_role(int t);
    return (tok_role[t] == RoleInvalid) ? tok_b[t] : tok_role[t];
  endfunction

  always_comb begin
    int t;
    int offset;
    int blocks;
    lnl_dec_mode_e slot_mode;
    dec.take = 1'b0;
    dec.taken = '0;
    dec.invalid = 1'b0;
    dec.complete = 1'b0;
    dec.fail_cluster = 1'b0;
    dec.length_log2 = '0;
    dec.blocks_taken = '0;
    dec.index = '0;
    dec.fail_block = '0;
    dec.raw_block = '0;
    dec.raw = '0;
    row_tokens = 0;
    row_invalid = 1'b0;
    row_command = 1'b0;
    row_record = 1'b0;
    row_expect = 1'b0;
    t = tp;
    offset = 0;
    blocks = 0;
    slot_mode = dec.mode;
    if (dec.go && !halted && tp < n_tokens) begin
      case (dec.op)
        LNL_DEC_RAW32, LNL_DEC_RAW64: begin
          dec.raw  = tok_a[tp];
          dec.take = (view_bits >= ((dec.op == LNL_DEC_RAW64) ? 64 : 32));
        end
        LNL_DEC_STEP: begin
          for (int k = 0; k < LNL_ROW_CODES; k++) begin
            if (t < n_tokens && (is_code(
                    tok_role[t]
                ) || tok_role[t] == RoleInvalid) && !dec.complete && !dec.invalid &&
                    (k == 0 || dec.taken[k-1])) begin
              logic completes;
              logic fits;
              completes = (tok_flags[t] & FlagCommand) != 0;
              fits = (slot_role(t) != RoleBlock || blocks < LNL_ROW_BLOCKS) &&
                  (!completes || dec.room);
              if (tok_role[t] == RoleInvalid) begin
                dec.invalid = fits && (offset + tok_bits[t] <= view_bits);
              end else if (fits && offset + tok_bits[t] <= view_bits) begin
                dec.taken[k] = 1'b1;
                dec.index[k] = LNL_INDEX_W'(tok_b[t]);
                dec.raw_block[k] = tok_a[t][7:0];
                if (tok_role[t] == RoleBlock) begin
                  dec.fail_block[k] = (tok_flags[t] & FlagFail) != 0;
                  blocks++;
                end
                if (tok_role[t] == RoleCell && k == 0) begin
                  dec.fail_cluster = (tok_flags[t] & FlagFail) != 0;
                end
                if (tok_role[t] == RoleLength) begin
                  dec.length_log2 = LNL_LOG2_W'(tok_aux[t]);
                end
                dec.complete = completes;
                offset += tok_bits[t];
                t++;
              end
            end
          end
          dec.take = dec.taken[0];
          dec.blocks_taken = LNL_ROW_CNT_W'(blocks);
        end
        default: ;
      endcase
    end
    if (dec.take) begin
      row_tokens = (dec.op == LNL_DEC_STEP) ? t - tp : 1;
    end
    row_invalid = dec.invalid;
    for (int n = 0; n < row_tokens; n++) begin
      row_command |= (tok_flags[tp+n] & FlagCommand) != 0;
      row_record |= (tok_flags[tp+n] & FlagRecord) != 0;
      row_expect |= (tok_flags[tp+n] & FlagExpect) != 0;
    end
    row_error = (exp_error_token >= tp && exp_error_token < tp + row_tokens) ||
        (dec.invalid && exp_error_token == tp + row_tokens);
  end

  // Queue models: what has been pushed by the end of the last cycle, and the
  // command completed in the last cycle that is pushed at the end of this one
  int   cmd_pushed;
  int   rec_pushed;
  int   exp_pushed;
  logic in_flight;
  int   ci;
  int   ri;
  int   ei;
  int   cmd_model;
  int   rec_model;
  int   exp_model;
  logic room_model;

  assign cmd_model  = cmd_pushed - ci;
  assign rec_model  = rec_pushed - ri;
  assign exp_model  = exp_pushed - ei;
  assign room_model = (cmd_model + int'(in_flight)) < LNL_CMD_DEPTH;

  // Queue takers
  logic cmd_want;
  logic rec_want;
  logic exp_want;

  assign cmd.pop = cmd_want && cmd.valid && !start;
  assign rec.pop = rec_want && rec.valid && !start;
  assign expect_q.pop = exp_want && expect_q.valid && !start;

  // The request the controller must make for the token at tp
  int   role;
  logic want_go;
  logic continue_now;

  always_comb begin
    role = (tp < n_tokens && !halted) ? tok_role[tp] : RoleNone;
    want_go = 1'b0;
    continue_now = 1'b0;
    case (role)
      RoleHeader: want_go = (rec_model < LNL_REC_DEPTH) && room_model;
      RoleMask: want_go = 1'b1;
      RoleExpect: want_go = (exp_model < LNL_EXPECT_DEPTH);
      RoleContinue: continue_now = room_model;
      RoleCell, RoleLength, RoleBlock, RoleInvalid: want_go = 1'b1;
      default: ;
    endcase
  end

  function automatic lnl_dec_op_e role_op(int r);
    case (r)
      RoleHeader, RoleExpect: return LNL_DEC_RAW32;
      RoleMask: return LNL_DEC_RAW64;
      default: return LNL_DEC_STEP;
    endcase
  endfunction

  function automatic lnl_dec_mode_e role_mode(int r);
    case (r)
      RoleLength: return LNL_MODE_LENGTH;
      RoleBlock: return LNL_MODE_BLOCK;
      default: return LNL_MODE_CELL;
    endcase
  endfunction

  int   cycle;
  int   quiet;
  int   takes;
  int   rows;
  logic error_seen;
  logic error_due;
  logic did_reset;
  logic did_restart;
  logic restarting;
  logic from_reset;
  int   reset_hold;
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

  // Stimulus, checks and scoreboard
  lnl_cmd_t got_cmd;
  lnl_record_t got_rec;
  logic expect_error;
  logic acted;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // Most cycles see a full view, the rest a random part of it
    view_bits <= ($urandom_range(99) < avail_pct) ? 64 : $urandom_range(63);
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
      halted <= 1'b1;
    end else if (reset_hold > 0 || restarting) begin
      // Out of reset, or one cycle after a stop, the session starts again
      reset_hold <= reset_hold - 1;
      if (reset_hold == 1 || restarting) begin
        rst <= 1'b0;
        start <= 1'b1;
        halted <= 1'b0;
      end
      from_reset <= !restarting;
      restarting <= 1'b0;
      tp <= 0;
      ci <= 0;
      ri <= 0;
      ei <= 0;
      cmd_pushed <= 0;
      rec_pushed <= 0;
      exp_pushed <= 0;
      in_flight <= 1'b0;
      quiet <= 0;
      takes <= 0;
      rows <= 0;
      error_seen <= 1'b0;
      error_due <= 1'b0;
      active_profile <= profile_init[0];
      shadow_profile <= profile_init[1];
      shadow_ready <= 1'(swap_ready_init);
    end else if (start) begin
      // The start cycle clears every queue and asks the decoder for nothing
      if (from_reset && (cmd.valid || rec.valid || expect_q.valid))
        fail("queue visible after reset");
      if (dec.go) fail("decoder request in the start cycle");
      if (error_valid) fail("error in the start cycle");
    end else begin
      if (cycle > max_cycles) fail("timeout");

      if (debug) begin
        $display(
            "cycle %0d tp %0d role %0d go %0b op %0d mode %0d bl %0d room %0b take %0b taken %b row %0d cmd %0d+%0b",
            cycle, tp, role, dec.go, dec.op, dec.mode, dec.blocks_left, dec.room, dec.take,
            dec.taken, row_tokens, cmd_model, in_flight);
      end

      // Queue heads seen at the ports against the models
      if (cmd.valid != (cmd_model > 0)) begin
        fail($sformatf(
             "cmd valid %0b with %0d commands pushed, %0d popped", cmd.valid, cmd_pushed, ci));
      end
      if (rec.valid != (rec_model > 0))
        fail($sformatf("record valid %0b, model %0d", rec.valid, rec_model));
      if (expect_q.valid != (exp_model > 0)) fail("expect valid against the model");
      if (dec.room != room_model) begin
        fail($sformatf(
             "room %0b with %0d commands queued and %0b in flight", dec.room, cmd_model, in_flight
             ));
      end

      // Request for the next token
      if (dec.go != want_go) begin
        fail($sformatf("go %0b at token %0d (role %0d), expected %0b", dec.go, tp, role, want_go));
      end
      if (want_go && dec.op != role_op(role)) begin
        fail($sformatf("op %0d at token %0d (role %0d)", dec.op, tp, role));
      end
      if (want_go && dec.op == LNL_DEC_STEP) begin
        if (dec.mode != role_mode(slot_role(tp))) begin
          fail($sformatf("mode %0d at token %0d (role %0d)", dec.mode, tp, slot_role(tp)));
        end
        if (dec.mode != LNL_MODE_LENGTH && int'(dec.blocks_left) != tok_aux[tp]) begin
          fail($sformatf(
               "blocks_left %0d at token %0d, expected %0d", dec.blocks_left, tp, tok_aux[tp]));
        end
      end

      // Swap request at every good header that asks for one
      if (prof.swap_req != (dec.take && role == RoleHeader && tok_a[tp][14] &&
                            !(tp == exp_error_token && exp_error == 1))) begin
        fail($sformatf("swap request %0b at token %0d", prof.swap_req, tp));
      end
      if (prof.swap_req && shadow_ready) begin
        active_profile <= shadow_profile;
        shadow_profile <= active_profile;
        shadow_ready   <= 1'(swap_rearm);
      end

      // Errors are detected in the cycle of the row or action that meets
      // them and come out of the controller's register one cycle later
      acted = dec.take || continue_now;
      expect_error = !halted && ((acted && row_error) || (continue_now && tp == exp_error_token));
      error_due <= expect_error;
      if (error_valid != error_due) begin
        fail($sformatf(
             "error %0b (code %0d) at token %0d, expected %0b at token %0d",
             error_valid,
             error_code,
             tp,
             error_due,
             exp_error_token
             ));
      end
      if (error_valid && int'(error_code) != exp_error) begin
        fail($sformatf("error code %0d, expected %0d", error_code, exp_error));
      end

      // Nothing is asked for or pushed while the error is held
      if (error_due && (dec.go || stage.push || cmd_push || literal_push || rec_push ||
                        expect_push || header_accept || prof.swap_req)) begin
        fail($sformatf(
             "action in the held error cycle: go %0b stage %0b records %0b expects %0b",
             dec.go,
             stage.push,
             rec_push,
             expect_push
             ));
      end

      // Advance the stream and the push models. A command completed in the
      // error's detection cycle would be pushed in the held cycle, so it is not.
      in_flight <= 1'b0;
      if (in_flight && !error_due) cmd_pushed <= cmd_pushed + 1;
      if (dec.take) begin
        tp <= tp + row_tokens;
        takes <= takes + row_tokens;
        rows <= rows + 1;
        in_flight <= row_command;
        if (row_record) rec_pushed <= rec_pushed + 1;
        if (row_expect) exp_pushed <= exp_pushed + 1;
      end else if (continue_now) begin
        tp <= tp + 1;
        takes <= takes + 1;
        in_flight <= 1'b1;
      end
      if (expect_error) begin
        halted <= 1'b1;
      end
      if (error_valid) begin
        error_seen <= 1'b1;
        stop <= 1'b1;
      end

      if (!did_restart && restart_at >= 0 && takes >= restart_at && !halted) begin
        stop <= 1'b1;
        restarting <= 1'b1;
        did_restart <= 1'b1;
      end

      if (!did_reset && reset_at >= 0 && takes >= reset_at && !halted) begin
        rst <= 1'b1;
        reset_hold <= 3;
        did_reset <= 1'b1;
      end

      // Command FIFO head
      if (cmd.pop) begin
        got_cmd = cmd.cmd;
        if (ci >= n_cmds) fail("extra command");
        if (int'(got_cmd.kind) != exp_kind[ci])
          fail($sformatf("command %0d kind %0d", ci, got_cmd.kind));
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
            int'(got_rec.compare) != rec_compare[ri] ||
            int'(got_rec.diagnose) != rec_diagnose[ri] || int'(got_rec.last) != rec_last[ri] ||
            got_rec.lbist || int'(got_rec.geometry.chain_count) != rec_cc[ri] ||
            int'(got_rec.geometry.chain_length) != rec_cl[ri]) begin
          fail($sformatf("record %0d fields", ri));
        end
        if (got_rec.mask != rec_mask[ri]) begin
          fail($sformatf("record %0d mask %h, expected %h", ri, got_rec.mask, rec_mask[ri]));
        end
        if (int'(got_rec.tp_entry) != rec_entry[ri]) begin
          fail($sformatf(
               "record %0d test-point entry %0d, expected %0d", ri, got_rec.tp_entry, rec_entry[ri]
               ));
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
      if ((tp >= n_tokens || halted) && !in_flight && !cmd.valid && !rec.valid &&
          !expect_q.valid) begin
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
          $display("tokens %0d rows %0d commands %0d records %0d expects %0d cycles %0d", n_tokens,
                   rows, ci, ri, ei, cycle);
          $display("TEST PASSED");
          $finish;
        end
      end else begin
        quiet <= 0;
      end
    end
  end

endmodule
