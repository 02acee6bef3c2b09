// Decode controller and command former, connected as in lnl_core, with a free
// decoder, free profile and free queue pops. Only the former's outputs leave.
module lnl_decode_former_pair
  import lnl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst,
           lnl_session_if.unit                      session,
    input  logic               [  LNL_CHAINS-1:0]   static_mask,
           lnl_dec_if.controller                    dec,
           lnl_profile_if.user                      prof,
    input  logic                                    cmd_pop,
    input  logic                                    rec_pop,
    input  logic                                    expect_pop,
    output logic                                    cmd_push,
    output lnl_cmd_t                                cmd_data,
    output logic                                    literal_push,
    output logic               [LNL_CLUSTER_BITS-1:0] literal_data
);

  lnl_stage_t                            stage;
  logic                                  rec_push;
  lnl_record_t                           rec_data;
  logic                                  header_accept;
  logic                                  expect_push;
  logic       [   LNL_EXPECT_BITS-1:0]   expect_data;
  logic       [     LNL_CMD_CNT_W-1:0]   cmd_count;
  logic       [     LNL_REC_CNT_W-1:0]   rec_count;
  logic       [  LNL_EXPECT_CNT_W-1:0]   expect_count;
  logic                                  error_valid;
  lnl_error_e                            error_code;

  // The former's view of the same profile
  lnl_profile_if prof_view ();

  assign prof_view.active       = prof.active;
  assign prof_view.table_active = prof.table_active;
  assign prof_view.swap_req     = 1'b0;
  assign prof_view.swap_ok      = prof.swap_ok;
  assign prof_view.loop_source  = '0;
  assign prof_view.activated    = 1'b0;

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

  lnl_command_former u_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof_view.observer),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

endmodule
