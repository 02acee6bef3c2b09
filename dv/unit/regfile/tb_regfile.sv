// Register file testbench: register map, refusals, locking, strobes, profile
// forwarding and, in the in-field build, the stream and interrupt registers.
// With +fail_log it runs only the failure log register checks, on a failure log
// instance.
`timescale 1ns / 1ps
module tb_regfile #(
    parameter bit INFIELD = 1'b0
);
  import lnl_pkg::*;

  localparam time CLK_HALF = 1.5ns;

  // VERSION of release 1.4 in the register map
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;

  // LBIST fields: the hold rate k in 29:28, and bits 23 and 30 unused
  localparam logic [31:0] LBIST_MASK = 32'hBF7F_FFFF;
  localparam logic [31:0] LBIST_UNUSED = 32'h4080_0000;

  // Test-point registers in the register map
  localparam logic [11:0] TP_TABLE = 12'h068;
  localparam logic [11:0] TP_CTRL = 12'h070;
  localparam logic [11:0] TP_STATUS = 12'h071;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   errors = 0;

  always #(CLK_HALF) clk = !clk;

  lnl_reg_if bus ();
  lnl_profile_cfg_if prof_cfg ();
  lnl_cfg_t           cfg;
  lnl_status_t        status;
  lnl_status_t        dut_status;
  logic               start_req;
  logic               abort_req;
  logic               clear_req;
  logic               fail_log_pop;
  lnl_stream_cfg_t    stream_cfg;
  lnl_reader_status_t reader_status;
  logic               start_pin;
  logic               start_allowed;
  logic               irq;

  lnl_regfile #(
      .INFIELD(INFIELD)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .bus          (bus),
      .prof_cfg     (prof_cfg),
      .cfg          (cfg),
      .status       (dut_status),
      .stream_cfg   (stream_cfg),
      .reader_status(reader_status),
      .start_pin    (start_pin),
      .start_allowed(start_allowed),
      .start_req    (start_req),
      .abort_req    (abort_req),
      .clear_req    (clear_req),
      .fail_log_pop (fail_log_pop),
      .irq          (irq)
  );

  // Failure log. With +fail_log the register file reads the log's own
  // fields, and otherwise the stand-in status.
  logic                                     log_attached = 1'b0;
  logic                                     log_push = 1'b0;
  lnl_fail_entry_t                          log_entry = '0;
  logic                                     log_clear = 1'b0;
  logic                                     log_valid;
  lnl_fail_entry_t                          log_head;
  logic            [LNL_FAIL_LOG_CNT_W-1:0] log_count;
  logic                                     log_overflow;
  logic            [                  15:0] log_dropped;

  lnl_fail_log u_fail_log (
      .clk       (clk),
      .rst       (rst),
      .clear     (log_clear),
      .push      (log_push),
      .push_entry(log_entry),
      .pop       (fail_log_pop),
      .valid     (log_valid),
      .head      (log_head),
      .count     (log_count),
      .overflow  (log_overflow),
      .dropped   (log_dropped)
  );

  always_comb begin
    dut_status = status;
    if (log_attached) begin
      dut_status.fail_log_valid = log_valid;
      dut_status.fail_log_head = log_head;
      dut_status.fail_log_count = log_count;
      dut_status.fail_log_overflow = log_overflow;
      dut_status.fail_log_dropped = log_dropped;
    end
  end

  // Profile tables stand-in
  logic [31:0] shadow_mem           [256];
  int          prof_writes = 0;
  int          prof_commits = 0;
  int          prof_activates = 0;
  logic        accept_writes = 1'b1;
  logic [11:0] last_prof_addr;
  logic [31:0] last_prof_data;

  assign prof_cfg.accepted = accept_writes && (prof_cfg.shadow_state == LNL_SHADOW_EMPTY);
  assign prof_cfg.rdata = shadow_mem[prof_cfg.addr[7:0]];

  always_ff @(posedge clk) begin
    if (!rst && prof_cfg.write) begin
      shadow_mem[prof_cfg.addr[7:0]] <= prof_cfg.wdata;
      last_prof_addr <= prof_cfg.addr;
      last_prof_data <= prof_cfg.wdata;
      prof_writes <= prof_writes + 1;
    end
    if (!rst && prof_cfg.commit) prof_commits <= prof_commits + 1;
    if (!rst && prof_cfg.activate) prof_activates <= prof_activates + 1;
  end

  // Strobe counters
  int starts = 0;
  int aborts = 0;
  int clears = 0;
  int pops = 0;
  always_ff @(posedge clk) begin
    if (!rst && start_req) starts <= starts + 1;
    if (!rst && abort_req) aborts <= aborts + 1;
    if (!rst && clear_req) clears <= clears + 1;
    if (!rst && fail_log_pop) pops <= pops + 1;
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      $display("ERROR %s: got 0x%0h, expected 0x%0h", what, got, want);
      errors++;
    end
  endtask

  // Between requests the bus carries random values, which the register file
  // must ignore
  task automatic idle_bus();
    bus.req    = 1'b0;
    bus.write  = 1'($urandom);
    bus.addr   = 12'($urandom);
    bus.wdata  = $urandom;
    bus.refuse = 1'($urandom);
  endtask

  // Interrupt model state
  logic [ 4:0] model_status = '0;
  logic [ 4:0] model_enable = '0;
  logic        model_irq = 1'b0;
  logic [ 4:0] clear_in_ack = '0;
  logic        enable_in_ack = 1'b0;
  logic [ 4:0] enable_data = '0;
  logic        done_prev = 1'b0;
  logic        fail_prev = 1'b0;
  logic        start_in_ack = 1'b0;
  logic [31:0] lbist_model = '0;
  int          irq_checks = 0;
  // Register values written by the test, by address
  logic [31:0] values                  [int];

  // The start pin in the request cycle, and the interrupt model in that cycle
  bit          pin_with_request = 1'b0;
  logic [ 4:0] irq_status_at_request;
  logic [ 4:0] irq_enable_at_request;

  // Set to send the next requests with the refuse bit
  logic        refuse_request = 1'b0;

  // One request, with its write bit, address and data held from the cycle
  // before req as the hosts hold them; ack must come exactly one cycle later
  task automatic access (input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic error, output logic [31:0] rdata);
    @(negedge clk);
    check("ack before request", bus.ack, 1'b0);
    bus.write = write;
    bus.addr  = addr;
    bus.wdata = wdata;
    @(negedge clk);
    bus.req = 1'b1;
    bus.refuse = refuse_request;
    start_pin = pin_with_request;
    irq_status_at_request = model_status;
    irq_enable_at_request = model_enable;
    @(negedge clk);
    idle_bus();
    start_pin = 1'b0;
    check($sformatf("ack of %s 0x%03h", write ? "write" : "read", addr), bus.ack, 1'b1);
    error = bus.error;
    rdata = bus.rdata;
    @(negedge clk);
    check("ack is a pulse", bus.ack, 1'b0);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic        error;
    logic [31:0] rdata;
    access (1'b1, addr, data, error, rdata);
    check($sformatf("write 0x%03h accepted", addr), error, 1'b0);
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data);
    logic        error;
    logic [31:0] rdata;
    access (1'b1, addr, data, error, rdata);
    check($sformatf("write 0x%03h refused", addr), error, 1'b1);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    logic        error;
    logic [31:0] rdata;
    access (1'b0, addr, '0, error, rdata);
    check($sformatf("read 0x%03h error", addr), error, 1'b0);
    check($sformatf("read 0x%03h data", addr), rdata, want);
  endtask

  // A request with the refuse bit: an error, zero read data, and no register,
  // profile write or strobe changes
  task automatic refused_request(input logic write, input logic [11:0] addr,
                                 input logic [31:0] data);
    logic                   error;
    logic            [31:0] rdata;
    lnl_cfg_t               cfg_before;
    lnl_stream_cfg_t        stream_before;
    int                     counts_before [7];
    cfg_before = cfg;
    stream_before = stream_cfg;
    counts_before = '{starts, aborts, clears, pops, prof_writes, prof_commits, prof_activates};
    refuse_request = 1'b1;
    access (write, addr, data, error, rdata);
    refuse_request = 1'b0;
    @(negedge clk);
    check($sformatf("refused %s 0x%03h error", write ? "write" : "read", addr), error, 1'b1);
    check($sformatf("refused %s 0x%03h data", write ? "write" : "read", addr), rdata, 32'h0);
    if (cfg !== cfg_before || stream_cfg !== stream_before) begin
      $display("ERROR refused write 0x%03h changed the configuration", addr);
      errors++;
    end
    check($sformatf("strobes after refused 0x%03h", addr), {
          8'(starts),
          8'(aborts),
          8'(clears),
          8'(pops),
          8'(prof_writes),
          8'(prof_commits),
          8'(prof_activates)
          }, {
          8'(counts_before[0]),
          8'(counts_before[1]),
          8'(counts_before[2]),
          8'(counts_before[3]),
          8'(counts_before[4]),
          8'(counts_before[5]),
          8'(counts_before[6])
          });
  endtask

  task automatic read_refused(input logic [11:0] addr);
    logic        error;
    logic [31:0] rdata;
    access (1'b0, addr, '0, error, rdata);
    check($sformatf("read 0x%03h unmapped", addr), error, 1'b1);
  endtask

  // Interrupt register read, against a fixed value or against the model in the
  // request cycle
  task automatic irq_read(input logic [11:0] addr, input logic [31:0] want,
                          input bit from_model = 1'b0);
    logic        error;
    logic [31:0] rdata;
    access (1'b0, addr, '0, error, rdata);
    if (from_model) begin
      want = 32'((addr == LNL_REG_IRQ_STATUS) ? irq_status_at_request : irq_enable_at_request);
    end else begin
      check($sformatf("model of 0x%03h", addr),
            32'((addr == LNL_REG_IRQ_STATUS) ? irq_status_at_request : irq_enable_at_request),
            want);
    end
    check($sformatf("read 0x%03h error", addr), error, 1'b0);
    check($sformatf("read 0x%03h data", addr), rdata, want);
  endtask

  // IRQ_STATUS clear of the done bit, with done rising in the request cycle or
  // in the ack cycle
  task automatic irq_clear_with_done(input bit in_ack);
    status.done = 1'b0;
    @(negedge clk);
    bus.write = 1'b1;
    bus.addr  = LNL_REG_IRQ_STATUS;
    bus.wdata = 32'h1;
    @(negedge clk);
    bus.req    = 1'b1;
    bus.refuse = 1'b0;
    if (!in_ack) status.done = 1'b1;
    @(negedge clk);
    idle_bus();
    check("IRQ_STATUS write ack", bus.ack, 1'b1);
    check("IRQ_STATUS write error", bus.error, 1'b0);
    status.done = 1'b1;
    @(negedge clk);
  endtask

  // Random source events on every negative edge
  bit irq_noise = 1'b0;
  always @(negedge clk) begin
    if (irq_noise) begin
      if ($urandom_range(7, 0) == 0) status.done = !status.done;
      if ($urandom_range(7, 0) == 0) status.fail = !status.fail;
      if ($urandom_range(3, 0) == 0) status.error = lnl_error_e'($urandom_range(6, 0));
      if ($urandom_range(9, 0) == 0) status.fail_log_valid = !status.fail_log_valid;
      if ($urandom_range(15, 0) == 0) status.fail_log_overflow = !status.fail_log_overflow;
    end
  end

  // Register lists from the register map
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_t;

  reg_t rw_regs[$];
  logic [11:0] ro_regs[$];
  logic [11:0] unmapped[$];

  function automatic logic [31:0] random_desc();
    logic [ 1:0] perm  [4];
    logic [31:0] value;
    perm = '{2'd0, 2'd1, 2'd2, 2'd3};
    for (int i = 3; i > 0; i--) begin
      int j;
      logic [1:0] t;
      j = $urandom_range(i, 0);
      t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    value = '0;
    value[0] = $urandom_range(1, 0);
    value[4:1] = 4'($urandom_range(15, 1));
    value[12:5] = 8'($urandom);
    for (int i = 0; i < 4; i++) value[13+2*i+:2] = perm[i];
    value[24:21] = 4'($urandom);
    return value;
  endfunction

  function automatic logic [31:0] random_value(input logic [11:0] addr, input logic [31:0] mask);
    if (addr == LNL_REG_SE_TIMING) begin
      return {
        13'd0,
        3'($urandom_range(4, 0)),
        1'b0,
        7'($urandom_range(64, 4)),
        1'b0,
        7'($urandom_range(64, 4))
      };
    end else if (addr == LNL_REG_STREAM_BURST) begin
      return {20'd0, 4'($urandom_range(8, 1)), 2'd0, 6'($urandom_range(LNL_BURST_MAX, 1))};
    end else if (addr == LNL_REG_STREAM_TIMING) begin
      return {16'($urandom_range(65535, 1)), 8'd0, 8'($urandom_range(255, 1))};
    end else if (addr >= LNL_REG_DESC && addr < LNL_REG_DESC + 16) begin
      return random_desc();
    end else if (addr == TP_CTRL) begin
      return 32'($urandom_range(8, 1));
    end
    return $urandom & mask;
  endfunction

  // The value a register holds after an accepted write of data. TP_CTRL takes
  // 1 for a field of 0 and 8 for a field above 8.
  function automatic logic [31:0] written_value(input logic [11:0] addr, input logic [31:0] data,
                                                input logic [31:0] mask);
    if (addr == TP_CTRL) begin
      if (data[3:0] == 0) return 32'd1;
      if (data[3:0] > 8) return 32'd8;
      return 32'(data[3:0]);
    end
    return data & mask;
  endfunction

  // TP_STATUS from its fields: 15:0 enables, 18:16 entry, 19 stream
  function automatic logic [31:0] tp_status_word(input logic stream, input logic [2:0] entry,
                                                 input logic [15:0] enables);
    return {12'd0, stream, entry, enables};
  endfunction

  task automatic set_status_idle();
    status = '0;
    reader_status = '0;
  endtask

  function automatic logic write_valid(input logic [11:0] addr, input logic [31:0] data);
    if (addr == LNL_REG_SE_TIMING) begin
      return (data[6:0] >= 4) && (data[6:0] <= 64) && (data[14:8] >= 4) && (data[14:8] <= 64)
          && (data[18:16] <= 4);
    end else if (addr >= LNL_REG_DESC && addr < LNL_REG_DESC + 16) begin
      logic [3:0] seen;
      seen = '0;
      for (int d = 0; d < 4; d++) seen[data[13+2*d+:2]] = 1'b1;
      return (data[4:1] != 0) && (seen == 4'hF);
    end else if (addr == LNL_REG_STREAM_BURST) begin
      return (data[5:0] >= 1) && (data[5:0] <= LNL_BURST_MAX) && (data[11:8] >= 1)
          && (data[11:8] <= 8);
    end else if (addr == LNL_REG_STREAM_TIMING) begin
      return (data[7:0] != 0) && (data[31:16] != 0);
    end
    return 1'b1;
  endfunction

  function automatic logic stream_reg(input logic [11:0] addr);
    return INFIELD && (addr >= LNL_REG_STREAM_BASE_LO) && (addr <= LNL_REG_STREAM_DRAIN);
  endfunction

  // Failure log entries pushed and not yet popped, oldest first
  localparam int LOG_DEPTH = 16;
  lnl_fail_entry_t logged[$];

  // FAIL_LOG0 and FAIL_LOG1 of an entry at the head of the log
  function automatic logic [31:0] fail_log0_word(input lnl_fail_entry_t entry);
    return {1'b1, 5'd0, 10'(entry.slice), 16'(entry.mismatch)};
  endfunction

  function automatic logic [31:0] fail_log1_word(input lnl_fail_entry_t entry);
    return {11'd0, entry.diagnose, 4'(entry.pass), entry.pattern};
  endfunction

  // Random entries, one per cycle. Pushes into a full log are dropped.
  task automatic log_entries(input int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      log_entry = lnl_fail_entry_t'({$urandom, $urandom});
      log_push  = 1'b1;
      if (logged.size() < LOG_DEPTH) logged.push_back(log_entry);
    end
    @(negedge clk);
    log_push = 1'b0;
  endtask

  // Each entry read at the head and popped with CTRL bit 3
  task automatic pop_every_entry();
    while (logged.size() != 0) begin
      lnl_fail_entry_t entry;
      entry = logged.pop_front();
      read_expect(LNL_REG_FAIL_LOG0, fail_log0_word(entry));
      read_expect(LNL_REG_FAIL_LOG1, fail_log1_word(entry));
      write_ok(LNL_REG_CTRL, 32'h8);
    end
  endtask

  task automatic log_reads_zero(input string when);
    logic        error;
    logic [31:0] rdata;
    for (int k = 0; k < 2; k++) begin
      access (1'b0, LNL_REG_FAIL_LOG0 + 12'(k), '0, error, rdata);
      check($sformatf("FAIL_LOG%0d error %s", k, when), error, 1'b0);
      check($sformatf("FAIL_LOG%0d %s", k, when), rdata, 32'h0);
    end
  endtask

  task automatic log_entry_count(input string when, input int want);
    logic        error;
    logic [31:0] rdata;
    access (1'b0, LNL_REG_FAIL_LOG_STATUS, '0, error, rdata);
    check($sformatf("FAIL_LOG_STATUS entries %s", when), rdata[4:0], want);
  endtask

  // FAIL_LOG0 and FAIL_LOG1 read zero while the log holds no entry: after a
  // core reset from random storage, after every entry is popped, after a
  // clear and after a reset with entries logged
  task automatic fail_log_empty();
    repeat (2) @(negedge clk);
    rst = 1'b0;
    log_reads_zero("after reset");
    read_expect(LNL_REG_FAIL_LOG_STATUS, 32'h0);

    log_entries(LOG_DEPTH + 2);
    read_expect(LNL_REG_FAIL_LOG_STATUS, 32'h0002_0110);
    pop_every_entry();
    log_reads_zero("after every entry is popped");
    log_entry_count("after every entry is popped", 0);
    write_ok(LNL_REG_CTRL, 32'h8);
    log_reads_zero("after a pop of the empty log");

    // The read pointer stops away from the first slot
    for (int round = 0; round < 4; round++) begin
      log_entries($urandom_range(LOG_DEPTH - 1, 1));
      pop_every_entry();
      log_reads_zero($sformatf("after every entry of round %0d is popped", round));
      log_entry_count($sformatf("after round %0d", round), 0);
    end

    // A session start clears the log
    log_entries(5);
    @(negedge clk);
    log_clear = 1'b1;
    @(negedge clk);
    log_clear = 1'b0;
    logged.delete();
    log_reads_zero("after a clear");
    log_entry_count("after a clear", 0);

    log_entries(7);
    @(negedge clk);
    rst = 1'b1;
    repeat (2) @(negedge clk);
    rst = 1'b0;
    logged.delete();
    log_reads_zero("after a reset with entries logged");
    read_expect(LNL_REG_FAIL_LOG_STATUS, 32'h0);
  endtask

  task automatic finish_test();
    repeat (4) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  // Interrupt model. A source bit is set at the end of every cycle in which its
  // event holds; an IRQ_STATUS write of one clears it at the end of the ack
  // cycle unless the event holds there; irq follows IRQ_STATUS AND IRQ_ENABLE
  // one cycle later. IRQ_ENABLE takes its value at the end of the ack cycle.
  always @(posedge clk) begin
    logic [4:0] events;
    logic       done_rise;
    logic       rule_allows;
    if (rst) begin
      model_status  = '0;
      model_enable  = '0;
      model_irq     = 1'b0;
      clear_in_ack  = '0;
      enable_in_ack = 1'b0;
      done_prev     = 1'b0;
      fail_prev     = 1'b0;
      start_in_ack  = 1'b0;
      lbist_model   = '0;
    end else begin
      // start_allowed is the same rule as CTRL.start, and low in the ack
      // cycle of an accepted CTRL.start
      rule_allows = !status.armed && !status.running && !start_in_ack
          && !reader_status.draining && prof_cfg.active_valid
          && (!lbist_model[31] || lbist_model[15:0] != 0);
      if (start_allowed !== rule_allows) begin
        $display("ERROR start_allowed %b at %0t", start_allowed, $time);
        errors++;
      end
      if (bus.req && bus.write && !bus.refuse && bus.addr == LNL_REG_LBIST && !status.armed
          && !status.running && !(start_pin && rule_allows) && !start_in_ack) begin
        lbist_model = bus.wdata;
      end
      start_in_ack = bus.req && bus.write && !bus.refuse && bus.addr == LNL_REG_CTRL
          && bus.wdata[0] && rule_allows && !start_pin;
      done_rise = status.done && !done_prev;
      events = {
        dut_status.fail_log_overflow,
        dut_status.fail_log_valid,
        done_rise && (status.error != LNL_ERR_NONE),
        status.fail && !fail_prev,
        done_rise
      };
      if (!INFIELD) events = '0;
      model_irq = |(model_status & model_enable);
      model_status = (model_status & ~clear_in_ack) | events;
      if (enable_in_ack) model_enable = enable_data;
      clear_in_ack = (INFIELD && bus.req && bus.write && !bus.refuse
          && bus.addr == LNL_REG_IRQ_STATUS) ? bus.wdata[4:0] : '0;
      enable_in_ack = INFIELD && bus.req && bus.write && !bus.refuse
          && bus.addr == LNL_REG_IRQ_ENABLE;
      enable_data = bus.wdata[4:0];
      done_prev = status.done;
      fail_prev = status.fail;
      #0.1;
      if (irq !== model_irq) begin
        $display("ERROR irq %b, expected %b at %0t", irq, model_irq, $time);
        errors++;
      end
      irq_checks++;
    end
  end

  initial begin
    logic        error;
    logic [31:0] rdata;
    logic [31:0] shadow[int];

    void'($urandom(7));
    idle_bus();
    set_status_idle();
    prof_cfg.shadow_state  = LNL_SHADOW_EMPTY;
    prof_cfg.active_bank   = 1'b0;
    prof_cfg.active_valid  = 1'b0;
    prof_cfg.commit_error  = 1'b0;
    prof_cfg.commit_reason = '0;
    for (int i = 0; i < 256; i++) shadow_mem[i] = 32'h5A00_0000 | i;

    values[LNL_REG_LBIST] = '0;
    start_pin = 1'b0;
    rw_regs.push_back('{LNL_REG_LBIST, LBIST_MASK, 32'h0});
    rw_regs.push_back('{LNL_REG_SE_TIMING, 32'h0007_7F7F, 32'h0000_0404});
    rw_regs.push_back('{LNL_REG_WATCHDOG, 32'hFFFF_FFFF, 32'h0});
    for (int a = 'h00C; a <= 'h013; a++) rw_regs.push_back('{12'(a), 32'hFFFF_FFFF, 32'h0});
    for (int a = 'h018; a <= 'h01F; a++) rw_regs.push_back('{12'(a), 32'hFFFF_FFFF, 32'h0});
    for (int a = 'h060; a <= 'h067; a++) rw_regs.push_back('{12'(a), 32'hFFFF_FFFF, 32'h0});
    for (int a = 'h020; a <= 'h02F; a++) rw_regs.push_back('{12'(a), 32'h01FF_FFFF, 32'h001C_801E});
    for (int a = 'h068; a <= 'h06F; a++) rw_regs.push_back('{12'(a), 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{TP_CTRL, 32'h0000_000F, 32'h0000_0001});
    if (INFIELD) begin
      rw_regs.push_back('{LNL_REG_STREAM_BASE_LO, 32'hFFFF_FFF8, 32'h0});
      rw_regs.push_back('{LNL_REG_STREAM_BASE_HI, 32'h0000_00FF, 32'h0});
      rw_regs.push_back('{LNL_REG_STREAM_WORDS, 32'hFFFF_FFFF, 32'h0});
      rw_regs.push_back('{LNL_REG_STREAM_BURST, 32'h0000_0F3F, 32'h0000_0410});
      rw_regs.push_back('{LNL_REG_STREAM_TIMING, 32'hFFFF_00FF, 32'h0040_0010});
      rw_regs.push_back('{LNL_REG_STREAM_DRAIN, 32'h0000_FFFF, 32'h0000_0400});
    end
    ro_regs = '{
        12'h000,
        12'h002,
        12'h004,
        12'h005,
        12'h006,
        12'h007,
        12'h00B,
        12'h014,
        12'h015,
        12'h016,
        12'h017,
        12'h030,
        12'h031,
        12'h032,
        12'h03F,
        12'h041,
        12'h071
    };
    if (INFIELD) begin
      ro_regs.push_back(LNL_REG_STREAM_STATUS);
      ro_regs.push_back(LNL_REG_BUS_ERROR_LO);
      ro_regs.push_back(LNL_REG_BUS_ERROR_HI);
    end
    unmapped = '{
        12'h003,
        12'h033,
        12'h03E,
        12'h042,
        12'h07F,
        12'h084,
        12'h087,
        12'h092,
        12'h097,
        12'h09C,
        12'h09F,
        12'h0A8,
        12'h0FF,
        12'h100,
        12'h800,
        12'hFFF,
        12'h04F,
        12'h059,
        12'h05A,
        12'h05B,
        12'h05E,
        12'h05F,
        12'h072,
        12'h077,
        12'h07E
    };
    if (!INFIELD) begin
      for (int a = 'h050; a <= 'h058; a++) unmapped.push_back(12'(a));
      unmapped.push_back(LNL_REG_IRQ_ENABLE);
      unmapped.push_back(LNL_REG_IRQ_STATUS);
    end

    if ($test$plusargs("fail_log")) begin
      log_attached = 1'b1;
      fail_log_empty();
      finish_test();
    end

    // Answer flops in reset, then a request in the first cycle out of reset,
    // held from the last reset cycle
    // The in-field build drives prdata and pslverr straight from these flops.
    repeat (2) @(negedge clk);
    bus.write  = 1'b0;
    bus.addr   = LNL_REG_ID;
    bus.refuse = 1'b0;
    @(negedge clk);
    check("ack under reset", bus.ack, 1'b0);
    check("error under reset", bus.error, 1'b0);
    check("read data under reset", bus.rdata, 32'h0);
    rst = 1'b0;
    bus.req = 1'b1;
    @(negedge clk);
    idle_bus();
    check("first-cycle ack", bus.ack, 1'b1);
    check("first-cycle error", bus.error, 1'b0);
    check("first-cycle ID", bus.rdata, 32'h4C4E_4C31);

    // Reset values
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset);
    read_expect(LNL_REG_CTRL, 32'h0);
    read_expect(LNL_REG_PROFILE_CTRL, 32'h0);
    check("cfg lbist hold reset", cfg.lbist_hold, 0);
    check("cfg se_setup reset", cfg.se_setup, 4);
    check("cfg se_hold reset", cfg.se_hold, 4);
    check("cfg se_pipe reset", cfg.se_pipe, 0);
    check("cfg desc 15 reset", cfg.desc[15], 32'h001C_801E);
    check("cfg chain polarity reset", 64'(cfg.chain_polarity == '0), 64'(1));
    check("cfg test-point table reset", 64'(cfg.tp_table == '0), 64'(1));
    check("cfg phase count reset", cfg.tp_phases, 1);
    read_expect(TP_STATUS, 32'h0);

    // Every RW register
    for (int round = 0; round < 3; round++) begin
      foreach (rw_regs[i]) begin
        values[rw_regs[i].addr] = random_value(rw_regs[i].addr, rw_regs[i].mask);
        if (rw_regs[i].addr == TP_CTRL) begin
          write_ok(TP_CTRL, values[TP_CTRL]);
        end else begin
          write_ok(rw_regs[i].addr, values[rw_regs[i].addr] | ~rw_regs[i].mask);
        end
      end
      foreach (rw_regs[i]) read_expect(rw_regs[i].addr, values[rw_regs[i].addr]);
    end
    check("cfg lbist_patterns", cfg.lbist_patterns, values[LNL_REG_LBIST][15:0]);
    check("cfg lbist tap", cfg.lbist_cell.tap, values[LNL_REG_LBIST][21:16]);
    check("cfg lbist inverted", cfg.lbist_cell.inverted, values[LNL_REG_LBIST][22]);
    check("cfg lbist code", cfg.lbist_capture_code, values[LNL_REG_LBIST][27:24]);
    check("cfg lbist hold", cfg.lbist_hold, values[LNL_REG_LBIST][29:28]);
    check("cfg lbist only", cfg.lbist_only, values[LNL_REG_LBIST][31]);
    if (INFIELD) begin
      check("stream base", stream_cfg.base, {
            values[LNL_REG_STREAM_BASE_HI][7:0], values[LNL_REG_STREAM_BASE_LO]});
      check("stream words", stream_cfg.words, values[LNL_REG_STREAM_WORDS]);
      check("stream burst", stream_cfg.burst_len, values[LNL_REG_STREAM_BURST][5:0]);
      check("stream outstanding", stream_cfg.outstanding, values[LNL_REG_STREAM_BURST][11:8]);
      check("stream period", stream_cfg.period, values[LNL_REG_STREAM_TIMING][7:0]);
      check("stream delay", stream_cfg.start_delay, values[LNL_REG_STREAM_TIMING][31:16]);
      check("stream drain", stream_cfg.drain_limit, values[LNL_REG_STREAM_DRAIN][15:0]);
    end
    check("cfg se_setup", cfg.se_setup, values[LNL_REG_SE_TIMING][6:0]);
    check("cfg se_hold", cfg.se_hold, values[LNL_REG_SE_TIMING][14:8]);
    check("cfg se_pipe", cfg.se_pipe, values[LNL_REG_SE_TIMING][18:16]);
    check("cfg watchdog", cfg.watchdog, values[LNL_REG_WATCHDOG]);
    check("cfg lbist_seed", cfg.lbist_seed, {values['h00D], values['h00C]});
    check("cfg stream_seed", cfg.stream_seed, {values['h00F], values['h00E]});
    check("cfg golden_lbist", cfg.golden_lbist, {values['h011], values['h010]});
    check("cfg golden_final", cfg.golden_final, {values['h013], values['h012]});
    for (int i = 0; i < 8; i++) begin
      check($sformatf("cfg static mask %0d", i), cfg.static_mask[32*i+:32], values['h018+i]);
    end
    for (int i = 0; i < 16; i++) begin
      check($sformatf("cfg desc %0d", i), 32'(cfg.desc[i]), values['h020+i]);
    end
    for (int c = 0; c < 256; c++) begin
      check($sformatf("cfg chain polarity %0d", c), cfg.chain_polarity[c],
            values['h060+c/32][c%32]);
    end

    // Read-only and unmapped addresses
    foreach (ro_regs[i]) write_refused(ro_regs[i], 32'hFFFF_FFFF);
    foreach (unmapped[i]) begin
      write_refused(unmapped[i], 32'hFFFF_FFFF);
      read_refused(unmapped[i]);
    end
    read_expect(LNL_REG_ID, 32'h4C4E_4C31);
    read_expect(LNL_REG_VERSION, VERSION_VALUE);

    // Refused requests, which would be taken without the refuse bit
    foreach (rw_regs[i]) begin
      refused_request(1'b1, rw_regs[i].addr, rw_regs[i].reset ^ 32'h0000_0001);
      refused_request(1'b0, rw_regs[i].addr, '0);
      read_expect(rw_regs[i].addr, values[rw_regs[i].addr]);
    end
    prof_cfg.active_valid = 1'b1;
    for (int bits = 1; bits < 16; bits++) refused_request(1'b1, LNL_REG_CTRL, 32'(bits));
    refused_request(1'b1, LNL_REG_PROFILE_CTRL, 32'h1);
    refused_request(1'b1, LNL_REG_PROF_CELL + 12'h2, 32'h1234_5678);
    refused_request(1'b0, LNL_REG_ID, '0);
    refused_request(1'b0, LNL_REG_VERSION, '0);
    refused_request(1'b1, 12'hFFF, 32'h0);
    if (INFIELD) begin
      refused_request(1'b1, LNL_REG_IRQ_ENABLE, 32'h1F);
      refused_request(1'b1, LNL_REG_IRQ_STATUS, 32'h1F);
      repeat (2) @(negedge clk);
      read_expect(LNL_REG_IRQ_ENABLE, 32'h0);
      check("irq after refused enable", irq, 1'b0);
    end
    prof_cfg.active_valid = 1'b0;

    // Invalid descriptors and scan-enable timing
    write_refused(LNL_REG_DESC + 3, 32'h001C_8000);
    write_refused(LNL_REG_DESC + 3, 32'h0000_001E);
    write_refused(LNL_REG_DESC + 3, 32'h001A_801E);
    write_refused(LNL_REG_DESC + 3, 32'h0016_401E);
    read_expect(LNL_REG_DESC + 3, values['h023]);
    write_refused(LNL_REG_SE_TIMING, 32'h0000_0403);
    write_refused(LNL_REG_SE_TIMING, 32'h0000_4104);
    write_refused(LNL_REG_SE_TIMING, 32'h0000_0441);
    write_refused(LNL_REG_SE_TIMING, 32'h0000_0304);
    read_expect(LNL_REG_SE_TIMING, values[LNL_REG_SE_TIMING]);
    write_ok(LNL_REG_SE_TIMING, 32'h0000_4004);
    read_expect(LNL_REG_SE_TIMING, 32'h0000_4004);
    values[LNL_REG_SE_TIMING] = 32'h0000_4004;

    // Scan-enable pipeline depth, refused as a whole above 4
    for (int pipe = 5; pipe < 8; pipe++) begin
      write_refused(LNL_REG_SE_TIMING, 32'h0000_0808 | (pipe << 16));
      read_expect(LNL_REG_SE_TIMING, values[LNL_REG_SE_TIMING]);
      check("se_pipe kept after a refused write", cfg.se_pipe, 0);
      check("se_setup kept after a refused write", cfg.se_setup, 4);
    end
    write_refused(LNL_REG_SE_TIMING, 32'h0004_0403);
    write_refused(LNL_REG_SE_TIMING, 32'h0004_4104);
    read_expect(LNL_REG_SE_TIMING, values[LNL_REG_SE_TIMING]);
    write_ok(LNL_REG_SE_TIMING, 32'h0004_4004);
    read_expect(LNL_REG_SE_TIMING, 32'h0004_4004);
    check("cfg se_pipe 4", cfg.se_pipe, 4);
    write_ok(LNL_REG_SE_TIMING, 32'hFFF8_C0C0);
    read_expect(LNL_REG_SE_TIMING, 32'h0000_4040);
    check("cfg se_pipe 0", cfg.se_pipe, 0);
    write_ok(LNL_REG_SE_TIMING, 32'h0002_4004);
    read_expect(LNL_REG_SE_TIMING, 32'h0002_4004);
    values[LNL_REG_SE_TIMING] = 32'h0002_4004;

    // Stream settings out of range
    if (INFIELD) begin
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0400);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0421);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_003F);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0010);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0910);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0F10);
      read_expect(LNL_REG_STREAM_BURST, values[LNL_REG_STREAM_BURST]);
      write_refused(LNL_REG_STREAM_TIMING, 32'h0040_0000);
      write_refused(LNL_REG_STREAM_TIMING, 32'h0000_0010);
      read_expect(LNL_REG_STREAM_TIMING, values[LNL_REG_STREAM_TIMING]);
      // A burst is at most half the prefetch FIFO
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0820);
      write_refused(LNL_REG_STREAM_BURST, 32'h0000_0811);
      read_expect(LNL_REG_STREAM_BURST, values[LNL_REG_STREAM_BURST]);
      write_ok(LNL_REG_STREAM_BURST, 32'h0000_0810);
      read_expect(LNL_REG_STREAM_BURST, 32'h0000_0810);
      write_ok(LNL_REG_STREAM_BURST, 32'h0000_0101);
      read_expect(LNL_REG_STREAM_BURST, 32'h0000_0101);
      values[LNL_REG_STREAM_BURST] = 32'h0000_0101;
      write_ok(LNL_REG_STREAM_TIMING, 32'hFFFF_00FF);
      write_ok(LNL_REG_STREAM_TIMING, 32'h0001_0001);
      read_expect(LNL_REG_STREAM_TIMING, 32'h0001_0001);
      values[LNL_REG_STREAM_TIMING] = 32'h0001_0001;
    end

    // Status mapping
    status.armed = 1'b0;
    status.done = 1'b1;
    status.pass = 1'b1;
    status.fail = 1'b1;
    status.error = LNL_ERR_ABORT;
    status.lbist_match = 1'b1;
    status.final_match = 1'b1;
    status.cycles = 64'h0123_4567_89AB_CDEF;
    status.patterns = 32'h1111_2222;
    status.stalls = 32'h3333_4444;
    status.shifts = 32'h5555_6666;
    status.misr = 64'hFEDC_BA98_7654_3210;
    status.lbist_misr = 64'h0F1E_2D3C_4B5A_6978;
    status.fail_log_valid = 1'b1;
    status.fail_log_head.diagnose = 1'b1;
    status.fail_log_head.pass = 4'hA;
    status.fail_log_head.pattern = 16'hBEEF;
    status.fail_log_head.slice = 10'h2A5;
    status.fail_log_head.mismatch = 16'hC3A5;
    status.fail_log_count = 5'd16;
    status.fail_log_overflow = 1'b1;
    status.fail_log_dropped = 16'h1234;
    read_expect(LNL_REG_STATUS, 32'h0000_361C);
    read_expect(LNL_REG_CYCLES_LO, 32'h89AB_CDEF);
    read_expect(LNL_REG_CYCLES_HI, 32'h0123_4567);
    read_expect(LNL_REG_PATTERNS, 32'h1111_2222);
    read_expect(LNL_REG_STALLS, 32'h3333_4444);
    read_expect(LNL_REG_SHIFTS, 32'h5555_6666);
    read_expect(LNL_REG_MISR_LO, 32'h7654_3210);
    read_expect(LNL_REG_MISR_HI, 32'hFEDC_BA98);
    read_expect(LNL_REG_LBIST_MISR_LO, 32'h4B5A_6978);
    read_expect(LNL_REG_LBIST_MISR_HI, 32'h0F1E_2D3C);
    read_expect(LNL_REG_FAIL_LOG0, 32'h82A5_C3A5);
    read_expect(LNL_REG_FAIL_LOG1, 32'h001A_BEEF);
    read_expect(LNL_REG_FAIL_LOG_STATUS, 32'h1234_0110);

    // FAIL_LOG1 pass and diagnose fields one at a time
    status.fail_log_head.diagnose = 1'b0;
    status.fail_log_head.pass = 4'hF;
    status.fail_log_head.pattern = 16'h0001;
    read_expect(LNL_REG_FAIL_LOG1, 32'h000F_0001);
    read_expect(LNL_REG_FAIL_LOG0, 32'h82A5_C3A5);
    status.fail_log_head.diagnose = 1'b1;
    status.fail_log_head.pass = 4'h0;
    status.fail_log_head.pattern = 16'hFFFF;
    read_expect(LNL_REG_FAIL_LOG1, 32'h0010_FFFF);
    status.fail_log_head.pass = 4'h5;
    status.fail_log_head.slice = 10'h3FF;
    status.fail_log_head.mismatch = 16'h0000;
    read_expect(LNL_REG_FAIL_LOG0, 32'h83FF_0000);
    read_expect(LNL_REG_FAIL_LOG1, 32'h0015_FFFF);

    // An empty log reads zero whatever its head slot holds
    status.fail_log_valid = 1'b0;
    read_expect(LNL_REG_FAIL_LOG0, 32'h0000_0000);
    read_expect(LNL_REG_FAIL_LOG1, 32'h0000_0000);
    status.fail_log_head = '0;
    read_expect(LNL_REG_FAIL_LOG1, 32'h0000_0000);
    if (INFIELD) begin
      reader_status.draining   = 1'b1;
      reader_status.delivered  = 32'hA5C3_9617;
      reader_status.error_addr = 40'h9A_8765_4321;
      read_expect(LNL_REG_STREAM_STATUS, 32'hC396_1701);
      read_expect(LNL_REG_BUS_ERROR_LO, 32'h8765_4321);
      read_expect(LNL_REG_BUS_ERROR_HI, 32'h0000_009A);
      reader_status.draining = 1'b0;
      read_expect(LNL_REG_STREAM_STATUS, 32'hC396_1700);
    end
    status.armed   = 1'b1;
    status.running = 1'b1;
    read_expect(LNL_REG_STATUS, 32'h0000_361F);
    set_status_idle();

    // LBIST hold rate: each k read back with the other fields, the unused bits
    // dropped, and a write in a session refused as a whole
    begin
      logic [31:0] word;
      logic [31:0] locked_word;
      lnl_cfg_t    cfg_before;
      for (int k = 0; k < 4; k++) begin
        word = ($urandom & LBIST_MASK & ~32'h3000_0000) | (32'(k) << 28);
        write_ok(LNL_REG_LBIST, word | LBIST_UNUSED);
        read_expect(LNL_REG_LBIST, word);
        check($sformatf("cfg lbist hold %0d", k), cfg.lbist_hold, k);
        check($sformatf("cfg lbist patterns with hold %0d", k), cfg.lbist_patterns, word[15:0]);
        check($sformatf("cfg lbist tap with hold %0d", k), cfg.lbist_cell.tap, word[21:16]);
        check($sformatf("cfg lbist inverted with hold %0d", k), cfg.lbist_cell.inverted, word[22]);
        check($sformatf("cfg lbist code with hold %0d", k), cfg.lbist_capture_code, word[27:24]);
        check($sformatf("cfg lbist only with hold %0d", k), cfg.lbist_only, word[31]);
      end
      write_ok(LNL_REG_LBIST, 32'hFFFF_FFFF);
      read_expect(LNL_REG_LBIST, LBIST_MASK);
      check("cfg lbist hold from all ones", cfg.lbist_hold, 3);
      write_ok(LNL_REG_LBIST, LBIST_UNUSED);
      read_expect(LNL_REG_LBIST, 32'h0);
      check("cfg lbist hold from the unused bits", cfg.lbist_hold, 0);

      word = 32'h2A15_0040;
      write_ok(LNL_REG_LBIST, word);
      for (int phase = 0; phase < 2; phase++) begin
        status.armed = (phase == 0);
        status.running = (phase == 1);
        cfg_before = cfg;
        for (int k = 0; k < 4; k++) begin
          locked_word = (word & ~32'h3000_0000) | (32'(k) << 28);
          write_refused(LNL_REG_LBIST, locked_word);
          write_refused(LNL_REG_LBIST, locked_word ^ 32'h0000_0001);
        end
        read_expect(LNL_REG_LBIST, word);
        check("configuration kept after refused LBIST writes", 64'(cfg == cfg_before), 64'(1));
      end
      status.running = 1'b0;
      status.done = 1'b1;
      write_ok(LNL_REG_LBIST, 32'h1A15_0040);
      read_expect(LNL_REG_LBIST, 32'h1A15_0040);
      check("cfg lbist hold after done", cfg.lbist_hold, 1);
      set_status_idle();
    end

    // CTRL strobes
    write_ok(LNL_REG_LBIST, 32'h0000_0001);
    values[LNL_REG_LBIST] = 32'h0000_0001;
    write_refused(LNL_REG_CTRL, 32'h1);
    check("start refused without a committed profile", starts, 0);
    prof_cfg.active_valid = 1'b1;
    write_ok(LNL_REG_CTRL, 32'h1);
    check("start strobe", starts, 1);
    write_ok(LNL_REG_CTRL, 32'h2);
    check("abort strobe", aborts, 1);
    write_ok(LNL_REG_CTRL, 32'h4);
    check("clear strobe", clears, 1);
    write_ok(LNL_REG_CTRL, 32'h8);
    check("pop strobe", pops, 1);
    write_ok(LNL_REG_CTRL, 32'hE);
    check("combined strobes", {8'(starts), 8'(aborts), 8'(clears), 8'(pops)}, 32'h0102_0202);
    write_ok(LNL_REG_CTRL, 32'h0);
    check("no strobe for zero", {8'(starts), 8'(aborts), 8'(clears), 8'(pops)}, 32'h0102_0202);

    // Start refused while the reader drains and in an LBIST only session with
    // N = 0; the refused CTRL write has no other effect
    reader_status.draining = 1'b1;
    write_refused(LNL_REG_CTRL, 32'h9);
    check("start refused while draining", {8'(starts), 8'(pops)}, 16'h0102);
    reader_status.draining = 1'b0;
    write_ok(LNL_REG_LBIST, 32'h8000_0000);
    read_expect(LNL_REG_LBIST, 32'h8000_0000);
    write_refused(LNL_REG_CTRL, 32'h1);
    check("start refused with only and N = 0", starts, 1);
    write_ok(LNL_REG_LBIST, 32'h8000_0002);
    write_ok(LNL_REG_CTRL, 32'h1);
    check("start with only and N = 2", starts, 2);
    write_ok(LNL_REG_LBIST, 32'h0000_0001);
    values[LNL_REG_LBIST] = 32'h0000_0001;

    // A start pulse in the request cycle refuses CTRL.start and locks the
    // configuration
    if (INFIELD) begin
      pin_with_request = 1'b1;
      write_refused(LNL_REG_CTRL, 32'h1);
      check("start refused with a start pulse", starts, 2);
      foreach (rw_regs[i]) begin
        write_refused(rw_regs[i].addr, random_value(rw_regs[i].addr, rw_regs[i].mask));
      end
      prof_cfg.shadow_state = LNL_SHADOW_READY;
      write_refused(LNL_REG_PROFILE_CTRL, 32'h2);
      prof_cfg.shadow_state = LNL_SHADOW_EMPTY;
      write_ok(LNL_REG_CTRL, 32'h2);
      check("abort with a start pulse", aborts, 3);
      pin_with_request = 1'b0;
      foreach (rw_regs[i]) read_expect(rw_regs[i].addr, values[rw_regs[i].addr]);
      check("activate refused with a start pulse", prof_activates, 0);
      aborts = aborts - 1;

      // A start pin that the rules refuse locks nothing
      prof_cfg.active_valid = 1'b0;
      pin_with_request = 1'b1;
      write_ok(LNL_REG_WATCHDOG, 32'h0000_5A5A);
      read_expect(LNL_REG_WATCHDOG, 32'h0000_5A5A);
      write_ok(LNL_REG_WATCHDOG, values[LNL_REG_WATCHDOG]);
      pin_with_request = 1'b0;
      prof_cfg.active_valid = 1'b1;
    end

    // Locking while armed and while running
    for (int phase = 0; phase < 2; phase++) begin
      status.armed   = (phase == 0);
      status.running = (phase == 1);
      foreach (rw_regs[i]) begin
        write_refused(rw_regs[i].addr, random_value(rw_regs[i].addr, rw_regs[i].mask));
      end
      foreach (rw_regs[i]) read_expect(rw_regs[i].addr, values[rw_regs[i].addr]);
      write_refused(LNL_REG_SE_TIMING, values[LNL_REG_SE_TIMING] ^ 32'h0001_0000);
      check("se_pipe locked in session", cfg.se_pipe, values[LNL_REG_SE_TIMING][18:16]);
      write_refused(LNL_REG_CTRL, 32'h1);
      write_refused(LNL_REG_CTRL, 32'h9);
      check("start refused in session", starts, 2);
      check("refused write has no effect", pops, 2 + phase);
      write_ok(LNL_REG_CTRL, 32'hA);
      check("abort in session", aborts, 3 + phase);
      check("pop in session", pops, 3 + phase);
      prof_cfg.shadow_state = LNL_SHADOW_EMPTY;
      write_ok(LNL_REG_PROF_DICT + 2, 32'h0102_0304 + phase);
      read_expect(LNL_REG_PROF_DICT + 2, 32'h0102_0304 + phase);
    end
    write_ok(LNL_REG_CTRL, 32'h4);
    check("clear ignored while running", clears, 2);
    set_status_idle();

    // Each chain's polarity bit at its word and bit
    for (int c = 0; c < 256; c += 9) begin
      lnl_cfg_t cfg_before;
      cfg_before = cfg;
      write_ok(LNL_REG_CHAIN_POLARITY + 12'(c / 32), 32'h1 << (c % 32));
      for (int k = 0; k < 256; k++) begin
        if (k / 32 == c / 32) begin
          check($sformatf("polarity bit %0d after a write of chain %0d", k, c),
                cfg.chain_polarity[k], k == c);
        end else begin
          check($sformatf("polarity bit %0d kept by a write of chain %0d", k, c),
                cfg.chain_polarity[k], cfg_before.chain_polarity[k]);
        end
      end
      check($sformatf("static mask kept by a polarity write of chain %0d", c),
            64'(cfg.static_mask == cfg_before.static_mask), 64'(1));
    end

    // CHAIN_POLARITY over a session: open before the start, locked while armed
    // and running, open again once done
    begin
      logic [31:0] polarity[8];
      logic [31:0] other;
      for (int i = 0; i < 8; i++) begin
        polarity[i] = $urandom;
        write_ok(LNL_REG_CHAIN_POLARITY + 12'(i), polarity[i]);
      end
      write_ok(LNL_REG_CTRL, 32'h1);
      check("start for the polarity lock", starts, 3);
      status.armed = 1'b1;
      for (int phase = 0; phase < 2; phase++) begin
        for (int i = 0; i < 8; i++) begin
          write_refused(LNL_REG_CHAIN_POLARITY + 12'(i), ~polarity[i]);
          write_refused(LNL_REG_CHAIN_POLARITY + 12'(i), 32'h0);
          read_expect(LNL_REG_CHAIN_POLARITY + 12'(i), polarity[i]);
          check($sformatf("polarity word %0d locked", i), cfg.chain_polarity[32*i+:32],
                polarity[i]);
        end
        status.armed   = 1'b0;
        status.running = 1'b1;
      end
      status.running = 1'b0;
      status.done = 1'b1;
      status.fail = 1'b1;
      for (int i = 0; i < 8; i++) begin
        other = $urandom;
        write_ok(LNL_REG_CHAIN_POLARITY + 12'(i), other);
        read_expect(LNL_REG_CHAIN_POLARITY + 12'(i), other);
        check($sformatf("polarity word %0d after done", i), cfg.chain_polarity[32*i+:32], other);
        values[LNL_REG_CHAIN_POLARITY+i] = other;
      end
      set_status_idle();
    end

    // Test-point table: each entry's start pattern and group enables
    for (int i = 0; i < 8; i++) begin
      logic [31:0] entry;
      entry = {16'($urandom), 16'h8001 >> i};
      write_ok(TP_TABLE + 12'(i), entry);
      values[TP_TABLE+i] = entry;
    end
    for (int i = 0; i < 8; i++) begin
      read_expect(TP_TABLE + 12'(i), values[TP_TABLE+i]);
      check($sformatf("entry %0d start", i), cfg.tp_table[i].start, values[TP_TABLE+i][31:16]);
      check($sformatf("entry %0d enables", i), cfg.tp_table[i].enables, values[TP_TABLE+i][15:0]);
    end

    // Phase count: 0 sets 1, and every word above 8 sets 8, upper bits too
    begin
      logic [31:0] phases[$];
      logic [31:0] want;
      for (int p = 0; p < 16; p++) phases.push_back(32'(p));
      phases.push_back(32'h0000_0010);
      phases.push_back(32'h0000_0011);
      phases.push_back(32'h0000_0018);
      phases.push_back(32'h0000_0100);
      phases.push_back(32'h0001_0005);
      phases.push_back(32'h8000_0003);
      phases.push_back(32'hFFFF_FFF0);
      phases.push_back(32'hFFFF_FFFF);
      phases.push_back(32'h0000_0000);
      foreach (phases[k]) begin
        want = (phases[k][3:0] == 0) ? 32'd1 : (phases[k][3:0] > 8) ? 32'd8 : 32'(phases[k][3:0]);
        write_ok(TP_CTRL, phases[k]);
        read_expect(TP_CTRL, want);
        check($sformatf("phase count after a write of 0x%0h", phases[k]), cfg.tp_phases, want);
      end
    end

    // Test-point writes refused while armed and running, taken again after
    begin
      lnl_cfg_t cfg_before;
      write_ok(TP_CTRL, 32'd5);
      values[TP_CTRL] = 32'd5;
      for (int phase = 0; phase < 2; phase++) begin
        status.armed = (phase == 0);
        status.running = (phase == 1);
        cfg_before = cfg;
        for (int i = 0; i < 8; i++) write_refused(TP_TABLE + 12'(i), ~values[TP_TABLE+i]);
        write_refused(TP_CTRL, 32'd0);
        write_refused(TP_CTRL, 32'd3);
        write_refused(TP_CTRL, 32'hFFFF_FFFF);
        for (int i = 0; i < 8; i++) read_expect(TP_TABLE + 12'(i), values[TP_TABLE+i]);
        read_expect(TP_CTRL, 32'd5);
        check("test-point table locked", 64'(cfg.tp_table == cfg_before.tp_table), 64'(1));
        check("phase count locked", cfg.tp_phases, 5);
      end
      status.running = 1'b0;
      status.done = 1'b1;
      write_ok(TP_CTRL, 32'd3);
      read_expect(TP_CTRL, 32'd3);
      check("phase count after done", cfg.tp_phases, 3);
      values[TP_CTRL] = 32'd3;
      for (int i = 0; i < 8; i++) begin
        values[TP_TABLE+i] = $urandom;
        write_ok(TP_TABLE + 12'(i), values[TP_TABLE+i]);
        read_expect(TP_TABLE + 12'(i), values[TP_TABLE+i]);
      end
      set_status_idle();
    end

    // TP_STATUS shows the unit's state: 15:0 enables, 18:16 entry, 19 stream
    status.tp.stream  = 1'b1;
    status.tp.entry   = 3'd5;
    status.tp.enables = 16'hA5C3;
    read_expect(TP_STATUS, 32'h000D_A5C3);
    status.tp.stream  = 1'b0;
    status.tp.entry   = 3'd7;
    status.tp.enables = 16'hFFFF;
    read_expect(TP_STATUS, 32'h0007_FFFF);
    status.tp.stream  = 1'b1;
    status.tp.entry   = 3'd0;
    status.tp.enables = 16'h0000;
    read_expect(TP_STATUS, 32'h0008_0000);
    for (int b = 0; b < 20; b++) begin
      status.tp.enables = (b < 16) ? 16'h1 << b : 16'h0;
      status.tp.entry   = (b >= 16 && b < 19) ? 3'h1 << (b - 16) : 3'h0;
      status.tp.stream  = (b == 19);
      read_expect(TP_STATUS, 32'h1 << b);
    end
    status.armed = 1'b1;
    status.done = 1'b1;
    status.tp.stream = 1'b1;
    status.tp.entry = 3'd2;
    status.tp.enables = 16'h0030;
    read_expect(TP_STATUS, 32'h000A_0030);
    read_expect(LNL_REG_STATUS, 32'h0000_0005);
    write_refused(TP_STATUS, 32'h0000_0000);
    read_expect(TP_STATUS, 32'h000A_0030);
    status.tp = '0;
    read_expect(TP_STATUS, 32'h0);
    set_status_idle();

    // While the reader drains after the session, the stream registers refuse
    // every write and keep their values, and the other settings are open
    if (INFIELD) begin
      lnl_stream_cfg_t stream_before;
      reader_status.draining = 1'b1;
      stream_before = stream_cfg;
      foreach (rw_regs[i]) begin
        if (stream_reg(rw_regs[i].addr)) begin
          write_refused(rw_regs[i].addr, random_value(rw_regs[i].addr, rw_regs[i].mask));
          read_expect(rw_regs[i].addr, values[rw_regs[i].addr]);
        end
      end
      write_refused(LNL_REG_STREAM_DRAIN, 32'h0000_0001);
      write_refused(LNL_REG_STREAM_DRAIN, 32'h0000_FFFF);
      check("stream settings kept while draining", 64'(stream_cfg == stream_before), 64'(1));
      write_ok(LNL_REG_WATCHDOG, 32'h0000_0777);
      read_expect(LNL_REG_WATCHDOG, 32'h0000_0777);
      write_ok(LNL_REG_CHAIN_POLARITY + 7, 32'h8000_0001);
      read_expect(LNL_REG_CHAIN_POLARITY + 7, 32'h8000_0001);
      values[LNL_REG_CHAIN_POLARITY+7] = 32'h8000_0001;
      write_ok(LNL_REG_IRQ_ENABLE, 32'h0);
      reader_status.draining = 1'b0;
      write_ok(LNL_REG_STREAM_DRAIN, 32'h0000_0123);
      read_expect(LNL_REG_STREAM_DRAIN, 32'h0000_0123);
      values[LNL_REG_STREAM_DRAIN] = 32'h0000_0123;
    end
    write_ok(LNL_REG_WATCHDOG, 32'h0000_1000);
    read_expect(LNL_REG_WATCHDOG, 32'h0000_1000);
    values[LNL_REG_WATCHDOG] = 32'h0000_1000;

    // Profile forwarding
    prof_cfg.shadow_state = LNL_SHADOW_EMPTY;
    for (int a = 'h080; a <= 'h0A7; a++) begin
      logic [11:0] addr;
      logic        mapped;
      int          writes_before;
      addr = 12'(a);
      writes_before = prof_writes;
      mapped = (a <= 'h083) || (a >= 'h088 && a <= 'h091) || (a >= 'h098 && a <= 'h09B)
          || (a >= 'h0A0);
      if (mapped) begin
        shadow[a] = $urandom;
        write_ok(addr, shadow[a]);
        check("profile write forwarded", prof_writes, writes_before + 1);
        check("profile write address", last_prof_addr, addr);
        check("profile write data", last_prof_data, shadow[a]);
      end
    end
    foreach (shadow[a]) read_expect(12'(a), shadow[a]);
    accept_writes = 1'b0;
    write_refused(LNL_REG_PROF_GEOMETRY, 32'h1);
    accept_writes = 1'b1;
    prof_cfg.shadow_state = LNL_SHADOW_COMMITTING;
    begin
      int writes_before;
      writes_before = prof_writes;
      write_refused(LNL_REG_PROF_CELL, 32'h1);
      prof_cfg.shadow_state = LNL_SHADOW_READY;
      write_refused(LNL_REG_PROF_CELL + 7, 32'h1);
      check("locked shadow not written", prof_writes, writes_before);
    end
    read_expect(LNL_REG_PROF_CELL + 7, shadow['h08F]);

    // PROFILE_CTRL and PROFILE_STATUS
    prof_cfg.shadow_state = LNL_SHADOW_EMPTY;
    write_refused(LNL_REG_PROFILE_CTRL, 32'h3);
    write_refused(LNL_REG_PROFILE_CTRL, 32'h2);
    write_ok(LNL_REG_PROFILE_CTRL, 32'h1);
    check("commit forwarded", prof_commits, 1);
    prof_cfg.shadow_state = LNL_SHADOW_COMMITTING;
    write_refused(LNL_REG_PROFILE_CTRL, 32'h1);
    write_refused(LNL_REG_PROFILE_CTRL, 32'h2);
    prof_cfg.shadow_state = LNL_SHADOW_READY;
    write_refused(LNL_REG_PROFILE_CTRL, 32'h1);
    status.running = 1'b1;
    write_refused(LNL_REG_PROFILE_CTRL, 32'h2);
    status.running = 1'b0;
    status.armed   = 1'b1;
    write_refused(LNL_REG_PROFILE_CTRL, 32'h2);
    status.armed = 1'b0;
    write_ok(LNL_REG_PROFILE_CTRL, 32'h2);
    check("activate forwarded", prof_activates, 1);
    check("commit count", prof_commits, 1);
    prof_cfg.shadow_state  = LNL_SHADOW_READY;
    prof_cfg.active_bank   = 1'b1;
    prof_cfg.commit_error  = 1'b1;
    prof_cfg.commit_reason = 4'h9;
    read_expect(LNL_REG_PROFILE_STATUS, 32'h0000_9112);
    prof_cfg.shadow_state = LNL_SHADOW_COMMITTING;
    prof_cfg.commit_error = 1'b0;
    read_expect(LNL_REG_PROFILE_STATUS, 32'h0000_9011);

    // Random traffic against a model of the register map
    set_status_idle();
    prof_cfg.active_bank   = 1'b0;
    prof_cfg.commit_error  = 1'b0;
    prof_cfg.commit_reason = '0;
    foreach (rw_regs[i]) begin
      access (1'b0, rw_regs[i].addr, '0, error, rdata);
      values[rw_regs[i].addr] = rdata;
    end
    for (int n = 0; n < 3000; n++) begin
      int          pick;
      logic        write;
      logic [11:0] addr;
      logic [31:0] data;
      logic        want_error;
      logic [31:0] want_data;
      logic [31:0] value_before;
      logic        busy;
      logic        shadow_empty;
      logic        pulse;
      logic        lbist_ok;
      int          counts_before[6];
      int          counts_want  [6];

      if ($urandom_range(15, 0) == 0) begin
        status.armed = 1'($urandom);
        status.running = 1'($urandom);
        prof_cfg.active_valid = 1'($urandom);
        prof_cfg.shadow_state = lnl_shadow_state_e'($urandom_range(2, 0));
        reader_status.draining = INFIELD && ($urandom_range(3, 0) == 0);
        status.tp.enables = 16'($urandom);
        status.tp.entry = 3'($urandom);
        status.tp.stream = 1'($urandom);
      end
      busy = status.armed || status.running;
      shadow_empty = (prof_cfg.shadow_state == LNL_SHADOW_EMPTY);
      lbist_ok = !values[LNL_REG_LBIST][31] || (values[LNL_REG_LBIST][15:0] != 0);
      pin_with_request = INFIELD && ($urandom_range(7, 0) == 0);
      pulse = pin_with_request && !busy && !reader_status.draining && prof_cfg.active_valid
          && lbist_ok;

      pick = $urandom_range(5, 0);
      write = 1'($urandom);
      data = $urandom;
      unique case (pick)
        0: begin
          int i;
          i = $urandom_range(rw_regs.size() - 1, 0);
          addr = rw_regs[i].addr;
          if ($urandom_range(1, 0) == 0) data = random_value(addr, rw_regs[i].mask);
        end
        1: addr = ro_regs[$urandom_range(ro_regs.size()-1, 0)];
        2: addr = unmapped[$urandom_range(unmapped.size()-1, 0)];
        3: begin
          addr = LNL_REG_CTRL;
          data = 32'($urandom_range(15, 0));
        end
        4: begin
          addr = LNL_REG_PROFILE_CTRL;
          data = 32'($urandom_range(3, 0));
        end
        default: begin
          int keys[$];
          keys = '{
              'h080,
              'h081,
              'h082,
              'h083,
              'h088,
              'h08C,
              'h08F,
              'h090,
              'h091,
              'h098,
              'h09B,
              'h0A0,
              'h0A7
          };
          addr = 12'(keys[$urandom_range(keys.size()-1, 0)]);
        end
      endcase

      // Expected outcome from the register map rules
      want_error = 1'b0;
      want_data = '0;
      counts_before = '{starts, aborts, clears, pops, prof_commits, prof_activates};
      counts_want = counts_before;
      value_before = (pick == 0) ? values[addr] : '0;
      if (pick == 0) begin
        logic valid;
        int   i;
        foreach (rw_regs[k]) if (rw_regs[k].addr == addr) i = k;
        valid = write_valid(addr, data);
        if (write) begin
          want_error = busy || pulse || !valid || (stream_reg(addr) && reader_status.draining);
          if (!want_error) values[addr] = written_value(addr, data, rw_regs[i].mask);
        end else begin
          want_data = values[addr];
        end
      end else if (pick == 1) begin
        want_error = write;
        if (!write) begin
          unique case (addr)
            LNL_REG_ID: want_data = 32'h4C4E_4C31;
            LNL_REG_VERSION: want_data = VERSION_VALUE;
            LNL_REG_STATUS: want_data = {30'd0, status.running, status.armed};
            LNL_REG_PROFILE_STATUS: want_data = 32'(prof_cfg.shadow_state);
            LNL_REG_STREAM_STATUS: want_data = 32'(reader_status.draining);
            TP_STATUS:
            want_data = tp_status_word(status.tp.stream, status.tp.entry, status.tp.enables);
            default: want_data = '0;
          endcase
        end
      end else if (pick == 2) begin
        want_error = 1'b1;
      end else if (pick == 3) begin
        if (write) begin
          want_error = data[0] && (busy || reader_status.draining || !prof_cfg.active_valid
              || !lbist_ok || pulse);
          if (!want_error) begin
            counts_want[0] += 32'(data[0]);
            counts_want[1] += 32'(data[1]);
            counts_want[2] += 32'(data[2] && !status.running);
            counts_want[3] += 32'(data[3]);
          end
        end
      end else if (pick == 4) begin
        if (write) begin
          if (data[0] && data[1]) want_error = 1'b1;
          else if (data[0]) want_error = !shadow_empty;
          else if (data[1]) begin
            want_error = (prof_cfg.shadow_state != LNL_SHADOW_READY) || busy || pulse;
          end
          if (!want_error) begin
            counts_want[4] += 32'(data[0]);
            counts_want[5] += 32'(data[1]);
          end
        end
      end else begin
        if (write) begin
          want_error = !shadow_empty;
        end else begin
          want_data = shadow_mem[addr[7:0]];
        end
      end

      // Now and then the same request with the refuse bit
      refuse_request = ($urandom_range(7, 0) == 0);
      if (refuse_request) begin
        want_error  = 1'b1;
        want_data   = '0;
        counts_want = counts_before;
        if (pick == 0) values[addr] = value_before;
      end

      access (write, addr, data, error, rdata);
      refuse_request = 1'b0;
      check($sformatf("random %s 0x%03h error", write ? "write" : "read", addr), error, want_error);
      if (!write) check($sformatf("random read 0x%03h data", addr), rdata, want_data);
      if (write && !want_error && pick == 5) begin
        check("random profile write", shadow_mem[addr[7:0]], data);
      end
      check("random strobes", {
            8'(starts), 8'(aborts), 8'(clears), 8'(pops), 8'(prof_commits), 8'(prof_activates)}, {
            8'(counts_want[0]),
            8'(counts_want[1]),
            8'(counts_want[2]),
            8'(counts_want[3]),
            8'(counts_want[4]),
            8'(counts_want[5])
            });
    end
    pin_with_request = 1'b0;
    set_status_idle();
    prof_cfg.shadow_state = LNL_SHADOW_EMPTY;

    // Interrupt sources, clears and enables
    if (INFIELD) begin
      status = '0;
      irq_read(LNL_REG_IRQ_STATUS, 32'h1F);
      write_ok(LNL_REG_IRQ_STATUS, 32'hFFFF_FFFF);
      irq_read(LNL_REG_IRQ_STATUS, 32'h00);
      irq_read(LNL_REG_IRQ_ENABLE, 32'h00);
      write_ok(LNL_REG_IRQ_ENABLE, 32'hFFFF_FFE5);
      irq_read(LNL_REG_IRQ_ENABLE, 32'h05);

      // Done with pass, then done with an error, each after a clear status
      @(negedge clk);
      status.done = 1'b1;
      status.pass = 1'b1;
      repeat (3) @(negedge clk);
      check("irq after done", irq, 1'b1);
      irq_read(LNL_REG_IRQ_STATUS, 32'h01);
      status = '0;
      write_ok(LNL_REG_IRQ_STATUS, 32'h1);
      irq_read(LNL_REG_IRQ_STATUS, 32'h00);
      check("irq after clear", irq, 1'b0);
      status.done  = 1'b1;
      status.error = LNL_ERR_BUS;
      repeat (3) @(negedge clk);
      irq_read(LNL_REG_IRQ_STATUS, 32'h05);
      status = '0;
      status.fail_log_valid = 1'b1;
      status.fail = 1'b1;
      status.done = 1'b1;
      repeat (2) @(negedge clk);
      irq_read(LNL_REG_IRQ_STATUS, 32'h0F);

      // A held event wins over its clear; a dropped one clears
      write_ok(LNL_REG_IRQ_STATUS, 32'h0F);
      irq_read(LNL_REG_IRQ_STATUS, 32'h08);
      status.fail_log_valid = 1'b0;
      status.fail_log_overflow = 1'b1;
      write_ok(LNL_REG_IRQ_STATUS, 32'h08);
      irq_read(LNL_REG_IRQ_STATUS, 32'h10);
      write_ok(LNL_REG_IRQ_ENABLE, 32'h10);
      repeat (2) @(negedge clk);
      check("irq from overflow", irq, 1'b1);
      write_ok(LNL_REG_IRQ_ENABLE, 32'h00);
      check("irq one cycle after the enable write", irq, 1'b1);
      @(negedge clk);
      check("irq without enables", irq, 1'b0);
      status = '0;
      write_ok(LNL_REG_IRQ_STATUS, 32'h10);

      // Done rising in the request cycle is cleared, in the ack cycle it stays
      irq_clear_with_done(1'b0);
      irq_read(LNL_REG_IRQ_STATUS, 32'h00);
      irq_clear_with_done(1'b1);
      irq_read(LNL_REG_IRQ_STATUS, 32'h01);
      status = '0;
      write_ok(LNL_REG_IRQ_STATUS, 32'h01);

      // Random sources against the interrupt model
      irq_noise = 1'b1;
      for (int n = 0; n < 1500; n++) begin
        logic [31:0] data;
        data = $urandom;
        unique case ($urandom_range(
            3, 0
        ))
          0: write_ok(LNL_REG_IRQ_ENABLE, data);
          1: write_ok(LNL_REG_IRQ_STATUS, data);
          2: irq_read(LNL_REG_IRQ_ENABLE, 32'h0, 1'b1);
          default: irq_read(LNL_REG_IRQ_STATUS, 32'h0, 1'b1);
        endcase
        repeat ($urandom_range(2, 0)) @(negedge clk);
      end
      irq_noise = 1'b0;
      set_status_idle();
      write_ok(LNL_REG_IRQ_ENABLE, 32'h1F);
    end

    // Reset in mid-request: the write is lost and there is no ack. A write
    // held from the last reset cycle is then taken in the first cycle after it.
    @(negedge clk);
    bus.write = 1'b1;
    bus.addr  = LNL_REG_WATCHDOG;
    bus.wdata = 32'hCAFE_F00D;
    @(negedge clk);
    bus.req    = 1'b1;
    bus.refuse = 1'b0;
    rst        = 1'b1;
    @(negedge clk);
    idle_bus();
    check("no ack under reset", bus.ack, 1'b0);
    bus.write  = 1'b1;
    bus.addr   = LNL_REG_WATCHDOG;
    bus.wdata  = 32'h0BAD_CAFE;
    bus.refuse = 1'b0;
    @(negedge clk);
    rst = 1'b0;
    check("no ack after reset", bus.ack, 1'b0);
    bus.req = 1'b1;
    @(negedge clk);
    idle_bus();
    check("ack of a write in the first cycle after reset", bus.ack, 1'b1);
    check("error of a write in the first cycle after reset", bus.error, 1'b0);
    foreach (rw_regs[i]) begin
      read_expect(rw_regs[i].addr,
                  (rw_regs[i].addr == LNL_REG_WATCHDOG) ? 32'h0BAD_CAFE : rw_regs[i].reset);
    end
    if (INFIELD) begin
      read_expect(LNL_REG_IRQ_ENABLE, 32'h0);
      read_expect(LNL_REG_IRQ_STATUS, 32'h0);
    end
    check("irq after reset", irq, 1'b0);
    check("cfg chain polarity after reset", 64'(cfg.chain_polarity == '0), 64'(1));
    check("cfg test-point table after reset", 64'(cfg.tp_table == '0), 64'(1));
    check("cfg phase count after reset", cfg.tp_phases, 1);
    read_expect(TP_STATUS, 32'h0);
    if (irq_checks < 1000) begin
      $display("ERROR interrupt model ran %0d cycles", irq_checks);
      errors++;
    end

    finish_test();
  end

  initial begin
    #2ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
