// Scan chains of the partition under test, with the cloud as capture logic.
module lnl_tb_partition #(
    parameter int unsigned CHAINS = 256,
    parameter int unsigned ROWS = 1024,
    parameter int unsigned DOMAINS = 4,
    parameter int unsigned X_SOURCES = 4,
    parameter int unsigned TP_GROUPS = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  int                   cycle,
    input  logic [   CHAINS-1:0] scan_in,
    output logic [   CHAINS-1:0] scan_out,
    input  logic                 scan_enable,
    output logic                 scan_enable_flops,
    input  logic [  DOMAINS-1:0] domain_clk,
    input  logic [TP_GROUPS-1:0] tp_enable
);

  import lnl_tb_cloud_pkg::*;
  import lnl_tb_pkg::lnl_tb_case;
  import lnl_tb_pkg::active_case;
  import lnl_tb_pkg::start_cycle;
  import lnl_tb_pkg::session_checks;
  import lnl_tb_pkg::flush_checks;
  import lnl_tb_pkg::rotations_checked;
  import lnl_tb_pkg::toggles_checked;
  import lnl_tb_pkg::rotate_check_t;
  import lnl_tb_pkg::check_count;
  import lnl_tb_pkg::fail;
  import lnl_tb_pkg::partition_count;
  import lnl_tb_pkg::partition_length;
  import lnl_tb_pkg::fault_active;
  import lnl_tb_pkg::fault_chain;
  import lnl_tb_pkg::se_stages;
  import lnl_tb_pkg::SE_PIPE_MAX;
  import lnl_tb_pkg::OP_WRITE;

  localparam int unsigned DOMAIN_CHAINS = CHAINS / DOMAINS;
  localparam realtime SAMPLE_DELAY = 0.5ns;
  localparam int unsigned PRINTED_CHAINS = 5;
  localparam int unsigned SCAN_OUT_DELAY_MAX = 3;

  lnl_tb_cloud_rows cloud;
  row_vector_t cells[CHAINS];
  row_vector_t captured[CHAINS];
  row_vector_t x_value[X_SOURCES];

  // Cells whose value the reference model cannot know: X captures, cells
  // whose capture read one, and whatever the chains held before the session
  row_vector_t unknown[CHAINS];
  row_vector_t unknown_captured[CHAINS];

  // Toggle count of the shift pulse at the present edge, and what the
  // scan-in bits of the coming edge are known from
  int unsigned edge_toggles = 0;
  bit edge_shifted = 1'b0;
  bit next_recirculating = 1'b0;
  int next_known_count = 0;
  longint unsigned shift_pulses[DOMAINS];
  longint unsigned capture_pulses[DOMAINS];
  logic [DOMAINS-1:0] handled = '0;
  realtime evaluated_at = -1.0;
  logic rst;
  logic [SE_PIPE_MAX:1] se_stage;
  logic [TP_GROUPS-1:0] tp_enable_before_edge = '0;

  // scan_out delay D of the case, and the clk falls left until each domain's
  // scan_out is valid again
  int unsigned scan_out_delay = 0;
  bit delay_forced = 1'b0;
  int unsigned settle_left[DOMAINS] = '{default: 0};
  logic [DOMAINS-1:0] settling;
  logic [CHAINS-1:0] junk = '0;
  logic [63:0] junk_state = 64'h9E37_79B9_7F4A_7C15;

  // Inverting links of the case: bit k of a chain's links feeds cell k, and bit
  // L, L being the chain length, feeds scan_out
  logic [ROWS:0] links[CHAINS];
  lnl_tb_case linked_case = null;

  // Cells after the last capture pulse of the latest pattern
  row_vector_t snapshot[CHAINS];
  int snapshot_pattern = -1;
  int unsigned snapshot_count = 0;
  int unsigned snapshot_length = 0;
  int captured_patterns = 0;
  bit capture_open = 1'b0;

  initial begin
    string path;
    if (!$value$plusargs("cloud_table=%s", path)) path = "build/cloud/cloud_gates.txt";
    cloud = new(path);
    for (int domain = 0; domain < DOMAINS; domain++) begin
      shift_pulses[domain]   = 0;
      capture_pulses[domain] = 0;
    end
    for (int chain = 0; chain < CHAINS; chain++) begin
      links[chain]   = '0;
      unknown[chain] = '1;
    end
    if ($value$plusargs("scan_out_delay=%d", scan_out_delay)) begin
      delay_forced = 1'b1;
      if (scan_out_delay > SCAN_OUT_DELAY_MAX) begin
        $fatal(1, "TEST FAILED: +scan_out_delay=%0d is above %0d", scan_out_delay,
               SCAN_OUT_DELAY_MAX);
      end
    end
  end

  // Scan-enable stages on clk, reset with the core
  lnl_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  always_ff @(posedge clk) begin
    if (rst) se_stage <= '0;
    else se_stage <= {se_stage[SE_PIPE_MAX-1:1], scan_enable};
  end

  // The stage count follows the case, and changes only between sessions
  assign scan_enable_flops = se_stages == 0 ? scan_enable : se_stage[se_stages];

  // The links are wiring, so they stay when the test program drops its case
  // between sessions
  always @(posedge clk) begin
    if (active_case != null && active_case != linked_case) begin
      linked_case = active_case;
      for (int chain = 0; chain < CHAINS; chain++) links[chain] = active_case.link_invert[chain];
      if (!delay_forced) scan_out_delay = delay_of_case(active_case);
      $display("partition: scan_out delay %0d for %s", scan_out_delay, active_case.directory);
    end
  end

  // The delay of a case comes from its config.txt writes, which hold the
  // seeds drawn from the case seed
  function automatic int unsigned delay_of_case(lnl_tb_case the_case);
    logic [31:0] folded;
    folded = '0;
    foreach (the_case.config_ops[n]) begin
      if (the_case.config_ops[n].kind == OP_WRITE) folded ^= the_case.config_ops[n].data;
    end
    return int'(folded[1:0]);
  endfunction

  // Enables as they stand at the next clk edge, which is where a capture
  // pulse takes them
  always @(negedge clk) tp_enable_before_edge = tp_enable;

  // Cloud values from the state before this edge, with fresh X-source values
  function automatic void evaluate_once();
    row_vector_t present[CHAINS];
    if (evaluated_at == $realtime) return;
    evaluated_at = $realtime;
    for (int source = 0; source < X_SOURCES; source++) begin
      for (int word = 0; word < ROWS / 32; word++) x_value[source][32*word+:32] = $urandom();
    end
    for (int chain = 0; chain < CHAINS; chain++) begin
      present[chain] = chain < partition_count ? cells[chain] : '0;
    end
    cloud.evaluate(present, x_value, tp_enable_before_edge, captured);
    cloud.unknown_after(unknown, int'(partition_count), unknown_captured);
  endfunction

  // Outside the session window domain_clk follows clk, so every edge captures.
  // Nothing reads the cells there before the next load, so we leave them as
  // they are rather than evaluate the cloud at every edge. The edge comes
  // before the cycle count moves on, hence the + 1.
  function automatic bit in_session_window();
    return start_cycle >= 0 && active_case != null && cycle + 1 > start_cycle &&
        cycle + 1 - start_cycle < active_case.free_cycle;
  endfunction

  // Scan flops. Domains can rise in different deltas of one edge, so each
  // domain is taken once per clk high phase. A shifted bit is inverted by
  // the link it crosses into its cell.
  always @(posedge domain_clk[0] or posedge domain_clk[1] or posedge domain_clk[2] or
           posedge domain_clk[3]) begin
    for (int domain = 0; domain < DOMAINS; domain++) begin
      if (domain_clk[domain] && !handled[domain]) begin
        handled[domain] = 1'b1;
        if (scan_enable_flops) begin
          for (
              int chain = domain * DOMAIN_CHAINS; chain < (domain + 1) * DOMAIN_CHAINS; chain++
          ) begin
            shift_chain(chain);
          end
          edge_shifted = 1'b1;
          shift_pulses[domain]++;
        end else if (in_session_window()) begin
          evaluate_once();
          for (
              int chain = domain * DOMAIN_CHAINS; chain < (domain + 1) * DOMAIN_CHAINS; chain++
          ) begin
            cells[chain]   <= captured[chain] ^ defect_flips(chain);
            unknown[chain] <= unknown_captured[chain];
          end
          capture_pulses[domain]++;
          capture_open = 1'b1;
        end else begin
          capture_pulses[domain]++;
        end
        settle_left[domain] <= scan_out_delay;
      end
    end
  end

  // A recirculated bit keeps the flag of the scan-out bit it came from, and
  // any other scan-in bit is known on the chains that the next pattern to
  // capture uses. A cell toggles when its new value differs from its old one,
  // and we count it only when both are known and it lies in the partition.
  function automatic void shift_chain(int chain);
    row_vector_t shifted;
    row_vector_t shifted_unknown;
    row_vector_t in_length;
    logic in_unknown;
    if (next_recirculating) begin
      in_unknown = chain < partition_count ? unknown[chain][partition_length-1] : 1'b1;
    end else begin
      in_unknown = chain >= next_known_count;
    end
    shifted = {cells[chain][ROWS-2:0], scan_in[chain]} ^ links[chain][ROWS-1:0];
    shifted_unknown = {unknown[chain][ROWS-2:0], in_unknown};
    if (chain < partition_count) begin
      in_length = {ROWS{1'b1}} >> (ROWS - partition_length);
      edge_toggles += $countones(
          (shifted ^ cells[chain]) & ~unknown[chain] & ~shifted_unknown & in_length
      );
    end
    cells[chain]   <= shifted;
    unknown[chain] <= shifted_unknown;
  endfunction

  // Toggle count of the edge that began this cycle, then the scan-in flags of
  // the next edge
  always @(negedge clk) begin
    int offset;
    bit compared;
    offset = cycle - start_cycle;
    compared = session_checks && start_cycle >= 0 && active_case != null &&
        active_case.toggles_given && !active_case.light && offset > 0;
    if (edge_shifted && compared) check_toggles(offset);
    edge_shifted = 1'b0;
    edge_toggles = 0;
    next_recirculating = compared && active_case.recirculating.exists(offset + 1);
    next_known_count = compared ?
        active_case.next_capture_count(offset + 1, int'(partition_count)) : int'(partition_count);
  end

  function automatic void check_toggles(int offset);
    check_count++;
    if (!active_case.toggle_counts.exists(offset)) begin
      fail($sformatf("cycle S+%0d: shift pulse with no toggle count in the case", offset));
      return;
    end
    toggles_checked++;
    if (edge_toggles != active_case.toggle_counts[offset]) begin
      fail($sformatf(
           "cycle S+%0d: shift toggle count %0d, expected %0d",
           offset,
           edge_toggles,
           active_case.toggle_counts[offset]
           ));
    end
  endfunction

  // scan_out of a pulsed domain shows junk from the pulse edge n to the
  // middle of cycle n + D - 1. With D = 3 it is valid for the last half
  // period before edge n + 3, where a diagnosis pass takes it back in. The
  // simulation is two-state, so fresh random bits stand for X.
  always @(negedge clk) begin
    for (int domain = 0; domain < DOMAINS; domain++) begin
      if (settle_left[domain] > 0) settle_left[domain] <= settle_left[domain] - 1;
    end
  end

  always_comb begin
    for (int domain = 0; domain < DOMAINS; domain++) settling[domain] = settle_left[domain] > 0;
  end

  always @(posedge clk) begin
    if (scan_out_delay > 0) begin
      for (int word = 0; word < CHAINS / 64; word++) begin
        junk_state ^= junk_state << 13;
        junk_state ^= junk_state >> 7;
        junk_state ^= junk_state << 17;
        junk[64*word+:64] <= junk_state;
      end
    end
  end

  // Pattern numbers count capture bursts from the session start
  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (cycle == start_cycle) begin
      captured_patterns = 0;
      capture_open = 1'b0;
      snapshot_pattern = -1;
      rotations_checked = 0;
      toggles_checked = 0;
      for (int chain = 0; chain < CHAINS; chain++) unknown[chain] = '1;
    end
  end

  // A planted defect inverts the captured bit in every capture pulse of its
  // domain in its pattern, so a later pulse sees the inverted value
  function automatic row_vector_t defect_flips(int chain);
    row_vector_t flips;
    flips = '0;
    if (linked_case == null) return flips;
    foreach (linked_case.defects[n]) begin
      if (linked_case.defects[n].pattern == captured_patterns &&
          linked_case.defects[n].chain == chain) begin
        flips[linked_case.defects[n].row] ^= 1'b1;
        $display("defect: chain %0d cell %0d inverted in a capture pulse of pattern %0d", chain,
                 linked_case.defects[n].row, captured_patterns);
      end
    end
    return flips;
  endfunction

  // A burst is over once scan enable is high again at the flops, which is
  // at least U cycles before the next shift
  always @(negedge clk) begin
    handled = '0;
    if (capture_open && scan_enable_flops === 1'b1) begin
      capture_open = 1'b0;
      for (int chain = 0; chain < CHAINS; chain++) snapshot[chain] = cells[chain];
      snapshot_pattern = captured_patterns;
      snapshot_count   = partition_count;
      snapshot_length  = partition_length;
      captured_patterns++;
    end
  end

  // Recirculating passes of a diagnosis unload
  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (session_checks && start_cycle >= 0 && active_case != null &&
        active_case.rotate_checks.exists(
            cycle - start_cycle
        )) begin
      check_rotation(active_case.rotate_checks[cycle-start_cycle]);
    end
    if (flush_checks && session_checks && start_cycle >= 0 && active_case != null &&
        !active_case.light && active_case.error_cycle < 0 && active_case.free_cycle > 0 &&
        cycle - start_cycle == active_case.free_cycle - 1) begin
      check_flushed();
    end
  end

  // The last pattern unloads alone, so after a session without error every
  // chain holds the zeros shifted in, inverted by the links they crossed. We
  // look in the cycle before domain_clk follows clk again, because from then
  // on every clk edge captures.
  function automatic void check_flushed();
    logic fill;
    int   wrong_chains;
    wrong_chains = 0;
    for (int chain = 0; chain < partition_count; chain++) begin
      fill = 1'b0;
      check_count++;
      for (int row = 0; row < partition_length; row++) begin
        fill ^= links[chain][row];
        if (cells[chain][row] !== fill) begin
          wrong_chains++;
          if (wrong_chains <= PRINTED_CHAINS) begin
            fail($sformatf(
                 "after the flush: chain %0d cell %0d is %b, expected %b",
                 chain,
                 row,
                 cells[chain][row],
                 fill
                 ));
          end
          break;
        end
      end
    end
    if (wrong_chains > PRINTED_CHAINS) begin
      fail($sformatf(
           "after the flush: %0d chains hold other values than the zero fill", wrong_chains));
    end
  endfunction

  // A chain whose CHAIN_POLARITY bit differs from the parity of its links
  // comes back complemented from every pass
  function automatic void check_rotation(rotate_check_t rotation);
    int unsigned length;
    int wrong_chains;
    logic [ROWS:0] path;
    logic complemented;
    row_vector_t expected;
    row_vector_t in_chain;
    string note;
    rotations_checked++;
    check_count++;
    if (snapshot_pattern != rotation.pattern) begin
      fail($sformatf(
           "rotation after pass %0d of pattern %0d: the last capture was of pattern %0d",
           rotation.pass,
           rotation.pattern,
           snapshot_pattern
           ));
      return;
    end
    length   = snapshot_length;
    in_chain = '0;
    for (int row = 0; row < length; row++) in_chain[row] = 1'b1;
    path = '0;
    for (int link = 0; link <= length; link++) path[link] = 1'b1;
    wrong_chains = 0;
    for (int chain = 0; chain < snapshot_count; chain++) begin
      complemented = (^(links[chain] & path)) ^ linked_case.chain_polarity[chain];
      expected = snapshot[chain];
      note = "";
      if (complemented && rotation.pass % 2 == 0) begin
        expected = ~expected;
        note = " (complemented)";
      end
      check_count++;
      if ((cells[chain] & in_chain) !== (expected & in_chain)) begin
        wrong_chains++;
        if (wrong_chains <= PRINTED_CHAINS) begin
          for (int row = 0; row < length; row++) begin
            if (cells[chain][row] !== expected[row]) begin
              fail($sformatf(
                   "after pass %0d of pattern %0d: chain %0d cell %0d is %b, expected %b%s",
                   rotation.pass,
                   rotation.pattern,
                   chain,
                   row,
                   cells[chain][row],
                   expected[row],
                   note
                   ));
              break;
            end
          end
        end
      end
    end
    if (wrong_chains > PRINTED_CHAINS) begin
      fail($sformatf(
           "after pass %0d of pattern %0d: %0d chains differ from their captured values",
           rotation.pass,
           rotation.pattern,
           wrong_chains
           ));
    end
  endfunction

  // Chains past the chain count are absent and read as zero
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_scan_out
    localparam int unsigned DOMAIN = chain / DOMAIN_CHAINS;

    logic settled;

    assign settled = cells[chain][partition_length-1] ^ links[chain][partition_length];
    assign scan_out[chain] = (chain < partition_count ?
        (settling[DOMAIN] ? junk[chain] : settled) : 1'b0) ^
        (fault_active && chain == fault_chain);
  end

endmodule
