// Decode chain testbench: the pointer loop block, profile tables, command
// formation, queues and assembler, checked at their interfaces
module tb_decode_chain #(
    // Longest code of the loop block; the layout's reduced size is 7
    parameter int unsigned CODE_BITS = lnl_pkg::LNL_MAX_CODE_LEN,
    // Stream words of the tester's block, or 64 bits in one lane as in the
    // in-field block
    parameter int unsigned WORD_W = 16,
    parameter int unsigned WORD_LANES = 4
);
  import lnl_pkg::*;

  localparam int MaxWords = 1 << 18;
  localparam int MaxSlices = 1 << 16;
  localparam int MaxRecords = 1 << 13;
  localparam int MaxRegs = 256;
  localparam int MaxCommands = 1 << 16;

  typedef enum logic [2:0] {
    TB_RESET,
    TB_REGS,
    TB_COMMIT,
    TB_START,
    TB_RUN,
    TB_DRAIN
  } tb_state_e;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(WORD_W),
      .LANES(WORD_LANES)
  ) words ();
  lnl_profile_if prof ();
  lnl_profile_cfg_if pcfg ();
  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();
  lnl_slice_if slice ();

  lnl_cfg_t cfg;
  logic error_valid;
  lnl_error_e error_code;

  // Pointer loop block as in either build, its checkers bound inside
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
  logic starved;

  lnl_decode_loop #(
      .WORD_W    (WORD_W),
      .WORD_LANES(WORD_LANES),
      .CODE_BITS (CODE_BITS)
  ) u_loop (
      .clk              (clk),
      .rst              (rst),
      .start            (session.start),
      .stop             (session.stop),
      .lbist_patterns   (session.lbist_patterns),
      .static_mask      (cfg.static_mask),
      .word_data        (words.data),
      .word_avail       (words.avail),
      .word_room        (words.room),
      .starved          (starved),
      .profile_source   (prof.loop_source),
      .profile_activated(prof.activated),
      .swap_ok          (prof.swap_ok),
      .swap_req         (prof.swap_req),
      .stage            (stage),
      .rec_push         (rec_push),
      .rec_data         (rec_data),
      .header_accept    (header_accept),
      .expect_push      (expect_push),
      .expect_data      (expect_data),
      .cmd_pop          (cmd.pop),
      .rec_pop          (rec.pop),
      .expect_pop       (expect_q.pop),
      .cmd_count        (cmd_count),
      .rec_count        (rec_count),
      .expect_count     (expect_count),
      .error_valid      (error_valid),
      .error_code       (error_code)
  );

  lnl_profile_tables u_tables (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .cfg    (pcfg),
      .prof   (prof)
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

  lnl_slice_assembler u_assembler (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .cfg    (cfg),
      .cmd    (cmd),
      .slice  (slice)
  );

  // The loop's table copy follows the active bank
  always @(posedge clk) begin
    if (!rst && !prof.activated && (u_loop.active.codes != prof.table_active ||
                                    u_loop.active.log2_len != prof.active.log2_len ||
                                    u_loop.active.geometry != prof.active.geometry)) begin
      $display("TEST FAILED: loop table copy differs from the active bank");
      $fatal(1, "table copy");
    end
  end

  // Case data
  logic [11:0] reg_addr[MaxRegs];
  logic [31:0] reg_data[MaxRegs];
  logic [WORD_W-1:0] stream_words[MaxWords];
  logic [255:0] exp_slice[MaxSlices];
  logic [255:0] rec_mask[MaxRecords];
  int rec_pattern[MaxRecords];
  int rec_seq[MaxRecords];
  int rec_capture[MaxRecords];
  int rec_compare[MaxRecords];
  int rec_last[MaxRecords];
  int rec_cc[MaxRecords];
  int rec_cl[MaxRecords];
  int rec_entry[MaxRecords];
  logic [31:0] exp_word[MaxSlices];

  int n_slices;
  int n_records;
  int n_expects;
  int exp_codewords;
  int exp_raw_blocks;
  int exp_error;
  int exp_error_takes;
  int n_regs;
  int n_words;
  int n_consumes;
  int n_pops;
  int consume_cycle[MaxWords];
  int consume_bits[MaxWords];
  int pop_cycle[MaxSlices];
  logic [2:0] pop_kind[MaxSlices];
  logic timed;

  // Expected kind, hold and block mask of each command, for crafted cases
  logic check_commands;
  int n_commands;
  lnl_cmd_kind_e command_kind[MaxCommands];
  logic command_hold[MaxCommands];
  logic [LNL_BLOCKS_PER_CLUSTER-1:0] command_mask[MaxCommands];

  int word_pct = 100;
  int take_pct = 50;
  int rec_pop_pct = 50;
  int exp_pop_pct = 50;
  int reset_at = -1;
  int max_cycles = 3000000;
  string case_dir;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  function automatic int open_case(string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) fail({"cannot open ", name});
    return fd;
  endfunction

  task automatic load_case();
    int fd;
    int n;
    logic [255:0] wide;

    fd = open_case("meta.txt");
    n  = $fscanf(fd, "%h", n_slices);
    n  = $fscanf(fd, "%h", n_records);
    n  = $fscanf(fd, "%h", n_expects);
    n  = $fscanf(fd, "%h", exp_codewords);
    n  = $fscanf(fd, "%h", exp_raw_blocks);
    n  = $fscanf(fd, "%h", exp_error);
    n  = $fscanf(fd, "%h", exp_error_takes);
    n  = $fscanf(fd, "%h", n_regs);
    n  = $fscanf(fd, "%h", n_words);
    n  = $fscanf(fd, "%h", n_consumes);
    n  = $fscanf(fd, "%h", n_pops);
    if (n != 1) fail("short meta.txt");
    $fclose(fd);
    if (n_words > MaxWords || n_slices > MaxSlices || n_records > MaxRecords || n_regs > MaxRegs)
      fail("case too large");

    fd = open_case("regs.txt");
    for (int i = 0; i < n_regs; i++) begin
      n = $fscanf(fd, "%h %h", reg_addr[i], reg_data[i]);
      if (n != 2) fail("short regs.txt");
    end
    $fclose(fd);

    fd = open_case("stream.hex");
    for (int i = 0; i < n_words; i++) begin
      n = $fscanf(fd, "%h", stream_words[i]);
      if (n != 1) fail("short stream.hex");
    end
    $fclose(fd);

    fd = open_case("slices.hex");
    for (int i = 0; i < n_slices; i++) begin
      n = $fscanf(fd, "%h", wide);
      if (n != 1) fail("short slices.hex");
      exp_slice[i] = wide;
    end
    $fclose(fd);

    // The test-point entry is an optional last column, 0 where it is left out.
    // The columns are counted first, because $sscanf gives -1 in this simulator
    // for a line shorter than its format.
    fd = open_case("records.txt");
    for (int i = 0; i < n_records; i++) begin
      string line;
      int    columns;
      if ($fgets(line, fd) == 0) fail("short records.txt");
      columns = 0;
      for (int c = 0; c < line.len(); c++) begin
        if (line[c] > 8'h20 && (c == 0 || line[c-1] <= 8'h20)) columns++;
      end
      rec_entry[i] = 0;
      if (columns == 9) begin
        n = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h",
            rec_pattern[i],
            rec_seq[i],
            rec_capture[i],
            rec_compare[i],
            rec_last[i],
            rec_cc[i],
            rec_cl[i],
            wide,
            rec_entry[i]
        );
      end else begin
        n = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h",
            rec_pattern[i],
            rec_seq[i],
            rec_capture[i],
            rec_compare[i],
            rec_last[i],
            rec_cc[i],
            rec_cl[i],
            wide
        );
      end
      if (n != columns || (columns != 8 && columns != 9)) fail("short records.txt");
      rec_mask[i] = wide;
    end
    $fclose(fd);

    fd = open_case("expect.hex");
    for (int i = 0; i < n_expects; i++) begin
      n = $fscanf(fd, "%h", exp_word[i]);
      if (n != 1) fail("short expect.hex");
    end
    $fclose(fd);

    // Predicted schedule
    if (timed) begin
      if (n_consumes == 0) fail("no predicted schedule for a timed run");
      fd = open_case("consume.txt");
      for (int i = 0; i < n_consumes; i++) begin
        n = $fscanf(fd, "%h %h", consume_cycle[i], consume_bits[i]);
        if (n != 2) fail("short consume.txt");
      end
      $fclose(fd);
      fd = open_case("pops.txt");
      for (int i = 0; i < n_pops; i++) begin
        int slice_pop;
        int record_pop;
        int expect_pop;
        n = $fscanf(fd, "%h %d %d %d", pop_cycle[i], slice_pop, record_pop, expect_pop);
        if (n != 4) fail("short pops.txt");
        pop_kind[i] = {1'(expect_pop), 1'(record_pop), 1'(slice_pop)};
      end
      $fclose(fd);
    end

    if (check_commands) begin
      fd = open_case("commands.txt");
      n  = $fscanf(fd, "%h", n_commands);
      if (n != 1 || n_commands > MaxCommands) fail("bad commands.txt");
      for (int i = 0; i < n_commands; i++) begin
        int kind;
        int hold;
        int mask;
        n = $fscanf(fd, "%h %h %h", kind, hold, mask);
        if (n != 3) fail("short commands.txt");
        command_kind[i] = lnl_cmd_kind_e'(kind);
        command_hold[i] = 1'(hold);
        command_mask[i] = LNL_BLOCKS_PER_CLUSTER'(mask);
      end
      $fclose(fd);
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) fail("no +case");
    void'($value$plusargs("word_pct=%d", word_pct));
    void'($value$plusargs("take_pct=%d", take_pct));
    void'($value$plusargs("rec_pop=%d", rec_pop_pct));
    void'($value$plusargs("exp_pop=%d", exp_pop_pct));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    timed = $test$plusargs("timed");
    check_commands = $test$plusargs("commands");
    // The predicted schedule is the tester ingress's
    if (timed && (WORD_W != 16 || WORD_LANES != 4)) fail("timed run with other stream words");
    load_case();
  end

  // The decoder's unclocked checks would see the profile tables before their
  // first reset edge, so assertions start once that edge has passed
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // Session and configuration
  tb_state_e tb_state;
  logic start;
  logic stop;
  logic running;
  logic [1:0] phase;
  lnl_geometry_t lbist_geometry;

  always_comb begin
    session.phase = phase;
    session.armed = 1'b0;
    session.start = start;
    session.running = running;
    session.stop = stop;
    // The controller acts on the stop alone
    session.halt = 1'b0;
    session.lbist_active = running && (cfg.lbist_patterns != '0);
    session.lbist_patterns = cfg.lbist_patterns;
    session.lbist_geometry = lbist_geometry;
  end

  // Register requests
  logic req_write;
  logic req_commit;
  logic req_activate;
  logic [11:0] req_addr;
  logic [31:0] req_data;

  assign pcfg.write = req_write;
  assign pcfg.commit = req_commit;
  assign pcfg.activate = req_activate;
  assign pcfg.addr = req_addr;
  assign pcfg.wdata = req_data;

  // Stream words. A timed run fills a 128-word stream FIFO in the phase-2 cycle
  // of every tick, as the tester ingress does, with zero words past the stream.
  // The window takes up to WORD_LANES of the oldest words a cycle.
  int   wp;
  int   fifo_tail;
  int   rel;
  int   s_cycle;
  int   cycle;
  logic word_ok;
  logic running_phase;
  int   offered;
  int   moved;

  assign running_phase = (tb_state == TB_RUN || tb_state == TB_DRAIN);
  assign rel = cycle - s_cycle;

  always_comb begin
    if (!running_phase) begin
      offered = 0;
    end else if (timed) begin
      offered = fifo_tail - wp;
    end else begin
      offered = word_ok ? n_words - wp : 0;
    end
    if (offered > WORD_LANES) offered = WORD_LANES;
    words.avail = LNL_LANE_CNT_W'(offered);
    for (int n = 0; n < WORD_LANES; n++) begin
      words.data[n] = (wp + n < n_words) ? stream_words[wp+n] : '0;
    end
    moved = (int'(words.avail) < int'(words.room)) ? int'(words.avail) : int'(words.room);
  end

  // Takers
  logic take_want;
  logic rec_want;
  logic exp_want;

  int pp;
  int ap;
  int consumed;
  int bits_consumed;
  logic [2:0] due;

  assign due = (timed && running_phase && pp < n_pops && rel == pop_cycle[pp]) ? pop_kind[pp] : '0;
  assign slice.take = timed ? due[0] : take_want && slice.valid;
  assign rec.pop = timed ? due[1] : rec_want && rec.valid;
  assign expect_q.pop = timed ? due[2] : exp_want && expect_q.valid;

  int ri;
  int si;
  int ei;
  int pi;
  int ci;
  int quiet;
  int takes;
  int row_takes;
  int codewords;
  int raw_blocks;
  logic error_seen;
  logic acted_q;
  logic did_reset;
  int reset_hold;
  lnl_record_t got_rec;

  task automatic apply_reg(int i);
    logic [11:0] a;
    logic [31:0] d;
    a = reg_addr[i];
    d = reg_data[i];
    if (a >= 12'h080 && a < 12'h100) begin
      req_write <= 1'b1;
      req_addr  <= a;
      req_data  <= d;
    end else if (a == LNL_REG_PROFILE_CTRL) begin
      req_commit   <= d[0];
      req_activate <= d[1];
    end else if (a == LNL_REG_LBIST) begin
      cfg.lbist_patterns <= d[15:0];
      cfg.lbist_cell <= {d[22], d[21:16]};
      cfg.lbist_capture_code <= d[27:24];
    end else if (a == LNL_REG_LBIST_SEED_LO) begin
      cfg.lbist_seed[31:0] <= d;
    end else if (a == LNL_REG_LBIST_SEED_HI) begin
      cfg.lbist_seed[63:32] <= d;
    end else if (a == LNL_REG_STREAM_SEED_LO) begin
      cfg.stream_seed[31:0] <= d;
    end else if (a == LNL_REG_STREAM_SEED_HI) begin
      cfg.stream_seed[63:32] <= d;
    end else if (a >= LNL_REG_STATIC_MASK && a < LNL_REG_STATIC_MASK + 8) begin
      cfg.static_mask[32*(a-LNL_REG_STATIC_MASK)+:32] <= d;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= phase + 1'b1;
    word_ok <= ($urandom_range(99) < word_pct);
    take_want <= ($urandom_range(99) < take_pct);
    rec_want <= ($urandom_range(99) < rec_pop_pct);
    exp_want <= ($urandom_range(99) < exp_pop_pct);
    start <= 1'b0;
    stop <= 1'b0;
    req_write <= 1'b0;
    req_commit <= 1'b0;
    req_activate <= 1'b0;
    if (cycle > max_cycles) fail("timeout");

    // Requests of the last cycle must have been taken
    if (!rst && (req_write || req_commit || req_activate) && !pcfg.accepted) begin
      fail($sformatf("profile request %h refused", req_addr));
    end

    if (cycle == 0) begin
      tb_state   <= TB_RESET;
      reset_hold <= 4;
      did_reset  <= 1'b0;
    end else
      case (tb_state)
        TB_RESET: begin
          reset_hold <= reset_hold - 1;
          // The first register write lands in the first cycle after reset
          if (reset_hold <= 1) begin
            rst <= 1'b0;
            tb_state <= TB_REGS;
            apply_reg(0);
            pi <= 1;
          end
          cfg <= '0;
          running <= 1'b0;
          wp <= 0;
          si <= 0;
          ci <= 0;
          ri <= 0;
          ei <= 0;
          takes <= 0;
          codewords <= 0;
          raw_blocks <= 0;
          quiet <= 0;
          error_seen <= 1'b0;
          acted_q <= 1'b0;
          fifo_tail <= 0;
          pp <= 0;
          ap <= 0;
          bits_consumed <= 0;
        end

        TB_REGS: begin
          if (pi >= n_regs) begin
            tb_state <= TB_START;
          end else begin
            apply_reg(pi);
            pi <= pi + 1;
            if (reg_addr[pi] == LNL_REG_PROFILE_CTRL && reg_data[pi][0]) begin
              tb_state <= TB_COMMIT;
            end
          end
        end

        TB_COMMIT: begin
          if (pcfg.commit_error) fail($sformatf("commit refused, reason %0d", pcfg.commit_reason));
          if (!req_commit && pcfg.shadow_state == LNL_SHADOW_READY) tb_state <= TB_REGS;
        end

        TB_START: begin
          s_cycle <= cycle + 1;
          start <= 1'b1;
          running <= 1'b1;
          lbist_geometry <= prof.active.geometry;
          tb_state <= TB_RUN;
        end

        default: begin
          // Words, decoder takes and errors
          wp <= wp + moved;
          if (timed && ((rel - 1) % 4 == 2) && (fifo_tail - wp < 128)) fifo_tail <= fifo_tail + 1;
          bits_consumed <= bits_consumed + int'(u_loop.window.consume);

          // Consumed bits on the predicted schedule
          if (timed) begin
            if (ap < n_consumes && rel == consume_cycle[ap]) begin
              if (int'(u_loop.window.consume) != consume_bits[ap]) begin
                fail($sformatf(
                     "%0d bits consumed in cycle %0d, predicted %0d",
                     u_loop.window.consume,
                     rel,
                     consume_bits[ap]
                     ));
              end
              ap <= ap + 1;
            end else if (u_loop.window.consume != '0) begin
              fail($sformatf(
                   "%0d bits consumed in cycle %0d, none predicted", u_loop.window.consume, rel));
            end
            if (due != '0) begin
              if (due[0] && !slice.valid) fail($sformatf("no slice in predicted cycle %0d", rel));
              if (due[1] && !rec.valid) fail($sformatf("no record in predicted cycle %0d", rel));
              if (due[2] && !expect_q.valid) fail($sformatf("no expect word in cycle %0d", rel));
              pp <= pp + 1;
            end
          end
          row_takes = 0;
          acted_q <= u_loop.dec.go || u_loop.u_decode_controller.fire_continue;
          if (u_loop.dec.go && u_loop.dec.take) begin
            if (error_seen) fail("decoder take after the error");
            if (u_loop.dec.op == LNL_DEC_STEP) begin
              row_takes = $countones(u_loop.dec.taken);
              codewords  <= codewords + $countones(u_loop.dec.taken);
              raw_blocks <= raw_blocks + $countones(u_loop.dec.taken & u_loop.dec.fail_block);
            end else begin
              row_takes = 1;
            end
            takes <= takes + row_takes;
          end
          if (error_valid) begin
            if (exp_error == 0)
              fail($sformatf("unexpected error %0d after %0d takes", error_code, takes + row_takes
                   ));
            if (int'(error_code) != exp_error || takes + row_takes != exp_error_takes) begin
              fail($sformatf(
                   "error %0d after %0d takes, expected %0d after %0d",
                   error_code,
                   takes + row_takes,
                   exp_error,
                   exp_error_takes
                   ));
            end
            // The error leaves its register one cycle after the action that
            // met it, and while it is held nothing moves
            if (!acted_q) fail("decode error not in the cycle after a decoder action");
            if (u_loop.dec.go || u_loop.window.consume != '0 || words.room != '0) begin
              fail($sformatf(
                   "held error: request %0b, %0d bits consumed, room %0d",
                   u_loop.dec.go,
                   u_loop.window.consume,
                   words.room
                   ));
            end
            if (stage.push || cmd_push || literal_push || rec_push || expect_push ||
                header_accept || prof.swap_req) begin
              fail("push while the decode error is held");
            end
            error_seen <= 1'b1;
            stop <= 1'b1;
            running <= 1'b0;
          end

          if (!did_reset && reset_at >= 0 && takes >= reset_at) begin
            did_reset <= 1'b1;
            rst <= 1'b1;
            reset_hold <= 3;
            tb_state <= TB_RESET;
          end

          // Slices
          if (slice.take) begin
            if (exp_error == 0) begin
              if (si >= n_slices) fail("extra slice");
              if (slice.data != exp_slice[si]) begin
                fail($sformatf(
                     "slice %0d\n  got      %h\n  expected %h", si, slice.data, exp_slice[si]));
              end
            end
            si <= si + 1;
          end

          // Commands at the FIFO head
          if (check_commands && cmd.pop) begin
            if (exp_error == 0) begin
              if (ci >= n_commands) fail("extra command");
              if (cmd.cmd.kind != command_kind[ci] || cmd.cmd.hold != command_hold[ci] ||
                  cmd.cmd.block_mask != command_mask[ci]) begin
                fail($sformatf(
                     "command %0d kind %0d hold %0b mask %h, expected %0d %0b %h",
                     ci,
                     cmd.cmd.kind,
                     cmd.cmd.hold,
                     cmd.cmd.block_mask,
                     command_kind[ci],
                     command_hold[ci],
                     command_mask[ci]
                     ));
              end
            end
            ci <= ci + 1;
          end

          // Records
          if (rec.pop) begin
            got_rec = rec.record;
            if (exp_error == 0) begin
              if (ri >= n_records) fail("extra record");
              if (int'(got_rec.pattern) != rec_pattern[ri] || int'(got_rec.seq) != rec_seq[ri] ||
                int'(got_rec.capture_code) != rec_capture[ri] ||
                int'(got_rec.compare) != rec_compare[ri] || int'(got_rec.last) != rec_last[ri] ||
                int'(got_rec.geometry.chain_count) != rec_cc[ri] ||
                int'(got_rec.geometry.chain_length) != rec_cl[ri] || got_rec.lbist) begin
                fail($sformatf("record %0d fields", ri));
              end
              if (got_rec.mask != rec_mask[ri]) begin
                fail($sformatf("record %0d mask %h, expected %h", ri, got_rec.mask, rec_mask[ri]));
              end
              if (int'(got_rec.tp_entry) != rec_entry[ri]) begin
                fail($sformatf(
                     "record %0d test-point entry %0d, expected %0d",
                     ri,
                     got_rec.tp_entry,
                     rec_entry[ri]
                     ));
              end
            end
            ri <= ri + 1;
          end

          // Expect words
          if (expect_q.pop) begin
            if (exp_error == 0) begin
              if (ei >= n_expects) fail("extra expect word");
              if (expect_q.word != exp_word[ei]) fail($sformatf("expect word %0d", ei));
            end
            ei <= ei + 1;
          end

          // End of case
          if (exp_error == 0 && si == n_slices && ri == n_records && ei == n_expects) begin
            quiet <= quiet + 1;
            if (quiet == 32) begin
              if (slice.valid || rec.valid || expect_q.valid || cmd.valid) fail("queues not empty");
              // Every stream bit consumed, and no bit past the last word
              consumed = WORD_W * wp - int'(u_loop.window.count);
              if (consumed != bits_consumed) begin
                fail($sformatf("window lost bits: %0d in, %0d consumed", consumed, bits_consumed));
              end
              if (consumed <= WORD_W * (n_words - 1) || consumed > WORD_W * n_words) begin
                fail($sformatf("%0d stream bits consumed of %0d words", consumed, n_words));
              end
              if (codewords != exp_codewords || raw_blocks != exp_raw_blocks) begin
                fail($sformatf(
                     "%0d codewords and %0d raw blocks, expected %0d and %0d",
                     codewords,
                     raw_blocks,
                     exp_codewords,
                     exp_raw_blocks
                     ));
              end
              if (reset_at >= 0 && !did_reset) fail("reset point never reached");
              if (check_commands && ci != n_commands) begin
                fail($sformatf("%0d commands of %0d", ci, n_commands));
              end
              if (timed && (ap != n_consumes || pp != n_pops)) begin
                fail($sformatf(
                     "%0d of %0d consuming cycles and %0d of %0d pops", ap, n_consumes, pp, n_pops
                     ));
              end
              $display("slices %0d records %0d expects %0d codewords %0d raw blocks %0d cycles %0d",
                       si, ri, ei, codewords, raw_blocks, cycle);
              $display("TEST PASSED");
              $finish;
            end
          end else if (exp_error != 0 && error_seen) begin
            quiet <= quiet + 1;
            if (quiet == 32) begin
              $display("error %0d after %0d takes, slices %0d", exp_error, takes, si);
              $display("TEST PASSED");
              $finish;
            end
          end else begin
            quiet <= 0;
          end
        end
      endcase
  end

endmodule
