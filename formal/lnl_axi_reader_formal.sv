// Prefetch room, outstanding limit, read-address and stream-error rules of the
// stream reader against any slave and any session sequence, with one
// configuration
module lnl_axi_reader_formal
  import lnl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 start,
    input logic                                 ended,
    input logic                                 stop,
    input logic                                 lbist_only,
    input lnl_error_e                           session_error,
    input lnl_stream_cfg_t                      cfg,
    input logic                                 decoder_starved,
    input logic                                 arready,
    input logic            [  LNL_AXI_ID_W-1:0] rid,
    input logic            [LNL_AXI_DATA_W-1:0] rdata,
    input logic            [               1:0] rresp,
    input logic                                 rlast,
    input logic                                 rvalid,
    input logic            [LNL_LANE_CNT_W-1:0] room
);

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(LNL_AXI_DATA_W),
      .LANES(1)
  ) words ();

  logic               [  LNL_AXI_ID_W-1:0] arid;
  logic               [LNL_AXI_ADDR_W-1:0] araddr;
  logic               [ LNL_AXI_LEN_W-1:0] arlen;
  logic               [               2:0] arsize;
  logic               [               1:0] arburst;
  logic               [               3:0] arcache;
  logic               [               2:0] arprot;
  logic                                    arvalid;
  logic                                    rready;
  logic                                    error_valid;
  lnl_error_e                              error_code;
  lnl_reader_status_t                      status;

  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.start          = start;
  assign session.running        = 1'b0;
  assign session.stop           = stop;
  assign session.ended          = ended;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only     = lbist_only;
  assign session.lbist_geometry = '0;
  assign words.room             = room;

  lnl_axi_reader u_reader (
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

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // One configuration for the whole trace. A start only comes after the end
  // of the last session, and the end flags fall only with a start.
  lnl_stream_cfg_t cfg_before;
  logic            ended_before;
  logic            stop_before;
  logic            start_before;
  logic            session_live;

  always_ff @(posedge clk) begin
    cfg_before   <= cfg;
    ended_before <= ended;
    stop_before  <= stop;
    start_before <= start;
    if (rst) begin
      session_live <= 1'b0;
    end else if (start) begin
      session_live <= 1'b1;
    end else if (ended || stop) begin
      session_live <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!start || !session_live);
    if (started) begin
      assume (cfg == cfg_before);
    end
    if (started && ended_before && !ended) begin
      assume (start || start_before);
    end
    if (started && stop_before && !stop) begin
      assume (start || start_before);
    end
    if (started && start_before) begin
      assume (!ended && !stop);
    end
    assume (cfg.burst_len >= 6'd1 && cfg.burst_len <= LNL_PREFETCH_CNT_W'(LNL_BURST_MAX));
    assume (cfg.outstanding >= 4'd1 && cfg.outstanding <= 4'(LNL_OUTSTANDING_MAX));
  end

  // Address channel history
  logic                      pending;
  logic [  LNL_AXI_ID_W-1:0] pending_id;
  logic [LNL_AXI_ADDR_W-1:0] pending_addr;
  logic [ LNL_AXI_LEN_W-1:0] pending_len;
  logic                      rst_before;
  logic                      arvalid_next_before;
  logic                      loaded_before;

  // Stream error history
  logic                      detected_before;
  logic                      failed_before;
  logic                      bus_session_before;
  logic [LNL_AXI_ADDR_W-1:0] deliver_addr_before;
  logic [LNL_AXI_ADDR_W-1:0] error_addr_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
    end else begin
      pending <= arvalid && !arready;
    end
    pending_id          <= arid;
    pending_addr        <= araddr;
    pending_len         <= arlen;
    rst_before          <= rst;
    arvalid_next_before <= u_reader.arvalid_next;
    loaded_before       <= u_reader.issue;
    detected_before     <= u_reader.error_detected;
    failed_before       <= u_reader.stream_failed;
    bus_session_before  <= (session_error == LNL_ERR_BUS);
    deliver_addr_before <= u_reader.deliver_addr;
    error_addr_before   <= u_reader.error_addr;
  end

  // Beats owed by the bursts in the tracker, for the induction
  localparam int unsigned TrackerAddrW = $clog2(LNL_OUTSTANDING_MAX);
  localparam int unsigned PrefetchAddrW = $clog2(LNL_PREFETCH_DEPTH);
  localparam int unsigned SumW = LNL_PREFETCH_CNT_W + TrackerAddrW;
  localparam int unsigned BurstsW = $clog2(LNL_OUTSTANDING_MAX + 1);
  localparam int unsigned PageWordW = 11;

  logic                          fresh;
  logic [              SumW-1:0] tracked_beats;
  logic [              SumW-1:0] fresh_beats;
  logic                          entries_in_range;
  logic [      TrackerAddrW-1:0] entry_ptr;
  logic [LNL_PREFETCH_CNT_W-1:0] entry_beats;

  assign fresh = arvalid && !u_reader.ar_raised;
  assign fresh_beats = fresh ? SumW'(u_reader.ar_beats) : '0;

  always_comb begin
    tracked_beats = '0;
    entries_in_range = 1'b1;
    for (int i = 0; i < LNL_OUTSTANDING_MAX; i++) begin
      entry_ptr   = u_reader.u_tracker.read_ptr + TrackerAddrW'(i);
      entry_beats = u_reader.u_tracker.u_storage.mem[entry_ptr];
      if (BurstsW'(i) < u_reader.tracker_count) begin
        tracked_beats = tracked_beats + SumW'(entry_beats);
        if (entry_beats == '0 || entry_beats > LNL_PREFETCH_CNT_W'(LNL_BURST_MAX)) begin
          entries_in_range = 1'b0;
        end
      end
    end
    if (u_reader.tracker_count != '0) begin
      tracked_beats = tracked_beats - SumW'(u_reader.beat_index);
    end
  end

  logic [LNL_PREFETCH_CNT_W:0] reserved;
  logic [       PageWordW-1:0] burst_last_word;

  assign reserved = {1'b0, u_reader.prefetch_count} + {1'b0, u_reader.owed};
  assign burst_last_word = PageWordW'(araddr[11:3]) + PageWordW'(arlen);

  always_comb begin
    if (started) begin
      a_arvalid_flop : assert (arvalid == (rst_before ? 1'b0 : arvalid_next_before));
      a_rready_flop : assert (rready == !rst_before);
      a_error_flop : assert (error_valid == (rst_before ? 1'b0 : detected_before));
      a_bus_error_addr_by_session :
      assert (u_reader.error_addr == error_addr_before || rst_before || bus_session_before);
    end
    if (started && !rst) begin
      a_reserve_limit : assert (reserved <= (LNL_PREFETCH_CNT_W + 1)'(LNL_PREFETCH_DEPTH));
      a_prefetch_no_overflow : assert (!(u_reader.prefetch_push && u_reader.prefetch_full));
      a_prefetch_no_underflow : assert (!(u_reader.prefetch_pop && u_reader.prefetch_empty));
      a_bursts_limit : assert (!u_reader.stream_open || u_reader.bursts <= cfg.outstanding);
      a_bursts_max : assert (u_reader.bursts <= BurstsW'(LNL_OUTSTANDING_MAX));
      a_tracker_behind : assert (u_reader.tracker_count <= u_reader.bursts);
      a_tracker_no_overflow : assert (!(u_reader.ar_first && u_reader.tracker_full));
      a_owed_with_bursts : assert ((u_reader.bursts != '0) || (u_reader.owed == '0));
      a_raised_held : assert (!u_reader.ar_raised || arvalid);
      a_index_idle : assert (!u_reader.tracker_empty || u_reader.beat_index == '0);
      a_open_live : assert (!u_reader.stream_open || session_live);
      a_fresh_live : assert (!fresh || session_live);
      a_owed_exact : assert (SumW'(u_reader.owed) == tracked_beats + fresh_beats);
      a_bursts_exact : assert (u_reader.bursts == u_reader.tracker_count + BurstsW'(fresh));
      a_entries_in_range : assert (entries_in_range);
      a_beat_in_burst :
      assert (u_reader.tracker_empty || u_reader.beat_index < u_reader.head_beats);
      a_fresh_beats :
      assert (!fresh || (u_reader.ar_beats != '0 && LNL_AXI_LEN_W'(u_reader.ar_beats) == arlen + 1'b1));
      a_tracker_write :
      assert (u_reader.u_tracker.write_ptr == u_reader.u_tracker.read_ptr + TrackerAddrW'(u_reader.tracker_count));
      a_prefetch_write :
      assert (u_reader.u_prefetch.write_ptr == u_reader.u_prefetch.read_ptr + PrefetchAddrW'(u_reader.prefetch_count));
      a_ar_held : assert (!pending || arvalid);
      a_ar_stable :
      assert (!pending || (arid == pending_id && araddr == pending_addr && arlen == pending_len));
      a_no_load_after_end : assert (!(u_reader.issue && (ended || stop) && !start));
      a_ar_none_after_end : assert (!(arvalid && (ended || stop)) || pending || loaded_before);
      a_ar_owed_after_end :
      assert (!(fresh && (ended || stop) && !u_reader.drain_expired) || status.draining);
      a_ar_no_page_cross : assert (!arvalid || burst_last_word < PageWordW'(LNL_AXI_BOUNDARY / 8));
      a_ar_len : assert (!arvalid || arlen < LNL_AXI_LEN_W'(LNL_BURST_MAX));
      a_failed_after_error : assert (!error_valid || u_reader.stream_failed);
      a_no_delivery_after_error :
      assert (!u_reader.stream_failed || (words.avail == '0 && !u_reader.error_detected));
      a_bad_word_held :
      assert (!failed_before || start_before || rst_before || u_reader.deliver_addr == deliver_addr_before);
    end
  end

endmodule
