// Test-point control. We hold the next LBIST pattern number and compare it
// with every entry's start in registered comparators, so the phase entry is
// ready a pattern ahead. A pattern's vector is registered in the decision
// cycle of its first load shift, from the phase entry for an LBIST pattern or
// from the entry its header names for a stream pattern. The port returns to 0
// after the last flush pulse and from the cycle after an error, abort or
// timeout, and a first load shift in or after that cycle is ignored.
module lnl_test_points
  import lnl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
           lnl_session_if.unit                       session,
           lnl_tp_if.unit                            tp,
    input  lnl_tp_entry_t      [ LNL_TP_ENTRIES-1:0] tp_table,
    input  logic               [LNL_TP_PHASES_W-1:0] tp_phases,
    output logic               [  LNL_TP_GROUPS-1:0] tp_enable,
    output lnl_tp_status_t                           status
);

  localparam int unsigned FLUSH_DELAY = 2;

  logic           [              15:0] next_pattern;
  logic           [LNL_TP_ENTRIES-1:0] reached;
  logic           [LNL_TP_ENTRY_W-1:0] reached_top;
  logic           [LNL_TP_ENTRY_W-1:0] phase_entry;
  logic           [LNL_TP_ENTRY_W-1:0] pick;
  logic           [ LNL_TP_GROUPS-1:0] pick_enables;
  logic           [   FLUSH_DELAY-1:0] flush_q;
  logic                                stopping;
  lnl_tp_status_t                      status_next;

  // Next LBIST pattern number
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      next_pattern <= '0;
    end else if (tp.load && tp.lbist) begin
      next_pattern <= tp.pattern + 1'b1;
    end
  end

  // Entries whose phase has begun; entry 0 always has
  always_ff @(posedge clk) begin
    if (rst) begin
      reached <= LNL_TP_ENTRIES'(1);
    end else begin
      reached[0] <= 1'b1;
      for (int k = 1; k < LNL_TP_ENTRIES; k++) begin
        reached[k] <= (tp_phases > LNL_TP_PHASES_W'(k)) && (tp_table[k].start <= next_pattern);
      end
    end
  end

  // Highest entry reached
  always_comb begin
    reached_top = '0;
    for (int k = 1; k < LNL_TP_ENTRIES; k++) begin
      if (reached[k]) begin
        reached_top = LNL_TP_ENTRY_W'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      phase_entry <= '0;
    end else begin
      phase_entry <= reached_top;
    end
  end

  // One table read serves both rules. Header entry 0 turns every group off,
  // because table entry 0 belongs to LBIST phase 0 only.
  assign pick = tp.lbist ? phase_entry : tp.entry;
  assign pick_enables = (tp.lbist || (tp.entry != '0)) ? tp_table[pick].enables : '0;

  // Flush pulse cycle, two cycles after its decision
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      flush_q <= '0;
    end else begin
      flush_q <= {flush_q[FLUSH_DELAY-2:0], tp.flush};
    end
  end

  // The stop dominates from the error cycle on
  assign stopping = session.halt || session.stop;

  always_comb begin
    status_next = status;
    if (stopping || flush_q[FLUSH_DELAY-1]) begin
      status_next = '0;
    end else if (tp.load) begin
      status_next.stream  = !tp.lbist;
      status_next.entry   = pick;
      status_next.enables = pick_enables;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      status <= '0;
    end else begin
      status <= status_next;
    end
  end

  assign tp_enable = status.enables;

endmodule
