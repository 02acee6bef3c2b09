// Checks of domain clocks, scan enable at the port and the flops, tp_enable, outputs in reset and loaded chain contents.
module lnl_tb_monitor #(
    parameter int unsigned CHAINS    = 256,
    parameter int unsigned DOMAINS   = 4,
    parameter int unsigned TP_GROUPS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 scan_enable,
    input logic                 scan_enable_flops,
    input logic [  DOMAINS-1:0] domain_clk,
    input logic [   CHAINS-1:0] scan_in,
    input logic [TP_GROUPS-1:0] tp_enable,
    input int                   cycle
);

  import lnl_tb_pkg::*;

  localparam realtime SAMPLE_DELAY = 0.5ns;

  logic expected_se = 1'b0;
  logic expected_port = 1'b0;
  logic [TP_GROUPS-1:0] expected_tp = '0;
  logic edge_in_reset;

  // Pulse edges must line up with clk edges so that no pulse is cut short
  for (genvar domain = 0; domain < DOMAINS; domain++) begin : g_edges
    always @(domain_clk[domain]) begin
      if (domain_clk[domain] !== clk) begin
        fail($sformatf(
             "domain_clk[%0d] changed to %b at %0t while clk is %b",
             domain,
             domain_clk[domain],
             $realtime,
             clk
             ));
      end
    end
  end

  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (domain_clk !== '0) fail($sformatf("domain_clk is %b while clk is low", domain_clk));
  end

  // Loaded contents, read half a cycle before the first capture edge
  always @(negedge clk) begin
    if (session_checks && start_cycle >= 0 && active_case != null && !active_case.light) begin
      int offset;
      offset = cycle + 1 - start_cycle;
      if (active_case.load_checks.exists(offset)) begin
        check_load(active_case.load_checks[offset]);
        if (active_case.load_checks[offset].pattern == fault_pattern) plan_fault(offset);
      end
      fault_active = fault_at.exists(offset + 1);
    end
  end

  // A planted fault hits the unload pulse one cycle before its output check
  task automatic plan_fault(int capture_offset);
    int offset;
    int shift;
    shift = 0;
    // next() from a key missing in the array returns 0 in our simulator, so walk from the first key
    if (active_case.out_checks.first(offset)) begin
      do begin
        if (offset > capture_offset && shift < active_case.load_checks[capture_offset].chain_length)
            begin
          if (fault_shift < 0 || shift == fault_shift) begin
            fault_at[offset] = 1'b1;
            fault_count++;
            fault_enable = active_case.out_checks[offset].enable;
            $display("fault: chain %0d inverted at unload shift %0d of pattern %0d, pulse S+%0d",
                     fault_chain, shift, fault_pattern, offset - 1);
          end
          shift++;
        end
      end while (active_case.out_checks.next(
          offset
      ));
    end
    if (fault_count == 0) begin
      fail($sformatf(
           "pattern %0d has no unload shift %0d for the planted fault", fault_pattern, fault_shift
           ));
    end
  endtask

  // The partition sits beside this monitor in lnl_tb_bench, so its cells are
  // reached by an upward name
  task automatic check_load(load_check_t load);
    int mismatches;
    int length;
    logic [CHAINS-1:0] slice;
    mismatches = 0;
    length = load.chain_length;
    loads_checked++;
    for (int j = 0; j < length; j++) begin
      slice = active_case.load_slices[load.pattern][j];
      for (int chain = 0; chain < load.chain_count; chain++) begin
        check_count++;
        if (u_partition.cells[chain][length-1-j] !== slice[chain]) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf(
                 "pattern %0d: chain %0d cell %0d (slice %0d) expected %b, seen %b",
                 load.pattern,
                 chain,
                 length - 1 - j,
                 j,
                 slice[chain],
                 u_partition.cells[chain][length-1-j]
                 ));
          end
        end
      end
    end
    if (mismatches > 5)
      fail($sformatf("pattern %0d: %0d loaded cells differ", load.pattern, mismatches));
    partition_count  = load.chain_count;
    partition_length = length;
  endtask

  // The stages and tp_enable clear at the first clk edge that sees the core in reset
  always @(posedge clk) begin
    edge_in_reset = !rst_n;
    #(SAMPLE_DELAY);
    if (edge_in_reset) begin
      check_count++;
      if (scan_enable_flops !== 1'b0) begin
        fail($sformatf(
             "cycle %0d in reset: scan enable at the flops is %b", cycle, scan_enable_flops));
      end
      check_count++;
      if (tp_enable !== '0) begin
        fail($sformatf("cycle %0d in reset: tp_enable is %h", cycle, tp_enable));
      end
    end
  end

  // Pulses and scan enable, cycle by cycle in the session window
  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (cycle == start_cycle) begin
      expected_se = 1'b0;
      expected_port = active_case == null ? 1'b0 : active_case.se_at(se_stages);
      expected_tp = '0;
      shift_pulses_seen = 0;
      capture_pulses_seen = 0;
      loads_checked = 0;
    end
    if (reset_checks) begin
      check_count++;
      if (domain_clk !== '1 || scan_enable !== 1'b0 || scan_enable_flops !== 1'b0 ||
          scan_in !== '0 || tp_enable !== '0) begin
        fail($sformatf(
             "in reset: domain_clk %b, scan_enable %b (flops %b), scan_in %0s, tp_enable %h",
             domain_clk,
             scan_enable,
             scan_enable_flops,
             scan_in === '0 ? "zero" : "not zero",
             tp_enable
             ));
      end
    end else if (session_checks && start_cycle >= 0 && active_case != null &&
                 cycle > start_cycle && cycle - start_cycle < active_case.free_cycle) begin
      check_tp_cycle(cycle - start_cycle);
      if (active_case.light) count_pulse();
      else check_session_cycle(cycle - start_cycle);
    end else if (session_checks && tail_case != null && tail_start >= 0 && cycle > tail_start &&
                 cycle - tail_start < tail_case.free_cycle && !tail_case.light &&
                 (start_cycle < 0 || cycle <= start_cycle)) begin
      check_tail_cycle(cycle - tail_start);
    end else if (free_running_checks && cycle >= 0) begin
      check_count++;
      if (domain_clk !== '1) begin
        fail($sformatf(
             "cycle %0d outside a session: domain_clk is %b, expected to follow clk",
             cycle,
             domain_clk
             ));
      end
      if (scan_enable !== 1'b0 || scan_enable_flops !== 1'b0) begin
        fail($sformatf(
             "cycle %0d outside a session: scan_enable %b, at the flops %b",
             cycle,
             scan_enable,
             scan_enable_flops
             ));
      end
      check_count++;
      if (tp_enable !== '0) begin
        fail($sformatf("cycle %0d outside a session: tp_enable %h", cycle, tp_enable));
      end
    end
  end

  // tp_enable in the session window, a light case included
  function automatic void check_tp_cycle(int offset);
    if (active_case.tp_value.exists(offset)) expected_tp = active_case.tp_value[offset];
    check_count++;
    if (tp_enable !== expected_tp) begin
      fail($sformatf("cycle S+%0d: tp_enable %h, expected %h", offset, tp_enable, expected_tp));
    end
  endfunction

  // A light case is checked by its pulse and cycle counts only
  function automatic void count_pulse();
    if (domain_clk == 0) return;
    if (scan_enable_flops) shift_pulses_seen++;
    else capture_pulses_seen++;
  endfunction

  // The previous session's window up to the new start: no pulse, and its own scan enable
  task automatic check_tail_cycle(int offset);
    logic [DOMAINS-1:0] expected;
    logic se;
    logic port;
    expected = '0;
    if (tail_case.shift_mask.exists(offset)) expected |= tail_case.shift_mask[offset];
    if (tail_case.capture_mask.exists(offset)) expected |= tail_case.capture_mask[offset];
    se   = tail_case.se_at(offset);
    port = tail_case.se_at(offset + se_stages);
    check_count++;
    if (domain_clk !== expected) begin
      fail($sformatf(
           "cycle S+%0d of the previous session (S+%0d of the next): domain_clk %b, expected %b",
           offset,
           cycle - start_cycle,
           domain_clk,
           expected
           ));
    end
    check_count++;
    if (scan_enable_flops !== se) begin
      fail($sformatf(
           "cycle S+%0d of the previous session (S+%0d of the next): scan enable at the flops %b, expected %b",
           offset,
           cycle - start_cycle,
           scan_enable_flops,
           se
           ));
    end
    check_count++;
    if (domain_clk != 0 && scan_enable_flops === 1'b1 && !tail_case.shift_mask.exists(offset)) begin
      fail($sformatf(
           "cycle S+%0d of the previous session: domain_clk %b while scan enable at the flops is high outside a shift",
           offset,
           domain_clk
           ));
    end
    check_count++;
    if (scan_enable !== port) begin
      fail($sformatf(
           "cycle S+%0d of the previous session (S+%0d of the next): scan_enable %b, expected %b",
           offset,
           cycle - start_cycle,
           scan_enable,
           port
           ));
    end
    check_count++;
    if (tp_enable !== tail_case.tp_at(offset)) begin
      fail($sformatf(
           "cycle S+%0d of the previous session (S+%0d of the next): tp_enable %h, expected %h",
           offset,
           cycle - start_cycle,
           tp_enable,
           tail_case.tp_at(
               offset
           )
           ));
    end
  endtask

  task automatic check_session_cycle(int offset);
    logic [DOMAINS-1:0] expected;
    logic flops;
    string kind;
    expected = '0;
    kind = "no pulse";
    if (active_case.shift_mask.exists(offset)) begin
      expected |= active_case.shift_mask[offset];
      kind = "shift";
    end
    if (active_case.capture_mask.exists(offset)) begin
      expected |= active_case.capture_mask[offset];
      kind = "capture";
    end
    if (active_case.se_value.exists(offset)) expected_se = active_case.se_value[offset];
    if (active_case.se_value.exists(offset + se_stages)) begin
      expected_port = active_case.se_value[offset+se_stages];
    end
    flops = expected_se;
    // A start in the previous session's hold: its port values are still in the stages
    if (tail_case != null && tail_start >= 0 && offset <= se_stages) begin
      flops = tail_case.se_at(cycle - tail_start);
    end
    check_count++;
    if (domain_clk !== expected) begin
      fail($sformatf(
           "cycle S+%0d: domain_clk %b, expected %b (%s)", offset, domain_clk, expected, kind));
    end
    check_count++;
    if (scan_enable_flops !== flops) begin
      fail($sformatf(
           "cycle S+%0d: scan enable at the flops %b, expected %b", offset, scan_enable_flops, flops
           ));
    end
    check_count++;
    if (scan_enable !== expected_port) begin
      fail($sformatf(
           "cycle S+%0d: scan_enable %b, expected %b (Q = %0d)",
           offset,
           scan_enable,
           expected_port,
           se_stages
           ));
    end
    check_count++;
    if (domain_clk != 0 && scan_enable_flops === 1'b1 && kind != "shift") begin
      fail($sformatf(
           "cycle S+%0d: domain_clk %b while scan enable at the flops is high outside a shift",
           offset,
           domain_clk
           ));
    end
    // A launch-on-shift pulse meets scan_enable already low, so count by the expected kind
    if (domain_clk != 0) begin
      if (kind == "shift") shift_pulses_seen++;
      else capture_pulses_seen++;
    end
  endtask

endmodule
