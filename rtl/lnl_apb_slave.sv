// APB4 slave of the in-field build. The first access cycle issues one register
// bus request, and pready rises in the next cycle with the register file's
// registered answer, so every transfer has exactly one wait state. A write with
// partial strobes never reaches the register file and gets pslverr.
module lnl_apb_slave
  import lnl_pkg::*;
(
    input logic clk,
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
  logic strobe_refused;

  // First access cycle
  assign access_start = !rst && psel && penable && !pready;
  assign strobe_error = pwrite && (pstrb != STROBE_FULL);

  // Register bus request
  assign bus.req = access_start && !strobe_error;
  assign bus.write = pwrite;
  assign bus.addr = paddr[LNL_APB_ADDR_W-1:BYTE_OFFSET_W];
  assign bus.wdata = pwdata;

  // Completion one cycle later, from the register file's ack or our own refusal
  always_ff @(posedge clk) begin
    if (rst) begin
      strobe_refused <= 1'b0;
    end else begin
      strobe_refused <= access_start && strobe_error;
    end
  end

  // The reset synchronizer asserts rst at once, so we mask the flops that
  // only clear at the next edge
  assign pready  = !rst && (bus.ack || strobe_refused);
  assign pslverr = pready && (strobe_refused || bus.error);
  assign prdata  = bus.rdata;

endmodule
