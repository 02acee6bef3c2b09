// Register bus, locking, start and interrupt checks of the register file
module lnl_regfile_chk
  import lnl_pkg::*;
#(
    parameter bit INFIELD = 1'b0,
    parameter int unsigned POLARITY_WORD_W = $clog2(LNL_CHAINS / LNL_REG_DATA_W)
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  req,
    input logic                                  write,
    input logic            [ LNL_REG_ADDR_W-1:0] addr,
    input logic            [ LNL_REG_DATA_W-1:0] wdata,
    input logic                                  bus_write,
    input logic            [ LNL_REG_ADDR_W-1:0] bus_addr,
    input logic            [ LNL_REG_DATA_W-1:0] bus_wdata,
    input logic                                  refuse,
    input logic                                  ack,
    input logic                                  error,
    input logic            [ LNL_REG_DATA_W-1:0] rdata,
    input logic                                  session_busy,
    input logic                                  session_locked,
    input logic                                  stream_locked,
    input lnl_cfg_t                              cfg,
    input logic                                  polarity_request,
    input logic                                  polarity_write,
    input logic                                  tp_request,
    input logic                                  lbist_request,
    input logic                                  lbist_write,
    input lnl_stream_cfg_t                       stream_cfg,
    input logic                                  start_pin,
    input logic                                  start_allowed,
    input logic                                  start_req,
    input logic                                  abort_req,
    input logic                                  clear_req,
    input logic                                  fail_log_pop,
    input logic                                  read_request,
    input logic                                  fail_log_valid,
    input logic                                  ctrl_start_write,
    input logic                                  write_ok,
    input logic                                  accepted_write,
    input logic                                  profile_change,
    input logic                                  profile_activate,
    input logic                                  profile_write,
    input logic                                  profile_accepted,
    input logic                                  shadow_empty,
    input logic                                  irq_enable_write,
    input logic                                  draining,
    input logic                                  active_valid,
    input logic                                  lbist_setting_ok,
    input logic                                  stream_write,
    input logic            [LNL_IRQ_SOURCES-1:0] irq_events,
    input logic            [LNL_IRQ_SOURCES-1:0] irq_status,
    input logic            [LNL_IRQ_SOURCES-1:0] irq_enable,
    input logic                                  irq_status_write,
    input logic            [LNL_IRQ_SOURCES-1:0] irq_write_data,
    input logic                                  irq
);

  // Synchronizer outputs are random until the first reset reaches them, and
  // $past looks one edge back, so we also wait one edge after every reset
  bit   reset_seen = 1'b0;
  logic reset_q;
  always_ff @(posedge clk) begin
    reset_q <= rst;
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end
  wire inactive = rst || reset_q || !reset_seen;

  // Bus protocol
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (inactive) req |=> !req);
  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (inactive) req |=> ack);
  a_ack_only_after_req :
  assert property (@(posedge clk) disable iff (inactive) ack |-> $past(req));
  a_error_with_ack :
  assert property (@(posedge clk) disable iff (inactive) error |-> ack);

  // The request acts on the copy of the cycle before req, so the host must
  // have held write, address and write data since then. The first cycle after
  // reset is checked too, because the copy is also taken in reset.
  a_request_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      req |-> (write == bus_write) && (addr == bus_addr) && (!write || (wdata == bus_wdata)));

  // A refused request writes nothing and is answered with an error
  a_refused_error :
  assert property (@(posedge clk) disable iff (inactive) req && refuse |=> ack && error);
  a_refused_no_write :
  assert property (@(posedge clk) disable iff (inactive)
      req && refuse |-> !accepted_write && !profile_change);
  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (inactive) req && refuse |=> $stable(
      cfg
  ) && $stable(
      stream_cfg
  ) && !start_req && !abort_req && !clear_req && !fail_log_pop && !irq_enable_write &&
      !irq_status_write);

  // Strobes come with an accepted write
  a_strobe_with_ack :
  assert property (@(posedge clk) disable iff (inactive)
      (start_req || abort_req || clear_req || fail_log_pop) |-> ack && !error);
  a_start_idle :
  assert property (@(posedge clk) disable iff (inactive) start_req |-> !$past(session_busy));
  a_start_rules :
  assert property (@(posedge clk) disable iff (inactive) start_req |-> $past(
      active_valid && !draining && lbist_setting_ok && !start_pin
  ));
  a_pin_locks :
  assert property (@(posedge clk) disable iff (inactive)
      start_pin && start_allowed |-> session_locked);
  a_refused_pin_no_lock :
  assert property (@(posedge clk) disable iff (inactive)
      start_pin && !start_allowed && !session_busy && !start_req |-> !session_locked);
  a_pulse_not_with_start :
  assert property (@(posedge clk) disable iff (inactive) start_req |-> !start_allowed);

  // Profile strobes only for an accepted PROFILE_CTRL or profile data write,
  // and no activate while the configuration is locked
  a_profile_strobe_accepted :
  assert property (@(posedge clk) disable iff (inactive) profile_change |-> accepted_write);
  a_activate_unlocked :
  assert property (@(posedge clk) disable iff (inactive) profile_activate |-> !session_locked);

  // Profile data writes answer the tables' accepted flag
  a_profile_response :
  assert property (@(posedge clk) disable iff (inactive) profile_write |=> error != $past(
      profile_accepted && shadow_empty
  ));

  // FAIL_LOG0 and FAIL_LOG1 of an empty log read zero
  logic fail_log_read;
  assign fail_log_read = read_request
      && ((addr == LNL_REG_FAIL_LOG0) || (addr == LNL_REG_FAIL_LOG1));

  a_fail_log_empty_zero :
  assert property (@(posedge clk) disable iff (inactive)
      fail_log_read && !fail_log_valid |=> rdata == '0);

  // Locked configuration
  a_locked :
  assert property (@(posedge clk) disable iff (inactive) $past(session_locked) |-> $stable(cfg));
  a_stream_locked :
  assert property (@(posedge clk) disable iff (inactive) $past(
      session_locked || draining
  ) |-> $stable(
      stream_cfg
  ));

  // Chain polarity: reset to zero, written word by word while unlocked, and
  // otherwise held
  logic [POLARITY_WORD_W-1:0] polarity_word;
  logic [     LNL_CHAINS-1:0] polarity_next;
  assign polarity_word = addr[POLARITY_WORD_W-1:0];
  always_comb begin
    polarity_next = cfg.chain_polarity;
    if (polarity_write) begin
      polarity_next[polarity_word*LNL_REG_DATA_W+:LNL_REG_DATA_W] = wdata;
    end
  end

  a_polarity_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) reset_q |-> (cfg.chain_polarity == '0));
  a_polarity_unlocked :
  assert property (@(posedge clk) disable iff (inactive) polarity_write |-> !session_locked);
  a_polarity_next :
  assert property (@(posedge clk) disable iff (inactive) cfg.chain_polarity == $past(
      polarity_next
  ));

  // LBIST hold rate: reset to 0, taken from bits 29:28 of an accepted LBIST
  // write and otherwise held
  localparam int unsigned LBIST_HOLD_LSB = 28;

  logic [LNL_LBIST_HOLD_W-1:0] written_hold;
  assign written_hold = wdata[LBIST_HOLD_LSB+:LNL_LBIST_HOLD_W];

  a_lbist_hold_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) reset_q |-> (cfg.lbist_hold == '0));
  a_lbist_hold_unlocked :
  assert property (@(posedge clk) disable iff (inactive) lbist_write |-> !session_locked);
  a_lbist_hold_next :
  assert property (@(posedge clk) disable iff (inactive) cfg.lbist_hold == $past(
      lbist_write ? written_hold : cfg.lbist_hold
  ));

  // Test-point table and phase count: reset to an empty table and P = 1, and
  // P always 1 to 8, because a write outside that range is clamped
  a_tp_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      reset_q |-> (cfg.tp_table == '0) && (cfg.tp_phases == LNL_TP_PHASES_W'(1)));
  a_tp_phases_range :
  assert property (@(posedge clk) disable iff (inactive)
      (cfg.tp_phases != '0) && (cfg.tp_phases <= LNL_TP_PHASES_W'(LNL_TP_ENTRIES)));

  a_stream_refused_draining :
  assert property (@(posedge clk) disable iff (inactive) stream_write && draining |=> error);
  a_stream_ranges :
  assert property (@(posedge clk) disable iff (inactive)
      (stream_cfg.burst_len != '0) && (stream_cfg.burst_len <= 6'(LNL_BURST_MAX))
      && (stream_cfg.outstanding != '0) && (stream_cfg.outstanding <= 4'(LNL_OUTSTANDING_MAX))
      && (stream_cfg.period != '0) && (stream_cfg.start_delay != '0));
  a_se_ranges :
  assert property (@(posedge clk) disable iff (inactive)
      (cfg.se_setup >= LNL_SE_W'(LNL_SE_MIN)) && (cfg.se_setup <= LNL_SE_W'(LNL_SE_MAX))
      && (cfg.se_hold >= LNL_SE_W'(LNL_SE_MIN)) && (cfg.se_hold <= LNL_SE_W'(LNL_SE_MAX))
      && (cfg.se_pipe <= LNL_SE_PIPE_W'(LNL_SE_PIPE_MAX)));

  // Interrupt rules: events set, a clear never beats its own event, and irq
  // follows the enabled status one cycle later
  a_irq_set :
  assert property (@(posedge clk) disable iff (inactive)
      INFIELD && (irq_events != '0) |=> (irq_status & $past(
      irq_events
  )) == $past(
      irq_events
  ));
  a_irq_kept :
  assert property (@(posedge clk) disable iff (inactive)
      INFIELD && !irq_status_write |=> (irq_status & $past(
      irq_status
  )) == $past(
      irq_status
  ));
  a_irq_cleared :
  assert property (@(posedge clk) disable iff (inactive)
      INFIELD && irq_status_write |=>
      (irq_status & $past(
      irq_write_data & ~irq_events
  )) == '0);
  a_irq_level :
  assert property (@(posedge clk) disable iff (inactive) INFIELD |=> irq == $past(
      |(irq_status & irq_enable)
  ));
  a_irq_tester :
  assert property (@(posedge clk) disable iff (inactive) !INFIELD |-> !irq && (irq_status == '0));

  // Refused writes that the register map alone would take
  c_refused_write :
  cover property (@(posedge clk) disable iff (inactive) req && refuse && write && write_ok);

  // Start refused for each reason
  c_start_refused_busy :
  cover property (@(posedge clk) disable iff (inactive) ctrl_start_write && !write_ok && session_busy);
  c_start_refused_draining :
  cover property (@(posedge clk) disable iff (inactive)
      ctrl_start_write && !write_ok && !session_busy && draining);
  c_start_refused_no_profile :
  cover property (@(posedge clk) disable iff (inactive)
      ctrl_start_write && !write_ok && !session_busy && !draining && !active_valid);
  c_start_refused_lbist_only :
  cover property (@(posedge clk) disable iff (inactive)
      ctrl_start_write && !write_ok && !session_busy && !draining && active_valid
      && !lbist_setting_ok);
  c_start_refused_pin :
  cover property (@(posedge clk) disable iff (inactive)
      ctrl_start_write && !write_ok && start_pin && start_allowed);
  c_pin_refused :
  cover property (@(posedge clk) disable iff (inactive) INFIELD && start_pin && !start_allowed);
  c_profile_write_refused :
  cover property (@(posedge clk) disable iff (inactive)
      profile_write && shadow_empty && !profile_accepted);
  c_pulse_refused_draining :
  cover property (@(posedge clk) disable iff (inactive) INFIELD && !start_allowed && draining
      && !session_busy);
  c_fail_log_read_empty :
  cover property (@(posedge clk) disable iff (inactive) fail_log_read && !fail_log_valid);
  c_polarity_write :
  cover property (@(posedge clk) disable iff (inactive) polarity_write);
  c_polarity_write_locked :
  cover property (@(posedge clk) disable iff (inactive) polarity_request && session_locked);
  c_lbist_hold_written :
  cover property (@(posedge clk) disable iff (inactive)
      lbist_write && (written_hold == LNL_LBIST_HOLD_W'(LNL_LBIST_HOLD_MAX)));
  c_lbist_write_locked :
  cover property (@(posedge clk) disable iff (inactive)
      lbist_request && session_locked && (written_hold != cfg.lbist_hold));
  c_tp_write_locked :
  cover property (@(posedge clk) disable iff (inactive) tp_request && session_locked);
  c_tp_phases_clamped :
  cover property (@(posedge clk) disable iff (inactive)
      tp_request && !session_locked && (addr == LNL_REG_TP_CTRL)
      && ((wdata[LNL_TP_PHASES_W-1:0] == '0)
      || (wdata[LNL_TP_PHASES_W-1:0] > LNL_TP_PHASES_W'(LNL_TP_ENTRIES))));
  c_stream_write_locked :
  cover property (@(posedge clk) disable iff (inactive) stream_write && session_locked);
  c_stream_write_draining :
  cover property (@(posedge clk) disable iff (inactive)
      stream_write && draining && !session_locked);
  c_stream_write_out_of_range :
  cover property (@(posedge clk) disable iff (inactive)
      stream_write && !stream_locked && !write_ok);

  // Each interrupt source set and cleared
  c_irq_done_set :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq_status[LNL_IRQ_DONE]));
  c_irq_done_clear :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq_status[LNL_IRQ_DONE]));
  c_irq_fail_set :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq_status[LNL_IRQ_FAIL]));
  c_irq_fail_clear :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq_status[LNL_IRQ_FAIL]));
  c_irq_error_set :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq_status[LNL_IRQ_ERROR]));
  c_irq_error_clear :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq_status[LNL_IRQ_ERROR]));
  c_irq_log_set :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq_status[LNL_IRQ_LOG_NOT_EMPTY]));
  c_irq_log_clear :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq_status[LNL_IRQ_LOG_NOT_EMPTY]));
  c_irq_overflow_set :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq_status[LNL_IRQ_LOG_OVERFLOW]));
  c_irq_overflow_clear :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq_status[LNL_IRQ_LOG_OVERFLOW]));
  c_irq_clear_meets_event :
  cover property (@(posedge clk) disable iff (inactive)
      irq_status_write && ((irq_write_data & irq_events) != '0));
  c_irq_rise :
  cover property (@(posedge clk) disable iff (inactive) $rose(irq));
  c_irq_fall :
  cover property (@(posedge clk) disable iff (inactive) $fell(irq));

endmodule

bind lnl_regfile lnl_regfile_chk #(
    .INFIELD(INFIELD)
) u_lnl_regfile_chk (
    .clk             (clk),
    .rst             (rst),
    .req             (bus.req),
    .write           (request_write),
    .addr            (addr),
    .wdata           (wdata),
    .bus_write       (bus.write),
    .bus_addr        (bus.addr),
    .bus_wdata       (bus.wdata),
    .refuse          (bus.refuse),
    .ack             (bus.ack),
    .error           (bus.error),
    .rdata           (bus.rdata),
    .session_busy    (session_busy),
    .session_locked  (session_locked),
    .stream_locked   (stream_locked),
    .cfg             (cfg),
    .polarity_request(write_req && (area == AREA_CHAIN_POLARITY)),
    .polarity_write  (accepted_write && (area == AREA_CHAIN_POLARITY)),
    .tp_request      (write_req && (area == AREA_TP)),
    .lbist_request   (write_req && (area == AREA_CONFIG) && (addr == LNL_REG_LBIST)),
    .lbist_write     (accepted_write && (area == AREA_CONFIG) && (addr == LNL_REG_LBIST)),
    .stream_cfg      (stream_cfg),
    .start_pin       (start_pin),
    .start_allowed   (start_allowed),
    .start_req       (start_req),
    .abort_req       (abort_req),
    .clear_req       (clear_req),
    .fail_log_pop    (fail_log_pop),
    .read_request    (read_req),
    .fail_log_valid  (status.fail_log_valid),
    .ctrl_start_write(write_req && (area == AREA_CTRL) && new_ctrl.start_session),
    .write_ok        (write_ok),
    .accepted_write  (accepted_write),
    .profile_change  (prof_cfg.write || prof_cfg.commit || prof_cfg.activate),
    .profile_activate(prof_cfg.activate),
    .profile_write   (profile_data_write),
    .profile_accepted(prof_cfg.accepted),
    .shadow_empty    (shadow_empty),
    .irq_enable_write(irq_enable_write),
    .draining        (reader_status.draining),
    .active_valid    (prof_cfg.active_valid),
    .lbist_setting_ok(lbist_setting_ok),
    .stream_write    (write_req && (area == AREA_STREAM)),
    .irq_events      (irq_events),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .irq_status_write(irq_status_write),
    .irq_write_data  (irq_write_data),
    .irq             (irq)
);
