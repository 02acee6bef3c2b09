// Double-buffered profile tables. Software writes the shadow bank, a commit
// walks the 16 code lengths one per cycle to derive the decode tables and then
// validates the profile, and a swap exchanges shadow and active. We exchange
// the register contents instead of muxing two banks, so the decoder reads its
// limits straight from flops.
module lnl_profile_tables
  import lnl_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
          lnl_session_if.unit       session,
          lnl_profile_cfg_if.tables cfg,
          lnl_profile_if.tables     prof
);

  // Commit walk: one step per code length, then one validation step
  localparam int unsigned STEP_W = 5;
  localparam logic [STEP_W-1:0] STEP_VALIDATE = STEP_W'(LNL_MAX_CODE_LEN);
  localparam int unsigned CODE_W = LNL_LIMIT_W;
  localparam int unsigned SYMBOLS_W = 10;
  localparam int unsigned KRAFT_W = 23;
  localparam logic [KRAFT_W-1:0] KRAFT_MAX = KRAFT_W'(1 << LNL_MAX_CODE_LEN);

  // Commit refusal reasons
  localparam logic [3:0] REASON_NONE = 4'd0;
  localparam logic [3:0] REASON_SYMBOLS = 4'd1;
  localparam logic [3:0] REASON_KRAFT = 4'd2;
  localparam logic [3:0] REASON_LOG2_LEN = 4'd3;
  localparam logic [3:0] REASON_FAIL_INDEX = 4'd4;
  localparam logic [3:0] REASON_CHAIN_COUNT = 4'd5;
  localparam logic [3:0] REASON_CHAIN_LENGTH = 4'd6;
  localparam logic [3:0] REASON_HOLD_BLOCK = 4'd7;

  lnl_profile_t                      active_profile;
  lnl_profile_t                      shadow_profile;
  lnl_dec_table_t                    active_table;
  lnl_dec_table_t                    shadow_table;
  lnl_shadow_state_e                 shadow_state;
  logic                              active_bank;
  logic                              active_valid;
  logic                              commit_error;
  logic              [          3:0] commit_reason;

  logic              [   STEP_W-1:0] step;
  logic              [   CODE_W-1:0] code;
  logic              [SYMBOLS_W-1:0] symbols;
  logic              [  KRAFT_W-1:0] kraft;

  // Register decode
  logic                              hit_len_count;
  logic                              hit_cell;
  logic                              hit_fail;
  logic                              hit_geometry;
  logic                              hit_log2_len;
  logic                              hit_dict;
  logic                              hit_any;
  logic              [          2:0] word;

  assign word = cfg.addr[2:0];
  assign hit_len_count = (cfg.addr[11:2] == LNL_REG_PROF_LEN_COUNT[11:2]);
  assign hit_cell = (cfg.addr[11:3] == LNL_REG_PROF_CELL[11:3]);
  assign hit_fail = (cfg.addr == LNL_REG_PROF_FAIL);
  assign hit_geometry = (cfg.addr == LNL_REG_PROF_GEOMETRY);
  assign hit_log2_len = (cfg.addr[11:2] == LNL_REG_PROF_LOG2_LEN[11:2]);
  assign hit_dict = (cfg.addr[11:3] == LNL_REG_PROF_DICT[11:3]);
  assign hit_any = hit_len_count || hit_cell || hit_fail || hit_geometry || hit_log2_len
      || hit_dict;

  // Request acceptance
  logic single_request;
  logic write_ok;
  logic commit_ok;
  logic activate_ok;
  logic write_fire;
  logic commit_fire;
  logic activate_fire;
  logic swap_fire;

  assign single_request = ({1'b0, cfg.write} + {1'b0, cfg.commit} + {1'b0, cfg.activate}) == 2'd1;
  assign write_ok = (shadow_state == LNL_SHADOW_EMPTY) && hit_any;
  assign commit_ok = (shadow_state == LNL_SHADOW_EMPTY);
  assign activate_ok = (shadow_state == LNL_SHADOW_READY) && !session.armed && !session.running;

  always_comb begin
    cfg.accepted = 1'b0;
    if (single_request) begin
      cfg.accepted = (cfg.write && write_ok) || (cfg.commit && commit_ok)
          || (cfg.activate && activate_ok);
    end
  end

  assign write_fire    = cfg.write && cfg.accepted;
  assign commit_fire   = cfg.commit && cfg.accepted;
  assign activate_fire = cfg.activate && cfg.accepted;
  assign prof.swap_ok  = (shadow_state == LNL_SHADOW_READY);
  assign swap_fire     = (prof.swap_req && prof.swap_ok) || activate_fire;

  // Shadow read-back
  always_comb begin
    cfg.rdata = '0;
    for (int b = 0; b < 4; b++) begin
      if (hit_len_count) begin
        cfg.rdata[8*b+:LNL_LEN_COUNT_W] = shadow_profile.len_count[4*word[1:0]+b];
      end
      if (hit_cell) begin
        cfg.rdata[8*b+:$bits(lnl_cell_entry_t)] = shadow_profile.cells[4*word+b];
      end
      if (hit_dict) begin
        cfg.rdata[8*b+:LNL_BLOCK_BITS] = shadow_profile.dict[4*word+b];
      end
    end
    for (int b = 0; b < 8; b++) begin
      if (hit_log2_len) begin
        cfg.rdata[4*b+:LNL_LOG2_W] = shadow_profile.log2_len[8*word[1:0]+b];
      end
    end
    if (hit_fail) begin
      cfg.rdata[4:0] = shadow_profile.fail_cluster;
      cfg.rdata[12:8] = shadow_profile.fail_block;
      cfg.rdata[20:16] = shadow_profile.hold_block;
      cfg.rdata[24] = shadow_profile.hold_block_enable;
    end
    if (hit_geometry) begin
      cfg.rdata[8:0]   = shadow_profile.geometry.chain_count;
      cfg.rdata[26:16] = shadow_profile.geometry.chain_length;
    end
  end

  // Shadow write
  lnl_profile_t written_profile;

  always_comb begin
    written_profile = shadow_profile;
    for (int b = 0; b < 4; b++) begin
      if (hit_len_count) begin
        written_profile.len_count[4*word[1:0]+b] = cfg.wdata[8*b+:LNL_LEN_COUNT_W];
      end
      if (hit_cell) begin
        written_profile.cells[4*word+b] = cfg.wdata[8*b+:$bits(lnl_cell_entry_t)];
      end
      if (hit_dict) begin
        written_profile.dict[4*word+b] = cfg.wdata[8*b+:LNL_BLOCK_BITS];
      end
    end
    for (int b = 0; b < 8; b++) begin
      if (hit_log2_len) begin
        written_profile.log2_len[8*word[1:0]+b] = cfg.wdata[4*b+:LNL_LOG2_W];
      end
    end
    if (hit_fail) begin
      written_profile.fail_cluster = cfg.wdata[4:0];
      written_profile.fail_block = cfg.wdata[12:8];
      written_profile.hold_block = cfg.wdata[20:16];
      written_profile.hold_block_enable = cfg.wdata[24];
    end
    if (hit_geometry) begin
      written_profile.geometry.chain_count  = cfg.wdata[8:0];
      written_profile.geometry.chain_length = cfg.wdata[26:16];
    end
  end

  // One length step of the canonical code
  logic [                 3:0] length_index;
  logic [ LNL_LEN_COUNT_W-1:0] count;
  logic [  LNL_CODE_LEN_W-1:0] length;
  logic [          CODE_W-1:0] code_end;
  logic [          CODE_W-1:0] limit;
  logic [     LNL_INDEX_W-1:0] delta;
  logic [       SYMBOLS_W-1:0] symbols_end;
  logic [LNL_MAX_CODE_LEN-1:0] length_mask;
  logic                        fail_cluster_here;
  logic                        fail_block_here;
  logic [LNL_MAX_CODE_LEN-1:0] fail_cluster_code;
  logic [LNL_MAX_CODE_LEN-1:0] fail_block_code;
  logic [         KRAFT_W-1:0] kraft_term;
  logic [                 3:0] shift;

  assign length_index = step[3:0];
  assign length = LNL_CODE_LEN_W'(step) + 1'b1;
  assign shift = 4'(LNL_MAX_CODE_LEN - 1) - step[3:0];
  assign count = shadow_profile.len_count[length_index];
  assign code_end = code + CODE_W'(count);
  assign limit = code_end << shift;
  assign delta = LNL_INDEX_W'(symbols) - LNL_INDEX_W'(code);
  assign symbols_end = symbols + SYMBOLS_W'(count);
  assign length_mask = ~({LNL_MAX_CODE_LEN{1'b1}} >> length);
  assign kraft_term = KRAFT_W'(count) << shift;

  assign fail_cluster_here = (SYMBOLS_W'(shadow_profile.fail_cluster) >= symbols)
      && (SYMBOLS_W'(shadow_profile.fail_cluster) < symbols_end);
  assign fail_block_here = (SYMBOLS_W'(shadow_profile.fail_block) >= symbols)
      && (SYMBOLS_W'(shadow_profile.fail_block) < symbols_end);
  assign fail_cluster_code = LNL_MAX_CODE_LEN'(code + CODE_W'(shadow_profile.fail_cluster)
      - CODE_W'(symbols)) << shift;
  assign fail_block_code = LNL_MAX_CODE_LEN'(code + CODE_W'(shadow_profile.fail_block)
      - CODE_W'(symbols)) << shift;

  // Validation
  logic       log2_len_bad;
  logic [3:0] reason;

  always_comb begin
    log2_len_bad = 1'b0;
    for (int i = 0; i < LNL_CODES; i++) begin
      if ((SYMBOLS_W'(i) < symbols)
          && (shadow_profile.log2_len[i] > LNL_LOG2_W'(LNL_LOG2_LEN_MAX))) begin
        log2_len_bad = 1'b1;
      end
    end
  end

  always_comb begin
    if ((symbols == '0) || (symbols > SYMBOLS_W'(LNL_CODES))) begin
      reason = REASON_SYMBOLS;
    end else if (kraft > KRAFT_MAX) begin
      reason = REASON_KRAFT;
    end else if (log2_len_bad) begin
      reason = REASON_LOG2_LEN;
    end else if ((SYMBOLS_W'(shadow_profile.fail_cluster) >= symbols)
        || (SYMBOLS_W'(shadow_profile.fail_block) >= symbols)) begin
      reason = REASON_FAIL_INDEX;
    end else if ((shadow_profile.geometry.chain_count == '0)
        || (shadow_profile.geometry.chain_count > LNL_CHAIN_COUNT_W'(LNL_CHAINS))) begin
      reason = REASON_CHAIN_COUNT;
    end else if ((shadow_profile.geometry.chain_length == '0)
        || (shadow_profile.geometry.chain_length > LNL_CHAIN_LEN_W'(LNL_CHAIN_LEN_MAX))) begin
      reason = REASON_CHAIN_LENGTH;
    end else if (shadow_profile.hold_block_enable
        && (shadow_profile.hold_block == shadow_profile.fail_block)) begin
      reason = REASON_HOLD_BLOCK;
    end else begin
      reason = REASON_NONE;
    end
  end

  // Shadow state and commit walk
  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_state  <= LNL_SHADOW_EMPTY;
      active_bank   <= 1'b0;
      active_valid  <= 1'b0;
      commit_error  <= 1'b0;
      commit_reason <= REASON_NONE;
      step          <= '0;
      code          <= '0;
      symbols       <= '0;
      kraft         <= '0;
    end else begin
      if (swap_fire) begin
        shadow_state <= LNL_SHADOW_EMPTY;
        active_bank  <= !active_bank;
        active_valid <= 1'b1;
      end

      if (commit_fire) begin
        shadow_state <= LNL_SHADOW_COMMITTING;
        step         <= '0;
        code         <= '0;
        symbols      <= '0;
        kraft        <= '0;
      end

      if (shadow_state == LNL_SHADOW_COMMITTING) begin
        if (step == STEP_VALIDATE) begin
          shadow_state  <= (reason == REASON_NONE) ? LNL_SHADOW_READY : LNL_SHADOW_EMPTY;
          commit_error  <= (reason != REASON_NONE);
          commit_reason <= reason;
        end else begin
          step    <= step + 1'b1;
          code    <= code_end << 1;
          symbols <= symbols_end;
          kraft   <= kraft + kraft_term;
        end
      end
    end
  end

  // Shadow and active banks
  always_ff @(posedge clk) begin
    if (rst) begin
      active_profile <= '0;
      shadow_profile <= '0;
      active_table   <= '0;
      shadow_table   <= '0;
    end else if (swap_fire) begin
      active_profile <= shadow_profile;
      shadow_profile <= active_profile;
      active_table   <= shadow_table;
      shadow_table   <= active_table;
    end else begin
      if (write_fire) begin
        shadow_profile <= written_profile;
      end

      if (commit_fire) begin
        shadow_table <= '0;
      end else if ((shadow_state == LNL_SHADOW_COMMITTING) && (step != STEP_VALIDATE)) begin
        shadow_table.limit[length_index] <= limit;
        shadow_table.delta[length_index] <= delta;
        if (fail_cluster_here) begin
          shadow_table.fail_cluster_code <= fail_cluster_code;
          shadow_table.fail_cluster_mask <= length_mask;
          shadow_table.fail_cluster_len  <= length;
        end
        if (fail_block_here) begin
          shadow_table.fail_block_code <= fail_block_code;
          shadow_table.fail_block_mask <= length_mask;
          shadow_table.fail_block_len  <= length;
        end
      end
    end
  end

  // Reload source of the pointer loop. An activate is seen there one cycle
  // late, from a flop, and no session can use the tables before then.
  logic activated;

  always_ff @(posedge clk) begin
    if (rst) begin
      activated <= 1'b0;
    end else begin
      activated <= activate_fire;
    end
  end

  always_comb begin
    if (activated) begin
      prof.loop_source.codes    = active_table;
      prof.loop_source.log2_len = active_profile.log2_len;
      prof.loop_source.geometry = active_profile.geometry;
    end else begin
      prof.loop_source.codes    = shadow_table;
      prof.loop_source.log2_len = shadow_profile.log2_len;
      prof.loop_source.geometry = shadow_profile.geometry;
    end
  end

  assign prof.activated    = activated;

  // Outputs
  assign prof.active       = active_profile;
  assign prof.table_active = active_table;
  assign cfg.shadow_state  = shadow_state;
  assign cfg.active_bank   = active_bank;
  assign cfg.active_valid  = active_valid;
  assign cfg.commit_error  = commit_error;
  assign cfg.commit_reason = commit_reason;

endmodule
