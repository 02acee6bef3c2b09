// Command formation and decode queues behind a decode controller, connected
// as in the core, with the controller's room counts checked against the queues
module lnl_unit_decode_queues
  import lnl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst,
    input  logic                                          clear,
    input  lnl_stage_t                                    stage,
    input  logic                                          rec_push,
    input  lnl_record_t                                   rec_data,
    input  logic                                          header_accept,
    input  logic                                          expect_push,
    input  logic                   [ LNL_EXPECT_BITS-1:0] expect_data,
    input  logic                   [   LNL_CMD_CNT_W-1:0] cmd_count,
    input  logic                   [   LNL_REC_CNT_W-1:0] rec_count,
    input  logic                   [LNL_EXPECT_CNT_W-1:0] expect_count,
           lnl_profile_if.observer                        prof,
           lnl_cmd_if.producer                            cmd,
           lnl_record_if.producer                         rec,
           lnl_expect_if.producer                         expect_q,
    output logic                                          cmd_push,
    output logic                                          literal_push
);

  logic     [   LNL_CMD_CNT_W-1:0] queue_cmd_count;
  logic     [   LNL_REC_CNT_W-1:0] queue_rec_count;
  logic     [LNL_EXPECT_CNT_W-1:0] queue_expect_count;
  lnl_cmd_t                        cmd_data;
  logic     [LNL_CLUSTER_BITS-1:0] literal_data;

  lnl_command_former u_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

  lnl_decode_queues u_queues (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_data),
      .cmd_count      (queue_cmd_count),
      .rec_push       (rec_push),
      .rec_data       (rec_data),
      .rec_count      (queue_rec_count),
      .expect_push    (expect_push),
      .expect_data    (expect_data),
      .expect_count   (queue_expect_count),
      .header_accept  (header_accept),
      .active_geometry(prof.active.geometry),
      .cmd            (cmd),
      .rec            (rec),
      .expect_q       (expect_q)
  );

  // The controller's room counts follow the queues
  always @(posedge clk) begin
    if (!rst && (cmd_count != queue_cmd_count || rec_count != queue_rec_count ||
                 expect_count != queue_expect_count)) begin
      $display("TEST FAILED: room counts %0d %0d %0d, queues %0d %0d %0d", cmd_count, rec_count,
               expect_count, queue_cmd_count, queue_rec_count, queue_expect_count);
      $fatal(1, "room counts");
    end
  end

endmodule
