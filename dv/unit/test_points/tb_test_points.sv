// Unit testbench of the test-point control, driven cycle by cycle from a script
module tb_test_points;
  import lnl_pkg::*;

  logic                                 clk;
  logic                                 rst;
  lnl_tp_entry_t  [ LNL_TP_ENTRIES-1:0] tp_table;
  logic           [LNL_TP_PHASES_W-1:0] tp_phases;
  logic           [  LNL_TP_GROUPS-1:0] tp_enable;
  lnl_tp_status_t                       status;

  lnl_session_if session ();
  lnl_tp_if tp ();

  lnl_unit_clock u_clock (.clk(clk));

  lnl_test_points dut (
      .clk      (clk),
      .rst      (rst),
      .session  (session.unit),
      .tp       (tp.unit),
      .tp_table (tp_table),
      .tp_phases(tp_phases),
      .tp_enable(tp_enable),
      .status   (status)
  );

  // Session signals the unit does not read
  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.ended          = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only     = 1'b0;
  assign session.lbist_geometry = '0;

  // Script lines: "t index value" and "p value" change the table and the
  // phase count in the cycle of the next cycle line, and "c" gives one
  // cycle's inputs. In every cycle the port is logged first and the cycle's
  // inputs are then applied, so they are taken at the edge that ends it.
  initial begin
    string                               path;
    string                               key;
    int                                  script;
    int                                  log;
    int                                  code;
    int unsigned                         cycle;
    int unsigned                         index;
    logic          [               31:0] value;
    logic          [                7:0] fields;
    logic          [               15:0] pattern;
    logic          [                2:0] entry;
    lnl_tp_entry_t [ LNL_TP_ENTRIES-1:0] table_next;
    logic          [LNL_TP_PHASES_W-1:0] phases_next;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "+script= is required");
    script = $fopen(path, "r");
    if (script == 0) $fatal(1, "cannot open script %s", path);
    if (!$value$plusargs("log=%s", path)) $fatal(1, "+log= is required");
    log = $fopen(path, "w");
    if (log == 0) $fatal(1, "cannot open log %s", path);

    rst             = 1'b1;
    tp_table        = '0;
    tp_phases       = LNL_TP_PHASES_W'(1);
    session.start   = 1'b0;
    session.running = 1'b0;
    session.halt    = 1'b0;
    session.stop    = 1'b0;
    tp.load         = 1'b0;
    tp.lbist        = 1'b0;
    tp.pattern      = '0;
    tp.entry        = '0;
    tp.flush        = 1'b0;
    cycle           = 0;
    table_next      = '0;
    phases_next     = LNL_TP_PHASES_W'(1);

    while ($fscanf(
        script, "%s", key
    ) == 1) begin
      if (key == "t") begin
        code = $fscanf(script, "%d %h", index, value);
        if (code != 2 || index >= LNL_TP_ENTRIES) $fatal(1, "bad table line");
        table_next[index] = value;
      end else if (key == "p") begin
        code = $fscanf(script, "%h", value);
        if (code != 1) $fatal(1, "bad phase line");
        phases_next = value[LNL_TP_PHASES_W-1:0];
      end else if (key == "c") begin
        code = $fscanf(script, "%b %h %h", fields, pattern, entry);
        if (code != 3) $fatal(1, "bad cycle line");
        @(negedge clk);
        $fdisplay(log, "%0d %h %h", cycle, tp_enable, status);
        {rst, session.start, session.running, session.halt, session.stop, tp.load, tp.lbist,
         tp.flush} = fields;
        tp.pattern = pattern;
        tp.entry = entry;
        tp_table = table_next;
        tp_phases = phases_next;
        cycle++;
      end else begin
        $fatal(1, "unknown script key %s", key);
      end
    end

    @(negedge clk);
    $fdisplay(log, "%0d %h %h", cycle, tp_enable, status);
    $fclose(script);
    $fclose(log);
    $display("cycles run: %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
