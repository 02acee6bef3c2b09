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
  localparam int unsigned NIBBLE_POINTS = 8;
  localparam int unsigned DOMAIN_POINTS = 8;
  localparam int unsigned POINTS = 4 * ADDER_POINTS + NIBBLE_POINTS + 3 * DOMAIN_POINTS;
  localparam int unsigned FIRST_NIBBLE_POINT = 4 * ADDER_POINTS;
  localparam int unsigned FIRST_MUX_POINT = FIRST_NIBBLE_POINT + NIBBLE_POINTS;
  localparam int unsigned FIRST_STATE_POINT = FIRST_MUX_POINT + DOMAIN_POINTS;
  localparam int unsigned FIRST_VOTE_POINT = FIRST_STATE_POINT + DOMAIN_POINTS;

  // Every control point takes its cell from the cone that its output already
  // has, so that the X analysis of the netlist does not depend on the enables.

  // Point nets kept through synthesis, so that lnl_cloud.py finds each point's
  // net, the net it drives, its enable and its cell in the netlist. The
  // enable and cell entries are only names for input bits.
  (* keep *)logic [POINTS-1:0] point_net;
  (* keep *)logic [POINTS-1:0] point_driven;
  (* keep *)logic [POINTS-1:0] point_enable;
  (* keep *)logic [POINTS-1:0] point_cell;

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
    logic equal_high;
    logic equal_low;
    logic equal;
    logic below;
    logic low_ones;
    logic common;
    logic mixed;

    // Control points of groups GROUP to GROUP + 7
    logic carry_in_point;
    logic [ADDER_W-1:0] generate_point;
    logic equal_high_point;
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
    assign equal_high = ~|propagate[ADDER_W-1:NIBBLE];
    assign equal_low = ~|propagate[NIBBLE-1:0];
    assign equal = equal_high_point & equal_low;
    assign below = (operand_a[ADDER_W-1:NIBBLE] < operand_b[ADDER_W-1:NIBBLE]) |
        (equal_high_point & (operand_a[NIBBLE-1:0] < operand_b[NIBBLE-1:0]));
    assign low_ones = &operand_b[3:0];
    assign common = |carry_generate;
    assign mixed = ~(operand_a[1] & operand_b[2]);

    assign carry_in_point = carry_in | tp_enable[GROUP];
    assign generate_point[ADDER_W-1] = carry_generate[ADDER_W-1] |
        (tp_enable[GROUP+1] & operand_b[0]);
    assign skip_high_point = skip_high | (tp_enable[GROUP+2] & operand_a[5]);
    assign equal_point = equal | (tp_enable[GROUP+3] & operand_a[3]);
    assign below_point = below | (tp_enable[GROUP+4] & operand_a[0]);
    assign low_ones_point = low_ones | (tp_enable[GROUP+5] & operand_b[1]);
    assign common_point = common & ~(tp_enable[GROUP+6] & operand_a[6]);
    assign mixed_point = mixed & ~(tp_enable[GROUP+7] & operand_a[1]);

    assign point_net[slice*ADDER_POINTS+:ADDER_POINTS] = {
      mixed, common, low_ones, below, equal, skip_high, carry_generate[ADDER_W-1], carry_in
    };
    assign point_driven[slice*ADDER_POINTS+:ADDER_POINTS] = {
      mixed_point,
      common_point,
      low_ones_point,
      below_point,
      equal_point,
      skip_high_point,
      generate_point[ADDER_W-1],
      carry_in_point
    };
    assign point_enable[slice*ADDER_POINTS+:ADDER_POINTS] = tp_enable[GROUP+:ADDER_POINTS];
    assign point_cell[slice*ADDER_POINTS+:ADDER_POINTS] = {
      operand_a[1],
      operand_a[6],
      operand_b[1],
      operand_a[0],
      operand_a[3],
      operand_a[5],
      operand_b[0],
      1'b1
    };

    // Adder 0 also holds groups 8 to 15, so that patterns of 16 chains see
    // every group. Its points sit on the compare of the high nibbles (1 in 16)
    // and on the generate bits 0 to 6 (1 in 4).
    if (slice == 0) begin : g_nibble_points
      localparam int unsigned NIBBLE_GROUP = ADDER_POINTS;
      localparam int unsigned GENERATE_POINTS = NIBBLE_POINTS - 1;

      assign equal_high_point = equal_high | (tp_enable[NIBBLE_GROUP] & operand_a[2]);

      assign point_net[FIRST_NIBBLE_POINT] = equal_high;
      assign point_driven[FIRST_NIBBLE_POINT] = equal_high_point;
      assign point_enable[FIRST_NIBBLE_POINT] = tp_enable[NIBBLE_GROUP];
      assign point_cell[FIRST_NIBBLE_POINT] = operand_a[2];

      for (genvar bit_index = 0; bit_index < GENERATE_POINTS; bit_index++) begin : g_generate
        localparam int unsigned POINT = FIRST_NIBBLE_POINT + 1 + bit_index;
        localparam int unsigned GROUP = NIBBLE_GROUP + 1 + bit_index;

        logic source;

        if (bit_index == 0) begin : g_first
          assign source = operand_b[1];
        end else begin : g_next
          assign source = operand_a[bit_index-1];
        end

        assign generate_point[bit_index] = carry_generate[bit_index] | (tp_enable[GROUP] & source);
        assign point_net[POINT] = carry_generate[bit_index];
        assign point_driven[POINT] = generate_point[bit_index];
        assign point_enable[POINT] = tp_enable[GROUP];
        assign point_cell[POINT] = source;
      end
    end else begin : g_no_nibble_points
      assign equal_high_point = equal_high;
      assign generate_point[ADDER_W-2:0] = carry_generate[ADDER_W-2:0];
    end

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
      // Points of groups 4 to 7 and 12 to 15. Every product of this logic has
      // three inputs or fewer, so a point chain takes its OR apart into the
      // two halves of the mux, each of four inputs and set 1 time in 16.
      if (chain % (POINT_SPACING / 2) == 1) begin : g_point
        localparam int unsigned GROUP = (chain % POINT_SPACING == 1) ? 12 + POINT : 4 + POINT;
        localparam int unsigned INDEX = FIRST_MUX_POINT + (chain - DOMAIN_CHAINS) / 8;

        logic take_left;
        logic take_right;
        logic take_left_point;

        assign take_left = ~cell_value[chain] & cell_value[SELECT] & cell_value[LEFT] &
            cell_value[FAR];
        assign take_right = ~cell_value[chain] & ~cell_value[SELECT] & cell_value[RIGHT] &
            cell_value[FAR];
        assign take_left_point = take_left | (tp_enable[GROUP] & cell_value[RIGHT]);
        assign capture_value[chain] = cell_value[chain] | take_left_point | take_right;

        assign point_net[INDEX] = take_left;
        assign point_driven[INDEX] = take_left_point;
        assign point_enable[INDEX] = tp_enable[GROUP];
        assign point_cell[INDEX] = cell_value[RIGHT];
      end else begin : g_no_point
        assign capture_value[chain] = (pick & cell_value[FAR]) | cell_value[chain];
      end
    end else if (chain % 4 == 2) begin : g_xor
      assign capture_value[chain] = pick ^ cell_value[FAR] ^ cell_value[chain-1];
    end else begin : g_nor
      assign capture_value[chain] = ~(pick | cell_value[FAR]);
    end
  end

  // Domain 2: parity trees and a small state machine next-state
  for (genvar chain = 2 * DOMAIN_CHAINS; chain < 3 * DOMAIN_CHAINS; chain++) begin : g_parity
    localparam int unsigned WINDOW_BASE = (chain * 3) % (CHAINS - 8);
    localparam int unsigned POINT_FIRST = 2 * DOMAIN_CHAINS + 3;
    localparam int unsigned POINT_STEP = 6;
    localparam int unsigned POINT = (chain - POINT_FIRST) / POINT_STEP;

    logic [7:0] window;
    logic [1:0] state;
    logic [1:0] state_next;

    assign window = cell_value[WINDOW_BASE+:8];
    assign state  = {cell_value[(chain+17)%CHAINS], cell_value[(chain+33)%CHAINS]};

    always_comb begin
      unique case (state)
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
    end else if (chain >= POINT_FIRST && (chain - POINT_FIRST) % POINT_STEP == 0 &&
                 POINT < DOMAIN_POINTS) begin : g_state_low_point
      // Points of groups 8 to 15. The low next-state bit is taken apart into
      // its products, and the point sits on the one of state 3 with window
      // bits 5 and 6, set 1 time in 16.
      localparam int unsigned GROUP = 8 + POINT;
      localparam int unsigned INDEX = FIRST_STATE_POINT + POINT;

      logic settle;
      logic settle_point;

      assign settle = (state == 2'd3) & window[5] & window[6];
      assign settle_point = settle | (tp_enable[GROUP] & window[0]);
      assign capture_value[chain] = ((state == 2'd0) & window[0] | (state == 2'd2) | settle_point) ^
          window[7];

      assign point_net[INDEX] = settle;
      assign point_driven[INDEX] = settle_point;
      assign point_enable[INDEX] = tp_enable[GROUP];
      assign point_cell[INDEX] = window[0];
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

    logic vote;

    assign vote = (cell_value[A] & cell_value[B]) | (cell_value[B] & cell_value[C]) |
        (cell_value[A] & cell_value[C]);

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
    end else if (chain % POINT_STEP == 0) begin : g_point
      // Points of groups 0 to 7. A unanimous vote of 1 over a clear cell is
      // compared on its own, a term of four inputs set 1 time in 16.
      localparam int unsigned GROUP = POINT;
      localparam int unsigned INDEX = FIRST_VOTE_POINT + POINT;

      logic unanimous;
      logic overturn;
      logic overturn_point;

      assign unanimous = cell_value[A] & cell_value[B] & cell_value[C];
      assign overturn = unanimous & ~cell_value[chain-64];
      assign overturn_point = overturn | (tp_enable[GROUP] & cell_value[chain-64]);
      assign capture_value[chain] = overturn_point | (~unanimous & (vote ^ cell_value[chain-64]));

      assign point_net[INDEX] = overturn;
      assign point_driven[INDEX] = overturn_point;
      assign point_enable[INDEX] = tp_enable[GROUP];
      assign point_cell[INDEX] = cell_value[chain-64];
    end else begin : g_clean
      assign capture_value[chain] = vote ^ cell_value[chain-64];
    end
  end

endmodule
