// Decode controller with a decoder that reports an invalid row only for a
// step request that goes, which m128.sby proves of lnl_huffman_decoder
module lnl_decode_controller_legal
  import lnl_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst,
           lnl_session_if.unit                          session,
    input  logic                 [      LNL_CHAINS-1:0] static_mask,
           lnl_dec_if.controller                        dec,
           lnl_profile_if.user                          prof,
    output lnl_stage_t                                  stage,
    output logic                                        rec_push,
    output lnl_record_t                                 rec_data,
    output logic                                        header_accept,
    output logic                                        expect_push,
    output logic                 [ LNL_EXPECT_BITS-1:0] expect_data,
    input  logic                                        cmd_pop,
    input  logic                                        rec_pop,
    input  logic                                        expect_pop,
    output logic                 [   LNL_CMD_CNT_W-1:0] cmd_count,
    output logic                 [   LNL_REC_CNT_W-1:0] rec_count,
    output logic                 [LNL_EXPECT_CNT_W-1:0] expect_count,
    output logic                                        error_valid,
    output lnl_error_e                                  error_code
);

  lnl_dec_if dec_legal ();
  lnl_dec_op_e request_op;
  logic request_go;

  // Request out. The op and go leave through a register because eqy cuts its
  // cones at the ports, and the invalid gate below must see them from the state.
  always_ff @(posedge clk) begin
    request_op <= dec_legal.op;
    request_go <= dec_legal.go;
  end

  assign dec.op = request_op;
  assign dec.go = request_go;
  assign dec.mode = dec_legal.mode;
  assign dec.blocks_left = dec_legal.blocks_left;
  assign dec.room = dec_legal.room;

  // Outcome in, invalid only on a step request
  assign dec_legal.take = dec.take;
  assign dec_legal.taken = dec.taken;
  assign dec_legal.invalid = dec.invalid && dec_legal.go && (dec_legal.op == LNL_DEC_STEP);
  assign dec_legal.complete = dec.complete;
  assign dec_legal.fail_cluster = dec.fail_cluster;
  assign dec_legal.length_log2 = dec.length_log2;
  assign dec_legal.blocks_taken = dec.blocks_taken;
  assign dec_legal.index = dec.index;
  assign dec_legal.fail_block = dec.fail_block;
  assign dec_legal.raw_block = dec.raw_block;
  assign dec_legal.raw = dec.raw;

  lnl_decode_controller u_controller (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (static_mask),
      .dec          (dec_legal.controller),
      .prof         (prof),
      .stage        (stage),
      .rec_push     (rec_push),
      .rec_data     (rec_data),
      .header_accept(header_accept),
      .expect_push  (expect_push),
      .expect_data  (expect_data),
      .cmd_pop      (cmd_pop),
      .rec_pop      (rec_pop),
      .expect_pop   (expect_pop),
      .cmd_count    (cmd_count),
      .rec_count    (rec_count),
      .expect_count (expect_count),
      .error_valid  (error_valid),
      .error_code   (error_code)
  );

endmodule
