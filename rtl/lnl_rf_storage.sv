// Register-file macros side by side, one write port with a bit mask and one
// read port whose data follows the address by one cycle
module lnl_rf_storage #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned MACROS = WIDTH / MACRO_W;

  if ((WIDTH % MACRO_W) != 0 || WIDTH == 0 || DEPTH > MACRO_DEPTH) begin : g_bad_shape
    $error("lnl_rf_storage: WIDTH must be a multiple of 64 and DEPTH at most 64");
  end

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    fakeregfile_64x64 u_macro (
        .rdata_out(read_data[m*MACRO_W+:MACRO_W]),
        .raddr_in (MACRO_ADDR_W'(read_addr)),
        .ren_in   (read),
        .rclk     (clk),
        .waddr_in (MACRO_ADDR_W'(write_addr)),
        .wen_in   (write),
        .wmask_in (write_mask[m*MACRO_W+:MACRO_W]),
        .wdata_in (write_data[m*MACRO_W+:MACRO_W]),
        .wclk     (clk)
    );
  end

endmodule
