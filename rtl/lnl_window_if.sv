// Bit window view for the Huffman decoder
interface lnl_window_if;
  import lnl_pkg::*;

  // bits[0] is the next stream bit, bits at or past count read as zero. Both
  // come straight from flops.
  logic [LNL_WINDOW_VIEW-1:0]  bits;
  logic [LNL_WINDOW_CNT_W-1:0] count;
  // Bits consumed at the end of this cycle, as a count and one-hot (bit n set
  // for n bits); both arrive late in the cycle
  logic [LNL_CONSUME_W-1:0]    consume;
  logic [LNL_WINDOW_VIEW:0]    consume_sel;
  // The decoder was asked for an action and waits for bits
  logic                        starved;

  modport window(output bits, output count, input consume, input consume_sel, input starved);
  modport reader(input bits, input count, output consume, output consume_sel, output starved);
endinterface
