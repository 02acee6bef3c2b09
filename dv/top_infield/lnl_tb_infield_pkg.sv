// Case data and shared state of the in-field testbench.
package lnl_tb_infield_pkg;

  import lnl_tb_pkg::*;

  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned PREFETCH_WORDS = 32;
  localparam int unsigned BURST_BOUNDARY = 4096;
  localparam int unsigned TAGS = 16;

  typedef enum int {
    FAULT_NONE,
    FAULT_SLVERR,
    FAULT_DECERR,
    FAULT_EXOKAY,
    FAULT_EARLY_RLAST,
    FAULT_MISSING_RLAST,
    FAULT_LOST
  } fault_e;

  function automatic fault_e fault_kind(string name);
    case (name)
      "slverr": return FAULT_SLVERR;
      "decerr": return FAULT_DECERR;
      "exokay": return FAULT_EXOKAY;
      "early_rlast": return FAULT_EARLY_RLAST;
      "missing_rlast": return FAULT_MISSING_RLAST;
      "lost": return FAULT_LOST;
      default: $fatal(1, "TEST FAILED: unknown memory fault %s", name);
    endcase
    return FAULT_NONE;
  endfunction

  // One in-field session: the tester-build case files plus the stream
  // settings, the memory image and the expected session outcome
  class lnl_tb_infield_case extends lnl_tb_case;
    string start_kind = "sm";
    longint unsigned base = 0;
    int words = 0;
    int burst_len = 16;
    int outstanding = 4;
    int period = 16;
    int delay = 64;
    int drain = 1024;
    bit lbist_only = 0;
    bit activate_late = 0;
    fault_e faults[int];
    int deliver_cycles[$];
    int word_delivered_at[int];
    logic [63:0] memory[int];
    int done_cycle = 0;
    int end_of_session = 0;
    int error_code = 0;
    bit expect_pass = 0;
    bit expect_fail = 0;
    longint unsigned cycles = 0;
    int pulses = 0;
    int abort_cycle = -1;
    logic [4:0] irq_enable = '0;
    logic [4:0] irq_status = '0;
    // IRQ_STATUS after the clear that follows the final checks, when the case gives it
    bit irq_after_clear_given = 1'b0;
    logic [4:0] irq_after_clear = '0;
    logic [4:0] irq_after_clear_mask = '0;
    // Refused writes of the stream registers and their read-back, for a session or a drain
    reg_op_t lock_ops[$];

    function new(string directory);
      super.new(directory);
    endfunction

    local function void read_settings();
      int fd;
      string line;
      string key;
      string text;
      int value;
      int second;
      longint unsigned wide;
      fd = $fopen({directory, "/infield.txt"}, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s/infield.txt", directory);
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", key) != 1 || key[0] == "#") continue;
        case (key)
          "start": void'($sscanf(line, "%s %s", key, start_kind));
          "base": void'($sscanf(line, "%s %h", key, base));
          "words": void'($sscanf(line, "%s %d", key, words));
          "burst": void'($sscanf(line, "%s %d %d", key, burst_len, outstanding));
          "timing": void'($sscanf(line, "%s %d %d", key, period, delay));
          "drain": void'($sscanf(line, "%s %d", key, drain));
          "lbist_only": void'($sscanf(line, "%s %d", key, lbist_only));
          "activate_late": void'($sscanf(line, "%s %d", key, activate_late));
          "light": void'($sscanf(line, "%s %d", key, light));
          "fault": begin
            void'($sscanf(line, "%s %d %s", key, value, text));
            faults[value] = fault_kind(text);
          end
          "deliver": begin
            void'($sscanf(line, "%s %d", key, value));
            word_delivered_at[value] = deliver_cycles.size();
            deliver_cycles.push_back(value);
          end
          "done": void'($sscanf(line, "%s %d", key, done_cycle));
          "end_of_session": void'($sscanf(line, "%s %d", key, end_of_session));
          "error": void'($sscanf(line, "%s %d", key, error_code));
          "pass": void'($sscanf(line, "%s %d", key, expect_pass));
          "fail": void'($sscanf(line, "%s %d", key, expect_fail));
          "cycles": begin
            void'($sscanf(line, "%s %d", key, wide));
            cycles = wide;
          end
          "pulses": void'($sscanf(line, "%s %d", key, pulses));
          "abort": void'($sscanf(line, "%s %d", key, abort_cycle));
          "irq": begin
            void'($sscanf(line, "%s %h %h", key, value, second));
            irq_enable = 5'(value);
            irq_status = 5'(second);
          end
          "irq_after_clear": begin
            void'($sscanf(line, "%s %h %h", key, value, second));
            irq_after_clear = 5'(value);
            irq_after_clear_mask = 5'(second);
            irq_after_clear_given = 1'b1;
          end
          default: $fatal(1, "TEST FAILED: bad line in infield.txt: %s", line);
        endcase
      end
      $fclose(fd);
    endfunction

    local function void read_memory();
      int fd;
      int word;
      logic [63:0] data;
      fd = $fopen({directory, "/memory.txt"}, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s/memory.txt", directory);
      while ($fscanf(
          fd, "%d %h", word, data
      ) == 2) begin
        memory[word] = data;
      end
      $fclose(fd);
    endfunction

    function void read();
      super.read();
      read_settings();
      read_memory();
      read_ops("locks.txt", lock_ops);
      $display(
          "in-field: %0d words at 0x%0h, burst %0d x %0d, P %0d, D %0d, %0d faults, done S+%0d",
          words, base, burst_len, outstanding, period, delay, faults.size(), done_cycle);
    endfunction

    // Beats of the burst that starts at a word: burst length, words left, 4 KB boundary
    function int burst_beats(int word);
      longint unsigned address;
      int to_boundary;
      int beats;
      address = base + longint'(WORD_BYTES) * word;
      to_boundary = int'((BURST_BOUNDARY - address % BURST_BOUNDARY) / WORD_BYTES);
      beats = burst_len;
      if (words - word < beats) beats = words - word;
      if (to_boundary < beats) beats = to_boundary;
      return beats;
    endfunction

    // Words delivered up to and including a cycle counted from S
    function int delivered_by(int offset);
      int count;
      count = 0;
      foreach (deliver_cycles[n]) if (deliver_cycles[n] <= offset) count++;
      return count;
    endfunction
  endclass

  lnl_tb_infield_case active_infield;

  // Session bookkeeping between the test program, memory and safety manager
  int session_number = 0;
  int session_tag[int];
  bit sm_checks = 0;
  // Held beats come back in this cycle, or from the next start when it is
  // STALE_AT_NEXT_START
  localparam int STALE_AT_NEXT_START = -2;
  int stale_release_cycle = -1;
  // Cycle in which the last session ended, for a request still raised after it
  int previous_end_cycle = -1;
  int sm_pulse_cycles[$];
  int irq_cleared_from = -1;

  // Reader state seen by the memory, for the drain checks
  int outstanding_beats = 0;
  int last_return_cycle = -1;
  bit request_pending = 0;

  // Set by a test that requires the APB and AXI outputs to change only at clk edges
  bit flop_output_checks = 0;

  // Forgotten beats owed on the tag that the next start would take, at the
  // start of the cycle, and the last cycle in which a dropped beat brought a
  // tag's count to zero
  int next_tag_forgotten = 0;
  int forgotten_cleared_cycle = -1;

endpackage
