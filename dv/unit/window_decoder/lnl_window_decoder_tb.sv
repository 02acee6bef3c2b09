// Unit testbench of the bit window and the row decoder. It replays one vector
// per cycle (controller request, word supply, reset and profile bank) and
// compares the outputs with the expected values in the same vector.
module lnl_window_decoder_tb;
  import lnl_pkg::*;

  parameter int unsigned WORD_W = 16;
  parameter int unsigned WORD_LANES = 4;
  // Longest code of the decoder, 7 in the loop block's layout runs
  parameter int unsigned CODE_BITS = LNL_MAX_CODE_LEN;

  localparam int unsigned MAX_WORDS = 1 << 18;
  localparam int unsigned BANK_WORDS = 88;
  localparam int unsigned ERROR_LIMIT = 10;

  // Vector control bits
  localparam int unsigned CTL_RESET = 0;
  localparam int unsigned CTL_START = 1;
  localparam int unsigned CTL_BANK = 2;
  localparam int unsigned CTL_LOAD = 3;
  localparam int unsigned CTL_JUNK = 4;
  localparam int unsigned CTL_HOLD = 5;

  // Vector check bits
  localparam int unsigned CHECK_LOG2 = 0;
  localparam int unsigned CHECK_RAW = 1;
  localparam int unsigned CHECK_COUNT = 2;

  logic clk = 1'b0;
  logic rst;
  logic hold;

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(WORD_W),
      .LANES(WORD_LANES)
  ) words ();
  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  lnl_bit_window #(
      .WORD_W    (WORD_W),
      .WORD_LANES(WORD_LANES)
  ) u_window (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .hold   (hold),
      .words  (words),
      .window (window)
  );

  lnl_huffman_decoder #(
      .CODE_BITS(CODE_BITS)
  ) u_decoder (
      .window (window),
      .dec    (dec),
      .profile(profile)
  );

  // The decoder has no clock, so its checker runs on ours
  lnl_huffman_decoder_chk #(
      .CODE_BITS(CODE_BITS)
  ) u_decoder_chk (
      .clk           (clk),
      .rst           (rst),
      .op            (dec.op),
      .go            (dec.go),
      .mode          (dec.mode),
      .room          (dec.room),
      .take          (dec.take),
      .taken         (dec.taken),
      .invalid       (dec.invalid),
      .complete      (dec.complete),
      .fail_cluster  (dec.fail_cluster),
      .blocks_taken  (dec.blocks_taken),
      .fail_block    (dec.fail_block),
      .count         (window.count),
      .consume       (window.consume),
      .consume_sel   (window.consume_sel),
      .starved       (window.starved),
      .slot_block    (u_decoder.slot_block),
      .slot_completes(u_decoder.slot_completes),
      .slot_reached  (u_decoder.slot_reached),
      .slot_allowed  (u_decoder.slot_allowed),
      .slot_exists   (u_decoder.slot_exists),
      .slot_valid    (u_decoder.slot_valid),
      .slot_invalid  (u_decoder.slot_invalid),
      .slot_at       (u_decoder.slot_at),
      .length_match  (u_decoder.length_match),
      .block_raw     (u_decoder.block_raw)
  );

  always #5 clk = !clk;

  logic           [WORD_W-1:0] stream_words   [   MAX_WORDS];
  logic           [      31:0] table_words    [2*BANK_WORDS];
  lnl_dec_table_t              tables         [           2];
  lnl_profile_t                profiles       [           2];

  // One vector
  logic           [      63:0] v_ctl;
  logic           [      63:0] v_load;
  logic           [      63:0] v_avail;
  logic           [      63:0] v_op;
  logic           [      63:0] v_go;
  logic           [      63:0] v_mode;
  logic           [      63:0] v_blocks_left;
  logic           [      63:0] v_room;
  logic           [      63:0] v_word_room;
  logic           [      63:0] v_count;
  logic           [      63:0] v_take;
  logic           [      63:0] v_taken;
  logic           [      63:0] v_invalid;
  logic           [      63:0] v_complete;
  logic           [      63:0] v_fail_cluster;
  logic           [      63:0] v_log2;
  logic           [      63:0] v_blocks_taken;
  logic           [      63:0] v_consume;
  logic           [      63:0] v_starved;
  logic           [      63:0] v_index;
  logic           [      63:0] v_fail_block;
  logic           [      63:0] v_raw_block;
  logic           [      63:0] v_raw;
  logic           [      63:0] v_check;

  int unsigned                 errors;
  int unsigned                 source;

  function automatic lnl_dec_table_t table_of(int unsigned bank);
    lnl_dec_table_t t;
    int unsigned base;
    base = bank * BANK_WORDS;
    for (int l = 0; l < LNL_MAX_CODE_LEN; l++) begin
      t.limit[l] = table_words[base+l][LNL_LIMIT_W-1:0];
      t.delta[l] = table_words[base+16+l][LNL_INDEX_W-1:0];
    end
    t.fail_cluster_code = table_words[base+32][15:0];
    t.fail_cluster_mask = table_words[base+33][15:0];
    t.fail_cluster_len = table_words[base+34][LNL_CODE_LEN_W-1:0];
    t.fail_block_code = table_words[base+35][15:0];
    t.fail_block_mask = table_words[base+36][15:0];
    t.fail_block_len = table_words[base+37][LNL_CODE_LEN_W-1:0];
    return t;
  endfunction

  task automatic expect_equal(input int unsigned cycle, input string name, input logic [63:0] seen,
                              input logic [63:0] wanted);
    if (seen !== wanted) begin
      $display("ERROR cycle %0d %s: seen %0h, expected %0h", cycle, name, seen, wanted);
      errors++;
    end
  endtask

  // Random tables and a request, as the decoder sees them before the first edge
  function automatic lnl_dec_table_t junk_table();
    logic [$bits(lnl_dec_table_t)-1:0] value;
    for (int i = 0; i < $bits(lnl_dec_table_t); i++) begin
      value[i] = 1'($urandom);
    end
    return value;
  endfunction

  // The length counts stay out of range so that the formal checker ignores the row
  function automatic lnl_profile_t junk_profile();
    lnl_profile_t value;
    for (int i = 0; i < $bits(lnl_profile_t); i++) begin
      value[i] = 1'($urandom);
    end
    value.len_count = '1;
    return value;
  endfunction

  task automatic drive(input int unsigned bank);
    rst = v_ctl[CTL_RESET];
    session.start = v_ctl[CTL_START];
    hold = v_ctl[CTL_HOLD];
    if (v_ctl[CTL_JUNK]) begin
      profile.table_active = junk_table();
      profile.active = junk_profile();
    end else begin
      profile.table_active = tables[bank];
      profile.active = profiles[bank];
    end
    words.avail = LNL_LANE_CNT_W'(v_avail);
    for (int n = 0; n < WORD_LANES; n++) begin
      // Lanes past avail carry junk, which the window must ignore
      words.data[n] = (n < int'(v_avail)) ? stream_words[source+n] : WORD_W'({2{$urandom}});
    end
    dec.op = lnl_dec_op_e'(v_op[1:0]);
    dec.go = v_go[0];
    dec.mode = lnl_dec_mode_e'(v_mode[1:0]);
    dec.blocks_left = LNL_BLOCK_CNT_W'(v_blocks_left);
    dec.room = v_room[0];
  endtask

  task automatic check(input int unsigned cycle);
    int unsigned taken_slots;
    expect_equal(cycle, "word room", 64'(words.room), v_word_room);
    if (v_ctl[CTL_JUNK]) begin
      return;
    end
    if (v_check[CHECK_COUNT]) begin
      expect_equal(cycle, "count", 64'(window.count), v_count);
    end
    expect_equal(cycle, "take", 64'(dec.take), v_take);
    expect_equal(cycle, "taken", 64'(dec.taken), v_taken);
    expect_equal(cycle, "invalid", 64'(dec.invalid), v_invalid);
    expect_equal(cycle, "complete", 64'(dec.complete), v_complete);
    expect_equal(cycle, "fail_cluster", 64'(dec.fail_cluster), v_fail_cluster);
    expect_equal(cycle, "blocks_taken", 64'(dec.blocks_taken), v_blocks_taken);
    expect_equal(cycle, "consume", 64'(window.consume), v_consume);
    expect_equal(cycle, "consume_sel", 64'(window.consume_sel >> v_consume), 64'd1);
    expect_equal(cycle, "starved", 64'(window.starved), v_starved);
    expect_equal(cycle, "fail_block", 64'(dec.fail_block), v_fail_block);
    taken_slots = $countones(dec.taken);
    for (int k = 0; k < LNL_ROW_CODES; k++) begin
      if (k < int'(taken_slots)) begin
        expect_equal(cycle, $sformatf("index[%0d]", k), 64'(dec.index[k]),
                     64'(v_index[LNL_INDEX_W*k+:LNL_INDEX_W]));
      end
      if (v_fail_block[k]) begin
        expect_equal(cycle, $sformatf("raw_block[%0d]", k), 64'(dec.raw_block[k]),
                     64'(v_raw_block[LNL_BLOCK_BITS*k+:LNL_BLOCK_BITS]));
      end
    end
    if (v_check[CHECK_LOG2]) begin
      expect_equal(cycle, "length_log2", 64'(dec.length_log2), v_log2);
    end
    if (v_check[CHECK_RAW]) begin
      expect_equal(cycle, "raw", dec.raw, v_raw);
    end
  endtask

  initial begin
    string tables_file;
    string stream_file;
    string vectors_file;
    int unsigned word_count;
    int unsigned cycles;
    int unsigned fields;
    int unsigned moved;
    int fd;

    if (!$value$plusargs(
            "tables=%s", tables_file
        ) || !$value$plusargs(
            "stream=%s", stream_file
        ) || !$value$plusargs(
            "vectors=%s", vectors_file
        ) || !$value$plusargs(
            "words=%d", word_count
        ) || !$value$plusargs(
            "cycles=%d", cycles
        )) begin
      $fatal(1, "missing plusargs");
    end
    $readmemh(tables_file, table_words);
    $readmemh(stream_file, stream_words, 0, word_count - 1);
    for (int bank = 0; bank < 2; bank++) begin
      tables[bank]   = table_of(bank);
      profiles[bank] = '0;
      for (int i = 0; i < LNL_CODES; i++) begin
        profiles[bank].log2_len[i] = table_words[bank*BANK_WORDS+38+i][LNL_LOG2_W-1:0];
      end
      for (int l = 0; l < LNL_MAX_CODE_LEN; l++) begin
        profiles[bank].len_count[l] = table_words[bank*BANK_WORDS+70+l][LNL_LEN_COUNT_W-1:0];
      end
      profiles[bank].fail_cluster = table_words[bank*BANK_WORDS+86][LNL_INDEX_W-1:0];
      profiles[bank].fail_block   = table_words[bank*BANK_WORDS+87][LNL_INDEX_W-1:0];
    end
    fd = $fopen(vectors_file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", vectors_file);
    end

    session.phase = '0;
    session.armed = 1'b0;
    session.running = 1'b1;
    session.stop = 1'b0;
    session.ended = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_only = 1'b0;
    session.lbist_geometry = '0;
    profile.swap_req = 1'b0;
    profile.swap_ok = 1'b0;

    errors = 0;
    source = 0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          v_ctl,
          v_load,
          v_avail,
          v_op,
          v_go,
          v_mode,
          v_blocks_left,
          v_room,
          v_word_room,
          v_count,
          v_take,
          v_taken,
          v_invalid,
          v_complete,
          v_fail_cluster,
          v_log2,
          v_blocks_taken,
          v_consume,
          v_starved,
          v_index,
          v_fail_block,
          v_raw_block,
          v_raw,
          v_check
      );
      if (fields != 24) begin
        $fatal(1, "vector %0d has %0d fields", cycle, fields);
      end
      drive(int'(v_ctl[CTL_BANK]));
      #1;
      check(cycle);
      if (errors >= ERROR_LIMIT) begin
        $display("TEST FAILED");
        $finish;
      end
      moved = (words.avail < words.room) ? int'(words.avail) : int'(words.room);
      @(posedge clk);
      #1;
      source = v_ctl[CTL_LOAD] ? int'(v_load) : source + moved;
    end
    $display("CHECKED %0d", cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
