// Pulse count of the capture clock controller
module lnl_capture_clock_formal_chk
  import lnl_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic                        gated,
    input logic                        halt,
    input logic                        shift,
    input logic                        burst_start,
    input lnl_desc_t                   desc,
    input logic                        burst_done,
    input logic                        burst_ending,
    input logic      [LNL_DOMAINS-1:0] pulse_next
);

  localparam int unsigned CountW = 3;
  localparam int unsigned AgeW = 7;
  localparam logic [AgeW-1:0] BurstCycles = AgeW'(61);

  logic                               active;
  logic                               burst_free;
  logic                               burst_running;
  logic [LNL_DOMAINS-1:0][CountW-1:0] desc_pulses;
  logic [LNL_DOMAINS-1:0][CountW-1:0] count_next;
  logic                               count_match;
  logic                               count_within;

  logic                               busy_q;
  logic                               loc_q;
  logic [LNL_DOMAINS-1:0][CountW-1:0] count_q;
  logic [LNL_DOMAINS-1:0][CountW-1:0] expect_q;
  logic [LNL_DOMAINS-1:0]             pulsed_q;
  logic [LNL_DOMAINS-1:0]             ended_q;
  logic [       AgeW-1:0]             age_q;
  logic [LNL_DOMAINS-1:0]             enabled_q;
  logic [            7:0]             order_q;
  logic [            3:0]             gap_q;
  logic [            4:0]             idle_q;
  logic                               starting;
  logic                               order_ok;
  logic                               last_next;
  logic                               ending_q;

  assign active        = !rst && gated && !halt;
  assign burst_free    = !busy_q || burst_done;
  assign burst_running = busy_q && !burst_done;

  // LOC order: a pulsing domain has every earlier enabled domain done
  assign starting      = ((pulse_next & ~pulsed_q) != '0);

  always_comb begin
    order_ok = 1'b1;
    for (int later = 0; later < LNL_DOMAINS; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        logic [1:0] domain_late;
        logic [1:0] domain_early;
        domain_late  = order_q[2*later+:2];
        domain_early = order_q[2*earlier+:2];
        if (pulse_next[domain_late] && enabled_q[domain_early]
            && !(pulsed_q[domain_early] && !pulse_next[domain_early])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    count_match  = 1'b1;
    count_within = 1'b1;
    for (int d = 0; d < LNL_DOMAINS; d++) begin
      desc_pulses[d] = desc.domain_en[d] ? CountW'(desc.pulses_m1[2*d+:2]) + 1'b1 : '0;
      count_next[d]  = count_q[d] + CountW'(pulse_next[d]);
      if (count_q[d] != expect_q[d]) begin
        count_match = 1'b0;
      end
      if (count_next[d] > expect_q[d]) begin
        count_within = 1'b0;
      end
    end
  end

  // Burst bookkeeping
  always_ff @(posedge clk) begin
    if (rst || !active) begin
      busy_q    <= 1'b0;
      loc_q     <= 1'b0;
      count_q   <= '0;
      expect_q  <= '0;
      pulsed_q  <= '0;
      ended_q   <= '0;
      age_q     <= '0;
      enabled_q <= '0;
      order_q   <= '0;
      gap_q     <= '0;
      idle_q    <= '0;
    end else if (burst_start && burst_free) begin
      busy_q    <= 1'b1;
      loc_q     <= (desc.mode == LNL_CAPTURE_LOC);
      count_q   <= '0;
      expect_q  <= desc_pulses;
      pulsed_q  <= '0;
      ended_q   <= '0;
      age_q     <= '0;
      enabled_q <= desc.domain_en;
      order_q   <= desc.order;
      gap_q     <= desc.gap;
      idle_q    <= '0;
    end else begin
      busy_q   <= burst_running;
      count_q  <= count_next;
      pulsed_q <= pulsed_q | pulse_next;
      ended_q  <= ended_q | (pulsed_q & ~pulse_next);
      age_q    <= (age_q == '1) ? age_q : age_q + 1'b1;
      if (pulse_next != '0) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  // Every property is one expression, which lnl_capture_clock_formal also
  // asserts, because the proof reads no implication
  logic follow_in_reset_ok;
  logic follow_clk_ok;
  logic shift_all_ok;
  logic quiet_ok;
  logic burst_count_ok;
  logic count_bound_ok;
  logic loc_one_domain_ok;
  logic loc_order_ok;
  logic loc_gap_ok;
  logic los_together_ok;
  logic back_to_back_ok;
  logic burst_ends_ok;
  logic ending_next_ok;
  logic ending_seen_ok;
  logic ending_done_ok;

  // No pulse without a request
  assign follow_in_reset_ok = !rst || (pulse_next == '1);
  assign follow_clk_ok = gated || (pulse_next == '1);
  assign shift_all_ok = !(gated && !halt && shift) || (pulse_next == '1);
  assign quiet_ok = !(gated && (halt || (!shift && !burst_running))) || (pulse_next == '0);

  // Exact count, one domain at a time in LOC, back to back in a domain
  assign burst_count_ok = !(busy_q && burst_done) || count_match;
  assign count_bound_ok = !(active && burst_running) || count_within;
  assign loc_one_domain_ok = !(active && burst_running && loc_q)
      || ((pulse_next & (pulse_next - 1'b1)) == '0);
  assign loc_order_ok = !(active && burst_running && loc_q) || order_ok;
  assign loc_gap_ok = !(active && burst_running && loc_q && starting && (pulsed_q != '0))
      || (idle_q == 5'(gap_q));
  assign los_together_ok = !(active && burst_running && !loc_q && starting)
      || ((pulse_next == enabled_q) && (pulsed_q == '0));
  assign back_to_back_ok = !(active && burst_running) || ((ended_q & pulse_next) == '0);

  // Progress
  assign burst_ends_ok = !busy_q || (age_q <= BurstCycles);

  // Burst ending: high exactly when the next edge brings the burst's last
  // pulse, and the burst is done with that pulse
  assign last_next = active && burst_running && (pulse_next != '0) && (count_next == expect_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      ending_q <= 1'b0;
    end else begin
      ending_q <= burst_ending;
    end
  end

  assign ending_next_ok = !burst_ending || last_next;
  assign ending_seen_ok = !last_next || burst_ending;
  assign ending_done_ok = !ending_q || burst_done;

  a_follow_in_reset :
  assert property (@(posedge clk) follow_in_reset_ok);
  a_follow_clk :
  assert property (@(posedge clk) disable iff (rst) follow_clk_ok);
  a_shift_all :
  assert property (@(posedge clk) disable iff (rst) shift_all_ok);
  a_quiet :
  assert property (@(posedge clk) disable iff (rst) quiet_ok);
  a_burst_count :
  assert property (@(posedge clk) disable iff (rst) burst_count_ok);
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count_bound_ok);
  a_loc_one_domain :
  assert property (@(posedge clk) disable iff (rst) loc_one_domain_ok);
  a_loc_order :
  assert property (@(posedge clk) disable iff (rst) loc_order_ok);
  a_loc_gap :
  assert property (@(posedge clk) disable iff (rst) loc_gap_ok);
  a_los_together :
  assert property (@(posedge clk) disable iff (rst) los_together_ok);
  a_back_to_back :
  assert property (@(posedge clk) disable iff (rst) back_to_back_ok);
  a_burst_ends :
  assert property (@(posedge clk) disable iff (rst) burst_ends_ok);
  a_ending_next :
  assert property (@(posedge clk) disable iff (rst) ending_next_ok);
  a_ending_seen :
  assert property (@(posedge clk) disable iff (rst) ending_seen_ok);
  a_ending_done :
  assert property (@(posedge clk) disable iff (rst) ending_done_ok);

endmodule

bind lnl_capture_clock lnl_capture_clock_formal_chk u_formal_chk (
    .clk         (clk),
    .rst         (rst),
    .gated       (cap.gated),
    .halt        (cap.halt),
    .shift       (cap.shift),
    .burst_start (cap.burst_start),
    .desc        (cap.desc),
    .burst_done  (cap.burst_done),
    .burst_ending(cap.burst_ending),
    .pulse_next  (gate_enable)
);
