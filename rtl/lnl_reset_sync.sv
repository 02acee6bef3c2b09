// Two-stage reset synchronizer; rst is high while rst_n is low and for two
// edges after rst_n is sampled high
module lnl_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst
);

  logic [1:0] stage;

  always_ff @(posedge clk) begin
    stage <= {stage[0], rst_n};
  end

  assign rst = !stage[1];

endmodule
