// APB4 slave of the in-field build. The first access cycle issues one register
// bus request, and pready rises in the next cycle with the register file's
// registered answer, so every transfer has exactly one wait state. pready,
// pslverr and prdata are the register file's answer flops, with nothing in
// between. A write with partial strobes goes out with the refuse bit set, so
// the register file answers it with an error and writes nothing.
module lnl_apb_slave
  import lnl_pkg::*;
(
    // Only the bound checker uses the clock
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rst,

    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [LNL_APB_ADDR_W-1:0] paddr,
    input  logic [LNL_REG_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    // Protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LNL_REG_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    lnl_reg_if.host bus
);

  localparam int unsigned BYTE_OFFSET_W = LNL_APB_ADDR_W - LNL_REG_ADDR_W;
  localparam logic [3:0] STROBE_FULL = 4'hF;

  logic access_start;
  logic strobe_error;

  // First access cycle
  assign access_start = !rst && psel && penable && !pready;
  assign strobe_error = pwrite && (pstrb != STROBE_FULL);

  // Register bus request
  assign bus.req = access_start;
  assign bus.write = pwrite;
  assign bus.addr = paddr[LNL_APB_ADDR_W-1:BYTE_OFFSET_W];
  assign bus.wdata = pwdata;
  assign bus.refuse = strobe_error;

  // Completion one cycle later, straight from the register file's flops
  assign pready = bus.ack;
  assign pslverr = bus.error;
  assign prdata = bus.rdata;

endmodule
