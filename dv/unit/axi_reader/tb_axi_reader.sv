// Unit testbench of the AXI stream reader. It drives and logs, and the test checks the log.

module tb_axi_reader;
  import lnl_pkg::*;

  localparam int unsigned MAX_SESSIONS = 24;
  localparam int unsigned MAX_FAULTS = 64;
  localparam int unsigned MAX_RESETS = 4;
  localparam int unsigned SCRIPT_CYCLES = 65536;
  localparam int unsigned VIEW = LNL_WINDOW_VIEW;

  typedef enum int {
    FAULT_SLVERR  = 1,
    FAULT_DECERR  = 2,
    FAULT_EXOKAY  = 3,
    FAULT_EARLY   = 4,
    FAULT_MISSING = 5,
    FAULT_STALL   = 6,
    FAULT_HOLD    = 7
  } fault_kind_e;

  typedef struct {
    int unsigned start;
    int unsigned finish;
    int unsigned abort;
    logic [39:0] base;
    int unsigned words;
    int unsigned burst_len;
    int unsigned outstanding;
    int unsigned period;
    int unsigned delay;
    int unsigned drain;
    int unsigned lbist_only;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned gap_percent;
    int unsigned ready_percent;
    int unsigned decode;
  } session_plan_t;

  typedef struct {
    logic [39:0] addr;
    int unsigned kind;
    int unsigned arg;
    logic        fired;
  } fault_t;

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned ready_at;
  } burst_t;

  logic clk = 1'b0;
  logic rst = 1'b1;

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(LNL_AXI_DATA_W),
      .LANES(1)
  ) words ();

  lnl_stream_cfg_t                         cfg;
  lnl_error_e                              session_error;
  logic                                    decoder_starved;
  logic               [  LNL_AXI_ID_W-1:0] arid;
  logic               [LNL_AXI_ADDR_W-1:0] araddr;
  logic               [ LNL_AXI_LEN_W-1:0] arlen;
  logic               [               2:0] arsize;
  logic               [               1:0] arburst;
  logic               [               3:0] arcache;
  logic               [               2:0] arprot;
  logic                                    arvalid;
  logic                                    arready;
  logic               [  LNL_AXI_ID_W-1:0] rid;
  logic               [LNL_AXI_DATA_W-1:0] rdata;
  logic               [               1:0] rresp;
  logic                                    rlast;
  logic                                    rvalid;
  logic                                    rready;
  logic                                    error_valid;
  lnl_error_e                              error_code;
  lnl_reader_status_t                      status;

  lnl_axi_reader dut (
      .clk            (clk),
      .rst            (rst),
      .session        (session),
      .session_error  (session_error),
      .cfg            (cfg),
      .decoder_starved(decoder_starved),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arcache        (arcache),
      .arprot         (arprot),
      .arvalid        (arvalid),
      .arready        (arready),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .words          (words),
      .error_valid    (error_valid),
      .error_code     (error_code),
      .status         (status)
  );

  always #5 clk = !clk;

  // Scenario
  session_plan_t        plans              [ MAX_SESSIONS];
  fault_t               faults             [   MAX_FAULTS];
  int unsigned          reset_at           [   MAX_RESETS];
  int unsigned          reset_len          [   MAX_RESETS];
  logic          [ 7:0] desire_script      [SCRIPT_CYCLES];
  int unsigned          session_count;
  int unsigned          fault_count;
  int unsigned          reset_count;
  int unsigned          run_cycles;
  int unsigned          ready_after;
  int                   log_fd;

  // Testbench state
  int unsigned          cycle;
  int unsigned          current;
  int unsigned          next_plan;
  logic                 in_session;
  int unsigned          start_cycle;
  logic                 window_active;
  int unsigned          window_start;
  int unsigned          window_count;
  int unsigned          next_window_count;
  logic                 next_window_active;
  logic                 ar_pending;
  int unsigned          ar_shown;
  logic                 rst_before;
  logic                 draining_seen;
  burst_t               bursts             [            $];
  burst_t               held;
  logic                 held_valid;
  int unsigned          held_until;
  logic                 showing_held;
  int unsigned          stall_until;
  int unsigned          start_after;
  lnl_error_e           end_code;
  int unsigned          code_at;

  // Next-cycle drive, applied at the rising edge
  logic                 next_rst;
  logic                 next_start;
  logic                 next_ended;
  logic                 next_stop;
  logic                 next_arready;
  logic                 next_rvalid;
  logic          [ 3:0] next_rid;
  logic          [63:0] next_rdata;
  logic          [ 1:0] next_rresp;
  logic                 next_rlast;
  lnl_error_e           next_session_error;

  function automatic logic [63:0] word_data(input logic [39:0] addr);
    logic [63:0] mixed;
    mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mixed ^ {addr[23:0], addr};
  endfunction

  function automatic int fault_at(input logic [39:0] addr, input int unsigned kind);
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].addr == addr && faults[i].kind == kind) return i;
    end
    return -1;
  endfunction

  function automatic logic in_reset_plan(input int unsigned at);
    if (at < 4) return 1'b1;
    for (int i = 0; i < reset_count; i++) begin
      if (at >= reset_at[i] && at < reset_at[i] + reset_len[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic read_scenario(input string path);
    int    fd;
    string key;
    int    code;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open scenario %s", path);
    session_count = 0;
    fault_count = 0;
    reset_count = 0;
    run_cycles = 1000;
    ready_after = 0;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "cycles") begin
        code = $fscanf(fd, "%d", run_cycles);
      end else if (key == "session") begin
        session_plan_t plan;
        code = $fscanf(
            fd,
            "%d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d",
            plan.start,
            plan.finish,
            plan.abort,
            plan.base,
            plan.words,
            plan.burst_len,
            plan.outstanding,
            plan.period,
            plan.delay,
            plan.drain,
            plan.lbist_only,
            plan.latency_min,
            plan.latency_max,
            plan.gap_percent,
            plan.ready_percent,
            plan.decode
        );
        if (code != 16) $fatal(1, "bad session line");
        plans[session_count++] = plan;
      end else if (key == "fault") begin
        fault_t fault;
        code = $fscanf(fd, "%h %d %d", fault.addr, fault.kind, fault.arg);
        if (code != 3) $fatal(1, "bad fault line");
        fault.fired = 1'b0;
        faults[fault_count++] = fault;
      end else if (key == "ready_after") begin
        code = $fscanf(fd, "%d", ready_after);
      end else if (key == "reset") begin
        code = $fscanf(fd, "%d %d", reset_at[reset_count], reset_len[reset_count]);
        reset_count++;
      end else begin
        $fatal(1, "unknown scenario key %s", key);
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("scenario=%s", path)) $fatal(1, "+scenario= is required");
    read_scenario(path);
    for (int i = 0; i < SCRIPT_CYCLES; i++) desire_script[i] = '0;
    if ($value$plusargs("desire=%s", path)) $readmemh(path, desire_script);
    if (!$value$plusargs("log=%s", path)) $fatal(1, "+log= is required");
    log_fd = $fopen(path, "w");
  end

  // Window stand-in. Its count follows the scripted demand of the decoder and
  // grows by 64 when a word moves. In the cycle after a decode error the
  // decoder takes nothing and the window has no room.
  logic [7:0] desire;
  logic       decode_hold;
  assign decode_hold = window_active && plans[current].decode != 0 &&
      cycle == plans[current].decode + 1;
  assign desire = (window_active && !decode_hold && cycle - window_start < SCRIPT_CYCLES) ?
      desire_script[cycle-window_start] : 8'd0;
  assign decoder_starved = !rst && (desire != 0) && (int'(desire) > window_count);
  assign words.room = (window_count <= VIEW && !decode_hold) ? LNL_LANE_CNT_W'(1) : '0;

  // Observe the settled cycle and plan the next one
  always @(negedge clk) begin
    logic moved;
    logic session_end;
    int   consumed;

    // Reset. The AXI outputs and the error are flops, low from the first edge
    // that sees reset, and rready opens again one cycle after it.
    if (rst && words.avail != 0) begin
      $fdisplay(log_fd, "QUIET %0d", cycle);
    end
    if (rst_before && (arvalid || rready || error_valid)) begin
      $fdisplay(log_fd, "QUIET %0d", cycle);
    end
    if (!rst && !rst_before && !rready) begin
      $fdisplay(log_fd, "RREADY %0d", cycle);
    end

    // Address channel
    if (arvalid && !ar_pending) begin
      $fdisplay(log_fd, "ARV %0d %0d %h %0d", cycle, arid, araddr, arlen);
    end
    if (arvalid && arready) begin
      burst_t burst;
      $fdisplay(log_fd, "ARA %0d", cycle);
      burst.id = arid;
      burst.addr = araddr;
      burst.beats = int'(arlen) + 1;
      burst.sent = 0;
      burst.ready_at = cycle +
          $urandom_range(plans[current].latency_max, plans[current].latency_min);
      bursts.push_back(burst);
    end
    ar_pending = arvalid && !arready;
    ar_shown   = ar_pending ? ar_shown + 1 : 0;

    // Data channel: the beat shown this cycle is taken
    if (rvalid && rready) begin
      $fdisplay(log_fd, "R %0d %0d %0d %0d %h", cycle, rid, rresp, rlast, rdata);
    end

    // Window hand-over and errors
    moved = (words.avail != 0) && (words.room != 0);
    if (words.avail > 1) $fdisplay(log_fd, "AVAIL %0d %0d", cycle, words.avail);
    if (moved) $fdisplay(log_fd, "MOVE %0d %h", cycle, words.data[0]);
    if (error_valid) $fdisplay(log_fd, "ERR %0d %0d", cycle, error_code);
    if (decoder_starved) $fdisplay(log_fd, "STARVED %0d", cycle);
    if (status.draining != draining_seen) begin
      $fdisplay(log_fd, "DRAIN %0d %0d", cycle, status.draining);
      draining_seen = status.draining;
    end
    if (!rst) begin
      $fdisplay(log_fd, "STATUS %0d %0d %h", cycle, status.delivered, status.error_addr);
    end
    consumed = (desire != 0 && int'(desire) <= window_count) ? int'(desire) : 0;

    // Session end, with the session controller's ranking of the errors of
    // one error cycle: a registered decode error, then a stream error, then
    // an abort. A final compare loses to any error.
    if (in_session && cycle == start_cycle) next_window_active = 1'b1;
    session_end = 1'b0;
    if (in_session && !rst && cycle > start_cycle) begin
      session_end = 1'b1;
      if (plans[current].decode != 0 && cycle == plans[current].decode + 1) begin
        end_code = LNL_ERR_FRAMING;
      end else if (error_valid) begin
        end_code = error_code;
      end else if (cycle == plans[current].finish) begin
        end_code = (plans[current].abort != 0) ? LNL_ERR_ABORT : LNL_ERR_NONE;
      end else begin
        session_end = 1'b0;
      end
    end
    if (session_end) begin
      $fdisplay(log_fd, "END %0d %0d", cycle, end_code);
      in_session = 1'b0;
      next_window_active = 1'b0;
      next_ended = 1'b1;
      next_stop = (end_code != LNL_ERR_NONE);
      // The code shows two cycles after the error cycle, and the controller
      // takes a start one cycle later after an error than after a compare
      code_at = cycle + 2;
      start_after = cycle + ((end_code != LNL_ERR_NONE) ? 3 : 2);
    end

    // Session error code, cleared at the end of the start cycle
    if (cycle + 1 == code_at && end_code != LNL_ERR_NONE) begin
      next_session_error = end_code;
    end else if (session.start) begin
      next_session_error = LNL_ERR_NONE;
    end

    // Window count
    next_window_count = rst ? 0 : window_count - consumed + (moved ? VIEW : 0);

    // Next start, at the earliest two cycles after a final compare or three
    // after an error, and refused while the reader drains
    next_rst = in_reset_plan(cycle + 1);
    next_start = 1'b0;
    if (next_rst) begin
      in_session = 1'b0;
      next_window_active = 1'b0;
      next_ended = 1'b0;
      next_stop = 1'b0;
      next_session_error = LNL_ERR_NONE;
      code_at = 0;
      start_after = 0;
      bursts.delete();
      held_valid  = 1'b0;
      stall_until = 0;
    end else if (!in_session && !session_end && next_plan < session_count &&
                 cycle + 1 >= plans[next_plan].start && cycle + 1 >= start_after &&
                 !status.draining) begin
      next_start        = 1'b1;
      current           = next_plan;
      next_plan         = next_plan + 1;
      in_session        = 1'b1;
      start_cycle       = cycle + 1;
      next_ended        = 1'b0;
      next_window_count = 0;
      next_stop         = 1'b0;
      $fdisplay(log_fd, "START %0d %0d", cycle + 1, current);
    end

    // Memory: finish the beat taken this cycle, then pick the next one. A
    // held burst leaves the queue, so later bursts with other IDs overtake it,
    // and it returns first once its time is up.
    if (rvalid && rready && showing_held) begin
      held.sent++;
      if (held.sent == held.beats) held_valid = 1'b0;
    end else if (rvalid && rready && bursts.size() != 0) begin
      bursts[0].sent++;
      if (bursts[0].sent == bursts[0].beats || rlast) begin
        void'(bursts.pop_front());
      end
    end
    if (ready_after != 0) begin
      next_arready = !next_rst && (ar_shown >= ready_after);
    end else begin
      next_arready = !next_rst && ($urandom_range(99) < plans[current].ready_percent);
    end
    next_rvalid = 1'b0;
    next_rid = '0;
    next_rdata = '0;
    next_rresp = '0;
    next_rlast = 1'b0;
    showing_held = 1'b0;
    if (!next_rst && held_valid && held_until <= cycle + 1) begin
      logic [39:0] addr;
      addr         = held.addr + 40'(8 * held.sent);
      showing_held = 1'b1;
      next_rvalid  = 1'b1;
      next_rid     = held.id;
      next_rdata   = word_data(addr);
      next_rlast   = (held.sent + 1 == held.beats);
    end else if (!next_rst && bursts.size() != 0 && bursts[0].ready_at <= cycle + 1 &&
                 stall_until <= cycle + 1 && $urandom_range(
            99
        ) >= plans[current].gap_percent) begin
      logic [39:0] addr;
      int          index;
      int          hold;
      addr  = bursts[0].addr + 40'(8 * bursts[0].sent);
      index = fault_at(addr, FAULT_STALL);
      hold  = fault_at(addr, FAULT_HOLD);
      if (index >= 0 && !faults[index].fired) begin
        faults[index].fired = 1'b1;
        stall_until = cycle + 1 + faults[index].arg;
      end else if (hold >= 0 && !faults[hold].fired && !held_valid) begin
        faults[hold].fired = 1'b1;
        held = bursts.pop_front();
        held_valid = 1'b1;
        held_until = cycle + 1 + faults[hold].arg;
      end else begin
        next_rvalid = 1'b1;
        next_rid    = bursts[0].id;
        next_rdata  = word_data(addr);
        next_rlast  = (bursts[0].sent + 1 == bursts[0].beats);
        if (fault_at(addr, FAULT_SLVERR) >= 0) next_rresp = LNL_AXI_RESP_SLVERR;
        if (fault_at(addr, FAULT_DECERR) >= 0) next_rresp = LNL_AXI_RESP_DECERR;
        if (fault_at(addr, FAULT_EXOKAY) >= 0) next_rresp = LNL_AXI_RESP_EXOKAY;
        if (fault_at(addr, FAULT_EARLY) >= 0) next_rlast = 1'b1;
        if (fault_at(addr, FAULT_MISSING) >= 0) next_rlast = 1'b0;
      end
    end

    if (cycle >= run_cycles) begin
      $fdisplay(log_fd, "DONE %0d", cycle);
      $fclose(log_fd);
      $display("TEST PASSED");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle         <= cycle + 1;
    rst_before    <= rst;
    window_count  <= next_window_count;
    window_active <= next_window_active;
    if (session.start) window_start <= cycle;
    rst                <= next_rst;
    session.start      <= next_start;
    session.ended      <= next_ended;
    session.stop       <= next_stop;
    session_error      <= next_session_error;
    session.lbist_only <= plans[current].lbist_only != 0;
    cfg.base           <= plans[current].base;
    cfg.words          <= plans[current].words;
    cfg.burst_len      <= 6'(plans[current].burst_len);
    cfg.outstanding    <= 4'(plans[current].outstanding);
    cfg.period         <= 8'(plans[current].period);
    cfg.start_delay    <= 16'(plans[current].delay);
    cfg.drain_limit    <= 16'(plans[current].drain);
    arready            <= next_arready;
    rvalid             <= next_rvalid;
    rid                <= next_rid;
    rdata              <= next_rdata;
    rresp              <= next_rresp;
    rlast              <= next_rlast;
  end

  initial begin
    cycle = 0;
    current = 0;
    next_plan = 0;
    in_session = 1'b0;
    start_cycle = 0;
    window_count = 0;
    next_window_count = 0;
    window_active = 1'b0;
    next_window_active = 1'b0;
    window_start = 0;
    ar_pending = 1'b0;
    ar_shown = 0;
    rst_before = 1'b1;
    draining_seen = 1'b0;
    stall_until = 0;
    held_valid = 1'b0;
    held_until = 0;
    showing_held = 1'b0;
    start_after = 0;
    end_code = LNL_ERR_NONE;
    code_at = 0;
    next_rst = 1'b1;
    next_start = 1'b0;
    next_ended = 1'b0;
    next_stop = 1'b0;
    next_arready = 1'b0;
    next_rvalid = 1'b0;
    next_rid = '0;
    next_rdata = '0;
    next_rresp = '0;
    next_rlast = 1'b0;
    next_session_error = LNL_ERR_NONE;
    session.phase = '0;
    session.armed = 1'b0;
    session.running = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_geometry = '0;
  end

endmodule
