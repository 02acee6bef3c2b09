// AXI4 read master of the in-field build. We request the stream words in
// order with INCR bursts of at most half the 32-word prefetch FIFO, several
// outstanding, and only while the FIFO has room for every beat owed. Beats
// carry a bad flag through the FIFO, and the window takes one word at each
// needed delivery point, so bus latency only shows as an underrun. Stream
// errors leave through a register, and every AXI output comes straight from a
// flop. Beats forgotten at the drain limit are counted per tag, and a start
// that would reuse a tag still owed such beats is held off through draining.
module lnl_axi_reader
  import lnl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst,
           lnl_session_if.unit                      session,
    input  lnl_error_e                              session_error,
    input  lnl_stream_cfg_t                         cfg,
    input  logic                                    decoder_starved,
    // Read address
    output logic               [  LNL_AXI_ID_W-1:0] arid,
    output logic               [LNL_AXI_ADDR_W-1:0] araddr,
    output logic               [ LNL_AXI_LEN_W-1:0] arlen,
    output logic               [               2:0] arsize,
    output logic               [               1:0] arburst,
    output logic               [               3:0] arcache,
    output logic               [               2:0] arprot,
    output logic                                    arvalid,
    input  logic                                    arready,
    // Read data
    input  logic               [  LNL_AXI_ID_W-1:0] rid,
    input  logic               [LNL_AXI_DATA_W-1:0] rdata,
    // EXOKAY reads as OKAY, so only bit 1 is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [               1:0] rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    rlast,
    input  logic                                    rvalid,
    output logic                                    rready,
    // Window and session
           lnl_word_if.source                       words,
    output logic                                    error_valid,
    output lnl_error_e                              error_code,
    output lnl_reader_status_t                      status
);

  localparam int unsigned BEATS_W = LNL_PREFETCH_CNT_W;
  localparam int unsigned RESERVE_W = BEATS_W + 1;
  localparam int unsigned BURSTS_W = $clog2(LNL_OUTSTANDING_MAX + 1);
  localparam int unsigned WORD_BYTES = LNL_AXI_DATA_W / 8;
  localparam int unsigned BYTE_OFFSET_W = $clog2(WORD_BYTES);
  localparam int unsigned PAGE_WORDS = LNL_AXI_BOUNDARY / WORD_BYTES;
  localparam int unsigned PAGE_INDEX_W = $clog2(PAGE_WORDS);
  localparam int unsigned BURST_INDEX_W = $clog2(LNL_BURST_MAX);
  localparam int unsigned PREFETCH_W = LNL_AXI_DATA_W + 1;
  localparam int unsigned PREFETCH_ADDR_W = $clog2(LNL_PREFETCH_DEPTH);
  localparam int unsigned TRACKER_ADDR_W = $clog2(LNL_OUTSTANDING_MAX);
  localparam int unsigned DELAY_W = 16;
  localparam int unsigned WORDS_W = LNL_STREAM_WORDS_W;
  localparam int unsigned ADDR_W = LNL_AXI_ADDR_W;
  localparam int unsigned TAGS = 2 ** LNL_AXI_ID_W;

  localparam logic [BEATS_W-1:0] BURST_MAX = BEATS_W'(LNL_BURST_MAX);
  localparam logic [RESERVE_W-1:0] PREFETCH_LIMIT = RESERVE_W'(LNL_PREFETCH_DEPTH);
  // A burst only meets the page end when it starts in the last BURST_MAX words
  localparam logic [PAGE_INDEX_W-BURST_INDEX_W-1:0] PAGE_TAIL = '1;

  typedef struct packed {
    logic                      bad;
    logic [LNL_AXI_DATA_W-1:0] data;
  } prefetch_word_t;

  typedef logic [TAGS-1:0][BEATS_W-1:0] tag_counts_t;
  typedef logic [TAGS-1:0][BEATS_W:0] tag_sums_t;

  // Session
  logic                                 stream_session;
  logic                                 session_over;
  logic                                 stream_open;
  logic                                 stream_failed;
  logic           [   LNL_AXI_ID_W-1:0] tag;
  logic           [   LNL_AXI_ID_W-1:0] request_tag;

  // Request candidate
  logic           [         ADDR_W-1:0] base_word;
  logic           [         ADDR_W-1:0] request_addr;
  logic           [        WORDS_W-1:0] request_left;
  logic           [         ADDR_W-1:0] candidate_addr;
  logic           [        WORDS_W-1:0] candidate_left;
  logic           [   PAGE_INDEX_W-1:0] page_index;
  logic           [        BEATS_W-1:0] page_beats;
  logic           [        BEATS_W-1:0] left_beats;
  logic           [        BEATS_W-1:0] limit_beats;
  logic           [        BEATS_W-1:0] beats;
  logic           [      RESERVE_W-1:0] reserved;
  logic           [      RESERVE_W-1:0] reserve_after;
  logic           [       BURSTS_W-1:0] bursts_in_use;
  logic                                 request_live;
  logic                                 issue;

  // Address channel register
  logic                                 arvalid_next;
  logic                                 ar_raised;
  logic           [        BEATS_W-1:0] ar_beats;
  logic                                 ar_free;
  logic                                 ar_accept;
  logic                                 ar_first;

  // Owed beats and bursts
  logic           [        BEATS_W-1:0] owed;
  logic           [       BURSTS_W-1:0] bursts;
  logic           [        BEATS_W-1:0] returned;
  logic           [        BEATS_W-1:0] issued;

  // Beat tracking
  logic                                 beat;
  logic                                 beat_tracked;
  logic           [        BEATS_W-1:0] beat_index;
  logic           [        BEATS_W-1:0] head_beats;
  logic                                 last_by_count;
  logic                                 burst_end;
  logic                                 beat_bad;
  logic           [        BEATS_W-1:0] beats_left;
  logic                                 tracker_empty;
  // Only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 tracker_full;
  logic           [       BURSTS_W-1:0] tracker_count;
  logic           [ TRACKER_ADDR_W-1:0] tracker_write_ptr;
  logic                                 prefetch_full;
  logic           [PREFETCH_ADDR_W-1:0] prefetch_write_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefetch FIFO
  logic                                 prefetch_push;
  logic                                 prefetch_pop;
  prefetch_word_t                       prefetch_in;
  prefetch_word_t                       prefetch_head;
  logic                                 prefetch_empty;
  logic           [        BEATS_W-1:0] prefetch_count;

  // Draining
  logic           [        DELAY_W-1:0] drain_count;
  logic           [        DELAY_W-1:0] drain_count_next;
  logic                                 drain_expired;
  logic                                 flush;
  logic                                 drain_open;

  // Forgotten beats per tag
  tag_counts_t                          forgotten;
  tag_counts_t                          forgotten_kept;
  tag_counts_t                          forgotten_next;
  tag_sums_t                            forgotten_sum;
  logic           [           TAGS-1:0] charge;
  logic           [           TAGS-1:0] repay;
  logic           [        BEATS_W-1:0] left_behind;
  logic                                 forget;
  logic           [   LNL_AXI_ID_W-1:0] next_tag;
  logic                                 next_tag_owed;

  // Delivery
  logic           [        DELAY_W-1:0] point_wait;
  logic                                 point;
  logic                                 words_remain;
  logic                                 point_open;
  logic                                 offer;
  logic                                 needed;
  logic                                 move;
  logic                                 underrun_point;
  logic                                 underrun_end;
  logic                                 bus_error;
  logic                                 error_detected;
  logic           [        WORDS_W-1:0] delivered;
  logic           [         ADDR_W-1:0] deliver_addr;
  logic           [         ADDR_W-1:0] error_addr;

  // Session state
  assign session_over = session.ended || session.stop;
  assign stream_open  = stream_session && !session_over && !session.start && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_session <= 1'b0;
      tag            <= '0;
    end else if (session.start) begin
      stream_session <= !session.lbist_only;
      tag            <= tag + 1'b1;
    end
  end

  assign request_tag = session.start ? tag + 1'b1 : tag;

  // Next burst. In the start cycle we take the descriptor straight from the
  // configuration, so the first request is on the bus in cycle S + 1.
  assign base_word = {cfg.base[ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)};
  assign candidate_addr = session.start ? base_word : request_addr;
  assign candidate_left = session.start ? cfg.words : request_left;

  assign page_index = candidate_addr[BYTE_OFFSET_W+:PAGE_INDEX_W];
  assign page_beats = (page_index[PAGE_INDEX_W-1:BURST_INDEX_W] == PAGE_TAIL) ?
      BURST_MAX - BEATS_W'(page_index[BURST_INDEX_W-1:0]) : BURST_MAX;
  assign left_beats = (candidate_left >= WORDS_W'(LNL_BURST_MAX)) ?
      BURST_MAX : BEATS_W'(candidate_left);
  assign limit_beats = (left_beats < cfg.burst_len) ? left_beats : cfg.burst_len;
  assign beats = (page_beats < limit_beats) ? page_beats : limit_beats;

  assign reserved = session.start ? '0 : RESERVE_W'(prefetch_count) + RESERVE_W'(owed);
  assign reserve_after = reserved + RESERVE_W'(beats);
  assign bursts_in_use = session.start ? '0 : bursts;

  assign request_live = session.start ? !session.lbist_only : stream_open;
  assign issue = request_live && ar_free && (candidate_left != '0) &&
      (reserve_after <= PREFETCH_LIMIT) && (bursts_in_use < BURSTS_W'(cfg.outstanding));

  always_ff @(posedge clk) begin
    if (rst) begin
      request_addr <= '0;
      request_left <= '0;
    end else if (session.start || issue) begin
      request_addr <= issue ? candidate_addr + (ADDR_W'(beats) << BYTE_OFFSET_W) : candidate_addr;
      request_left <= issue ? candidate_left - WORDS_W'(beats) : candidate_left;
    end
  end

  // Address channel. The end is taken from the registered stop and ended, so
  // a request decided in the last cycle of a session is still raised in the
  // cycle after, and its beats are owed and drained like any other.
  assign ar_accept = arvalid && arready;
  assign ar_free = !arvalid || ar_accept;
  assign ar_first = arvalid && !ar_raised;
  assign arvalid_next = issue || (arvalid && !arready);

  always_ff @(posedge clk) begin
    if (rst) begin
      arvalid   <= 1'b0;
      ar_raised <= 1'b0;
      ar_beats  <= '0;
      arid      <= '0;
      araddr    <= '0;
      arlen     <= '0;
    end else begin
      arvalid   <= arvalid_next;
      ar_raised <= arvalid && !arready;
      if (issue) begin
        ar_beats <= beats;
        arid     <= request_tag;
        araddr   <= candidate_addr;
        arlen    <= LNL_AXI_LEN_W'(beats - 1'b1);
      end
    end
  end

  assign arsize  = LNL_AXI_SIZE_8;
  assign arburst = LNL_AXI_BURST_INCR;
  assign arcache = LNL_AXI_CACHE;
  assign arprot  = LNL_AXI_PROT;

  // Read data channel, open from the cycle after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      rready <= 1'b0;
    end else begin
      rready <= 1'b1;
    end
  end

  assign beat = rvalid && rready;
  assign beat_tracked = beat && (rid == tag) && !tracker_empty;

  // Burst tracker, one entry per burst on the bus
  lnl_fifo #(
      .WIDTH(BEATS_W),
      .DEPTH(LNL_OUTSTANDING_MAX)
  ) u_tracker (
      .clk      (clk),
      .rst      (rst),
      .clear    (session.start || flush),
      .push     (ar_first),
      .push_data(ar_beats),
      .pop      (beat_tracked && burst_end),
      .head     (head_beats),
      .next     (),
      .empty    (tracker_empty),
      .full     (tracker_full),
      .count    (tracker_count),
      .write_ptr(tracker_write_ptr)
  );

  assign last_by_count = (beat_index == head_beats - 1'b1);
  assign burst_end = rlast || last_by_count;
  assign beat_bad = rresp[1] || (rlast != last_by_count);
  assign beats_left = head_beats - beat_index;

  always_ff @(posedge clk) begin
    if (rst || session.start || flush) begin
      beat_index <= '0;
    end else if (beat_tracked) begin
      beat_index <= burst_end ? '0 : beat_index + 1'b1;
    end
  end

  // Owed beats and bursts, counted from the cycle a request is loaded
  assign issued   = issue ? beats : '0;
  assign returned = !beat_tracked ? '0 : (burst_end ? beats_left : BEATS_W'(1));

  always_ff @(posedge clk) begin
    if (rst) begin
      owed   <= '0;
      bursts <= '0;
    end else if (session.start) begin
      owed   <= issued;
      bursts <= BURSTS_W'(issue);
    end else if (flush) begin
      owed   <= '0;
      bursts <= '0;
    end else begin
      owed   <= owed + issued - returned;
      bursts <= bursts + BURSTS_W'(issue) - BURSTS_W'(beat_tracked && burst_end);
    end
  end

  // Prefetch FIFO
  assign prefetch_push = beat_tracked;
  assign prefetch_in.bad = beat_bad;
  assign prefetch_in.data = rdata;

  lnl_fifo #(
      .WIDTH(PREFETCH_W),
      .DEPTH(LNL_PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst      (rst),
      .clear    (session.start),
      .push     (prefetch_push),
      .push_data(prefetch_in),
      .pop      (prefetch_pop),
      .head     (prefetch_head),
      .next     (),
      .empty    (prefetch_empty),
      .full     (prefetch_full),
      .count    (prefetch_count),
      .write_ptr(prefetch_write_ptr)
  );

  // Draining. The count runs on after the last beat has returned, when
  // STREAM_DRAIN is writable again, so the limit is compared with >=. The
  // compare is registered from the next count to keep cfg out of the status
  // cone. The limit is locked whenever the result matters (from the start,
  // and while beats are owed after the end), so it sees the same limit.
  always_comb begin
    drain_count_next = drain_count;
    if (session.start) begin
      drain_count_next = '0;
    end else if (session_over && !drain_expired) begin
      drain_count_next = drain_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_count   <= '0;
      drain_expired <= 1'b0;
    end else begin
      drain_count   <= drain_count_next;
      drain_expired <= (drain_count_next >= cfg.drain_limit);
    end
  end

  assign flush = session_over && drain_expired && !session.start;

  assign drain_open = session_over && !drain_expired && (owed != '0);

  // Forgotten beats. The beats still owed when the limit passes are charged
  // to the session's tag, and every later beat with that rid pays one back.
  // The sum stays within the prefetch depth, because a tag is only charged
  // while its count is zero, but we saturate it anyway.
  assign forget = flush && (owed != '0);
  assign left_behind = owed - returned;

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      charge[i] = forget && (tag == LNL_AXI_ID_W'(i));
      repay[i] = beat && !beat_tracked && (rid == LNL_AXI_ID_W'(i)) && (forgotten[i] != '0);
      forgotten_kept[i] = forgotten[i] - BEATS_W'(repay[i]);
      forgotten_sum[i] = {1'b0, forgotten_kept[i]} + (charge[i] ? {1'b0, left_behind} : '0);
      forgotten_next[i] = forgotten_sum[i][BEATS_W] ? '1 : forgotten_sum[i][BEATS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      forgotten <= '0;
    end else begin
      forgotten <= forgotten_next;
    end
  end

  // Registered so that draining stays a flop term
  assign next_tag = request_tag + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_tag_owed <= 1'b0;
    end else begin
      next_tag_owed <= (forgotten_next[next_tag] != '0);
    end
  end

  assign status.draining = drain_open || next_tag_owed;

  // Delivery points at S + D + kP
  always_ff @(posedge clk) begin
    if (rst) begin
      point_wait <= '0;
    end else if (session.start) begin
      point_wait <= cfg.start_delay - 1'b1;
    end else if (point_wait == '0) begin
      point_wait <= DELAY_W'(cfg.period) - 1'b1;
    end else begin
      point_wait <= point_wait - 1'b1;
    end
  end

  // After a stream error nothing is needed or detected until the next start
  assign point = stream_open && (point_wait == '0);
  assign words_remain = (delivered != cfg.words);
  assign point_open = point && !stream_failed && words_remain;
  assign needed = point_open && (words.room != '0);

  // The word is offered from registered state alone, and the window moves
  // min(avail, room) words, which is move
  assign offer = point_open && !prefetch_empty && !prefetch_head.bad;

  assign underrun_point = needed && prefetch_empty;
  assign bus_error = needed && !prefetch_empty && prefetch_head.bad;
  assign move = offer && (words.room != '0);
  assign underrun_end = stream_open && !stream_failed && decoder_starved && !words_remain;

  assign prefetch_pop = move;
  assign words.data = prefetch_head.data;
  assign words.avail = LNL_LANE_CNT_W'(offer);

  // Stream errors
  assign error_detected = underrun_point || bus_error || underrun_end;

  always_ff @(posedge clk) begin
    if (rst) begin
      error_valid <= 1'b0;
      error_code  <= LNL_ERR_NONE;
    end else begin
      error_valid <= error_detected;
      error_code  <= bus_error ? LNL_ERR_BUS : (error_detected ? LNL_ERR_UNDERRUN : LNL_ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      stream_failed <= 1'b0;
    end else if (error_detected) begin
      stream_failed <= 1'b1;
    end
  end

  // Delivered words and the address of the oldest word in the FIFO
  always_ff @(posedge clk) begin
    if (rst) begin
      delivered    <= '0;
      deliver_addr <= '0;
    end else if (session.start) begin
      delivered    <= '0;
      deliver_addr <= base_word;
    end else if (move) begin
      delivered    <= delivered + 1'b1;
      deliver_addr <= deliver_addr + ADDR_W'(WORD_BYTES);
    end
  end

  // BUS_ERROR. A decode error in the detection cycle outranks a bus error, so
  // we wait for the session's own error code. deliver_addr stays on the bad
  // word from the detection until the next start, which also clears the code.
  always_ff @(posedge clk) begin
    if (rst) begin
      error_addr <= '0;
    end else if (session_error == LNL_ERR_BUS) begin
      error_addr <= deliver_addr;
    end
  end

  assign status.error_addr = error_addr;
  assign status.delivered  = delivered;

endmodule
