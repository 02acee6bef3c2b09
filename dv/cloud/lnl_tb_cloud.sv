// Capture logic of the partition used by the top-level testbench.
module lnl_tb_cloud #(
    parameter int unsigned CHAINS = 256,
    parameter int unsigned X_SOURCES = 4
) (
    input  logic [   CHAINS-1:0] cell_value,
    input  logic [X_SOURCES-1:0] x_source,
    output logic [   CHAINS-1:0] capture_value
);

  localparam int unsigned ADDER_W = 8;
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned DOMAIN_CHAINS = 64;

  // Domain 0: four 8-bit adders with carry and compare flags
  for (genvar slice = 0; slice < DOMAIN_CHAINS / SLICE_W; slice++) begin : g_adder
    localparam int unsigned BASE = slice * SLICE_W;

    logic [ADDER_W-1:0] operand_a;
    logic [ADDER_W-1:0] operand_b;
    logic [ADDER_W:0] sum;
    logic equal;
    logic below;

    assign operand_a = cell_value[BASE+:ADDER_W];
    assign operand_b = cell_value[BASE+ADDER_W+:ADDER_W];
    assign sum = operand_a + operand_b + {8'd0, cell_value[(BASE+100)%CHAINS]};
    assign equal = operand_a == operand_b;
    assign below = operand_a < operand_b;

    assign capture_value[BASE+:ADDER_W] = sum[ADDER_W-1:0];
    assign capture_value[BASE+ADDER_W] = sum[ADDER_W];
    assign capture_value[BASE+ADDER_W+1] = equal;
    assign capture_value[BASE+ADDER_W+2] = below;
    assign capture_value[BASE+ADDER_W+3] = ^operand_a;
    assign capture_value[BASE+ADDER_W+4] = &operand_b[3:0] | cell_value[(BASE+200)%CHAINS];
    assign capture_value[BASE+ADDER_W+5] = operand_a[7] ? operand_b[0] : operand_b[7];
    assign capture_value[BASE+ADDER_W+6] = ~(operand_a[1] & operand_b[2]) ^ cell_value[BASE+70];
    assign capture_value[BASE+ADDER_W+7] = |(operand_a & operand_b);
  end

  // Domain 1: mux network and a rotate by cell-selected amounts
  for (genvar chain = DOMAIN_CHAINS; chain < 2 * DOMAIN_CHAINS; chain++) begin : g_mux
    localparam int unsigned SELECT = (chain * 5 + 3) % CHAINS;
    localparam int unsigned LEFT = (chain + 1) % CHAINS;
    localparam int unsigned RIGHT = (chain + 63) % CHAINS;
    localparam int unsigned FAR = (chain + 130) % CHAINS;

    logic pick;

    assign pick = cell_value[SELECT] ? cell_value[LEFT] : cell_value[RIGHT];

    if (chain % 4 == 0) begin : g_plain
      assign capture_value[chain] = pick;
    end else if (chain % 4 == 1) begin : g_and_or
      assign capture_value[chain] = (pick & cell_value[FAR]) | cell_value[chain];
    end else if (chain % 4 == 2) begin : g_xor
      assign capture_value[chain] = pick ^ cell_value[FAR] ^ cell_value[chain-1];
    end else begin : g_nor
      assign capture_value[chain] = ~(pick | cell_value[FAR]);
    end
  end

  // Domain 2: parity trees and a small state machine next-state
  for (genvar chain = 2 * DOMAIN_CHAINS; chain < 3 * DOMAIN_CHAINS; chain++) begin : g_parity
    localparam int unsigned WINDOW_BASE = (chain * 3) % (CHAINS - 8);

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
    end else begin : g_state_low
      assign capture_value[chain] = state_next[0] ^ window[7];
    end
  end

  // Domain 3: majority and compare logic with the planted X sources
  for (genvar chain = 3 * DOMAIN_CHAINS; chain < CHAINS; chain++) begin : g_vote
    localparam int unsigned A = (chain + 11) % CHAINS;
    localparam int unsigned B = (chain * 7) % CHAINS;
    localparam int unsigned C = (chain * 13 + 5) % CHAINS;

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
    end else begin : g_clean
      assign capture_value[chain] = vote ^ cell_value[chain-64];
    end
  end

endmodule
