// Case data and shared state of the top-level testbench.
package lnl_tb_pkg;

  localparam int unsigned CHAINS = 256;
  localparam int unsigned ROWS = 1024;
  localparam int unsigned DOMAINS = 4;
  localparam int unsigned CHANNELS = 16;
  localparam int unsigned REG_DR_W = 46;
  localparam logic [15:0] SYNC_WORD = 16'hB38F;
  localparam realtime CLK_PERIOD = 3ns;
  localparam realtime TCK_PERIOD = 10ns;
  localparam int unsigned SE_PIPE_MAX = 4;
  localparam logic [11:0] REG_SE_TIMING = 12'h009;
  localparam int unsigned SE_TIMING_PIPE_LSB = 16;
  localparam int unsigned SE_TIMING_PIPE_W = 3;
  localparam logic [11:0] REG_CHAIN_POLARITY = 12'h060;
  localparam int unsigned POLARITY_WORDS = CHAINS / 32;
  localparam int unsigned TP_GROUPS = 16;
  localparam int unsigned TP_ENTRIES = 8;
  localparam logic [11:0] REG_TP_TABLE = 12'h068;
  localparam logic [11:0] REG_TP_CTRL = 12'h070;
  localparam logic [11:0] REG_TP_STATUS = 12'h071;

  // Register-request crossing: a request is handed over at the rising tck
  // edge that leaves Update-DR, and the core performs it in cycle u + 2, edge u
  // being the first rising clk edge after that tck edge. We place the tck edge
  // update_lead before edge u, away from both clk edges, so the synchronizer
  // resolves the same way in every run (+update_lead=NS moves it).
  localparam int unsigned CROSSING_CYCLES = 2;
  realtime update_lead = 1ns;

  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_POLL,
    OP_REFUSED
  } op_kind_e;

  // One register operation through the TAP
  typedef struct {
    op_kind_e    kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
  } reg_op_t;

  typedef struct {
    logic [15:0] value;
    logic [15:0] enable;
    int          last;
  } out_check_t;

  typedef struct {
    int pattern;
    int chain_count;
    int chain_length;
  } load_check_t;

  // Captured bit of one cell flipped at the capture of one pattern
  typedef struct {
    int pattern;
    int chain;
    int row;
  } defect_t;

  // Chains back at their captured values after a recirculating pass
  typedef struct {
    int pattern;
    int pass;
  } rotate_check_t;

  // Register access that the core must perform in one given cycle
  typedef struct {
    int      cycle;
    reg_op_t op;
  } timed_op_t;

  int error_count = 0;
  int check_count = 0;
  int printed_errors = 30;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= printed_errors) begin
      $display("ERROR: %s", message);
    end
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen,
                                       longint unsigned expected);
    check_count++;
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endfunction

  // Expected behaviour of one case, with cycles counted from the start cycle S
  class lnl_tb_case;
    string directory;
    reg_op_t config_ops[$];
    reg_op_t final_ops[$];
    int stream_tick[$];
    logic [15:0] stream_word[$];
    logic [3:0] shift_mask[int];
    logic [3:0] capture_mask[int];
    logic se_value[int];
    // The model's own port edges, given with Q above 0
    logic se_port_value[int];
    out_check_t out_checks[int];
    load_check_t load_checks[int];
    logic [CHAINS-1:0] load_slices[int][$];
    int first_count = CHAINS;
    int first_length = 1;
    timed_op_t timed_ops[$];
    int error_cycle = -1;
    int end_cycle = 0;
    int free_cycle = 0;
    // First cycle with done seen, when the case gives it
    int done_from = -1;
    // Checked by its pulse and cycle counts only
    bit light = 0;
    // Scan-enable stages, from the SE_TIMING write of config.txt
    int pipe = 0;
    // Partition of the case: link k of a chain feeds cell k, link L feeds scan_out
    logic [ROWS:0] link_invert[CHAINS];
    int inverting_links = 0;
    defect_t defects[$];
    rotate_check_t rotate_checks[int];
    // CHAIN_POLARITY as config.txt writes it
    logic [CHAINS-1:0] chain_polarity = '0;
    // tp_enable from each tp event's cycle to the next one
    logic [TP_GROUPS-1:0] tp_value[int];
    // TP_TABLE and TP_CTRL as config.txt last writes them
    logic [31:0] tp_table[TP_ENTRIES];
    logic [31:0] tp_ctrl = 32'h1;
    bit tp_written = 0;
    // Shift toggle count of every shift pulse, from toggles.txt
    int toggle_counts[int];
    bit toggles_given = 0;
    // Shift pulses of the recirculating diagnosis passes
    bit recirculating[int];
    int recirculate_from[$];
    int recirculate_to[$];

    function new(string directory);
      this.directory = directory;
      foreach (link_invert[chain]) link_invert[chain] = '0;
      foreach (tp_table[entry]) tp_table[entry] = '0;
    endfunction

    protected function int open(string name, bit required);
      int fd;
      fd = $fopen({directory, "/", name}, "r");
      if (fd == 0 && required) begin
        $fatal(1, "TEST FAILED: cannot open %s/%s", directory, name);
      end
      return fd;
    endfunction

    protected function void read_ops(string name, ref reg_op_t ops[$]);
      int fd;
      string line;
      string word;
      reg_op_t op;
      fd = open(name, 1);
      while ($fgets(
          line, fd
      )) begin
        op.data = '0;
        op.mask = '1;
        if ($sscanf(line, "%s", word) != 1 || word[0] == "#") continue;
        case (word)
          "write": begin
            void'($sscanf(line, "%s %h %h", word, op.addr, op.data));
            op.kind = OP_WRITE;
          end
          "read": begin
            void'($sscanf(line, "%s %h %h %h", word, op.addr, op.data, op.mask));
            op.kind = OP_READ;
          end
          "poll": begin
            void'($sscanf(line, "%s %h %h %h", word, op.addr, op.data, op.mask));
            op.kind = OP_POLL;
          end
          "refused": begin
            void'($sscanf(line, "%s %h %h", word, op.addr, op.data));
            op.kind = OP_REFUSED;
          end
          default: $fatal(1, "TEST FAILED: bad line in %s: %s", name, line);
        endcase
        ops.push_back(op);
      end
      $fclose(fd);
    endfunction

    local function void read_stream();
      int fd;
      int tick;
      logic [15:0] word;
      fd = open("stream.txt", 1);
      while ($fscanf(
          fd, "%d %h", tick, word
      ) == 2) begin
        stream_tick.push_back(tick);
        stream_word.push_back(word);
      end
      $fclose(fd);
    endfunction

    local function void read_load(int pattern, int length);
      int fd;
      logic [CHAINS-1:0] slice;
      fd = open($sformatf("load_%0d.txt", pattern), 1);
      while ($fscanf(
          fd, "%h", slice
      ) == 1) begin
        load_slices[pattern].push_back(slice);
      end
      $fclose(fd);
      if (load_slices[pattern].size() != length) begin
        $fatal(1, "TEST FAILED: load_%0d.txt has %0d slices, expected %0d", pattern,
               load_slices[pattern].size(), length);
      end
    endfunction

    local function void read_events();
      int fd;
      string line;
      string word;
      int cycle;
      int last;
      int value;
      logic [15:0] out_value;
      logic [15:0] out_enable;
      load_check_t load;
      fd = open("events.txt", 1);
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s %d", word, cycle) != 2 || word[0] == "#") continue;
        case (word)
          "shift": shift_mask[cycle] = 4'hF;
          "capture": begin
            void'($sscanf(line, "%s %d %h", word, cycle, value));
            capture_mask[cycle] = capture_mask.exists(cycle) ? capture_mask[cycle] | 4'(value) :
                4'(value);
          end
          "se": begin
            void'($sscanf(line, "%s %d %d", word, cycle, value));
            se_value[cycle] = value[0];
          end
          "se_port": begin
            void'($sscanf(line, "%s %d %d", word, cycle, value));
            se_port_value[cycle] = value[0];
          end
          "out": begin
            void'($sscanf(line, "%s %d %d %h %h", word, cycle, last, out_value, out_enable));
            out_checks[cycle] = '{value: out_value, enable: out_enable, last: last};
          end
          "load": begin
            void'($sscanf(
                line,
                "%s %d %d %d %d",
                word,
                cycle,
                load.pattern,
                load.chain_count,
                load.chain_length
            ));
            load_checks[cycle] = load;
            read_load(load.pattern, load.chain_length);
          end
          "access": begin
            timed_op_t timed;
            string kind;
            timed.op.mask = '1;
            void'($sscanf(
                line,
                "%s %d %s %h %h %h",
                word,
                timed.cycle,
                kind,
                timed.op.addr,
                timed.op.data,
                timed.op.mask
            ));
            timed.op.kind = kind == "write" ? OP_WRITE : OP_READ;
            timed_ops.push_back(timed);
          end
          "tp": begin
            logic [TP_GROUPS-1:0] enables;
            if ($sscanf(line, "%s %d %h", word, cycle, enables) != 3) begin
              $fatal(1, "TEST FAILED: bad line in events.txt: %s", line);
            end
            tp_value[cycle] = enables;
          end
          "recirculate": begin
            if ($sscanf(line, "%s %d %d", word, cycle, last) != 3 || last < cycle) begin
              $fatal(1, "TEST FAILED: bad line in events.txt: %s", line);
            end
            recirculate_from.push_back(cycle);
            recirculate_to.push_back(last);
          end
          "rotate": begin
            rotate_check_t rotation;
            void'($sscanf(line, "%s %d %d %d", word, cycle, rotation.pattern, rotation.pass));
            rotate_checks[cycle] = rotation;
          end
          "error": error_cycle = cycle;
          "geometry": void'($sscanf(line, "%s %d %d", word, first_count, first_length));
          "done": done_from = cycle;
          "end": end_cycle = cycle;
          "free": free_cycle = cycle;
          default: $fatal(1, "TEST FAILED: bad line in events.txt: %s", line);
        endcase
      end
      $fclose(fd);
    endfunction

    // scan_enable in a cycle of the session window, from the last change at or before it
    function logic se_at(int offset);
      int   change;
      logic value;
      value = 1'b0;
      if (se_value.first(change)) begin
        do begin
          if (change > offset) break;
          value = se_value[change];
        end while (se_value.next(
            change
        ));
      end
      return value;
    endfunction

    local function void read_pipe();
      foreach (config_ops[n]) begin
        if (config_ops[n].kind == OP_WRITE && config_ops[n].addr == REG_SE_TIMING) begin
          pipe = int'(config_ops[n].data[SE_TIMING_PIPE_LSB+:SE_TIMING_PIPE_W]);
        end
      end
    endfunction

    // tp_enable in a cycle of the session window, from the last tp event at or before it
    function logic [TP_GROUPS-1:0] tp_at(int offset);
      int change;
      logic [TP_GROUPS-1:0] value;
      value = '0;
      if (tp_value.first(change)) begin
        do begin
          if (change > offset) break;
          value = tp_value[change];
        end while (tp_value.next(
            change
        ));
      end
      return value;
    endfunction

    local function void read_test_points();
      int entry;
      foreach (config_ops[n]) begin
        if (config_ops[n].kind != OP_WRITE) continue;
        entry = int'(config_ops[n].addr) - int'(REG_TP_TABLE);
        if (entry >= 0 && entry < TP_ENTRIES) begin
          tp_table[entry] = config_ops[n].data;
          tp_written = 1'b1;
        end
        if (config_ops[n].addr == REG_TP_CTRL) begin
          tp_ctrl = config_ops[n].data;
          tp_written = 1'b1;
        end
      end
    endfunction

    // A case writes WATCHDOG, CHAIN_POLARITY and the test-point registers only
    // where they differ from their reset values. The missing writes of those
    // reset values go in ahead of CTRL.start, so that a case run after another
    // in one simulation does not inherit its configuration.
    function void write_whole_config();
      localparam logic [11:0] CtrlAddr = 12'h001;
      localparam logic [11:0] WatchdogAddr = 12'h00A;
      localparam logic [31:0] TpCtrlReset = 32'h1;
      bit written[logic [11:0]];
      reg_op_t resets[$];
      int start;
      foreach (config_ops[n]) if (config_ops[n].kind == OP_WRITE) written[config_ops[n].addr] = 1'b1;
      if (!written.exists(WatchdogAddr))
        resets.push_back('{kind: OP_WRITE, addr: WatchdogAddr, data: 32'h0, mask: '1});
      for (int word = 0; word < POLARITY_WORDS; word++) begin
        if (!written.exists(REG_CHAIN_POLARITY + 12'(word)))
          resets.push_back('{kind: OP_WRITE, addr: REG_CHAIN_POLARITY + 12'(word), data: 32'h0,
                             mask: '1});
      end
      for (int entry = 0; entry < TP_ENTRIES; entry++) begin
        if (!written.exists(REG_TP_TABLE + 12'(entry)))
          resets.push_back('{kind: OP_WRITE, addr: REG_TP_TABLE + 12'(entry), data: 32'h0,
                             mask: '1});
      end
      if (!written.exists(REG_TP_CTRL))
        resets.push_back('{kind: OP_WRITE, addr: REG_TP_CTRL, data: TpCtrlReset, mask: '1});

      start = config_ops.size();
      foreach (config_ops[n]) begin
        if (config_ops[n].kind == OP_WRITE && config_ops[n].addr == CtrlAddr &&
            config_ops[n].data[0] && start == config_ops.size())
          start = n;
      end
      foreach (resets[n]) config_ops.insert(start + n, resets[n]);
    endfunction

    local function void read_polarity();
      int word;
      foreach (config_ops[n]) begin
        word = int'(config_ops[n].addr) - int'(REG_CHAIN_POLARITY);
        if (config_ops[n].kind == OP_WRITE && word >= 0 && word < POLARITY_WORDS) begin
          chain_polarity[32*word+:32] = config_ops[n].data;
        end
      end
    endfunction

    // toggles.txt is optional here, and the test program decides whether a
    // case must have it
    local function void read_toggles();
      int fd;
      int cycle;
      int count;
      string line;
      fd = open("toggles.txt", 0);
      if (fd == 0) return;
      toggles_given = 1'b1;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%d %d", cycle, count) != 2) begin
          $fatal(1, "TEST FAILED: bad line in %s/toggles.txt: %s", directory, line);
        end
        if (!shift_mask.exists(cycle)) begin
          $fatal(1, "TEST FAILED: %s/toggles.txt gives cycle %0d, which has no shift event",
                 directory, cycle);
        end
        toggle_counts[cycle] = count;
      end
      $fclose(fd);
    endfunction

    // Chain count of the next pattern to capture after a cycle, or fallback
    // when none does. Scan-in bits of chains below it are known.
    function int next_capture_count(int offset, int fallback);
      int capture;
      if (load_checks.first(capture)) begin
        do begin
          if (capture > offset) return load_checks[capture].chain_count;
        end while (load_checks.next(
            capture
        ));
      end
      return fallback;
    endfunction

    // partition.txt is optional, and without it every chain is plain
    local function void read_partition();
      int fd;
      string line;
      string word;
      int chain;
      int link;
      defect_t defect;
      fd = open("partition.txt", 0);
      if (fd == 0) return;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", word) != 1 || word[0] == "#") continue;
        case (word)
          "invert": begin
            if ($sscanf(
                    line, "%s %d %d", word, chain, link
                ) != 3 || chain < 0 || chain >= CHAINS || link < 0 || link > ROWS) begin
              $fatal(1, "TEST FAILED: bad line in partition.txt: %s", line);
            end
            link_invert[chain][link] = ~link_invert[chain][link];
            inverting_links++;
          end
          "defect": begin
            if ($sscanf(
                    line, "%s %d %d %d", word, defect.pattern, defect.chain, defect.row
                ) != 4 || defect.pattern < 0 || defect.chain < 0 || defect.chain >= CHAINS ||
                    defect.row < 0 || defect.row >= ROWS) begin
              $fatal(1, "TEST FAILED: bad line in partition.txt: %s", line);
            end
            defects.push_back(defect);
          end
          default: $fatal(1, "TEST FAILED: bad line in partition.txt: %s", line);
        endcase
      end
      $fclose(fd);
    endfunction

    // The monitor expects the port at flops - Q, so the model's port edges must agree
    local function void check_port_events();
      int   change;
      logic value;
      if (se_port_value.size() == 0) return;
      if (se_port_value.first(change)) begin
        do begin
          if (se_at(change + pipe) !== se_port_value[change]) begin
            $fatal(1, "TEST FAILED: %s: port edge %0d to %b is not a flops edge Q = %0d later",
                   directory, change, se_port_value[change], pipe);
          end
        end while (se_port_value.next(
            change
        ));
      end
      if (se_value.first(change)) begin
        do begin
          value = 1'b0;
          foreach (se_port_value[port]) if (port <= change - pipe) value = se_port_value[port];
          if (value !== se_value[change]) begin
            $fatal(1, "TEST FAILED: %s: flops edge %0d to %b has no port edge Q = %0d earlier",
                   directory, change, se_value[change], pipe);
          end
        end while (se_value.next(
            change
        ));
      end
    endfunction

    function void read();
      read_ops("config.txt", config_ops);
      read_pipe();
      read_polarity();
      read_test_points();
      read_ops("final.txt", final_ops);
      read_stream();
      read_events();
      read_partition();
      foreach (recirculate_from[n]) begin
        for (int pulse = recirculate_from[n]; pulse <= recirculate_to[n]; pulse++) begin
          if (shift_mask.exists(pulse)) recirculating[pulse] = 1'b1;
        end
      end
      read_toggles();
      check_port_events();
      $display("case %s: %0d config ops, %0d stream words, %0d shifts, %0d loads, end %0d, Q %0d",
               directory, config_ops.size(), stream_word.size(), shift_mask.size(),
               load_checks.size(), end_cycle, pipe);
      if (tp_value.size() > 0) begin
        $display("case %s: %0d tp_enable changes", directory, tp_value.size());
      end
      if (toggles_given) begin
        $display("case %s: %0d shift toggle counts, %0d recirculating shifts", directory,
                 toggle_counts.size(), recirculating.size());
      end
      if (inverting_links > 0 || defects.size() > 0 || rotate_checks.size() > 0) begin
        $display("case %s: %0d inverting links, %0d defects, %0d rotations", directory,
                 inverting_links, defects.size(), rotate_checks.size());
      end
    endfunction
  endclass

  // Session anchor and counters shared by the test program, tester and monitors
  lnl_tb_case active_case;
  realtime last_edge_time = 0;
  int last_edge_cycle = -1;
  realtime tck_low_until = 0;
  bit reset_quiet = 0;
  int sync_tick = -1;
  int start_cycle = -1;
  // The previous session, whose scan-enable hold a new start may cut short:
  // its window is checked up to and including the new start cycle
  lnl_tb_case tail_case;
  int tail_start = -1;
  bit session_checks = 0;
  bit free_running_checks = 1;
  // Set while the test program holds rst_n low long enough for the core to settle
  bit reset_checks = 0;
  int words_driven = 0;
  int shift_pulses_seen = 0;
  int capture_pulses_seen = 0;
  int loads_checked = 0;
  int rotations_checked = 0;
  int toggles_checked = 0;
  // Chains after the flush, for a testbench whose events.txt gives every error
  bit flush_checks = 0;
  int unsigned partition_count = CHAINS;
  int unsigned partition_length = ROWS;
  // Scan-enable stages built into the partition, set before each session
  int unsigned se_stages = 0;

  // Planted response fault: scan_out of one chain inverted at one unload shift,
  // or at every unload shift of the pattern when fault_shift is negative
  int fault_pattern = -1;
  int fault_chain = 0;
  int fault_shift = 0;
  bit fault_logged = 1;
  int fault_count = 0;
  bit fault_at[int];
  logic [15:0] fault_enable = '0;
  bit fault_active = 0;

  // Every shift pulse of a session that ran to its end must have had its toggle count compared
  function automatic void check_toggle_total(lnl_tb_case the_case);
    if (!the_case.toggles_given || the_case.light) return;
    check_count++;
    if (toggles_checked != the_case.toggle_counts.size()) begin
      fail($sformatf(
           "%0d of %0d shift toggle counts were compared",
           toggles_checked,
           the_case.toggle_counts.size()
           ));
    end
  endfunction

  // Time of clk edge n, counted like the tester's cycle
  function automatic realtime edge_time(int n);
    return last_edge_time + (n - last_edge_cycle) * CLK_PERIOD;
  endfunction

  // Outputs fed by chain 16q + r: r, r + d1(q) and r + d2(q), mod 16
  function automatic logic [15:0] compact_column(int chain);
    int q;
    int r;
    int d1;
    int d2;
    logic [15:0] column;
    q = chain / 16;
    r = chain % 16;
    d1 = q < 13 ? 1 : 2;
    d2 = q < 13 ? q + 2 : q - 9;
    column = '0;
    column[r] ^= 1'b1;
    column[(r+d1)%16] ^= 1'b1;
    column[(r+d2)%16] ^= 1'b1;
    return column;
  endfunction

endpackage
