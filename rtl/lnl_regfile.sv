// Register file shared by the TAP and APB bridges. Both hosts hold a request's
// write bit, address and data in the cycle before its req pulse, so we copy them
// and decode the address in every cycle, and the request acts on that copy. A
// write takes effect at the end of the req cycle, and a registered ack pulse,
// error and read data answer one cycle later. CTRL strobes and the interrupt
// registers act at the end of the ack cycle. The profile tables get the copied
// address and data from flops and answer accepted and rdata in the req cycle.
module lnl_regfile
  import lnl_pkg::*;
  import lnl_regfile_pkg::*;
#(
    // Maps the stream and interrupt registers of the in-field build
    parameter bit INFIELD = 1'b0
) (
    input logic clk,
    input logic rst,

    lnl_reg_if.device       bus,
    lnl_profile_cfg_if.regs prof_cfg,

    output lnl_cfg_t    cfg,
    input  lnl_status_t status,

    // Stream reader of the in-field build
    output lnl_stream_cfg_t    stream_cfg,
    input  lnl_reader_status_t reader_status,

    // Session strobes and the safety manager's start pin
    input  logic start_pin,
    output logic start_allowed,
    output logic start_req,
    output logic abort_req,
    output logic clear_req,
    output logic fail_log_pop,
    output logic irq
);

  localparam int unsigned DATA_W = LNL_REG_DATA_W;
  localparam int unsigned ADDR_W = LNL_REG_ADDR_W;
  localparam int unsigned DELIVERED_W = 24;

  // Register layouts
  typedef struct packed {
    logic [DATA_W-5:0] unused;
    logic              pop_log;
    logic              clear_status;
    logic              abort_session;
    logic              start_session;
  } ctrl_reg_t;

  typedef struct packed {
    logic [DATA_W-3:0] unused;
    logic              activate;
    logic              commit;
  } profile_ctrl_reg_t;

  typedef struct packed {
    logic [17:0] reserved_high;
    logic        final_match;
    logic        lbist_match;
    lnl_error_e  error;
    logic [2:0]  reserved_low;
    logic        fail;
    logic        pass;
    logic        done;
    logic        running;
    logic        armed;
  } status_reg_t;

  typedef struct packed {
    logic                       valid;
    logic [4:0]                 reserved;
    logic [LNL_SLICE_IDX_W-1:0] slice;
    logic [LNL_OUTPUTS-1:0]     mismatch;
  } fail_log0_reg_t;

  typedef struct packed {
    logic [10:0]           reserved;
    logic                  diagnose;
    logic [LNL_PASS_W-1:0] pass;
    logic [15:0]           pattern;
  } fail_log1_reg_t;

  typedef struct packed {
    logic [15:0]                   dropped;
    logic [6:0]                    reserved_high;
    logic                          overflow;
    logic [2:0]                    reserved_low;
    logic [LNL_FAIL_LOG_CNT_W-1:0] entries;
  } fail_log_status_reg_t;

  typedef struct packed {
    logic [15:0]       reserved_high;
    logic [3:0]        reason;
    logic [2:0]        reserved_mid;
    logic              refused;
    logic [2:0]        reserved_low;
    logic              active_bank;
    logic [1:0]        reserved_state;
    lnl_shadow_state_e shadow_state;
  } profile_status_reg_t;

  typedef struct packed {
    logic [DELIVERED_W-1:0] delivered;
    logic [6:0]             reserved;
    logic                   draining;
  } stream_status_reg_t;

  logic                 [         ADDR_W-1:0] addr;
  logic                 [         DATA_W-1:0] wdata;
  logic                                       request_write;
  logic                                       request_taken;
  logic                                       write_req;
  area_e                                      next_area;
  area_e                                      area;
  logic                                       session_busy;
  logic                                       start_accepted;
  logic                                       session_locked;
  logic                                       stream_locked;
  logic                                       shadow_empty;
  logic                                       lbist_setting_ok;
  logic                                       value_ok;
  logic                 [         DATA_W-1:0] config_value;
  logic                                       write_ok;
  logic                                       profile_refused;
  logic                                       read_error;
  logic                                       ctrl_write;
  logic                                       accepted_write;

  ctrl_reg_t                                  new_ctrl;
  profile_ctrl_reg_t                          new_profile_ctrl;
  logic                                       ctrl_start_allowed;
  logic                                       profile_ctrl_ok;
  logic                                       profile_pin_locked;

  // Kept nets
  // Synthesis does not see the port budgets, so we keep the nets where a late
  // input meets the terms known early. Each late input (req, refuse, the start
  // pin, the reader's draining flag, the tables' accepted flag and read data)
  // then passes through two gates at most.
  // Req and refuse, which gate the read mux at the read data flops
  (* keep *)
  logic                                       read_req;
  // Start rules known early, which the draining flag meets last
  (* keep *)
  logic                                       start_ready;
  // Read mux, which the tables' read data joins last
  (* keep *)
  logic                 [         DATA_W-1:0] register_value;
  // Gate of the tables' read data, from req, refuse and the profile area
  (* keep *)
  logic                                       profile_read;
  // Bus error and profile data write without the tables' accepted flag, which
  // joins last
  (* keep *)
  logic                                       request_error;
  (* keep *)
  logic                                       profile_data_write;
  // Profile strobes' early terms, which req, refuse and the start pin meet
  // last
  (* keep *)
  logic                                       profile_write_ready;
  (* keep *)
  logic                                       profile_commit_ready;
  (* keep *)
  logic                                       profile_activate_ready;

  status_reg_t                                status_reg;
  fail_log0_reg_t                             fail_log0_reg;
  fail_log1_reg_t                             fail_log1_reg;
  fail_log_status_reg_t                       fail_log_status_reg;
  profile_status_reg_t                        profile_status_reg;
  stream_status_reg_t                         stream_status_reg;

  // Interrupt state
  logic                 [LNL_IRQ_SOURCES-1:0] irq_enable;
  logic                 [LNL_IRQ_SOURCES-1:0] irq_status;
  logic                 [LNL_IRQ_SOURCES-1:0] irq_events;
  logic                 [LNL_IRQ_SOURCES-1:0] irq_write_data;
  logic                                       irq_enable_write;
  logic                                       irq_status_write;
  logic                                       done_seen;
  logic                                       fail_seen;
  logic                                       done_rise;

  assign request_taken = bus.req && !bus.refuse;
  assign write_req = request_taken && request_write;
  assign read_req = request_taken && !request_write;
  assign session_busy = status.armed || status.running;
  assign shadow_empty = (prof_cfg.shadow_state == LNL_SHADOW_EMPTY);

  // A start accepted in this cycle or in the ack cycle before S already locks
  // the configuration, so a write that meets it is refused. We accept the pin
  // here with the session controller's own rule rather than take its accepted
  // start, which would be a path through both units in one cycle.
  assign start_accepted = start_pin && start_allowed;
  assign session_locked = session_busy || start_accepted || start_req;

  // The reader reads its descriptor and drain limit until the drain ends
  assign stream_locked = session_locked || reader_status.draining;

  // Address decode
  always_comb begin
    next_area = AREA_NONE;
    unique case (bus.addr) inside
      LNL_REG_ID, LNL_REG_STATUS, LNL_REG_CYCLES_LO, LNL_REG_CYCLES_HI, LNL_REG_PATTERNS,
      LNL_REG_STALLS, LNL_REG_SHIFTS, LNL_REG_MISR_LO, LNL_REG_MISR_HI,
      LNL_REG_LBIST_MISR_LO, LNL_REG_LBIST_MISR_HI, LNL_REG_FAIL_LOG0, LNL_REG_FAIL_LOG1,
      LNL_REG_FAIL_LOG_STATUS, LNL_REG_PROFILE_STATUS, LNL_REG_VERSION, LNL_REG_TP_STATUS:
      next_area = AREA_RO;
      LNL_REG_CTRL: next_area = AREA_CTRL;
      LNL_REG_LBIST, LNL_REG_SE_TIMING, LNL_REG_WATCHDOG, LNL_REG_LBIST_SEED_LO,
      LNL_REG_LBIST_SEED_HI, LNL_REG_STREAM_SEED_LO, LNL_REG_STREAM_SEED_HI,
      LNL_REG_GOLDEN_LBIST_LO, LNL_REG_GOLDEN_LBIST_HI, LNL_REG_GOLDEN_FINAL_LO,
      LNL_REG_GOLDEN_FINAL_HI:
      next_area = AREA_CONFIG;
      [LNL_REG_STATIC_MASK : LNL_REG_STATIC_MASK + 12'h007]: next_area = AREA_STATIC_MASK;
      [LNL_REG_CHAIN_POLARITY : LNL_REG_CHAIN_POLARITY + 12'h007]: next_area = AREA_CHAIN_POLARITY;
      [LNL_REG_DESC : LNL_REG_DESC + 12'h00F]: next_area = AREA_DESC;
      [LNL_REG_TP_TABLE : LNL_REG_TP_TABLE + 12'h007], LNL_REG_TP_CTRL: next_area = AREA_TP;
      LNL_REG_PROFILE_CTRL: next_area = AREA_PROFILE_CTRL;
      [LNL_REG_PROF_LEN_COUNT : LNL_REG_PROF_LEN_COUNT + 12'h003],
      [LNL_REG_PROF_CELL : LNL_REG_PROF_CELL + 12'h007], LNL_REG_PROF_FAIL,
      LNL_REG_PROF_GEOMETRY, [LNL_REG_PROF_LOG2_LEN : LNL_REG_PROF_LOG2_LEN + 12'h003],
      [LNL_REG_PROF_DICT : LNL_REG_PROF_DICT + 12'h007]:
      next_area = AREA_PROFILE_DATA;
      LNL_REG_STREAM_BASE_LO, LNL_REG_STREAM_BASE_HI, LNL_REG_STREAM_WORDS,
      LNL_REG_STREAM_BURST, LNL_REG_STREAM_TIMING, LNL_REG_STREAM_DRAIN:
      next_area = INFIELD ? AREA_STREAM : AREA_NONE;
      LNL_REG_STREAM_STATUS, LNL_REG_BUS_ERROR_LO, LNL_REG_BUS_ERROR_HI:
      next_area = INFIELD ? AREA_RO : AREA_NONE;
      LNL_REG_IRQ_ENABLE: next_area = INFIELD ? AREA_IRQ_ENABLE : AREA_NONE;
      LNL_REG_IRQ_STATUS: next_area = INFIELD ? AREA_IRQ_STATUS : AREA_NONE;
      default: next_area = AREA_NONE;
    endcase
  end

  // Request copy
  // Taken in every cycle, in reset too, because an APB access phase may begin
  // in the first cycle after reset with its setup phase in the last reset
  // cycle. Nothing reads the copy without req.
  always_ff @(posedge clk) begin
    request_write <= bus.write;
    addr <= bus.addr;
    wdata <= bus.wdata;
    area <= next_area;
  end

  // Configuration and stream reader registers
  lnl_regfile_config u_config (
      .clk       (clk),
      .rst       (rst),
      .area      (area),
      .addr      (addr),
      .wdata     (wdata),
      .write     (accepted_write),
      .value_ok  (value_ok),
      .value     (config_value),
      .cfg       (cfg),
      .stream_cfg(stream_cfg)
  );

  // Write checks
  assign new_ctrl = wdata;
  assign new_profile_ctrl = wdata;

  // Start rules: no session, no drain, a committed active profile, and at least
  // one LBIST pattern in an LBIST only session. The reader's draining flag
  // arrives late, so it meets the other rules, kept as one net, in the last
  // gate.
  assign lbist_setting_ok = !cfg.lbist_only || (cfg.lbist_patterns != '0);
  assign start_ready = !session_busy && !start_req && prof_cfg.active_valid && lbist_setting_ok;
  assign start_allowed = start_ready && !reader_status.draining;
  assign ctrl_start_allowed = start_allowed && !start_pin;

  // Profile rules. A start pin accepted in the cycle locks an activate too,
  // but it arrives late, so it is applied after these rules.
  always_comb begin
    profile_ctrl_ok = 1'b1;
    if (new_profile_ctrl.commit && new_profile_ctrl.activate) begin
      profile_ctrl_ok = 1'b0;
    end else if (new_profile_ctrl.commit) begin
      profile_ctrl_ok = shadow_empty;
    end else if (new_profile_ctrl.activate) begin
      profile_ctrl_ok = (prof_cfg.shadow_state == LNL_SHADOW_READY) && !session_busy && !start_req;
    end
  end
  assign profile_pin_locked = new_profile_ctrl.activate && start_accepted;

  always_comb begin
    write_ok = 1'b0;
    unique case (area)
      AREA_CTRL: write_ok = !new_ctrl.start_session || ctrl_start_allowed;
      AREA_CONFIG, AREA_STATIC_MASK, AREA_CHAIN_POLARITY, AREA_DESC, AREA_TP:
      write_ok = !session_locked && value_ok;
      AREA_PROFILE_CTRL: write_ok = profile_ctrl_ok && !profile_pin_locked;
      AREA_PROFILE_DATA: write_ok = shadow_empty;
      AREA_STREAM: write_ok = !stream_locked && value_ok;
      AREA_IRQ_ENABLE, AREA_IRQ_STATUS: write_ok = 1'b1;
      default: write_ok = 1'b0;
    endcase
  end

  // The tables answer accepted late in the cycle, so it only reaches the
  // response, in its last gate, and never a write enable of this file
  assign read_error = (area == AREA_NONE);
  assign request_error = bus.req && (bus.refuse || (request_write ? !write_ok : read_error));
  assign profile_data_write = write_req && (area == AREA_PROFILE_DATA);
  assign profile_refused = profile_data_write && !prof_cfg.accepted;
  assign accepted_write = write_req && write_ok;
  assign ctrl_write = accepted_write && (area == AREA_CTRL);

  // Profile forwarding
  assign prof_cfg.addr = addr;
  assign prof_cfg.wdata = wdata;
  assign profile_write_ready = request_write && (area == AREA_PROFILE_DATA) && shadow_empty;
  assign profile_commit_ready = request_write && (area == AREA_PROFILE_CTRL) && profile_ctrl_ok
      && new_profile_ctrl.commit;
  assign profile_activate_ready = request_write && (area == AREA_PROFILE_CTRL) && profile_ctrl_ok
      && new_profile_ctrl.activate;
  assign prof_cfg.write = request_taken && profile_write_ready;
  assign prof_cfg.commit = request_taken && profile_commit_ready;
  assign prof_cfg.activate = request_taken && profile_activate_ready && !start_accepted;

  // Status views
  always_comb begin
    status_reg = '0;
    status_reg.armed = status.armed;
    status_reg.running = status.running;
    status_reg.done = status.done;
    status_reg.pass = status.pass;
    status_reg.fail = status.fail;
    status_reg.error = status.error;
    status_reg.lbist_match = status.lbist_match;
    status_reg.final_match = status.final_match;

    // The log's storage has no reset and keeps popped entries, so its head
    // slot is shown only while the log holds an entry
    fail_log0_reg = '0;
    fail_log1_reg = '0;
    if (status.fail_log_valid) begin
      fail_log0_reg.valid = 1'b1;
      fail_log0_reg.slice = status.fail_log_head.slice;
      fail_log0_reg.mismatch = status.fail_log_head.mismatch;

      fail_log1_reg.pattern = status.fail_log_head.pattern;
      fail_log1_reg.pass = status.fail_log_head.pass;
      fail_log1_reg.diagnose = status.fail_log_head.diagnose;
    end

    fail_log_status_reg = '0;
    fail_log_status_reg.dropped = status.fail_log_dropped;
    fail_log_status_reg.overflow = status.fail_log_overflow;
    fail_log_status_reg.entries = status.fail_log_count;

    profile_status_reg = '0;
    profile_status_reg.shadow_state = prof_cfg.shadow_state;
    profile_status_reg.active_bank = prof_cfg.active_bank;
    profile_status_reg.refused = prof_cfg.commit_error;
    profile_status_reg.reason = prof_cfg.commit_reason;

    stream_status_reg = '0;
    stream_status_reg.draining = reader_status.draining;
    stream_status_reg.delivered = reader_status.delivered[DELIVERED_W-1:0];
  end

  // Read mux
  always_comb begin
    register_value = '0;
    unique case (area)
      AREA_RO: begin
        unique case (addr)
          LNL_REG_ID: register_value = LNL_BLOCK_ID;
          LNL_REG_VERSION: register_value = LNL_VERSION;
          LNL_REG_TP_STATUS: register_value = DATA_W'(status.tp);
          LNL_REG_STATUS: register_value = status_reg;
          LNL_REG_CYCLES_LO: register_value = status.cycles[31:0];
          LNL_REG_CYCLES_HI: register_value = status.cycles[63:32];
          LNL_REG_PATTERNS: register_value = status.patterns;
          LNL_REG_STALLS: register_value = status.stalls;
          LNL_REG_SHIFTS: register_value = status.shifts;
          LNL_REG_MISR_LO: register_value = status.misr[31:0];
          LNL_REG_MISR_HI: register_value = status.misr[63:32];
          LNL_REG_LBIST_MISR_LO: register_value = status.lbist_misr[31:0];
          LNL_REG_LBIST_MISR_HI: register_value = status.lbist_misr[63:32];
          LNL_REG_FAIL_LOG0: register_value = fail_log0_reg;
          LNL_REG_FAIL_LOG1: register_value = fail_log1_reg;
          LNL_REG_FAIL_LOG_STATUS: register_value = fail_log_status_reg;
          LNL_REG_PROFILE_STATUS: register_value = profile_status_reg;
          LNL_REG_STREAM_STATUS: register_value = stream_status_reg;
          LNL_REG_BUS_ERROR_LO: register_value = reader_status.error_addr[DATA_W-1:0];
          LNL_REG_BUS_ERROR_HI:
          register_value = DATA_W'(reader_status.error_addr[LNL_AXI_ADDR_W-1:DATA_W]);
          default: register_value = '0;
        endcase
      end
      AREA_CONFIG, AREA_STATIC_MASK, AREA_CHAIN_POLARITY, AREA_DESC, AREA_TP, AREA_STREAM:
      register_value = config_value;
      AREA_IRQ_ENABLE: register_value = DATA_W'(irq_enable);
      AREA_IRQ_STATUS: register_value = DATA_W'(irq_status);
      default: register_value = '0;
    endcase
  end

  assign profile_read = read_req && (area == AREA_PROFILE_DATA);

  // Interrupt events
  always_ff @(posedge clk) begin
    if (rst) begin
      done_seen <= 1'b0;
      fail_seen <= 1'b0;
    end else begin
      done_seen <= status.done;
      fail_seen <= status.fail;
    end
  end

  assign done_rise = status.done && !done_seen;

  always_comb begin
    irq_events = '0;
    irq_events[LNL_IRQ_DONE] = done_rise;
    irq_events[LNL_IRQ_FAIL] = status.fail && !fail_seen;
    irq_events[LNL_IRQ_ERROR] = done_rise && (status.error != LNL_ERR_NONE);
    irq_events[LNL_IRQ_LOG_NOT_EMPTY] = status.fail_log_valid;
    irq_events[LNL_IRQ_LOG_OVERFLOW] = status.fail_log_overflow;
  end

  // Interrupt registers. Writes are held for a cycle so that they act at the
  // end of the ack cycle, where a source event of that cycle wins over its
  // clear.
  always_ff @(posedge clk) begin
    if (rst) begin
      irq_enable_write <= 1'b0;
      irq_status_write <= 1'b0;
      irq_write_data   <= '0;
    end else begin
      irq_enable_write <= accepted_write && (area == AREA_IRQ_ENABLE);
      irq_status_write <= accepted_write && (area == AREA_IRQ_STATUS);
      irq_write_data   <= wdata[LNL_IRQ_SOURCES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_enable <= '0;
      irq_status <= '0;
      irq        <= 1'b0;
    end else if (INFIELD) begin
      if (irq_enable_write) begin
        irq_enable <= irq_write_data;
      end
      if (irq_status_write) begin
        irq_status <= (irq_status & ~irq_write_data) | irq_events;
      end else begin
        irq_status <= irq_status | irq_events;
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // Response and CTRL strobes
  always_ff @(posedge clk) begin
    if (rst) begin
      bus.ack <= 1'b0;
      bus.error <= 1'b0;
      bus.rdata <= '0;
      start_req <= 1'b0;
      abort_req <= 1'b0;
      clear_req <= 1'b0;
      fail_log_pop <= 1'b0;
    end else begin
      bus.ack <= bus.req;
      bus.error <= request_error || profile_refused;
      bus.rdata <= (profile_read ? prof_cfg.rdata : '0) | (read_req ? register_value : '0);
      start_req <= ctrl_write && new_ctrl.start_session;
      abort_req <= ctrl_write && new_ctrl.abort_session;
      clear_req <= ctrl_write && new_ctrl.clear_status && !status.running;
      fail_log_pop <= ctrl_write && new_ctrl.pop_log;
    end
  end

endmodule
