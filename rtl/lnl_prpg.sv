// Pseudorandom generator: 64-bit internal-XOR LFSR with a 64-output phase
// shifter. Every output XORs three LFSR cells and the extra input, which is
// the selected cell_sel, so one state gives a cluster or its complement.
module lnl_prpg
  import lnl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       load,
    input  logic      [LNL_LFSR_W-1:0] seed,
    input  logic                       step,
    input  lnl_cell_t                  cell_sel,
    output logic      [LNL_LFSR_W-1:0] cluster,
    output logic      [LNL_LFSR_W-1:0] state
);

  logic [LNL_LFSR_W-1:0] next_state;
  logic                  extra;

  // LFSR step
  assign next_state = lnl_lfsr_step(state, LNL_LFSR_POLY);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= '0;
    end else if (load) begin
      state <= seed;
    end else if (step) begin
      state <= next_state;
    end
  end

  // Phase shifter
  assign extra = state[cell_sel.tap] ^ cell_sel.inverted;

  for (genvar j = 0; j < LNL_LFSR_W; j++) begin : g_tree
    localparam logic [LNL_LFSR_W-1:0] ROW = lnl_ps_row(j);
    assign cluster[j] = (^(state & ROW)) ^ extra;
  end

endmodule
