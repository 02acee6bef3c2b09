// Pulse count of lnl_capture_clock at cycle level
module lnl_capture_clock_formal
  import lnl_pkg::*;
(
    input logic      clk,
    input logic      rst,
    input logic      gated,
    input logic      halt,
    input logic      shift,
    input logic      burst_start,
    input lnl_desc_t desc
);

  localparam int unsigned CountW = 3;
  localparam int unsigned AgeW = 7;
  localparam logic [AgeW-1:0] BurstCycles = AgeW'(61);

  lnl_capture_if cap ();

  logic [LNL_DOMAINS-1:0] domain_clk;
  logic [LNL_DOMAINS-1:0] pulse_next;

  assign cap.gated       = gated;
  assign cap.halt        = halt;
  assign cap.shift       = shift;
  assign cap.burst_start = burst_start;
  assign cap.desc        = desc;

  lnl_capture_clock u_dut (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap.clocks),
      .domain_clk(domain_clk)
  );

  // A gate latch is open in the low phase, so the pulse in cycle n + 1 is the
  // enable settled in cycle n. lnl_clock_gate_formal shows the gates pass it.
  assign pulse_next = u_dut.gate_enable;

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Burst bookkeeping
  logic                               active;
  logic                               burst_free;
  logic                               burst_running;
  logic                               desc_legal;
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

  assign active        = !rst && gated && !halt;
  assign burst_free    = !busy_q || cap.burst_done;
  assign burst_running = busy_q && !cap.burst_done;

  always_comb begin
    desc_legal = (desc.domain_en != '0);
    for (int i = 0; i < LNL_DOMAINS; i++) begin
      for (int j = i + 1; j < LNL_DOMAINS; j++) begin
        if (desc.order[2*i+:2] == desc.order[2*j+:2]) begin
          desc_legal = 1'b0;
        end
      end
    end
  end

  // LOC order: a pulsing domain has every earlier enabled domain done
  assign starting = ((pulse_next & ~pulsed_q) != '0);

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

  always_ff @(posedge clk) begin
    if (rst || !active) begin
      busy_q <= 1'b0;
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

  // Sequencer rules: a burst starts only when the controller is idle and with
  // a legal descriptor, and no shift is requested while a burst runs
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!burst_start || (burst_free && desc_legal));
    assume (!shift || (!burst_start && burst_free));
  end

  always_comb begin
    if (started && !rst) begin
      // No pulse without a request
      a_follow_clk : assert (gated || (pulse_next == '1));
      a_shift_all : assert (!(gated && !halt && shift) || (pulse_next == '1));
      a_quiet : assert (!(gated && (halt || (!shift && !burst_running))) || (pulse_next == '0));

      // Exact count, one domain at a time in LOC, back to back in a domain
      a_burst_count : assert (!(busy_q && cap.burst_done) || count_match);
      a_count_bound : assert (!(active && burst_running) || count_within);
      a_loc_one_domain :
      assert (!(active && burst_running) || !loc_q || ((pulse_next & (pulse_next - 1'b1)) == '0));
      a_loc_order : assert (!(active && burst_running && loc_q) || order_ok);
      a_loc_gap :
      assert (!(active && burst_running && loc_q && starting && (pulsed_q != '0))
          || (idle_q == 5'(gap_q)));
      a_los_together :
      assert (!(active && burst_running && !loc_q && starting)
          || ((pulse_next == enabled_q) && (pulsed_q == '0)));
      a_back_to_back : assert (!(active && burst_running) || ((ended_q & pulse_next) == '0));

      // Progress
      a_burst_ends : assert (!busy_q || (age_q <= BurstCycles));
    end
    a_follow_in_reset : assert (!rst || (pulse_next == '1));
  end

endmodule
