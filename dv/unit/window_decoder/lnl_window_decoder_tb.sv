// Unit testbench of the bit window and the Huffman decoder. The testbench acts
// as the stream FIFO and the decode controller, and checks every cycle
// against the operation list and stream written by the Python test.
module lnl_window_decoder_tb;
  import lnl_pkg::*;

  parameter int unsigned WORD_W = 16;

  localparam int unsigned MAX_WORDS = 1 << 16;
  localparam int unsigned MAX_OPS = 1 << 15;
  localparam int unsigned TABLE_WORDS = 38;

  // Operation list fields
  localparam int unsigned F_RAW = 0;
  localparam int unsigned F_RAW_BLOCK = 64;
  localparam int unsigned F_INDEX = 72;
  localparam int unsigned F_NEED = 80;
  localparam int unsigned F_CONSUME = 88;
  localparam int unsigned F_OP = 96;
  localparam int unsigned F_INVALID = 100;
  localparam int unsigned F_FAIL_CLUSTER = 101;
  localparam int unsigned F_FAIL_BLOCK = 102;
  localparam int unsigned F_STRADDLE = 103;

  logic clk = 1'b0;
  logic rst = 1'b1;

  lnl_session_if session ();
  lnl_word_if #(.WIDTH(WORD_W)) words ();
  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  lnl_bit_window #(
      .WORD_W(WORD_W)
  ) u_window (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .words  (words),
      .window (window)
  );

  lnl_huffman_decoder u_decoder (
      .window (window),
      .dec    (dec),
      .profile(profile)
  );

  always #5 clk = !clk;

  logic [WORD_W-1:0] stream_words[MAX_WORDS];
  logic [127:0] ops[MAX_OPS];
  logic [31:0] table_words[TABLE_WORDS];

  int unsigned word_count;
  int unsigned op_count;
  int unsigned gap_percent;
  int unsigned stall_percent;
  int unsigned idle_percent;
  int unsigned restart_at;
  logic restart_by_reset;
  logic restarted;
  logic restart_now;

  // Model state
  int unsigned word_ptr;
  int unsigned op_ptr;
  longint unsigned position;
  longint unsigned delivered;
  int unsigned errors;
  logic waited;
  logic word_taken;
  logic after_clear;

  // Coverage
  int unsigned takes;
  int unsigned waited_takes;
  int unsigned invalid_seen;
  int unsigned raw_blocks;
  int unsigned straddled_blocks;
  int unsigned straddled_raw;
  int unsigned raw_reads;
  int unsigned ready_low;
  int unsigned go_low;
  int unsigned first_intake;

  function automatic logic stream_bit(longint unsigned k);
    return stream_words[k/WORD_W][k%WORD_W];
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (op %0d, time %0t)", reason, op_ptr, $time);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Source and controller drive, right after each rising edge
  task automatic drive();
    logic [127:0] entry;
    // Like a FIFO head, a word stays valid until taken. The first cycle after a
    // clear always offers one, to check intake right after reset.
    if (after_clear) begin
      words.valid = (word_ptr < word_count);
    end else if (!words.valid || word_taken) begin
      words.valid = (word_ptr < word_count) && ($urandom_range(99) >= gap_percent);
    end
    words.data = stream_words[word_ptr];
    if (rst || restart_now || op_ptr >= op_count) begin
      dec.op = LNL_DEC_NONE;
      dec.go = 1'b0;
    end else begin
      entry  = ops[op_ptr];
      dec.op = lnl_dec_op_e'(entry[F_OP+:3]);
      dec.go = ($urandom_range(99) >= stall_percent);
      if (!dec.go && $urandom_range(99) < idle_percent) dec.op = LNL_DEC_NONE;
    end
  endtask

  // Checks and model update, mid-cycle on settled values
  task automatic check();
    logic [127:0] entry;
    longint unsigned count;
    logic [LNL_WINDOW_VIEW-1:0] expected_bits;
    logic exp_take;
    logic exp_invalid;
    logic is_code;
    logic invalid_entry;
    int unsigned need;

    count = delivered - position;
    for (int i = 0; i < LNL_WINDOW_VIEW; i++) begin
      expected_bits[i] = (i < count) ? stream_bit(position + i) : 1'b0;
    end

    if (!rst) begin
      if (window.count !== LNL_WINDOW_CNT_W'(count))
        fail($sformatf("window count %0d, expected %0d", window.count, count));
      if (window.bits !== expected_bits)
        fail($sformatf("window bits %h, expected %h", window.bits, expected_bits));
      if (words.ready !== (!session.start && count <= LNL_WINDOW_BITS - WORD_W))
        fail($sformatf("ready %b with count %0d", words.ready, count));
    end else if (words.ready !== 1'b0) begin
      fail("ready in reset");
    end
    if (!words.ready) ready_low++;

    exp_take = 1'b0;
    exp_invalid = 1'b0;
    if (dec.op != LNL_DEC_NONE) begin
      entry = ops[op_ptr];
      need = int'(entry[F_NEED+:8]);
      is_code = dec.op inside {LNL_DEC_CODE, LNL_DEC_BLOCK};
      invalid_entry = entry[F_INVALID];
      if (invalid_entry) begin
        exp_invalid = (count >= need);
      end else begin
        exp_take = dec.go && (count >= need);
      end
      if (dec.take !== exp_take)
        fail($sformatf("take %b, expected %b (count %0d, need %0d)", dec.take, exp_take, count, need
             ));
      if (dec.invalid !== exp_invalid)
        fail($sformatf("invalid %b, expected %b (count %0d)", dec.invalid, exp_invalid, count));
      if (exp_take) begin
        takes++;
        if (waited) waited_takes++;
        if (window.consume !== LNL_CONSUME_W'(entry[F_CONSUME+:8]))
          fail($sformatf("consume %0d, expected %0d", window.consume, entry[F_CONSUME+:8]));
        if (is_code) begin
          if (dec.index !== entry[F_INDEX+:LNL_INDEX_W])
            fail($sformatf("index %0d, expected %0d", dec.index, entry[F_INDEX+:LNL_INDEX_W]));
          if (dec.fail_cluster !== entry[F_FAIL_CLUSTER])
            fail($sformatf("fail_cluster %b, expected %b", dec.fail_cluster, entry[F_FAIL_CLUSTER]
                 ));
          if (dec.fail_block !== entry[F_FAIL_BLOCK])
            fail($sformatf("fail_block %b, expected %b", dec.fail_block, entry[F_FAIL_BLOCK]));
          if (entry[F_FAIL_BLOCK]) begin
            raw_blocks++;
            if (entry[F_STRADDLE]) straddled_blocks++;
            if (dec.raw_block !== entry[F_RAW_BLOCK+:8])
              fail($sformatf("raw block %h, expected %h", dec.raw_block, entry[F_RAW_BLOCK+:8]));
          end
        end else begin
          raw_reads++;
          if (entry[F_STRADDLE]) straddled_raw++;
          if (dec.raw !== entry[F_RAW+:64])
            fail($sformatf("raw %h, expected %h", dec.raw, entry[F_RAW+:64]));
        end
        position += entry[F_CONSUME+:8];
        op_ptr++;
        waited = 1'b0;
      end else if (invalid_entry && dec.invalid && dec.go) begin
        invalid_seen++;
        op_ptr++;
        waited = 1'b0;
      end else if (dec.go) begin
        waited = 1'b1;
      end
    end else begin
      if (dec.take !== 1'b0 || window.consume !== '0) fail("take without an operation");
      if (dec.invalid !== 1'b0) fail("invalid without an operation");
    end
    if (!dec.go) go_low++;

    word_taken = words.valid && words.ready;
    if (word_taken) begin
      delivered += WORD_W;
      word_ptr++;
      if (after_clear) first_intake++;
    end
    after_clear = 1'b0;

    // Clear on session start or reset
    if (rst || session.start) begin
      word_ptr = 0;
      op_ptr = 0;
      position = 0;
      delivered = 0;
      waited = 1'b0;
      word_taken = 1'b0;
      after_clear = 1'b1;
    end
  endtask

  initial begin
    string tables_file;
    string stream_file;
    string ops_file;
    int unsigned seed;
    int unsigned cycle;
    lnl_dec_table_t tables;

    if (!$value$plusargs("tables=%s", tables_file)) $fatal(1, "TEST FAILED: no +tables");
    if (!$value$plusargs("stream=%s", stream_file)) $fatal(1, "TEST FAILED: no +stream");
    if (!$value$plusargs("ops=%s", ops_file)) $fatal(1, "TEST FAILED: no +ops");
    if (!$value$plusargs("words=%d", word_count)) $fatal(1, "TEST FAILED: no +words");
    if (!$value$plusargs("op_count=%d", op_count)) $fatal(1, "TEST FAILED: no +op_count");
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("idle=%d", idle_percent)) idle_percent = 50;
    if (!$value$plusargs("restart_at=%d", restart_at)) restart_at = 0;
    restart_by_reset = $test$plusargs("restart_reset");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (word_count > MAX_WORDS || op_count > MAX_OPS) $fatal(1, "TEST FAILED: lists too long");

    $readmemh(tables_file, table_words);
    $readmemh(stream_file, stream_words, 0, word_count - 1);
    $readmemh(ops_file, ops, 0, op_count - 1);

    for (int l = 0; l < LNL_MAX_CODE_LEN; l++) begin
      tables.limit[l] = table_words[l][LNL_LIMIT_W-1:0];
      tables.delta[l] = table_words[16+l][LNL_INDEX_W-1:0];
    end
    tables.fail_cluster_code = table_words[32][15:0];
    tables.fail_cluster_mask = table_words[33][15:0];
    tables.fail_cluster_len = table_words[34][LNL_CODE_LEN_W-1:0];
    tables.fail_block_code = table_words[35][15:0];
    tables.fail_block_mask = table_words[36][15:0];
    tables.fail_block_len = table_words[37][LNL_CODE_LEN_W-1:0];
    profile.table_active = tables;
    profile.active = '0;
    profile.swap_req = 1'b0;
    profile.swap_ok = 1'b0;

    session.phase = '0;
    session.armed = 1'b0;
    session.start = 1'b0;
    session.running = 1'b0;
    session.stop = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_geometry = '0;
    words.valid = 1'b0;
    words.data = '0;
    dec.op = LNL_DEC_NONE;
    dec.go = 1'b0;

    word_ptr = 0;
    op_ptr = 0;
    position = 0;
    delivered = 0;
    errors = 0;
    waited = 1'b0;
    word_taken = 1'b0;
    after_clear = 1'b0;
    first_intake = 0;
    restarted = 1'b0;
    restart_now = 1'b0;
    takes = 0;
    waited_takes = 0;
    invalid_seen = 0;
    raw_blocks = 0;
    straddled_blocks = 0;
    straddled_raw = 0;
    raw_reads = 0;
    ready_low = 0;
    go_low = 0;

    // Reset, then a session start that clears the window
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;
    session.start = 1'b1;
    @(posedge clk);
    #1;
    session.start = 1'b0;
    session.running = 1'b1;
    after_clear = 1'b1;

    cycle = 0;
    while (op_ptr < op_count || !restarted && restart_at != 0) begin
      restart_now = !restarted && restart_at != 0 && op_ptr == restart_at;
      if (restart_now) begin
        restarted = 1'b1;
        if (restart_by_reset) rst = 1'b1;
        else session.start = 1'b1;
      end
      drive();
      @(negedge clk);
      check();
      @(posedge clk);
      #1;
      rst = 1'b0;
      session.start = 1'b0;
      restart_now = 1'b0;
      cycle++;
      if (cycle > 64 * op_count + 10000) $fatal(1, "TEST FAILED: decoder stuck at op %0d", op_ptr);
    end

    $display("COVER takes=%0d waited_takes=%0d invalid=%0d raw_blocks=%0d straddled_blocks=%0d",
             takes, waited_takes, invalid_seen, raw_blocks, straddled_blocks);
    $display("COVER raw_reads=%0d straddled_raw=%0d ready_low=%0d go_low=%0d cycles=%0d",
             raw_reads, straddled_raw, ready_low, go_low, cycle);
    $display("COVER first_intake=%0d", first_intake);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
