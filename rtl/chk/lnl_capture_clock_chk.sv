// Assertions of the capture clock controller
module lnl_capture_clock_chk
  import lnl_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic      [            1:0] state,
    input logic                        gated,
    input logic                        halt,
    input logic                        shift,
    input logic                        burst_start,
    input lnl_desc_t                   desc,
    input logic                        burst_done,
    input logic      [LNL_DOMAINS-1:0] capture_en,
    input logic      [LNL_DOMAINS-1:0] gate_enable
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] GAP = 2'd2;
  localparam logic [1:0] LOS = 2'd3;

  lnl_desc_t                        burst_desc;
  logic      [LNL_DOMAINS-1:0][2:0] burst_pulses;
  logic      [LNL_DOMAINS-1:0]      count_ok;

  // Pulse count per domain over one burst
  always_ff @(posedge clk) begin
    if (rst || halt || !gated) begin
      burst_pulses <= '0;
      burst_desc   <= LNL_DESC_W'(0);
    end else if (burst_start && state == IDLE) begin
      burst_pulses <= '0;
      burst_desc   <= desc;
    end else begin
      for (int d = 0; d < LNL_DOMAINS; d++) begin
        burst_pulses[d] <= burst_pulses[d] + 3'(capture_en[d]);
      end
    end
  end

  always_comb begin
    for (int d = 0; d < LNL_DOMAINS; d++) begin
      if (burst_desc.domain_en[d]) begin
        count_ok[d] = (burst_pulses[d] == 3'(burst_desc.pulses_m1[2*d+:2]) + 3'd1);
      end else begin
        count_ok[d] = (burst_pulses[d] == '0);
      end
    end
  end

  a_burst_count :
  assert property (@(posedge clk) disable iff (rst || halt) burst_done |-> (count_ok == '1));

  a_start_idle :
  assert property (@(posedge clk) disable iff (rst || halt) burst_start |-> (state == IDLE));

  a_loc_one_domain :
  assert property (@(posedge clk) disable iff (rst) (state != LOS) |-> $onehot0(capture_en));

  a_gap_quiet :
  assert property (@(posedge clk) disable iff (rst) (state == GAP) |-> (capture_en == '0));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) (state == IDLE) |-> (capture_en == '0));

  a_no_shift_in_burst :
  assert property (@(posedge clk) disable iff (rst) !(shift && capture_en != '0));

  a_closed_unless_requested :
  assert property (@(posedge clk) disable iff (rst)
      (gated && (halt || (!shift && capture_en == '0))) |-> (gate_enable == '0));

  a_open_outside_session :
  assert property (@(posedge clk) (rst || !gated) |-> (gate_enable == '1));

endmodule

bind lnl_capture_clock lnl_capture_clock_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .state      (state),
    .gated      (cap.gated),
    .halt       (cap.halt),
    .shift      (cap.shift),
    .burst_start(cap.burst_start),
    .desc       (cap.desc),
    .burst_done (cap.burst_done),
    .capture_en (capture_en),
    .gate_enable(gate_enable)
);
