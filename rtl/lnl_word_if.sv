// Stream word hand-over from a stream FIFO to the bit window. The source
// offers its oldest words in lane order and the sink says how many it has room
// for, both from registered state. min(avail, room) words move at the end of
// the cycle, and both sides compute that count.
interface lnl_word_if #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned LANES = 4
);
  import lnl_pkg::*;

  logic [LANES-1:0][WIDTH-1:0] data;
  logic [LNL_LANE_CNT_W-1:0]   avail;
  logic [LNL_LANE_CNT_W-1:0]   room;

  modport source(output data, output avail, input room);
  modport sink(input data, input avail, output room);
endinterface
