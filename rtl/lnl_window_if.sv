// Bit window view for the Huffman decoder
interface lnl_window_if;
  import lnl_pkg::*;

  // bits[0] is the next stream bit, bits at or past count read as zero
  logic [LNL_WINDOW_VIEW-1:0]  bits;
  logic [LNL_WINDOW_CNT_W-1:0] count;
  logic [LNL_CONSUME_W-1:0]    consume;

  modport window(output bits, output count, input consume);
  modport reader(input bits, input count, output consume);
endinterface
