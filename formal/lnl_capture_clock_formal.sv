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

  lnl_capture_if cap ();

  logic [LNL_DOMAINS-1:0] domain_clk;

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

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Legal descriptor: a domain enabled and every order slot a different domain
  logic desc_legal;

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

  // Sequencer rules: a burst starts only when the controller is idle and with
  // a legal descriptor, and no shift is requested while a burst runs
  logic burst_free;

  assign burst_free = u_dut.u_formal_chk.burst_free;

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!burst_start || (burst_free && desc_legal));
    assume (!shift || (!burst_start && burst_free));
  end

  // The bound checker's properties as immediate assertions, because Yosys
  // checks a clocked assertion one cycle late. The proof deletes the
  // checker's own copies. The checker takes the gate enables as the next
  // pulses: a gate latch is open in the low phase, so the pulse in cycle
  // n + 1 is the enable settled in cycle n, and lnl_clock_gate_formal shows
  // that the gates pass it.
  always_comb begin
    if (started && !rst) begin
      a_follow_clk : assert (u_dut.u_formal_chk.follow_clk_ok);
      a_shift_all : assert (u_dut.u_formal_chk.shift_all_ok);
      a_quiet : assert (u_dut.u_formal_chk.quiet_ok);
      a_burst_count : assert (u_dut.u_formal_chk.burst_count_ok);
      a_count_bound : assert (u_dut.u_formal_chk.count_bound_ok);
      a_loc_one_domain : assert (u_dut.u_formal_chk.loc_one_domain_ok);
      a_loc_order : assert (u_dut.u_formal_chk.loc_order_ok);
      a_loc_gap : assert (u_dut.u_formal_chk.loc_gap_ok);
      a_los_together : assert (u_dut.u_formal_chk.los_together_ok);
      a_back_to_back : assert (u_dut.u_formal_chk.back_to_back_ok);
      a_burst_ends : assert (u_dut.u_formal_chk.burst_ends_ok);
      a_ending_next : assert (u_dut.u_formal_chk.ending_next_ok);
      a_ending_seen : assert (u_dut.u_formal_chk.ending_seen_ok);
      a_ending_done : assert (u_dut.u_formal_chk.ending_done_ok);
    end
    a_follow_in_reset : assert (u_dut.u_formal_chk.follow_in_reset_ok);
  end

endmodule
