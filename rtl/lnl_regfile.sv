// Register file shared by the TAP and APB bridges. We decode one bus request
// in the cycle its req pulse is high, apply a write at the end of that cycle and
// answer with a registered ack pulse, error and read data one cycle later.
// Profile addresses go straight through to the profile tables in the request
// cycle, and the tables answer accepted and rdata in that same cycle.
module lnl_regfile
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    lnl_reg_if.device       bus,
    lnl_profile_cfg_if.regs prof_cfg,

    output lnl_cfg_t    cfg,
    input  lnl_status_t status,

    output logic start_req,
    output logic abort_req,
    output logic clear_req,
    output logic fail_log_pop
);

  localparam int unsigned DATA_W = LNL_REG_DATA_W;
  localparam int unsigned ADDR_W = LNL_REG_ADDR_W;
  localparam int unsigned SE_HOLD_LSB = 8;
  localparam logic [31:0] SE_TIMING_RESET = 32'h0000_0404;
  localparam logic [31:0] DESC_RESET = 32'h001C_801E;

  // CTRL and PROFILE_CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned CTRL_POP = 3;
  localparam int unsigned PROFILE_COMMIT = 0;
  localparam int unsigned PROFILE_ACTIVATE = 1;

  // Address groups
  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_RO,
    AREA_CTRL,
    AREA_CONFIG,
    AREA_STATIC_MASK,
    AREA_DESC,
    AREA_PROFILE_CTRL,
    AREA_PROFILE_DATA
  } area_e;

  logic      [  ADDR_W-1:0] addr;
  logic      [  DATA_W-1:0] wdata;
  logic                     write_req;
  logic                     read_req;
  area_e                    area;
  logic                     session_busy;

  logic      [  DATA_W-1:0] read_value;
  logic                     write_ok;
  logic                     write_error;
  logic                     read_error;

  lnl_cfg_t                 cfg_q;

  logic                     desc_valid;
  logic                     se_valid;
  logic                     start_allowed;
  logic                     profile_ctrl_ok;

  logic      [LNL_SE_W-1:0] new_setup;
  logic      [LNL_SE_W-1:0] new_hold;
  lnl_desc_t                new_desc;
  logic      [         3:0] order_hit;

  assign addr = bus.addr;
  assign wdata = bus.wdata;
  assign write_req = bus.req && bus.write;
  assign read_req = bus.req && !bus.write;
  assign session_busy = status.armed || status.running;

  // Address decode
  always_comb begin
    area = AREA_NONE;
    unique case (addr) inside
      LNL_REG_ID, LNL_REG_STATUS, LNL_REG_CYCLES_LO, LNL_REG_CYCLES_HI, LNL_REG_PATTERNS,
      LNL_REG_STALLS, LNL_REG_SHIFTS, LNL_REG_MISR_LO, LNL_REG_MISR_HI,
      LNL_REG_LBIST_MISR_LO, LNL_REG_LBIST_MISR_HI, LNL_REG_FAIL_LOG0, LNL_REG_FAIL_LOG1,
      LNL_REG_FAIL_LOG_STATUS, LNL_REG_PROFILE_STATUS:
      area = AREA_RO;
      LNL_REG_CTRL: area = AREA_CTRL;
      LNL_REG_LBIST, LNL_REG_SE_TIMING, LNL_REG_WATCHDOG, LNL_REG_LBIST_SEED_LO,
      LNL_REG_LBIST_SEED_HI, LNL_REG_STREAM_SEED_LO, LNL_REG_STREAM_SEED_HI,
      LNL_REG_GOLDEN_LBIST_LO, LNL_REG_GOLDEN_LBIST_HI, LNL_REG_GOLDEN_FINAL_LO,
      LNL_REG_GOLDEN_FINAL_HI:
      area = AREA_CONFIG;
      [LNL_REG_STATIC_MASK : LNL_REG_STATIC_MASK + 12'h007]: area = AREA_STATIC_MASK;
      [LNL_REG_DESC : LNL_REG_DESC + 12'h00F]: area = AREA_DESC;
      LNL_REG_PROFILE_CTRL: area = AREA_PROFILE_CTRL;
      [LNL_REG_PROF_LEN_COUNT : LNL_REG_PROF_LEN_COUNT + 12'h003],
      [LNL_REG_PROF_CELL : LNL_REG_PROF_CELL + 12'h007], LNL_REG_PROF_FAIL,
      LNL_REG_PROF_GEOMETRY, [LNL_REG_PROF_LOG2_LEN : LNL_REG_PROF_LOG2_LEN + 12'h003],
      [LNL_REG_PROF_DICT : LNL_REG_PROF_DICT + 12'h007]:
      area = AREA_PROFILE_DATA;
      default: area = AREA_NONE;
    endcase
  end

  // Write checks
  assign new_setup = wdata[LNL_SE_W-1:0];
  assign new_hold = wdata[SE_HOLD_LSB+:LNL_SE_W];
  assign se_valid = (new_setup >= LNL_SE_W'(LNL_SE_MIN)) && (new_setup <= LNL_SE_W'(LNL_SE_MAX))
      && (new_hold >= LNL_SE_W'(LNL_SE_MIN)) && (new_hold <= LNL_SE_W'(LNL_SE_MAX));

  assign new_desc = wdata[LNL_DESC_W-1:0];
  always_comb begin
    order_hit = '0;
    for (int i = 0; i < LNL_DOMAINS; i++) begin
      order_hit[new_desc.order[2*i+:2]] = 1'b1;
    end
  end
  assign desc_valid = (new_desc.domain_en != '0) && (order_hit == '1);

  assign start_allowed = !session_busy && prof_cfg.active_valid;

  always_comb begin
    profile_ctrl_ok = 1'b1;
    if (wdata[PROFILE_COMMIT] && wdata[PROFILE_ACTIVATE]) begin
      profile_ctrl_ok = 1'b0;
    end else if (wdata[PROFILE_COMMIT]) begin
      profile_ctrl_ok = (prof_cfg.shadow_state == LNL_SHADOW_EMPTY);
    end else if (wdata[PROFILE_ACTIVATE]) begin
      profile_ctrl_ok = (prof_cfg.shadow_state == LNL_SHADOW_READY) && !session_busy;
    end
  end

  always_comb begin
    write_ok = 1'b0;
    unique case (area)
      AREA_CTRL: write_ok = !wdata[CTRL_START] || start_allowed;
      AREA_CONFIG: write_ok = !session_busy && ((addr != LNL_REG_SE_TIMING) || se_valid);
      AREA_STATIC_MASK: write_ok = !session_busy;
      AREA_DESC: write_ok = !session_busy && desc_valid;
      AREA_PROFILE_CTRL: write_ok = profile_ctrl_ok;
      AREA_PROFILE_DATA:
      write_ok = (prof_cfg.shadow_state == LNL_SHADOW_EMPTY) && prof_cfg.accepted;
      default: write_ok = 1'b0;
    endcase
  end

  assign write_error = !write_ok;
  assign read_error = (area == AREA_NONE);

  // Profile forwarding
  assign prof_cfg.addr = addr;
  assign prof_cfg.wdata = wdata;
  assign prof_cfg.write = write_req && (area == AREA_PROFILE_DATA)
      && (prof_cfg.shadow_state == LNL_SHADOW_EMPTY);
  assign prof_cfg.commit = write_req && (area == AREA_PROFILE_CTRL) && profile_ctrl_ok
      && wdata[PROFILE_COMMIT];
  assign prof_cfg.activate = write_req && (area == AREA_PROFILE_CTRL) && profile_ctrl_ok
      && wdata[PROFILE_ACTIVATE];

  // Read mux
  always_comb begin
    read_value = '0;
    unique case (area)
      AREA_RO: begin
        unique case (addr)
          LNL_REG_ID: read_value = LNL_BLOCK_ID;
          LNL_REG_STATUS: begin
            read_value[0] = status.armed;
            read_value[1] = status.running;
            read_value[2] = status.done;
            read_value[3] = status.pass;
            read_value[4] = status.fail;
            read_value[11:8] = status.error;
            read_value[12] = status.lbist_match;
            read_value[13] = status.final_match;
          end
          LNL_REG_CYCLES_LO: read_value = status.cycles[31:0];
          LNL_REG_CYCLES_HI: read_value = status.cycles[63:32];
          LNL_REG_PATTERNS: read_value = status.patterns;
          LNL_REG_STALLS: read_value = status.stalls;
          LNL_REG_SHIFTS: read_value = status.shifts;
          LNL_REG_MISR_LO: read_value = status.misr[31:0];
          LNL_REG_MISR_HI: read_value = status.misr[63:32];
          LNL_REG_LBIST_MISR_LO: read_value = status.lbist_misr[31:0];
          LNL_REG_LBIST_MISR_HI: read_value = status.lbist_misr[63:32];
          LNL_REG_FAIL_LOG0: begin
            read_value[15:0] = status.fail_log_head.mismatch;
            read_value[16+:LNL_SLICE_IDX_W] = status.fail_log_head.slice;
            read_value[31] = status.fail_log_valid;
          end
          LNL_REG_FAIL_LOG1: read_value[15:0] = status.fail_log_head.pattern;
          LNL_REG_FAIL_LOG_STATUS: begin
            read_value[LNL_FAIL_LOG_CNT_W-1:0] = status.fail_log_count;
            read_value[8] = status.fail_log_overflow;
            read_value[31:16] = status.fail_log_dropped;
          end
          LNL_REG_PROFILE_STATUS: begin
            read_value[1:0] = prof_cfg.shadow_state;
            read_value[4] = prof_cfg.active_bank;
            read_value[8] = prof_cfg.commit_error;
            read_value[15:12] = prof_cfg.commit_reason;
          end
          default: read_value = '0;
        endcase
      end
      AREA_CONFIG: begin
        unique case (addr)
          LNL_REG_LBIST: begin
            read_value[15:0] = cfg_q.lbist_patterns;
            read_value[16+:LNL_TAP_W] = cfg_q.lbist_cell.tap;
            read_value[22] = cfg_q.lbist_cell.inverted;
            read_value[24+:LNL_CAPTURE_CODE_W] = cfg_q.lbist_capture_code;
          end
          LNL_REG_SE_TIMING: begin
            read_value[LNL_SE_W-1:0] = cfg_q.se_setup;
            read_value[SE_HOLD_LSB+:LNL_SE_W] = cfg_q.se_hold;
          end
          LNL_REG_WATCHDOG: read_value = cfg_q.watchdog;
          LNL_REG_LBIST_SEED_LO: read_value = cfg_q.lbist_seed[31:0];
          LNL_REG_LBIST_SEED_HI: read_value = cfg_q.lbist_seed[63:32];
          LNL_REG_STREAM_SEED_LO: read_value = cfg_q.stream_seed[31:0];
          LNL_REG_STREAM_SEED_HI: read_value = cfg_q.stream_seed[63:32];
          LNL_REG_GOLDEN_LBIST_LO: read_value = cfg_q.golden_lbist[31:0];
          LNL_REG_GOLDEN_LBIST_HI: read_value = cfg_q.golden_lbist[63:32];
          LNL_REG_GOLDEN_FINAL_LO: read_value = cfg_q.golden_final[31:0];
          LNL_REG_GOLDEN_FINAL_HI: read_value = cfg_q.golden_final[63:32];
          default: read_value = '0;
        endcase
      end
      AREA_STATIC_MASK: read_value = cfg_q.static_mask[addr[2:0]*DATA_W+:DATA_W];
      AREA_DESC: read_value[LNL_DESC_W-1:0] = cfg_q.desc[addr[3:0]];
      AREA_PROFILE_DATA: read_value = prof_cfg.rdata;
      default: read_value = '0;
    endcase
  end

  // Configuration registers
  always_ff @(posedge clk) begin
    if (rst) begin
      cfg_q <= '0;
      cfg_q.se_setup <= SE_TIMING_RESET[LNL_SE_W-1:0];
      cfg_q.se_hold <= SE_TIMING_RESET[SE_HOLD_LSB+:LNL_SE_W];
      for (int i = 0; i < LNL_DESCRIPTORS; i++) begin
        cfg_q.desc[i] <= DESC_RESET[LNL_DESC_W-1:0];
      end
    end else if (write_req && write_ok) begin
      unique case (area)
        AREA_CONFIG: begin
          unique case (addr)
            LNL_REG_LBIST: begin
              cfg_q.lbist_patterns <= wdata[15:0];
              cfg_q.lbist_cell.tap <= wdata[16+:LNL_TAP_W];
              cfg_q.lbist_cell.inverted <= wdata[22];
              cfg_q.lbist_capture_code <= wdata[24+:LNL_CAPTURE_CODE_W];
            end
            LNL_REG_SE_TIMING: begin
              cfg_q.se_setup <= new_setup;
              cfg_q.se_hold  <= new_hold;
            end
            LNL_REG_WATCHDOG: cfg_q.watchdog <= wdata;
            LNL_REG_LBIST_SEED_LO: cfg_q.lbist_seed[31:0] <= wdata;
            LNL_REG_LBIST_SEED_HI: cfg_q.lbist_seed[63:32] <= wdata;
            LNL_REG_STREAM_SEED_LO: cfg_q.stream_seed[31:0] <= wdata;
            LNL_REG_STREAM_SEED_HI: cfg_q.stream_seed[63:32] <= wdata;
            LNL_REG_GOLDEN_LBIST_LO: cfg_q.golden_lbist[31:0] <= wdata;
            LNL_REG_GOLDEN_LBIST_HI: cfg_q.golden_lbist[63:32] <= wdata;
            LNL_REG_GOLDEN_FINAL_LO: cfg_q.golden_final[31:0] <= wdata;
            LNL_REG_GOLDEN_FINAL_HI: cfg_q.golden_final[63:32] <= wdata;
            default: ;
          endcase
        end
        AREA_STATIC_MASK: cfg_q.static_mask[addr[2:0]*DATA_W+:DATA_W] <= wdata;
        AREA_DESC: cfg_q.desc[addr[3:0]] <= new_desc;
        default: ;
      endcase
    end
  end

  assign cfg = cfg_q;

  // Response and CTRL strobes
  always_ff @(posedge clk) begin
    if (rst) begin
      bus.ack <= 1'b0;
      bus.error <= 1'b0;
      bus.rdata <= '0;
      start_req <= 1'b0;
      abort_req <= 1'b0;
      clear_req <= 1'b0;
      fail_log_pop <= 1'b0;
    end else begin
      bus.ack <= bus.req;
      bus.error <= bus.req && (bus.write ? write_error : read_error);
      bus.rdata <= read_req ? read_value : '0;
      start_req <= write_req && (area == AREA_CTRL) && write_ok && wdata[CTRL_START];
      abort_req <= write_req && (area == AREA_CTRL) && write_ok && wdata[CTRL_ABORT];
      clear_req <= write_req && (area == AREA_CTRL) && write_ok && wdata[CTRL_CLEAR]
          && !status.running;
      fail_log_pop <= write_req && (area == AREA_CTRL) && write_ok && wdata[CTRL_POP];
    end
  end

endmodule
