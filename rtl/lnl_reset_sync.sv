// Reset synchronizer. Assertion is asynchronous so that the core is held in
// reset from the first moment rst_n is low, even before clk runs; release
// is synchronous, two edges after rst_n is sampled high.
module lnl_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst
);

  logic [1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst = !stage[1];

endmodule
