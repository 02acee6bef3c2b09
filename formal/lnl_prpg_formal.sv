// lnl_prpg against a shadow register stepped by the package functions, for
// any load, step, seed and cell select
module lnl_prpg_formal
  import lnl_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
    input logic                       load,
    input logic      [LNL_LFSR_W-1:0] seed,
    input logic                       step,
    input lnl_cell_t                  cell_sel,
    input logic      [LNL_LFSR_W-1:0] any_state
);

  localparam int unsigned Width = LNL_LFSR_W;

  logic [Width-1:0] cluster;
  logic [Width-1:0] state;

  lnl_prpg u_dut (
      .clk     (clk),
      .rst     (rst),
      .load    (load),
      .seed    (seed),
      .step    (step),
      .cell_sel(cell_sel),
      .cluster (cluster),
      .state   (state)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Shadow generator
  logic [Width-1:0] shadow;
  logic [Width-1:0] shadow_cluster;
  logic             shadow_extra;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow <= '0;
    end else if (load) begin
      shadow <= seed;
    end else if (step) begin
      shadow <= lnl_lfsr_step(shadow, LNL_LFSR_POLY);
    end
  end

  assign shadow_extra = ((shadow >> cell_sel.tap) & Width'(1)) != '0;

  always_comb begin
    for (int j = 0; j < Width; j++) begin
      shadow_cluster[j] = (^(shadow & lnl_ps_row(j))) ^ shadow_extra ^ cell_sel.inverted;
    end
  end

  // The package step written out from x^64 + x^4 + x^3 + x + 1, and the
  // phase shifter rows from their three cells, on a free state
  logic [Width-1:0] poly_step;
  logic [Width-1:0] rows_ok;

  always_comb begin
    poly_step = {any_state[Width-2:0], 1'b0};
    poly_step[0] ^= any_state[Width-1];
    poly_step[1] ^= any_state[Width-1];
    poly_step[3] ^= any_state[Width-1];
    poly_step[4] ^= any_state[Width-1];
    for (int j = 0; j < Width; j++) begin
      logic [Width-1:0] row;
      row = '0;
      row[j] = 1'b1;
      row[(7*j+13)%Width] = 1'b1;
      row[(23*j+37)%Width] = 1'b1;
      rows_ok[j] = (lnl_ps_row(j) == row);
    end
  end

  always_comb begin
    if (started) begin
      a_state : assert (state == shadow);
      a_cluster : assert (cluster == shadow_cluster);
    end
    a_step_polynomial : assert (lnl_lfsr_step(any_state, LNL_LFSR_POLY) == poly_step);
    a_phase_rows : assert (rows_ok == '1);
  end

endmodule
