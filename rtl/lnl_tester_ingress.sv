// Tester channel deserializer. We register the channels once a tick, look for
// the sync word while the session is armed, and bank every tick of a running
// session in the 128-word stream FIFO while it has room. A tick that finds the
// FIFO full is dropped, which the reference model predicts. The FIFO is four
// interleaved banks, so its four oldest words can leave in one cycle.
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
  localparam int unsigned BANKS = LNL_WORD_LANES_MAX;
  localparam int unsigned BANK_SEL_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = LNL_STREAM_FIFO_CNT_W;
  localparam int unsigned LANE_CNT_W = LNL_LANE_CNT_W;

  logic                                      sample_phase;
  logic                                      word_phase;
  logic [LNL_CHANNELS-1:0]                   channel_word;
  logic                                      sampled;
  logic                                      stream_open;
  logic                                      tick_word;

  logic [       PTR_W-1:0]                   write_ptr;
  logic [       PTR_W-1:0]                   read_ptr;
  logic [     COUNT_W-1:0]                   fifo_count;
  logic                                      fifo_full;
  logic                                      fifo_push;
  logic [  LANE_CNT_W-1:0]                   popped;
  logic [       BANKS-1:0]                   bank_write;
  logic [       BANKS-1:0][  BANK_SEL_W-1:0] bank_lane;
  logic [       BANKS-1:0][       PTR_W-1:0] bank_read_ptr;
  logic [       BANKS-1:0][ BANK_ADDR_W-1:0] bank_read_addr;
  logic [       BANKS-1:0][LNL_CHANNELS-1:0] bank_data;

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
  assign stream_open = session.running && !session.stop;
  assign fifo_push = stream_open && tick_word && !fifo_full;
  assign taken = fifo_push;
  assign dropped = stream_open && tick_word && fifo_full;

  // Word k of the FIFO sits in bank k mod 4
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_write[b] = fifo_push && (write_ptr[BANK_SEL_W-1:0] == BANK_SEL_W'(b));
    assign bank_lane[b] = BANK_SEL_W'(b) - read_ptr[BANK_SEL_W-1:0];
    assign bank_read_ptr[b] = read_ptr + PTR_W'(bank_lane[b]);
    assign bank_read_addr[b] = bank_read_ptr[b][PTR_W-1:BANK_SEL_W];

    lnl_storage #(
        .WIDTH(LNL_CHANNELS),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk       (clk),
        .write     (bank_write[b]),
        .write_addr(write_ptr[PTR_W-1:BANK_SEL_W]),
        .write_data(channel_word),
        .read_addr (bank_read_addr[b]),
        .read_data (bank_data[b])
    );
  end

  // Oldest words in lane order
  for (genvar n = 0; n < BANKS; n++) begin : g_lane
    assign words.data[n] = bank_data[BANK_SEL_W'(read_ptr[BANK_SEL_W-1:0]+BANK_SEL_W'(n))];
  end

  always_comb begin
    if (rst) begin
      words.avail = '0;
    end else if (fifo_count >= COUNT_W'(BANKS)) begin
      words.avail = LANE_CNT_W'(BANKS);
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
    end else begin
      if (fifo_push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      read_ptr   <= read_ptr + PTR_W'(popped);
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(popped);
    end
  end

endmodule
