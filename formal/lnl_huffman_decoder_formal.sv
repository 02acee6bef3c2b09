// Codeword rows of lnl_huffman_decoder against the reference row in its
// formal checker, for any request, window and accepted profile. SHAPE limits
// the request to one row shape, so that a longer code closes task by task.
module lnl_huffman_decoder_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = LNL_MAX_CODE_LEN,
    parameter int unsigned SHAPE      = 0,
    parameter int unsigned LEFT_MIN   = 1,
    parameter int unsigned LEFT_MAX   = LNL_BLOCKS_PER_CLUSTER,
    parameter int          SPLIT_SLOT = -1,
    parameter int          SPLIT_RAW  = -1
) (
    input logic                                                      clk,
    input logic          [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic          [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input lnl_dec_op_e                                               op,
    input logic                                                      go,
    input lnl_dec_mode_e                                             mode,
    input logic          [ LNL_BLOCK_CNT_W-1:0]                      blocks_left,
    input logic                                                      room,
    input logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input logic          [     LNL_INDEX_W-1:0]                      fail_cluster,
    input logic          [     LNL_INDEX_W-1:0]                      fail_block,
    input logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;

  // Row shapes
  localparam int unsigned ShapeAny = 0;
  localparam int unsigned ShapeCellLength = 1;
  localparam int unsigned ShapeFailCluster = 2;
  localparam int unsigned ShapeLength = 3;
  localparam int unsigned ShapeBlock = 4;
  localparam int unsigned ShapeRaw = 5;

  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  assign window.bits = window_bits;
  assign window.count = window_count;
  assign dec.op = op;
  assign dec.go = go;
  assign dec.mode = mode;
  assign dec.blocks_left = blocks_left;
  assign dec.room = room;
  assign profile.swap_ok = 1'b0;

  always_comb begin
    profile.active = '0;
    profile.active.len_count = len_count;
    profile.active.fail_cluster = fail_cluster;
    profile.active.fail_block = fail_block;
    profile.active.log2_len = log2_len;
  end

  lnl_huffman_decoder #(
      .CODE_BITS(MAX_LENGTH)
  ) u_dut (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(profile.observer)
  );

  // Decode tables of an accepted profile, a legal request and a window padded
  // with zeros
  lnl_dec_table_t tables;

  lnl_decode_tables_formal #(
      .MAX_LENGTH(MAX_LENGTH)
  ) u_tables (
      .len_count   (len_count),
      .fail_cluster(fail_cluster),
      .fail_block  (fail_block),
      .tables      (tables)
  );

  assign profile.table_active = tables;

  always_comb begin
    assume (mode != 2'd3);
    assume (blocks_left != '0 && blocks_left <= LNL_BLOCK_CNT_W'(LNL_BLOCKS_PER_CLUSTER));
    assume (window_count <= LNL_WINDOW_CNT_W'(LNL_WINDOW_BITS));
    assume ((window_count >= LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW))
        || ((window_bits >> window_count) == '0));
  end

  // First codeword of the view against the fail-cluster codeword
  logic [Lengths-1:0] first_code;
  logic               fail_cluster_first;
  logic               step_go;
  logic               raw_go;

  always_comb begin
    for (int i = 0; i < Lengths; i++) begin
      first_code[Lengths-1-i] = window_bits[i];
    end
  end

  assign fail_cluster_first = ((first_code & tables.fail_cluster_mask) == tables.fail_cluster_code);
  assign step_go = go && (op == LNL_DEC_STEP);
  assign raw_go = go && ((op == LNL_DEC_RAW32) || (op == LNL_DEC_RAW64));

  // One row shape per task
  always_comb begin
    case (SHAPE)
      ShapeCellLength: assume (step_go && (mode == LNL_MODE_CELL) && !fail_cluster_first);
      ShapeFailCluster: assume (step_go && (mode == LNL_MODE_CELL) && fail_cluster_first);
      ShapeLength: assume (step_go && (mode == LNL_MODE_LENGTH));
      ShapeBlock: assume (step_go && (mode == LNL_MODE_BLOCK));
      ShapeRaw: assume (!step_go);
      default: ;
    endcase
    assume ((blocks_left >= LNL_BLOCK_CNT_W'(LEFT_MIN))
        && (blocks_left <= LNL_BLOCK_CNT_W'(LEFT_MAX)));
  end

  // Slot by slot. A task with SPLIT_SLOT k below LNL_ROW_CODES takes the slots
  // before k as proved and checks slot k alone, and the task with k equal to
  // LNL_ROW_CODES takes every slot as proved and keeps the checker's row
  // assertions. Any mismatch has a first slot, and the task of that slot
  // sees it, so the tasks of one shape together equal the unsplit check.
  logic [LNL_ROW_CODES-1:0] slot_ok;
  logic                     row_checked;

  assign row_checked = u_dut.u_formal_chk.profile_ok && u_dut.u_formal_chk.request_ok && step_go;

  for (genvar k = 0; k < LNL_ROW_CODES; k++) begin : g_slot_split
    assign slot_ok[k] = (dec.taken[k] == u_dut.u_formal_chk.exp_taken[k])
        && (dec.fail_block[k] == u_dut.u_formal_chk.exp_fail_block[k])
        && (!u_dut.u_formal_chk.exp_taken[k] || (dec.index[k] == u_dut.u_formal_chk.exp_index[k]))
        && (!u_dut.u_formal_chk.exp_fail_block[k]
        || (dec.raw_block[k] == u_dut.u_formal_chk.exp_raw_block[k]));

    if (SPLIT_SLOT >= 0) begin : g_split
      always_comb begin
        if (row_checked && (k < SPLIT_SLOT)) begin
          assume (slot_ok[k]);
          if (SPLIT_RAW >= 0) begin
            assume (u_dut.u_formal_chk.exp_fail_block[k] == SPLIT_RAW[k]);
          end
        end
        if (row_checked && (k == SPLIT_SLOT)) begin
          a_slot : assert (slot_ok[k]);
        end
      end
    end
  end

  // Every slot taken, and a fail-block codeword at every slot that can hold one
  for (genvar k = 0; k < LNL_ROW_CODES; k++) begin : g_slot_cover
    always_comb begin
      c_taken : cover (dec.taken == LNL_ROW_CODES'((1 << (k + 1)) - 1));
      c_fail_block : cover (dec.taken[k] && dec.fail_block[k]);
      c_fail_block_complete : cover (dec.taken[k] && dec.fail_block[k] && dec.complete);
    end
  end

  always_comb begin
    c_invalid : cover (dec.invalid);
    c_starved : cover (window.starved);
    c_held_by_room : cover (step_go && !room && !dec.take && !window.starved && !dec.invalid);
    c_raw_take : cover (raw_go && dec.take);
  end

endmodule
