// Pointer loop block of the tester build, four 16-bit lanes, with plain vector ports for layout
module lnl_decode_loop_tester
  import lnl_pkg::*;
#(
    // Longest codeword taken, shorter only in the reduced layout run
    parameter int unsigned CODE_BITS = LNL_MAX_CODE_LEN
) (
    input logic clk,
    input logic rst,

    input logic                  start,
    input logic                  stop,
    input logic [          15:0] lbist_patterns,
    input logic [LNL_CHAINS-1:0] static_mask,

    input  logic [LNL_WINDOW_VIEW-1:0] word_data,
    input  logic [ LNL_LANE_CNT_W-1:0] word_avail,
    output logic [ LNL_LANE_CNT_W-1:0] word_room,

    input  logic [LNL_LOOP_PROFILE_W-1:0] profile_source,
    input  logic                          profile_activated,
    input  logic                          swap_ok,
    output logic                          swap_req,

    output logic [     LNL_STAGE_W-1:0] stage,
    output logic                        rec_push,
    output logic [    LNL_RECORD_W-1:0] rec_data,
    output logic                        header_accept,
    output logic                        expect_push,
    output logic [ LNL_EXPECT_BITS-1:0] expect_data,
    input  logic                        cmd_pop,
    input  logic                        rec_pop,
    input  logic                        expect_pop,
    output logic [   LNL_CMD_CNT_W-1:0] cmd_count,
    output logic [   LNL_REC_CNT_W-1:0] rec_count,
    output logic [LNL_EXPECT_CNT_W-1:0] expect_count,

    output logic                   error_valid,
    output logic [LNL_ERROR_W-1:0] error_code
);

  lnl_decode_loop #(
      .WORD_W    (16),
      .WORD_LANES(4),
      .CODE_BITS (CODE_BITS)
  ) u_decode_loop (
      .clk              (clk),
      .rst              (rst),
      .start            (start),
      .stop             (stop),
      .lbist_patterns   (lbist_patterns),
      .static_mask      (static_mask),
      .word_data        (word_data),
      .word_avail       (word_avail),
      .word_room        (word_room),
      // Only the in-field reader's underrun check reads it
      /* verilator lint_off PINCONNECTEMPTY */
      .starved          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .profile_source   (profile_source),
      .profile_activated(profile_activated),
      .swap_ok          (swap_ok),
      .swap_req         (swap_req),
      .stage            (stage),
      .rec_push         (rec_push),
      .rec_data         (rec_data),
      .header_accept    (header_accept),
      .expect_push      (expect_push),
      .expect_data      (expect_data),
      .cmd_pop          (cmd_pop),
      .rec_pop          (rec_pop),
      .expect_pop       (expect_pop),
      .cmd_count        (cmd_count),
      .rec_count        (rec_count),
      .expect_count     (expect_count),
      .error_valid      (error_valid),
      .error_code       (error_code)
  );

endmodule
