// Tester channel deserializer. We register the channels once a tick, look for
// the sync word while the session is armed, and bank every tick of a running
// session in the 128-word stream FIFO while it has room. An LBIST-only session
// has no stream, so it banks nothing. A tick that finds the FIFO full is dropped.
//
// The FIFO keeps four words to a row. The head row and the row after it sit in
// flops, so the four oldest words can leave in one cycle at any alignment,
// and a word pushed into either row goes straight there. Older rows live in a
// register-file macro, written one word at a time through its bit mask, and
// the row behind the next one is read a cycle ahead from the coming read
// pointer. A word written into that row in the last cycle is merged from a
// late register, because the macro reads the old row on the edge that writes it.
module lnl_tester_ingress
  import lnl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic               [LNL_CHANNELS-1:0] chan_in,
           lnl_session_if.unit                    session,
    output logic                                  sync_hit,
    output logic                                  taken,
    output logic                                  dropped,
           lnl_word_if.source                     words
);

  localparam int unsigned DEPTH = LNL_STREAM_FIFO_DEPTH;
  localparam int unsigned LANES = LNL_WORD_LANES_MAX;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_W = LNL_CHANNELS;
  localparam int unsigned ROW_W = LANES * WORD_W;
  localparam int unsigned ROWS = DEPTH / LANES;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = LNL_STREAM_FIFO_CNT_W;
  localparam int unsigned LANE_CNT_W = LNL_LANE_CNT_W;
  // Rows from the head row to a pushed word, up to ROWS
  localparam int unsigned REL_W = ROW_ADDR_W + 1;
  localparam logic [REL_W-1:0] HEAD_ROW = REL_W'(0);
  localparam logic [REL_W-1:0] NEXT_ROW = REL_W'(1);
  localparam logic [REL_W-1:0] FETCH_ROW = REL_W'(2);

  logic                              sample_phase;
  logic                              word_phase;
  logic [    WORD_W-1:0]             channel_word;
  logic                              sampled;
  logic                              stream_open;
  logic                              tick_word;

  logic [     PTR_W-1:0]             write_ptr;
  logic [     PTR_W-1:0]             read_ptr;
  logic [   COUNT_W-1:0]             fifo_count;
  logic                              fifo_full;
  logic                              fifo_push;
  logic [LANE_CNT_W-1:0]             popped;
  logic [    LANE_W-1:0]             read_lane;
  logic [    LANE_W-1:0]             write_lane;
  logic                              row_done;
  logic [     REL_W-1:0]             push_rel;
  logic [     REL_W-1:0]             push_row;
  logic [ROW_ADDR_W-1:0]             fetch_ptr;
  logic [ROW_ADDR_W-1:0]             fetch_addr;
  logic [     ROW_W-1:0]             store_mask;
  logic [     ROW_W-1:0]             fetch_data;
  logic [     LANES-1:0][WORD_W-1:0] head_row;
  logic [     LANES-1:0][WORD_W-1:0] next_row;
  logic [     LANES-1:0][WORD_W-1:0] fetched_row;
  logic [   2*LANES-1:0][WORD_W-1:0] window_rows;
  logic                              late_valid;
  logic [    LANE_W-1:0]             late_lane;
  logic [    WORD_W-1:0]             late_word;

  assign sample_phase = (session.phase == LNL_PHASE_SAMPLE);
  assign word_phase   = (session.phase == LNL_PHASE_PULSE);

  // Channel register
  always_ff @(posedge clk) begin
    if (!rst && sample_phase) begin
      channel_word <= chan_in;
    end
  end

  // The word register holds no data until the first sample after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sampled <= 1'b0;
    end else if (sample_phase) begin
      sampled <= 1'b1;
    end
  end

  assign tick_word = !rst && word_phase && sampled;

  // Sync detection
  assign sync_hit = tick_word && session.armed && !session.running &&
      (channel_word == LNL_SYNC_WORD);

  // Stream FIFO write
  assign fifo_full = (fifo_count == COUNT_W'(DEPTH));
  assign stream_open = session.running && !session.stop && !session.lbist_only;
  assign fifo_push = stream_open && tick_word && !fifo_full;
  assign taken = fifo_push;
  assign dropped = stream_open && tick_word && fifo_full;

  // Row of the pushed word, counted from the head row after this cycle's pops
  assign read_lane = read_ptr[LANE_W-1:0];
  assign write_lane = write_ptr[LANE_W-1:0];
  assign row_done = ((LANE_CNT_W + 1)'(read_lane) + (LANE_CNT_W + 1)'(popped)) >=
      (LANE_CNT_W + 1)'(LANES);
  assign push_rel = REL_W'(((COUNT_W + 1)'(read_lane) + (COUNT_W + 1)'(fifo_count)) >> LANE_W);
  assign push_row = push_rel - REL_W'(row_done);

  // Older rows in the macro
  assign fetch_addr = row_done ? fetch_ptr + 1'b1 : fetch_ptr;

  for (genvar n = 0; n < LANES; n++) begin : g_store_mask
    assign store_mask[n*WORD_W+:WORD_W] = {WORD_W{write_lane == LANE_W'(n)}};
  end

  lnl_rf_storage #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_storage (
      .clk       (clk),
      .write     (fifo_push && (push_row >= FETCH_ROW)),
      .write_addr(write_ptr[PTR_W-1:LANE_W]),
      .write_mask(store_mask),
      .write_data({LANES{channel_word}}),
      .read      (1'b1),
      .read_addr (fetch_addr),
      .read_data (fetch_data)
  );

  always_comb begin
    fetched_row = fetch_data;
    if (late_valid) begin
      fetched_row[late_lane] = late_word;
    end
  end

  // Head and next rows, data only. A pushed word lands after the row move.
  always_ff @(posedge clk) begin
    if (row_done) begin
      head_row <= next_row;
      next_row <= fetched_row;
    end
    if (fifo_push && (push_row == HEAD_ROW)) begin
      head_row[write_lane] <= channel_word;
    end
    if (fifo_push && (push_row == NEXT_ROW)) begin
      next_row[write_lane] <= channel_word;
    end
    if (fifo_push && (push_row == FETCH_ROW)) begin
      late_lane <= write_lane;
      late_word <= channel_word;
    end
  end

  // Oldest words in lane order
  assign window_rows = {next_row, head_row};

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    assign words.data[n] = window_rows[(LANE_W+1)'(read_lane)+(LANE_W+1)'(n)];
  end

  always_comb begin
    if (rst) begin
      words.avail = '0;
    end else if (fifo_count >= COUNT_W'(LANES)) begin
      words.avail = LANE_CNT_W'(LANES);
    end else begin
      words.avail = LANE_CNT_W'(fifo_count);
    end
  end

  assign popped = (words.avail < words.room) ? words.avail : words.room;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fifo_count <= '0;
      fetch_ptr  <= ROW_ADDR_W'(FETCH_ROW);
      late_valid <= 1'b0;
    end else begin
      if (fifo_push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      read_ptr   <= read_ptr + PTR_W'(popped);
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(popped);
      fetch_ptr  <= fetch_addr;
      late_valid <= fifo_push && (push_row == FETCH_ROW);
    end
  end

endmodule
