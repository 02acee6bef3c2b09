// Command former whose stage input never holds a continue entry before a
// group command has been pushed since reset, which m102.sby proves of
// lnl_decode_controller. Such an entry is turned into a group entry here.
module lnl_command_former_legal
  import lnl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst,
    input  lnl_stage_t                                    stage_in,
           lnl_profile_if.observer                        prof,
    output logic                                          cmd_push,
    output lnl_cmd_t                                      cmd_data,
    output logic                                          literal_push,
    output logic                   [LNL_CLUSTER_BITS-1:0] literal_data
);

  lnl_stage_t stage;
  logic group_loaded;

  // Group pushed since reset
  always_ff @(posedge clk) begin
    if (rst) begin
      group_loaded <= 1'b0;
    end else if (stage.push && (stage.kind == LNL_STAGE_GROUP)) begin
      group_loaded <= 1'b1;
    end
  end

  always_comb begin
    stage = stage_in;
    if ((stage_in.kind == LNL_STAGE_CONTINUE) && !group_loaded) begin
      stage.kind = LNL_STAGE_GROUP;
    end
  end

  lnl_command_former u_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

endmodule
