// Test-point change cycles, session end, stop dominance and the entry rules
module lnl_test_points_chk
  import lnl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 start,
    input logic                                 running,
    input logic                                 halt,
    input logic                                 stop,
    input logic                                 load,
    input logic                                 lbist,
    input logic           [               15:0] pattern,
    input logic           [ LNL_TP_ENTRY_W-1:0] entry,
    input logic                                 flush,
    input lnl_tp_entry_t  [ LNL_TP_ENTRIES-1:0] tp_table,
    input logic           [LNL_TP_PHASES_W-1:0] tp_phases,
    input logic           [  LNL_TP_GROUPS-1:0] tp_enable,
    input lnl_tp_status_t                       status
);

  // Phase rule, written out
  function automatic logic [LNL_TP_ENTRY_W-1:0] phase_rule(
      input lnl_tp_entry_t [LNL_TP_ENTRIES-1:0] entries, input logic [LNL_TP_PHASES_W-1:0] phases,
      input logic [15:0] number);
    logic [LNL_TP_ENTRY_W-1:0] taken;
    taken = '0;
    for (int k = 1; k < LNL_TP_ENTRIES; k++) begin
      if (k < int'(phases) && entries[k].start <= number) begin
        taken = LNL_TP_ENTRY_W'(k);
      end
    end
    return taken;
  endfunction

  logic                                accepted;
  logic                                pulse;
  logic           [LNL_TP_ENTRY_W-1:0] lbist_entry;
  lnl_tp_status_t                      lbist_expect;
  lnl_tp_status_t                      stream_expect;

  logic                                rst_q;
  logic                                halt_q;
  logic                                stop_q;
  logic                                accepted_q;
  logic                                pulse_q;
  logic                                lbist_check_q;
  logic                                stream_check_q;
  lnl_tp_status_t                      status_q;
  lnl_tp_status_t                      expect_q;
  logic           [               1:0] flush_q;
  logic                                lbist_seen;
  logic           [LNL_TP_ENTRY_W-1:0] lbist_last;

  assign accepted = load && !halt && !stop && !rst;

  // Flush pulse, two cycles after its decision unless a start cancels it
  always_ff @(posedge clk) begin
    if (rst || start) begin
      flush_q <= '0;
    end else begin
      flush_q <= {flush_q[0], flush};
    end
  end

  assign pulse = flush_q[1];

  // Expected state after a first load
  assign lbist_entry = phase_rule(tp_table, tp_phases, pattern);

  always_comb begin
    lbist_expect         = '0;
    lbist_expect.entry   = lbist_entry;
    lbist_expect.enables = tp_table[lbist_entry].enables;
    stream_expect        = '0;
    stream_expect.stream = 1'b1;
    stream_expect.entry  = entry;
    if (entry != '0) begin
      stream_expect.enables = tp_table[entry].enables;
    end
  end

  always_ff @(posedge clk) begin
    rst_q          <= rst;
    halt_q         <= halt;
    stop_q         <= stop;
    accepted_q     <= accepted;
    pulse_q        <= pulse;
    lbist_check_q  <= accepted && !pulse && lbist;
    stream_check_q <= accepted && !pulse && !lbist;
    status_q       <= status;
    expect_q       <= lbist ? lbist_expect : stream_expect;
  end

  // LBIST history of the session, for the cover points
  always_ff @(posedge clk) begin
    if (rst || start) begin
      lbist_seen <= 1'b0;
      lbist_last <= '0;
    end else if (accepted && lbist) begin
      lbist_seen <= 1'b1;
      lbist_last <= lbist_entry;
    end
  end

  // Every property is one expression, which lnl_test_points_formal also
  // asserts, because the proof reads no implication
  logic idle_off_ok;
  logic change_ok;
  logic halt_off_ok;
  logic stop_off_ok;
  logic flush_off_ok;
  logic reset_off_ok;
  logic port_ok;
  logic lbist_vector_ok;
  logic stream_vector_ok;

  assign idle_off_ok = running || (status == '0);
  assign change_ok = (status == status_q) || accepted_q
      || ((status == '0) && (pulse_q || halt_q || stop_q || rst_q));
  assign halt_off_ok = !halt_q || (status == '0);
  assign stop_off_ok = !stop || (status == '0);
  assign flush_off_ok = !pulse_q || (status == '0);
  assign reset_off_ok = !rst_q || (status == '0);
  assign port_ok = (tp_enable == status.enables);
  assign lbist_vector_ok = !lbist_check_q || (status == expect_q);
  assign stream_vector_ok = !stream_check_q || (status == expect_q);

  a_idle_off :
  assert property (@(posedge clk) disable iff (rst) idle_off_ok);
  a_change :
  assert property (@(posedge clk) disable iff (rst) change_ok);
  a_halt_off :
  assert property (@(posedge clk) disable iff (rst) halt_off_ok);
  a_stop_off :
  assert property (@(posedge clk) disable iff (rst) stop_off_ok);
  a_flush_off :
  assert property (@(posedge clk) disable iff (rst) flush_off_ok);
  a_reset_off :
  assert property (@(posedge clk) disable iff (rst) reset_off_ok);
  a_port :
  assert property (@(posedge clk) disable iff (rst) port_ok);
  a_lbist_vector :
  assert property (@(posedge clk) disable iff (rst) lbist_vector_ok);
  a_stream_vector :
  assert property (@(posedge clk) disable iff (rst) stream_vector_ok);

  // Every entry by the phase rule
  c_lbist_entry_0 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd0));
  c_lbist_entry_1 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd1));
  c_lbist_entry_2 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd2));
  c_lbist_entry_3 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd3));
  c_lbist_entry_4 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd4));
  c_lbist_entry_5 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd5));
  c_lbist_entry_6 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd6));
  c_lbist_entry_7 :
  cover property (@(posedge clk) disable iff (rst) accepted && lbist && (lbist_entry == 3'd7));

  // Every header entry, 0 being every group off
  c_header_entry_0 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd0));
  c_header_entry_1 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd1));
  c_header_entry_2 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd2));
  c_header_entry_3 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd3));
  c_header_entry_4 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd4));
  c_header_entry_5 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd5));
  c_header_entry_6 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd6));
  c_header_entry_7 :
  cover property (@(posedge clk) disable iff (rst) accepted && !lbist && (entry == 3'd7));

  // Phase change between two LBIST patterns, and a top-up entry
  c_phase_change :
  cover property (@(posedge clk) disable iff (rst)
    accepted && lbist && lbist_seen && (lbist_entry != lbist_last));
  c_top_up_entry :
  cover property (@(posedge clk) disable iff (rst)
    accepted && !lbist && lbist_seen && (entry != '0));

  // Stops at e = n - 1, n and n + 1 around a first-load decision n. The
  // sequencer decides nothing while stop is high, so only the unit test
  // reaches the first one.
  c_halt_before_load :
  cover property (@(posedge clk) disable iff (rst) load && halt_q);
  c_halt_in_load :
  cover property (@(posedge clk) disable iff (rst) load && halt);
  c_halt_after_load :
  cover property (@(posedge clk) disable iff (rst) accepted_q && halt);

  // Clears of a vector that enables groups
  c_flush_clear :
  cover property (@(posedge clk) disable iff (rst) pulse && (status.enables != '0));
  c_reset_clear :
  cover property (@(posedge clk) disable iff (rst) rst_q && (status_q.enables != '0));

endmodule

bind lnl_test_points lnl_test_points_chk u_chk (
    .clk      (clk),
    .rst      (rst),
    .start    (session.start),
    .running  (session.running),
    .halt     (session.halt),
    .stop     (session.stop),
    .load     (tp.load),
    .lbist    (tp.lbist),
    .pattern  (tp.pattern),
    .entry    (tp.entry),
    .flush    (tp.flush),
    .tp_table (tp_table),
    .tp_phases(tp_phases),
    .tp_enable(tp_enable),
    .status   (status)
);
