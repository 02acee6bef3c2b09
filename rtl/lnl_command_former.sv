// Command formation after the decode controller's stage. We look up the cell
// entry and the dictionary bytes of the staged row in the active bank, merge
// the row's blocks and their hold flags into the literal in progress and push
// the command. No swap can fall between a row and its formation, because a
// step never shares a cycle with a header.
module lnl_command_former
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    input lnl_stage_t             stage,
          lnl_profile_if.observer prof,

    output logic                            cmd_push,
    output lnl_cmd_t                        cmd_data,
    output logic                            literal_push,
    output logic     [LNL_CLUSTER_BITS-1:0] literal_data
);

  localparam int unsigned SLOTS = LNL_ROW_CODES;
  localparam int unsigned POSITION_W = LNL_BLOCK_IDX_W;
  localparam int unsigned CLUSTER_LSB_W = $clog2(LNL_CLUSTER_BITS);

  lnl_geometry_t                                geometry;
  logic            [                       6:0] last_width;
  lnl_cell_entry_t                              stage_entry;
  lnl_cell_entry_t                              group_entry;
  logic            [      LNL_CLUSTER_BITS-1:0] literal_bits;
  logic            [      LNL_CLUSTER_BITS-1:0] literal_merged;
  logic            [      LNL_CLUSTER_BITS-1:0] keep_bits;
  logic            [LNL_BLOCKS_PER_CLUSTER-1:0] literal_hold;
  logic            [LNL_BLOCKS_PER_CLUSTER-1:0] hold_merged;
  logic            [LNL_BLOCKS_PER_CLUSTER-1:0] keep_blocks;
  logic            [         LNL_ROW_CODES-1:0] hold_slot;

  assign geometry = prof.active.geometry;
  assign last_width = {
    geometry.chain_count[CLUSTER_LSB_W-1:0] == '0, geometry.chain_count[CLUSTER_LSB_W-1:0]
  };

  // Cell entry of a new group, kept with its hold bit for a continuation in a
  // later pattern
  assign stage_entry = (stage.kind == LNL_STAGE_CONTINUE) ? group_entry :
      prof.active.cells[stage.cell_index];

  always_ff @(posedge clk) begin
    if (rst) begin
      group_entry <= '0;
    end else if (stage.push && (stage.kind == LNL_STAGE_GROUP)) begin
      group_entry <= stage_entry;
    end
  end

  // Hold blocks of the row. Only the staged index is compared, because commit
  // never lets hold_block equal fail_block and a raw block carries fail_block.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hold_slot[s] = prof.active.hold_block_enable && (stage.index[s] == prof.active.hold_block);
    end
  end

  // Literal bytes of the row, placed at their block positions
  always_comb begin
    literal_merged = literal_bits;
    hold_merged = literal_hold;
    for (int s = 0; s < SLOTS; s++) begin
      logic [LNL_BLOCK_BITS-1:0] block_byte;
      logic [POSITION_W-1:0] position;
      block_byte = stage.fail_block[s] ? stage.raw_block[s] : prof.active.dict[stage.index[s]];
      position   = stage.block_base + POSITION_W'(s);
      if (stage.block_slot[s]) begin
        literal_merged[position*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] = block_byte;
        hold_merged[position] = hold_slot[s];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LNL_CLUSTER_BITS; i++) begin
      keep_bits[i] = !stage.short_cluster || (7'(i) < last_width);
    end
    for (int b = 0; b < LNL_BLOCKS_PER_CLUSTER; b++) begin
      keep_blocks[b] = keep_bits[b*LNL_BLOCK_BITS];
    end
  end

  // Literal assembly, data only
  always_ff @(posedge clk) begin
    if (stage.blocks_valid) begin
      literal_bits <= literal_merged;
      literal_hold <= hold_merged;
    end
  end

  // Command push
  always_comb begin
    cmd_data = '0;
    cmd_data.geometry = geometry;
    case (stage.kind)
      LNL_STAGE_PATTERN: cmd_data.kind = LNL_CMD_PATTERN;
      LNL_STAGE_LITERAL: begin
        cmd_data.kind = LNL_CMD_LITERAL;
        cmd_data.block_mask = hold_merged & keep_blocks;
      end
      default: begin
        cmd_data.kind = LNL_CMD_GROUP;
        cmd_data.count = stage.count;
        cmd_data.cell_sel = stage_entry.select;
        cmd_data.hold = stage_entry.hold;
        cmd_data.block_mask = {LNL_BLOCKS_PER_CLUSTER{stage_entry.hold}};
      end
    endcase
  end

  assign cmd_push = stage.push;
  assign literal_push = stage.push && (stage.kind == LNL_STAGE_LITERAL);
  assign literal_data = literal_merged & keep_bits;

endmodule
