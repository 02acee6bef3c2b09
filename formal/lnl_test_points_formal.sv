// lnl_test_points under the session rules as the unit sees them
module lnl_test_points_formal
  import lnl_pkg::*;
#(
    parameter bit ENTRY_RULES = 1'b0
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                start,
    input logic                                running,
    input logic                                halt,
    input logic                                stop,
    input logic                                load,
    input logic                                lbist,
    input logic          [               15:0] pattern,
    input logic          [ LNL_TP_ENTRY_W-1:0] entry,
    input logic                                flush,
    input lnl_tp_entry_t [ LNL_TP_ENTRIES-1:0] tp_table,
    input logic          [LNL_TP_PHASES_W-1:0] tp_phases
);

  lnl_session_if session ();
  lnl_tp_if tp ();

  logic           [LNL_TP_GROUPS-1:0] tp_enable;
  lnl_tp_status_t                     status;

  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.start          = start;
  assign session.running        = running;
  assign session.halt           = halt;
  assign session.stop           = stop;
  assign session.ended          = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only     = 1'b0;
  assign session.lbist_geometry = '0;
  assign tp.load                = load;
  assign tp.lbist               = lbist;
  assign tp.pattern             = pattern;
  assign tp.entry               = entry;
  assign tp.flush               = flush;

  lnl_test_points u_dut (
      .clk      (clk),
      .rst      (rst),
      .session  (session.unit),
      .tp       (tp.unit),
      .tp_table (tp_table),
      .tp_phases(tp_phases),
      .tp_enable(tp_enable),
      .status   (status)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Session history
  logic                                rst_q;
  logic                                start_q;
  logic                                running_q;
  logic                                halt_q;
  logic                                stop_q;
  logic          [                1:0] flush_q;
  logic                                flush_seen;
  logic                                flushed;
  logic                                in_session;
  logic          [               15:0] lbist_count;
  logic          [                2:0] load_age;
  lnl_tp_entry_t [ LNL_TP_ENTRIES-1:0] table_q;
  logic          [LNL_TP_PHASES_W-1:0] phases_q;

  always_ff @(posedge clk) begin
    rst_q     <= rst;
    start_q   <= start;
    running_q <= running;
    halt_q    <= halt;
    stop_q    <= stop;
    table_q   <= tp_table;
    phases_q  <= tp_phases;
  end

  // Flush decision, its pulse two cycles on, and what follows it
  always_ff @(posedge clk) begin
    if (rst || start) begin
      flush_q    <= '0;
      flush_seen <= 1'b0;
      flushed    <= 1'b0;
    end else begin
      flush_q <= {flush_q[0], flush};
      if (flush) begin
        flush_seen <= 1'b1;
      end
      if (flush_q[1]) begin
        flushed <= 1'b1;
      end
    end
  end

  // LBIST numbering and load spacing of a session begun with a start
  always_ff @(posedge clk) begin
    if (rst) begin
      in_session  <= 1'b0;
      lbist_count <= '0;
      load_age    <= '0;
    end else begin
      if (start) begin
        in_session <= 1'b1;
      end else if (running_q && !running) begin
        in_session <= 1'b0;
      end
      if (start) begin
        lbist_count <= '0;
      end else if (load && lbist) begin
        lbist_count <= lbist_count + 1'b1;
      end
      if (start || load) begin
        load_age <= 3'd1;
      end else if (load_age != 3'd7) begin
        load_age <= load_age + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end

    // Running follows a start, or an abort while armed, and ends after a
    // stop, the last flush pulse or a reset
    assume (!(start && running));
    assume (!(running && !running_q) || start_q || halt_q);
    assume (!(running_q && !running) || stop || flushed || rst_q);
    assume (!rst_q || !running);

    // Stop follows halt until the next start
    assume (!stop || halt_q || stop_q);
    assume (!halt_q || stop || rst_q);
    assume (!rst_q || !stop);
    assume (!start || !stop);

    // First loads and the flush belong to a running session, the flush to
    // its last pattern, and a stopping session may still raise loads
    assume (!load || running || stop);
    assume (!flush || running);
    assume (!(load && (flush || flush_seen)));

    // The phase rule also needs the table locked from the start, LBIST
    // patterns numbered from 0 and first loads at least three cycles apart
    if (ENTRY_RULES) begin
      assume (!(start || running) || ((tp_table == table_q) && (tp_phases == phases_q)));
      assume (!load || (in_session && (load_age >= 3'd3)));
      assume (!(load && lbist) || (pattern == lbist_count));
    end
  end

  // The bound checker's properties as immediate assertions, because Yosys
  // checks a clocked assertion one cycle late. The proof deletes the
  // checker's own copies.
  always_comb begin
    if (started && !rst) begin
      a_idle_off : assert (u_dut.u_chk.idle_off_ok);
      a_change : assert (u_dut.u_chk.change_ok);
      a_halt_off : assert (u_dut.u_chk.halt_off_ok);
      a_stop_off : assert (u_dut.u_chk.stop_off_ok);
      a_flush_off : assert (u_dut.u_chk.flush_off_ok);
      a_reset_off : assert (u_dut.u_chk.reset_off_ok);
      a_port : assert (u_dut.u_chk.port_ok);
      a_lbist_vector : assert (u_dut.u_chk.lbist_vector_ok);
      a_stream_vector : assert (u_dut.u_chk.stream_vector_ok);
    end
  end

  // Induction needs the next LBIST pattern number to be the count of LBIST
  // first loads since the start
  always_comb begin
    if (started && !rst && ENTRY_RULES) begin
      a_next_pattern : assert (u_dut.next_pattern == lbist_count);
    end
  end

endmodule
