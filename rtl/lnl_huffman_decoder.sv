// One decoder operation a cycle on the window's next bits. We compare the next
// 16 bits with the 16 left-justified length limits in parallel, take the
// shortest match, and spot the two fail codewords with masked equalities so the
// take and consume decision never waits for the index add. A fail-block
// codeword takes its 8 raw bits in the same cycle.
module lnl_huffman_decoder
  import lnl_pkg::*;
(
    lnl_window_if.reader    window,
    lnl_dec_if.decoder      dec,
    lnl_profile_if.observer profile
);

  localparam int unsigned CODE_BITS = LNL_MAX_CODE_LEN;
  localparam int unsigned LEN_W = LNL_CODE_LEN_W;
  localparam int unsigned INDEX_W = LNL_INDEX_W;
  localparam int unsigned COUNT_W = LNL_WINDOW_CNT_W;
  localparam int unsigned CONSUME_W = LNL_CONSUME_W;
  localparam int unsigned VIEW_BITS = LNL_WINDOW_VIEW;
  localparam int unsigned RAW_SHORT_BITS = 32;
  localparam logic [CONSUME_W-1:0] BLOCK_RAW_BITS = CONSUME_W'(LNL_BLOCK_BITS);

  // The fail-cluster length is not needed here, a fail-cluster codeword is
  // taken like any other
  /* verilator lint_off UNUSEDSIGNAL */
  lnl_dec_table_t                 tables;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [CODE_BITS-1:0] next_code;
  logic           [CODE_BITS-1:0] length_match;
  logic           [CODE_BITS-1:0] length_hit;
  logic           [CODE_BITS-1:0] length_fits;
  logic                           code_match;
  logic                           code_fits;
  logic           [    LEN_W-1:0] code_len;
  logic           [  INDEX_W-1:0] code_low;
  logic           [  INDEX_W-1:0] code_delta;

  logic                           fail_cluster_hit;
  logic                           fail_block_hit;
  logic                           raw_block_follows;
  logic           [CONSUME_W-1:0] raw_block_amount;
  logic                           raw_block_fits;

  logic                           op_code;
  logic                           op_raw;
  logic           [CONSUME_W-1:0] raw_amount;
  logic                           raw_fits;
  logic           [CONSUME_W-1:0] code_amount;
  logic                           code_ready;
  logic           [CONSUME_W-1:0] amount;

  assign tables = profile.table_active;

  // Next 16 bits, first stream bit in the MSB
  for (genvar i = 0; i < CODE_BITS; i++) begin : g_next_code
    assign next_code[CODE_BITS-1-i] = window.bits[i];
  end

  // Length compares and shortest match
  for (genvar l = 0; l < CODE_BITS; l++) begin : g_length
    assign length_match[l] = ({1'b0, next_code} < tables.limit[l]);
    assign length_fits[l]  = (window.count > COUNT_W'(l));
  end

  always_comb begin
    logic shorter;
    shorter = 1'b0;
    for (int l = 0; l < CODE_BITS; l++) begin
      length_hit[l] = length_match[l] && !shorter;
      shorter       = shorter || length_match[l];
    end
  end

  assign code_match = |length_match;
  assign code_fits  = |(length_hit & length_fits);

  // Length, codeword value and delta of the shortest match
  always_comb begin
    code_len   = '0;
    code_low   = '0;
    code_delta = '0;
    for (int l = 0; l < CODE_BITS; l++) begin
      if (length_hit[l]) begin
        code_len |= LEN_W'(l + 1);
        code_low |= INDEX_W'(next_code >> (CODE_BITS - 1 - l));
        code_delta |= tables.delta[l];
      end
    end
  end

  assign dec.index = code_low + code_delta;

  // Fail codewords
  assign fail_cluster_hit = ((next_code & tables.fail_cluster_mask) == tables.fail_cluster_code);
  assign fail_block_hit = ((next_code & tables.fail_block_mask) == tables.fail_block_code);

  // Raw block behind a fail-block codeword
  assign raw_block_follows = (dec.op == LNL_DEC_BLOCK) && fail_block_hit;
  assign raw_block_amount = CONSUME_W'(tables.fail_block_len) + BLOCK_RAW_BITS;
  assign raw_block_fits = (window.count >= COUNT_W'(raw_block_amount));
  assign dec.raw_block = LNL_BLOCK_BITS'(window.bits >> tables.fail_block_len);

  // Codeword operations
  assign op_code = (dec.op == LNL_DEC_CODE) || (dec.op == LNL_DEC_BLOCK);
  assign code_amount = raw_block_follows ? raw_block_amount : CONSUME_W'(code_len);
  assign code_ready = code_match && (raw_block_follows ? raw_block_fits : code_fits);

  assign dec.invalid = op_code && !code_match;
  assign dec.fail_cluster = op_code && fail_cluster_hit;
  assign dec.fail_block = raw_block_follows;

  // Raw reads
  assign op_raw = (dec.op == LNL_DEC_RAW32) || (dec.op == LNL_DEC_RAW64);
  assign raw_amount = (dec.op == LNL_DEC_RAW64) ? CONSUME_W'(VIEW_BITS) :
      CONSUME_W'(RAW_SHORT_BITS);
  assign raw_fits = (window.count >= COUNT_W'(raw_amount));
  assign dec.raw = (dec.op == LNL_DEC_RAW64) ? window.bits :
      VIEW_BITS'(window.bits[RAW_SHORT_BITS-1:0]);

  // Take and consume
  always_comb begin
    dec.take = 1'b0;
    amount   = '0;
    if (op_code) begin
      dec.take = dec.go && code_ready;
      amount   = code_amount;
    end else if (op_raw) begin
      dec.take = dec.go && raw_fits;
      amount   = raw_amount;
    end
  end

  assign window.consume = dec.take ? amount : '0;

endmodule
