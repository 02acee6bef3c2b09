// Pins of the tester top as seen by the test program.
interface lnl_tb_if;
  logic clk;
  logic rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic trst_n;
  logic [15:0] chan_in;
  logic [15:0] chan_out;
  logic [255:0] scan_in;
  logic scan_enable;
  logic [3:0] domain_clk;
  logic [15:0] tp_enable;
  int cycle;
endinterface
