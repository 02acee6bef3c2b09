// AXI4 read-only memory with random timing and planted faults, and checks of the reader's requests.
module lnl_tb_axi_memory #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ID_W   = 4,
    parameter int unsigned LEN_W  = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  int                cycle,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [ LEN_W-1:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic              arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  import lnl_tb_pkg::*;
  import lnl_tb_infield_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  // A word must be back this many cycles before the delivery point that needs it
  localparam int unsigned PREMISE_MARGIN = 2;
  localparam int unsigned FIRST_RESET_CHECK = 2;
  // A burst decided in the end cycle still rises in the cycle after it
  localparam int unsigned LATEST_RISE_AFTER_END = 1;
  localparam int FIRST_OUTPUT_CYCLE = 2;
  localparam realtime GLITCH_FROM = 0.6ns;
  localparam realtime GLITCH_LENGTH = 1.2ns;

  typedef struct {
    logic [ID_W-1:0] id;
    int              first_word;
    int              beats;
    int              sent;
    int              ready_cycle;
    bit              ended;
    bit              held;
    fault_e          fault[$];
  } burst_t;

  // Timing knobs, set by plusargs
  int arready_percent = 60;
  int latency_min = 2;
  int latency_max = 12;
  int gap_percent = 25;
  // arready rises after a request has waited this many cycles (negative: random)
  int arready_delay = -1;
  bit log_requests = 0;
  bit axi_glitch = 0;
  // arready delay of a request still waiting after the session ended (negative: as before)
  int arready_delay_after_end = -1;
  int last_session_tag = -1;
  int late_requests = 0;

  burst_t bursts[$];
  int current = -1;
  int beats_owed[int];
  int bursts_open[int];
  int requested[int];
  int forfeited[int];
  int next_word[int];
  int return_cycle[int];
  int reset_cycles = 0;
  int requests_seen = 0;
  int beats_seen = 0;
  int stale_beats = 0;
  int most_open = 0;
  bit request_waiting = 0;
  int request_rise = 0;
  logic [ID_W-1:0] held_id;
  logic [ADDR_W-1:0] held_addr;
  logic [LEN_W-1:0] held_len;
  // The reader's forgotten beats per tag, and the session tag, which changes
  // at the end of cycle S (negative until a request shows it)
  int forgotten[int];
  int tag_now = -1;

  // Junk on the inputs of the reader between two clk edges, restored before
  // the next edge (+axi_glitch)
  always @(posedge clk) begin
    logic [ID_W+DATA_W+4:0] saved;
    if (axi_glitch) begin
      #(GLITCH_FROM);
      saved = {arready, rvalid, rlast, rid, rresp, rdata};
      {arready, rvalid, rlast, rid, rresp, rdata} =
          saved ^ {3'b111, (ID_W + 2)'($urandom()), DATA_W'({$urandom(), $urandom()})};
      #(GLITCH_LENGTH);
      {arready, rvalid, rlast, rid, rresp, rdata} = saved;
    end
  end

  initial begin
    axi_glitch = $test$plusargs("axi_glitch");
    void'($value$plusargs("arready_percent=%d", arready_percent));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("arready_delay=%d", arready_delay));
    void'($value$plusargs("arready_delay_after_end=%d", arready_delay_after_end));
    log_requests = $test$plusargs("log_requests");
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  end

  // From the end of a session to the next start cycle a waiting request can be held longer
  function automatic int ready_delay();
    if (arready_delay_after_end < 0) return arready_delay;
    if (active_infield == null || start_cycle < 0 || cycle < start_cycle ||
        cycle >= start_cycle + active_infield.end_of_session)
      return arready_delay_after_end;
    return arready_delay;
  endfunction

  function automatic logic [DATA_W-1:0] filler(logic [ADDR_W-1:0] address);
    return {address[31:0] ^ 32'h9E37_79B9, ~address[31:0]};
  endfunction

  function automatic int tag_of_session();
    return session_tag.exists(session_number) ? int'(session_tag[session_number]) : -1;
  endfunction

  // Request checks: fields, address sequence, outstanding and FIFO room
  function automatic void check_request();
    int tag;
    int word;
    int beats;
    int delivered;
    check_count++;
    if (arsize !== 3'd3 || arburst !== 2'b01 || arcache !== 4'h2 || arprot !== 3'd0) begin
      fail($sformatf(
           "cycle %0d: AR fields arsize %0d arburst %0d arcache %0h arprot %0d",
           cycle,
           arsize,
           arburst,
           arcache,
           arprot
           ));
    end
    // A request of the last session may still wait for arready after its drain
    if (start_cycle < 0 || request_rise < start_cycle) begin
      check_count++;
      if (previous_end_cycle < 0) begin
        fail($sformatf("cycle %0d: AR with no session", cycle));
      end else if (request_rise > previous_end_cycle + LATEST_RISE_AFTER_END) begin
        fail($sformatf(
             "AR raised in cycle %0d, after the session ended in %0d",
             request_rise,
             previous_end_cycle
             ));
      end
      expect_equal("arid of a request of the last session", 64'(arid), 64'(last_session_tag));
      late_requests++;
      if (log_requests) begin
        $display("request: of the last session, raised in cycle %0d, accepted in cycle %0d",
                 request_rise, cycle);
      end
      return;
    end
    if (active_infield.lbist_only) begin
      fail($sformatf("cycle S+%0d: AR in an LBIST-only session", cycle - start_cycle));
    end
    if (!session_tag.exists(session_number)) begin
      if (session_tag.exists(session_number - 1)) begin
        expect_equal("session tag after a start", 64'(arid),
                     64'((session_tag[session_number-1] + 1) % TAGS));
      end
      session_tag[session_number] = int'(arid);
      return_cycle.delete();

      // Reused tag
      if (next_word.exists(int'(arid))) begin
        expect_equal("beats owed on a reused tag", 64'(beats_owed[int'(arid)]), 64'd0);
        next_word.delete(int'(arid));
      end
      if (tag_now >= 0) expect_equal("arid after the starts counted", 64'(arid), 64'(tag_now));
      tag_now = int'(arid);
    end
    tag = int'(arid);
    last_session_tag = tag;
    expect_equal("arid", 64'(arid), 64'(session_tag[session_number]));
    if (!next_word.exists(tag)) begin
      next_word[tag]   = 0;
      requested[tag]   = 0;
      forfeited[tag]   = 0;
      bursts_open[tag] = 0;
      beats_owed[tag]  = 0;
    end
    word  = next_word[tag];
    beats = active_infield.burst_beats(word);
    expect_equal($sformatf("araddr of the burst at word %0d", word), 64'(araddr),
                 active_infield.base + 64'(WORD_BYTES * word));
    expect_equal($sformatf("beats of the burst at word %0d", word), 64'(arlen) + 1, 64'(beats));
    check_count++;
    if (word >= active_infield.words) begin
      fail($sformatf("cycle S+%0d: AR past the last stream word", cycle - start_cycle));
    end
    check_count++;
    if (active_infield.end_of_session > 0 && request_rise > start_cycle +
        active_infield.end_of_session + LATEST_RISE_AFTER_END) begin
      fail($sformatf(
           "AR raised in cycle S+%0d, after the session ended in S+%0d",
           request_rise - start_cycle,
           active_infield.end_of_session
           ));
    end
    check_count++;
    if (bursts_open[tag] + 1 > active_infield.outstanding) begin
      fail($sformatf(
           "cycle S+%0d: %0d bursts outstanding with a limit of %0d",
           cycle - start_cycle,
           bursts_open[tag] + 1,
           active_infield.outstanding
           ));
    end
    delivered = active_infield.delivered_by(request_rise - start_cycle);
    check_count++;
    if (requested[tag] + int'(arlen) + 1 - forfeited[tag] - delivered > PREFETCH_WORDS) begin
      fail($sformatf(
           "cycle S+%0d: burst of %0d beats with %0d requested, %0d delivered, past the FIFO",
           request_rise - start_cycle,
           int'(arlen) + 1,
           requested[tag] - forfeited[tag],
           delivered
           ));
    end
    next_word[tag] = word + int'(arlen) + 1;
    requested[tag] += int'(arlen) + 1;
    if (log_requests) begin
      $display("request: word %0d, %0d beats, raised S+%0d, accepted S+%0d", word, int'(arlen) + 1,
               request_rise - start_cycle, cycle - start_cycle);
    end
  endfunction

  function automatic void accept_request();
    burst_t burst;
    int word;
    burst.id = arid;
    burst.first_word = int'((araddr - active_infield.base) / WORD_BYTES);
    burst.beats = int'(arlen) + 1;
    burst.sent = 0;
    burst.ready_cycle = cycle + $urandom_range(latency_max, latency_min);
    burst.ended = 0;
    burst.held = 0;
    for (int beat = 0; beat < burst.beats; beat++) begin
      word = burst.first_word + beat;
      burst.fault.push_back(active_infield.faults.exists(word
                            ) ? active_infield.faults[word] : FAULT_NONE);
    end
    bursts.push_back(burst);
    bursts_open[int'(arid)]++;
    if (bursts_open[int'(arid)] > most_open) most_open = bursts_open[int'(arid)];
    beats_owed[int'(arid)] += burst.beats;
  endfunction

  // Oldest unfinished burst of its id, ready and not held
  function automatic int pick_burst();
    int candidates[$];
    bit blocked[int];
    foreach (bursts[n]) begin
      int id;
      id = int'(bursts[n].id);
      if (bursts[n].ended || blocked.exists(id)) continue;
      blocked[id] = 1;
      if (bursts[n].held && !(stale_release_cycle >= 0 && cycle >= stale_release_cycle)) continue;
      if (cycle >= bursts[n].ready_cycle) candidates.push_back(n);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // Next beat on R, or junk with rvalid low
  task automatic drive_beat();
    int n;
    int word;
    fault_e fault;
    n = -1;
    if ($urandom_range(99, 0) >= gap_percent) n = pick_burst();
    if (n < 0) begin
      rvalid <= 1'b0;
      rdata  <= {$urandom(), $urandom()};
      rresp  <= 2'($urandom());
      rlast  <= 1'($urandom());
      rid    <= ID_W'($urandom());
      return;
    end
    word  = bursts[n].first_word + bursts[n].sent;
    fault = bursts[n].fault[bursts[n].sent];
    if (fault == FAULT_LOST && !bursts[n].held) begin
      bursts[n].held = 1'b1;
      rvalid <= 1'b0;
      return;
    end
    rvalid <= 1'b1;
    rid <= bursts[n].id;
    rdata <= active_infield.memory.exists(
        word
    ) ? active_infield.memory[word] : filler(
        ADDR_W'(active_infield.base + longint'(WORD_BYTES) * word)
    );
    case (fault)
      FAULT_SLVERR: rresp <= RESP_SLVERR;
      FAULT_DECERR: rresp <= RESP_DECERR;
      FAULT_EXOKAY: rresp <= RESP_EXOKAY;
      default: rresp <= RESP_OKAY;
    endcase
    if (fault == FAULT_EARLY_RLAST) rlast <= 1'b1;
    else if (fault == FAULT_MISSING_RLAST) rlast <= 1'b0;
    else rlast <= bursts[n].sent + 1 == bursts[n].beats;
    current = n;
  endtask

  // Beat accepted: count it, end the burst on its last beat or early rlast
  function automatic void complete_beat();
    int id;
    int word;
    id   = int'(rid);
    word = bursts[current].first_word + bursts[current].sent;
    bursts[current].sent++;
    beats_seen++;
    if (id != tag_of_session()) stale_beats++;
    beats_owed[id]--;
    if (forgotten.exists(id) && forgotten[id] > 0) begin
      forgotten[id]--;
      if (forgotten[id] == 0) forgotten_cleared_cycle = cycle;
    end
    if (id == tag_of_session()) begin
      return_cycle[word] = cycle;
      last_return_cycle  = cycle;
    end
    if (rlast && bursts[current].sent < bursts[current].beats) begin
      beats_owed[id] -= bursts[current].beats - bursts[current].sent;
      forfeited[id] += bursts[current].beats - bursts[current].sent;
      bursts[current].ended = 1'b1;
    end
    if (bursts[current].sent == bursts[current].beats) bursts[current].ended = 1'b1;
    if (bursts[current].ended) bursts_open[id]--;
    while (bursts.size() > 0 && bursts[0].ended) begin
      bursts.pop_front();
      current--;
    end
  endfunction

  function automatic void forget_all();
    bursts.delete();
    beats_owed.delete();
    bursts_open.delete();
    requested.delete();
    forfeited.delete();
    next_word.delete();
    return_cycle.delete();
    forgotten.delete();
    tag_now = -1;
    request_waiting = 0;
    request_pending = 0;
    current = -1;
  endfunction

  function automatic void forget_owed(int tag);
    int owed;
    owed = beats_owed.exists(tag) ? beats_owed[tag] : 0;
    if (request_waiting && int'(held_id) == tag) owed += int'(held_len) + 1;
    if (!forgotten.exists(tag)) forgotten[tag] = 0;
    forgotten[tag] += owed;
    if (log_requests && owed > 0) $display("forgotten: %0d beats on tag %0d", owed, tag);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles == 1) forget_all();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      // The outputs keep their value to the end of the cycle in which rst_n
      // falls, and are low from the next edge on
      if (reset_cycles >= FIRST_RESET_CHECK) begin
        check_count++;
        if (arvalid !== 1'b0 || rready !== 1'b0) begin
          fail($sformatf("in reset: arvalid %b, rready %b", arvalid, rready));
        end
      end
    end else begin
      reset_cycles = 0;

      // read address
      check_count++;
      // The AXI outputs are flops with a synchronous reset, so they leave
      // reset in cycle 2, a cycle after the core
      if (cycle < FIRST_OUTPUT_CYCLE && (arvalid !== 1'b0 || rready !== 1'b0)) begin
        fail($sformatf("cycle %0d, outputs in reset: arvalid %b, rready %b", cycle, arvalid, rready
             ));
      end
      if (cycle >= FIRST_OUTPUT_CYCLE && rready !== 1'b1) begin
        fail($sformatf("cycle %0d: rready low", cycle));
      end
      if (request_waiting) begin
        check_count++;
        if (arvalid !== 1'b1 || arid !== held_id || araddr !== held_addr || arlen !== held_len) begin
          fail($sformatf("cycle %0d: AR changed or dropped before arready", cycle));
        end
      end
      if (arvalid === 1'b1 && !request_waiting) request_rise = cycle;
      if (arvalid === 1'b1 && arready) begin
        check_request();
        accept_request();
        requests_seen++;
        request_waiting = 0;
      end else if (arvalid === 1'b1) begin
        request_waiting = 1;
        held_id = arid;
        held_addr = araddr;
        held_len = arlen;
      end
      if (arready_delay < 0) arready <= $urandom_range(99, 0) < arready_percent;
      else if (request_waiting) arready <= cycle - request_rise + 1 >= ready_delay();
      else arready <= arready_delay == 0;

      // read data
      if (rvalid && rready === 1'b1) begin
        complete_beat();
        current = -1;
      end
      if (!rvalid || rready === 1'b1) begin
        current = -1;
        drive_beat();
      end

      // Beats still owed at the drain limit are forgotten on their tag
      if (active_infield != null && start_cycle >= 0 && tag_of_session() >= 0 &&
          cycle == start_cycle + active_infield.end_of_session + 1 + active_infield.drain) begin
        forget_owed(tag_of_session());
      end
      if (start_cycle >= 0 && cycle == start_cycle && tag_now >= 0) tag_now = (tag_now + 1) % TAGS;
      next_tag_forgotten = 0;
      if (tag_now >= 0 && forgotten.exists((tag_now + 1) % TAGS))
        next_tag_forgotten = forgotten[(tag_now+1)%TAGS];

      outstanding_beats = beats_owed.exists(tag_of_session()) ? beats_owed[tag_of_session()] : 0;
      if (request_waiting) outstanding_beats += int'(held_len) + 1;
      request_pending = request_waiting;
      check_premise();
    end
  end

  final begin
    $display(
        "memory: %0d bursts, at most %0d outstanding, %0d beats, %0d of them for an earlier session, %0d requests taken after their session",
        requests_seen, most_open, beats_seen, stale_beats, late_requests);
  end

  // The prediction takes memory to be ahead of every needed delivery point
  function automatic void check_premise();
    int offset;
    int word;
    if (active_infield == null || start_cycle < 0 || tag_of_session() < 0) return;
    offset = cycle - start_cycle;
    if (!active_infield.word_delivered_at.exists(offset)) return;
    word = active_infield.word_delivered_at[offset];
    check_count++;
    if (!return_cycle.exists(word) || return_cycle[word] + PREMISE_MARGIN > cycle) begin
      fail($sformatf(
           "memory too slow for the case: word %0d needed in S+%0d, %s",
           word,
           offset,
           return_cycle.exists(
               word
           ) ? $sformatf(
               "returned in S+%0d", return_cycle[word] - start_cycle
           ) : "not returned"
           ));
    end
  endfunction

endmodule
