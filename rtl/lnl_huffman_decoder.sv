// Row decoder: up to five codewords of one step, or one raw field, per cycle.
// We decode the code length and both fail flags at every offset of the view in
// parallel, turn each into a one-hot next offset, and walk the slots by
// AND-OR over the at most 24 offsets that can precede a position, so no slot
// waits for an adder. Off the loop, each slot picks its codeword bits and
// length with its one-hot offset and forms its index once, and the log2
// length is one table read at the Length codeword's index.
module lnl_huffman_decoder
  import lnl_pkg::*;
#(
    // Longest codeword decoded; formal runs use shorter codes
    parameter int unsigned CODE_BITS = LNL_MAX_CODE_LEN
) (
    lnl_window_if.reader    window,
    lnl_dec_if.decoder      dec,
    lnl_profile_if.observer profile
);

  localparam int unsigned VIEW_BITS = LNL_WINDOW_VIEW;
  localparam int unsigned TABLE_BITS = LNL_MAX_CODE_LEN;
  localparam int unsigned BLOCK_BITS = LNL_BLOCK_BITS;
  localparam int unsigned STEP_MAX = CODE_BITS + BLOCK_BITS;
  localparam int unsigned POSITIONS = VIEW_BITS + 1;
  localparam int unsigned PADDED_BITS = VIEW_BITS + STEP_MAX;
  localparam int unsigned RAW_BITS = POSITIONS + BLOCK_BITS - 1;
  localparam int unsigned SLOTS = LNL_ROW_CODES;
  localparam int unsigned ROW_BLOCKS = LNL_ROW_BLOCKS;
  localparam int unsigned LENGTH_OFFSETS = CODE_BITS + 1;
  localparam int unsigned INDEX_W = LNL_INDEX_W;
  localparam int unsigned COUNT_W = LNL_WINDOW_CNT_W;
  localparam int unsigned CONSUME_W = LNL_CONSUME_W;
  localparam int unsigned BLOCKS_W = LNL_BLOCK_CNT_W;
  localparam int unsigned RAW_SHORT_BITS = 32;

  // The fail-cluster length is not needed, only its masked equality
  /* verilator lint_off UNUSEDSIGNAL */
  lnl_dec_table_t                                      tables;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   PADDED_BITS-1:0]                 padded;
  logic           [      RAW_BITS-1:0]                 after_fail_block;
  logic           [     POSITIONS-1:0]                 within_view;

  // Per-offset decode
  logic           [     POSITIONS-1:0][ CODE_BITS-1:0] code_bits;
  logic           [     POSITIONS-1:0][ CODE_BITS-1:0] length_match;
  logic           [     POSITIONS-1:0][ CODE_BITS-1:0] length_hit;
  logic           [     POSITIONS-1:0]                 code_valid;
  logic           [     POSITIONS-1:0]                 block_raw;
  logic           [     POSITIONS-1:0][  STEP_MAX-1:0] step_code;
  logic           [     POSITIONS-1:0][  STEP_MAX-1:0] step_block;
  logic           [     POSITIONS-1:0]                 fits_code;
  logic           [     POSITIONS-1:0]                 fits_block;
  logic           [     POSITIONS-1:0][BLOCK_BITS-1:0] raw_at;

  // Row structure
  logic                                                step_op;
  logic                                                raw_op;
  logic                                                cell_row;
  logic                                                length_row;
  logic                                                block_row;
  logic                                                fail_cluster_row;
  logic                                                length_follows;
  logic           [         SLOTS-1:0]                 slot_exists;
  logic           [         SLOTS-1:0]                 slot_block;
  logic           [         SLOTS-1:0]                 slot_completes;
  logic           [         SLOTS-1:0]                 slot_allowed;

  // Slot chain
  logic           [         SLOTS-1:0][ POSITIONS-1:0] slot_at;
  logic           [         SLOTS-1:0][ POSITIONS-1:0] slot_end;
  logic           [         SLOTS-1:0]                 slot_valid;
  logic           [         SLOTS-1:0]                 slot_fits;
  logic           [         SLOTS-1:0]                 slot_fail_block;
  logic           [         SLOTS-1:0]                 slot_reached;
  logic           [         SLOTS-1:0]                 slot_taken;
  logic           [         SLOTS-1:0]                 slot_invalid;
  logic           [         SLOTS-1:0]                 slot_last;
  logic           [         SLOTS-1:0][ CODE_BITS-1:0] slot_code;
  logic           [         SLOTS-1:0][ CODE_BITS-1:0] slot_length;
  logic           [LENGTH_OFFSETS-1:0]                 length_at;
  logic           [       INDEX_W-1:0]                 length_index;
  logic                                                length_near;

  logic                                                raw_fits;
  logic           [     POSITIONS-1:0]                 raw_sel;
  logic           [     POSITIONS-1:0]                 step_sel;

  assign tables = profile.table_active;

  // Zero padding past the view
  assign padded = PADDED_BITS'(window.bits);
  assign after_fail_block = RAW_BITS'(padded >> tables.fail_block_len);

  assign within_view[0] = 1'b1;
  for (genvar q = 1; q < POSITIONS; q++) begin : g_within_view
    assign within_view[q] = (window.count >= COUNT_W'(q));
  end

  // Length and fail flags at every offset
  for (genvar p = 0; p < POSITIONS; p++) begin : g_offset
    for (genvar i = 0; i < CODE_BITS; i++) begin : g_code_bit
      assign code_bits[p][CODE_BITS-1-i] = padded[p+i];
    end

    // Limits are left-justified, so only the top l bits take part
    for (genvar l = 0; l < CODE_BITS; l++) begin : g_length
      assign length_match[p][l] = ({1'b0, code_bits[p][CODE_BITS-1-:l+1]} <
                                   tables.limit[l][LNL_LIMIT_W-1-:l+2]);
      if (l == 0) begin : g_first
        assign length_hit[p][l] = length_match[p][l];
      end else begin : g_next
        assign length_hit[p][l] = length_match[p][l] && !length_match[p][l-1];
      end
    end

    assign code_valid[p] = length_match[p][CODE_BITS-1];
    assign block_raw[p] = ((code_bits[p] & tables.fail_block_mask[TABLE_BITS-1-:CODE_BITS]) ==
                           tables.fail_block_code[TABLE_BITS-1-:CODE_BITS]);

    // Distance to the next offset, one-hot, bit d for d + 1 bits
    always_comb begin
      step_code[p]  = '0;
      step_block[p] = '0;
      for (int d = 0; d < CODE_BITS; d++) begin
        step_code[p][d]  = length_hit[p][d];
        step_block[p][d] = length_hit[p][d] && !block_raw[p];
      end
      for (int d = 0; d < CODE_BITS; d++) begin
        step_block[p][d+BLOCK_BITS] |= length_hit[p][d] && block_raw[p];
      end
    end

    always_comb begin
      fits_code[p]  = 1'b0;
      fits_block[p] = 1'b0;
      for (int d = 0; d < STEP_MAX; d++) begin
        if (p + d + 1 < POSITIONS) begin
          fits_code[p]  = fits_code[p] || (step_code[p][d] && within_view[p+d+1]);
          fits_block[p] = fits_block[p] || (step_block[p][d] && within_view[p+d+1]);
        end
      end
    end

    assign raw_at[p] = after_fail_block[p+:BLOCK_BITS];
  end

  // Row structure, known before the chain
  assign step_op = dec.go && (dec.op == LNL_DEC_STEP);
  assign raw_op = dec.go && ((dec.op == LNL_DEC_RAW32) || (dec.op == LNL_DEC_RAW64));
  assign cell_row = (dec.mode == LNL_MODE_CELL);
  assign length_row = (dec.mode == LNL_MODE_LENGTH);
  assign block_row = (dec.mode == LNL_MODE_BLOCK);
  assign fail_cluster_row = cell_row &&
      ((code_bits[0] & tables.fail_cluster_mask[TABLE_BITS-1-:CODE_BITS]) ==
       tables.fail_cluster_code[TABLE_BITS-1-:CODE_BITS]);
  assign length_follows = cell_row && !fail_cluster_row;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      if (k == 0) begin
        slot_exists[k] = 1'b1;
        slot_block[k] = block_row;
        slot_completes[k] = length_row || (block_row && dec.blocks_left == BLOCKS_W'(1));
      end else begin
        slot_exists[k] = (length_follows && k == 1) ||
            (block_row && k < ROW_BLOCKS && BLOCKS_W'(k) < dec.blocks_left) ||
            (fail_cluster_row && BLOCKS_W'(k - 1) < dec.blocks_left);
        slot_block[k] = !length_follows;
        slot_completes[k] = (length_follows && k == 1) ||
            (block_row && dec.blocks_left == BLOCKS_W'(k + 1)) ||
            (fail_cluster_row && dec.blocks_left == BLOCKS_W'(k));
      end
      slot_allowed[k] = slot_exists[k] && (!slot_completes[k] || dec.room);
    end
  end

  // Slot chain on one-hot offsets
  assign slot_at[0] = POSITIONS'(1);

  for (genvar k = 0; k < SLOTS; k++) begin : g_chain
    if (k > 0) begin : g_start
      assign slot_at[k] = slot_end[k-1];
    end

    for (genvar q = 0; q < POSITIONS; q++) begin : g_end
      always_comb begin
        slot_end[k][q] = 1'b0;
        for (int d = 0; d < STEP_MAX; d++) begin
          if (q - d - 1 >= k && q - d - 1 <= STEP_MAX * k) begin
            slot_end[k][q] = slot_end[k][q] || (slot_at[k][q-d-1] &&
                (slot_block[k] ? step_block[q-d-1][d] : step_code[q-d-1][d]));
          end
        end
      end
    end
  end

  // Outcome at each slot's offset
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_valid[k] = 1'b0;
      slot_fits[k] = 1'b0;
      slot_fail_block[k] = 1'b0;
      slot_code[k] = '0;
      slot_length[k] = '0;
      dec.raw_block[k] = '0;
      for (int p = k; p < POSITIONS; p++) begin
        if (p <= STEP_MAX * k) begin
          slot_valid[k] = slot_valid[k] || (slot_at[k][p] && code_valid[p]);
          slot_fits[k] = slot_fits[k] ||
              (slot_at[k][p] && (slot_block[k] ? fits_block[p] : fits_code[p]));
          slot_fail_block[k] = slot_fail_block[k] || (slot_at[k][p] && block_raw[p]);
          slot_code[k] |= slot_at[k][p] ? code_bits[p] : '0;
          slot_length[k] |= slot_at[k][p] ? length_hit[p] : '0;
          dec.raw_block[k] |= slot_at[k][p] ? raw_at[p] : '0;
        end
      end
    end
  end

  // Index of each slot's codeword
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic [INDEX_W-1:0] value_low;
      logic [INDEX_W-1:0] delta;
      value_low = '0;
      delta = '0;
      for (int l = 0; l < CODE_BITS; l++) begin
        if (slot_length[k][l]) begin
          value_low |= INDEX_W'(slot_code[k] >> (CODE_BITS - 1 - l));
          delta |= tables.delta[l];
        end
      end
      dec.index[k] = value_low + delta;
    end
  end

  // Take rule
  for (genvar k = 0; k < SLOTS; k++) begin : g_take
    if (k == 0) begin : g_first
      assign slot_reached[k] = step_op;
    end else begin : g_next
      assign slot_reached[k] = slot_taken[k-1] && !slot_completes[k-1];
    end
    assign slot_taken[k]   = slot_reached[k] && slot_allowed[k] && slot_valid[k] && slot_fits[k];
    assign slot_invalid[k] = slot_reached[k] && slot_allowed[k] && !slot_valid[k];
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_last
    if (k == SLOTS - 1) begin : g_end
      assign slot_last[k] = slot_taken[k];
    end else begin : g_inner
      assign slot_last[k] = slot_taken[k] && !slot_taken[k+1];
    end
  end

  // A Length codeword sits at offset 0 or right behind the Cell codeword
  assign length_at = length_row ? slot_at[0][LENGTH_OFFSETS-1:0] : slot_at[1][LENGTH_OFFSETS-1:0];
  assign length_index = length_row ? dec.index[0] : dec.index[1];

  // Reads zero when slot 1 has no offset or starts past the longest Cell
  // codeword
  assign length_near = |length_at;
  assign dec.length_log2 = length_near ? profile.active.log2_len[length_index] : '0;

  // Row outcome
  always_comb begin
    dec.blocks_taken = '0;
    for (int k = 0; k < SLOTS; k++) begin
      dec.blocks_taken += LNL_ROW_CNT_W'(slot_taken[k] && slot_block[k]);
    end
  end

  assign dec.taken = slot_taken;
  assign dec.invalid = |slot_invalid;
  assign dec.complete = |(slot_taken & slot_completes);
  assign dec.fail_cluster = slot_taken[0] && fail_cluster_row;
  assign dec.fail_block = slot_taken & slot_block & slot_fail_block;

  // Raw reads
  assign raw_fits = (dec.op == LNL_DEC_RAW64) ? within_view[VIEW_BITS] :
      within_view[RAW_SHORT_BITS];
  assign dec.raw = (dec.op == LNL_DEC_RAW64) ? window.bits :
      VIEW_BITS'(window.bits[RAW_SHORT_BITS-1:0]);

  always_comb begin
    raw_sel = '0;
    if (dec.op == LNL_DEC_RAW64) begin
      raw_sel[VIEW_BITS] = 1'b1;
    end else begin
      raw_sel[RAW_SHORT_BITS] = 1'b1;
    end
  end

  always_comb begin
    step_sel = '0;
    for (int k = 0; k < SLOTS; k++) begin
      step_sel |= slot_last[k] ? slot_end[k] : '0;
    end
  end

  assign dec.take = step_op ? slot_taken[0] : raw_op && raw_fits;

  // Consumed bits, one-hot first because the window shifts by it
  always_comb begin
    window.consume_sel = '0;
    if (raw_op && raw_fits) begin
      window.consume_sel = raw_sel;
    end else if (step_op && slot_taken[0]) begin
      window.consume_sel = step_sel;
    end else begin
      window.consume_sel[0] = 1'b1;
    end
  end

  always_comb begin
    window.consume = '0;
    for (int q = 0; q < POSITIONS; q++) begin
      window.consume |= window.consume_sel[q] ? CONSUME_W'(q) : '0;
    end
  end

  // A completing slot held back by command room is not waiting for bits
  assign window.starved = (step_op && !slot_taken[0] && !dec.invalid && slot_allowed[0]) ||
      (raw_op && !raw_fits);

endmodule
