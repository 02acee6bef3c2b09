// Capture logic of the partition used by the top-level testbench.
module lnl_tb_cloud #(
    parameter int unsigned CHAINS = 256,
    parameter int unsigned X_SOURCES = 4,
    parameter int unsigned TP_GROUPS = 16
) (
    input  logic [   CHAINS-1:0] cell_value,
    input  logic [X_SOURCES-1:0] x_source,
    input  logic [TP_GROUPS-1:0] tp_enable,
    output logic [   CHAINS-1:0] capture_value
);

  localparam int unsigned ADDER_W = 8;
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned DOMAIN_CHAINS = 64;
  localparam int unsigned POINT_SPACING = 16;
  localparam int unsigned ADDER_POINTS = 8;

  // Every control point takes its cell from the cone that its output already
  // has, so that the X analysis of the netlist does not depend on the enables.

  // Domain 0: four 8-bit adders with carry and compare flags
  for (genvar slice = 0; slice < DOMAIN_CHAINS / SLICE_W; slice++) begin : g_adder
    localparam int unsigned BASE = slice * SLICE_W;
    localparam int unsigned NIBBLE = ADDER_W / 2;
    localparam int unsigned GROUP = (slice * ADDER_POINTS) % TP_GROUPS;

    logic [ADDER_W-1:0] operand_a;
    logic [ADDER_W-1:0] operand_b;
    logic [ADDER_W-1:0] propagate;
    logic [ADDER_W-1:0] carry_generate;
    logic [ADDER_W:0] carry;
    logic carry_in;
    logic skip_high;
    logic equal;
    logic below;
    logic low_ones;
    logic common;
    logic mixed;

    // Control points of groups GROUP to GROUP + 7
    logic carry_in_point;
    logic [ADDER_W-1:0] generate_point;
    logic skip_high_point;
    logic equal_point;
    logic below_point;
    logic low_ones_point;
    logic common_point;
    logic mixed_point;

    assign operand_a = cell_value[BASE+:ADDER_W];
    assign operand_b = cell_value[BASE+ADDER_W+:ADDER_W];
    assign carry_in = cell_value[(BASE+100)%CHAINS];
    assign propagate = operand_a ^ operand_b;
    assign carry_generate = operand_a & operand_b;
    assign skip_high = &propagate[ADDER_W-1:NIBBLE];
    assign equal = operand_a == operand_b;
    assign below = operand_a < operand_b;
    assign low_ones = &operand_b[3:0];
    assign common = |carry_generate;
    assign mixed = ~(operand_a[1] & operand_b[2]);

    assign carry_in_point = carry_in | tp_enable[GROUP];
    assign generate_point = {
      carry_generate[ADDER_W-1] | (tp_enable[GROUP+1] & operand_b[0]), carry_generate[ADDER_W-2:0]
    };
    assign skip_high_point = skip_high | (tp_enable[GROUP+2] & operand_a[5]);
    assign equal_point = equal | (tp_enable[GROUP+3] & operand_a[3]);
    assign below_point = below | (tp_enable[GROUP+4] & operand_a[0]);
    assign low_ones_point = low_ones | (tp_enable[GROUP+5] & operand_b[1]);
    assign common_point = common & ~(tp_enable[GROUP+6] & operand_a[6]);
    assign mixed_point = mixed & ~(tp_enable[GROUP+7] & operand_a[1]);

    // Ripple carries with a skip over the high nibble. With its point off the
    // skip term repeats what the ripple already gives.
    always_comb begin
      carry[0] = carry_in_point;
      for (int position = 0; position < ADDER_W; position++) begin
        carry[position+1] = generate_point[position] | (propagate[position] & carry[position]);
      end
      carry[ADDER_W] = carry[ADDER_W] | (skip_high_point & carry[NIBBLE]);
    end

    assign capture_value[BASE+:ADDER_W]  = propagate ^ carry[ADDER_W-1:0];
    assign capture_value[BASE+ADDER_W]   = carry[ADDER_W];
    assign capture_value[BASE+ADDER_W+1] = equal_point;
    assign capture_value[BASE+ADDER_W+2] = below_point;
    assign capture_value[BASE+ADDER_W+3] = ^operand_a;
    assign capture_value[BASE+ADDER_W+4] = low_ones_point | cell_value[(BASE+200)%CHAINS];
    assign capture_value[BASE+ADDER_W+5] = operand_a[7] ? operand_b[0] : operand_b[7];
    assign capture_value[BASE+ADDER_W+6] = mixed_point ^ cell_value[BASE+70];
    assign capture_value[BASE+ADDER_W+7] = common_point;
  end

  // Domain 1: mux network and a rotate by cell-selected amounts
  for (genvar chain = DOMAIN_CHAINS; chain < 2 * DOMAIN_CHAINS; chain++) begin : g_mux
    localparam int unsigned SELECT = (chain * 5 + 3) % CHAINS;
    localparam int unsigned LEFT = (chain + 1) % CHAINS;
    localparam int unsigned RIGHT = (chain + 63) % CHAINS;
    localparam int unsigned FAR = (chain + 130) % CHAINS;
    localparam int unsigned POINT = (chain - DOMAIN_CHAINS) / POINT_SPACING;

    logic pick;

    assign pick = cell_value[SELECT] ? cell_value[LEFT] : cell_value[RIGHT];

    if (chain % 4 == 0) begin : g_plain
      assign capture_value[chain] = pick;
    end else if (chain % 4 == 1) begin : g_and_or
      logic both;
      logic both_point;

      assign both = pick & cell_value[FAR];

      // Control points of groups 12 to 15
      if (chain % POINT_SPACING == 1) begin : g_point
        assign both_point = both | (tp_enable[POINT+12] & cell_value[SELECT]);
      end else begin : g_no_point
        assign both_point = both;
      end

      assign capture_value[chain] = both_point | cell_value[chain];
    end else if (chain % 4 == 2) begin : g_xor
      assign capture_value[chain] = pick ^ cell_value[FAR] ^ cell_value[chain-1];
    end else begin : g_nor
      logic either;
      logic either_point;

      assign either = pick | cell_value[FAR];

      // Control points of groups 4 to 7, forcing 0
      if (chain % POINT_SPACING == 3) begin : g_point
        assign either_point = either & ~(tp_enable[POINT+4] & cell_value[LEFT]);
      end else begin : g_no_point
        assign either_point = either;
      end

      assign capture_value[chain] = ~either_point;
    end
  end

  // Domain 2: parity trees and a small state machine next-state
  for (genvar chain = 2 * DOMAIN_CHAINS; chain < 3 * DOMAIN_CHAINS; chain++) begin : g_parity
    localparam int unsigned WINDOW_BASE = (chain * 3) % (CHAINS - 8);
    localparam int unsigned POINT_FIRST = 2 * DOMAIN_CHAINS + 2;
    localparam int unsigned POINT_STEP = 6;
    localparam int unsigned POINTS = 8;
    localparam int unsigned POINT = (chain - POINT_FIRST) / POINT_STEP;

    logic [7:0] window;
    logic [1:0] state;
    logic [1:0] state_point;
    logic [1:0] state_next;

    assign window = cell_value[WINDOW_BASE+:8];
    assign state  = {cell_value[(chain+17)%CHAINS], cell_value[(chain+33)%CHAINS]};

    // Control points of groups 8 to 15, forcing state 3
    if (chain >= POINT_FIRST && (chain - POINT_FIRST) % POINT_STEP == 0 &&
        POINT < POINTS) begin : g_point
      assign state_point = state | {2{tp_enable[POINT+8]}};
    end else begin : g_no_point
      assign state_point = state;
    end

    always_comb begin
      unique case (state_point)
        2'd0: state_next = window[0] ? 2'd1 : 2'd0;
        2'd1: state_next = window[1] ? 2'd2 : 2'd0;
        2'd2: state_next = window[2] ^ window[3] ? 2'd3 : 2'd1;
        default: state_next = {window[4], window[5] & window[6]};
      endcase
    end

    if (chain % 3 == 0) begin : g_tree
      assign capture_value[chain] = ^window;
    end else if (chain % 3 == 1) begin : g_state_high
      assign capture_value[chain] = state_next[1];
    end else begin : g_state_low
      assign capture_value[chain] = state_next[0] ^ window[7];
    end
  end

  // Domain 3: majority and compare logic with the planted X sources
  for (genvar chain = 3 * DOMAIN_CHAINS; chain < CHAINS; chain++) begin : g_vote
    localparam int unsigned A = (chain + 11) % CHAINS;
    localparam int unsigned B = (chain * 7) % CHAINS;
    localparam int unsigned C = (chain * 13 + 5) % CHAINS;
    localparam int unsigned POINT_STEP = 8;
    localparam int unsigned POINT = (chain - 3 * DOMAIN_CHAINS) / POINT_STEP;

    logic pair;
    logic pair_point;
    logic vote;

    assign pair = cell_value[A] & cell_value[B];

    // Control points of groups 0 to 7
    if (chain % POINT_STEP == 0) begin : g_point
      assign pair_point = pair | (tp_enable[POINT] & cell_value[chain-64]);
    end else begin : g_no_point
      assign pair_point = pair;
    end

    assign vote = pair_point | (cell_value[B] & cell_value[C]) | (cell_value[A] & cell_value[C]);

    if (chain == 201) begin : g_x_always
      assign capture_value[chain] = vote ^ x_source[0];
    end else if (chain == 214) begin : g_x_select
      assign capture_value[chain] = cell_value[A] ? x_source[1] : vote;
    end else if (chain == 230) begin : g_x_gated
      assign capture_value[chain] = x_source[2] & cell_value[B];
    end else if (chain == 231) begin : g_x_chained
      assign capture_value[chain] = ~(x_source[2] | cell_value[C]) ^ vote;
    end else if (chain == 255) begin : g_x_wide
      assign capture_value[chain] = x_source[3] ^ cell_value[0] ^ cell_value[128];
    end else begin : g_clean
      assign capture_value[chain] = vote ^ cell_value[chain-64];
    end
  end

endmodule
