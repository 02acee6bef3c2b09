// Assertions of the pseudorandom generator
module lnl_prpg_chk
  import lnl_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
    input logic                       load,
    input logic      [LNL_LFSR_W-1:0] seed,
    input logic                       step,
    input lnl_cell_t                  cell_sel,
    input logic      [LNL_LFSR_W-1:0] cluster,
    input logic      [LNL_LFSR_W-1:0] state
);

  // Package step and phase shifter with the cell mux
  logic [LNL_LFSR_W-1:0] stepped;
  logic [LNL_LFSR_W-1:0] expected_cluster;
  logic                  extra;

  assign stepped = lnl_lfsr_step(state, LNL_LFSR_POLY);
  assign extra   = ((state >> cell_sel.tap) & LNL_LFSR_W'(1)) != '0;

  always_comb begin
    for (int j = 0; j < LNL_LFSR_W; j++) begin
      expected_cluster[j] = (^(state & lnl_ps_row(j))) ^ extra ^ cell_sel.inverted;
    end
  end

  a_reset :
  assert property (@(posedge clk) rst |=> (state == '0));

  a_load :
  assert property (@(posedge clk) disable iff (rst) load |=> (state == $past(seed)));

  a_step :
  assert property (@(posedge clk) disable iff (rst) (!load && step) |=> (state == $past(stepped)));

  a_cluster :
  assert property (@(posedge clk) cluster == expected_cluster);

  a_hold :
  assert property (@(posedge clk) disable iff (rst) (!load && !step) |=> (state == $past(state)));

  // A nonzero state never reaches zero, because the step is invertible
  a_nonzero :
  assert property (@(posedge clk) disable iff (rst) (!load && (state != '0)) |=> (state != '0));

  // Coverage
  c_load :
  cover property (@(posedge clk) disable iff (rst) load && seed != '0);

  c_step :
  cover property (@(posedge clk) disable iff (rst) step && !load);

  c_inverted_cell :
  cover property (@(posedge clk) disable iff (rst) step && cell_sel.inverted);

  c_last_cell_inverted :
  cover property (@(posedge clk) disable iff (rst) step && cell_sel.inverted && cell_sel.tap == '1);

endmodule

bind lnl_prpg lnl_prpg_chk u_chk (
    .clk     (clk),
    .rst     (rst),
    .load    (load),
    .seed    (seed),
    .step    (step),
    .cell_sel(cell_sel),
    .cluster (cluster),
    .state   (state)
);
