// Pins of the in-field top as seen by the test program.
interface lnl_tb_infield_if;
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [13:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic sm_start;
  logic sm_busy;
  logic sm_done;
  logic sm_pass;
  logic sm_fail;
  logic [3:0] sm_error;
  logic [63:0] sm_cycles;
  logic arvalid;
  logic rready;
  logic [255:0] scan_in;
  logic scan_enable;
  logic [3:0] domain_clk;
  int cycle;
endinterface
