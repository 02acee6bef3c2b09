// Decode controller with a free decoder, profile, session and queue pops. A
// stage entry of kind continue, whose cell the command former takes from its
// group_cell register, is only ever formed after a group command has been
// pushed since reset.
module lnl_group_before_continue
  import lnl_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst,
          lnl_session_if.unit                    session,
    input logic                 [LNL_CHAINS-1:0] static_mask,
          lnl_dec_if.controller                  dec,
          lnl_profile_if.user                    prof,
    input logic                                  cmd_pop,
    input logic                                  rec_pop,
    input logic                                  expect_pop
);

  lnl_stage_t                         stage;
  logic                               rec_push;
  lnl_record_t                        rec_data;
  logic                               header_accept;
  logic                               expect_push;
  logic        [ LNL_EXPECT_BITS-1:0] expect_data;
  logic        [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic        [   LNL_REC_CNT_W-1:0] rec_count;
  logic        [LNL_EXPECT_CNT_W-1:0] expect_count;
  logic                               error_valid;
  lnl_error_e                         error_code;

  lnl_decode_controller u_controller (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (static_mask),
      .dec          (dec),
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

  // Group pushed since reset, as the former loads group_cell
  logic group_loaded;

  always_ff @(posedge clk) begin
    if (rst) begin
      group_loaded <= 1'b0;
    end else if (stage.push && (stage.kind == LNL_STAGE_GROUP)) begin
      group_loaded <= 1'b1;
    end
  end

  // Start in reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      a_reset_first : assume final (rst);
    end else begin
      a_group_before_continue : assert final (stage.kind != LNL_STAGE_CONTINUE || group_loaded);
    end
  end

endmodule
