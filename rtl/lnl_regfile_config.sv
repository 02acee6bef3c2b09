// Configuration and stream reader registers of the register file. They work on
// the register file's copy of the request, so the value checks and the read
// value settle from flops early in the req cycle. The register file adds its
// locks to value_ok, and an accepted write takes effect at the end of the req
// cycle.
module lnl_regfile_config
  import lnl_pkg::*;
  import lnl_regfile_pkg::*;
(
    input logic clk,
    input logic rst,

    input area_e                      area,
    input logic  [LNL_REG_ADDR_W-1:0] addr,
    input logic  [LNL_REG_DATA_W-1:0] wdata,
    input logic                       write,

    output logic                      value_ok,
    output logic [LNL_REG_DATA_W-1:0] value,

    output lnl_cfg_t        cfg,
    output lnl_stream_cfg_t stream_cfg
);

  localparam int unsigned DATA_W = LNL_REG_DATA_W;
  localparam int unsigned MASK_WORD_W = 3;
  localparam int unsigned DESC_INDEX_W = 4;
  localparam int unsigned TP_INDEX_W = LNL_TP_ENTRY_W;
  localparam int unsigned ADDR_HIGH_W = LNL_AXI_ADDR_W - DATA_W;
  localparam int unsigned WORD_OFFSET_W = 3;
  localparam logic [DATA_W-1:0] SE_TIMING_RESET = 32'h0000_0404;
  localparam logic [DATA_W-1:0] DESC_RESET = 32'h001C_801E;
  localparam logic [5:0] BURST_RESET = 6'd16;
  localparam logic [3:0] OUTSTANDING_RESET = 4'd4;
  localparam logic [7:0] PERIOD_RESET = 8'd16;
  localparam logic [15:0] START_DELAY_RESET = 16'd64;
  localparam logic [15:0] DRAIN_RESET = 16'd1024;
  localparam logic [LNL_TP_PHASES_W-1:0] TP_PHASES_MIN = LNL_TP_PHASES_W'(1);
  localparam logic [LNL_TP_PHASES_W-1:0] TP_PHASES_MAX = LNL_TP_PHASES_W'(LNL_TP_ENTRIES);

  // Register layouts
  typedef struct packed {
    logic                          only;
    logic                          reserved_high;
    logic [LNL_LBIST_HOLD_W-1:0]   hold;
    logic [LNL_CAPTURE_CODE_W-1:0] capture_code;
    logic                          reserved_low;
    lnl_cell_t                     lbist_cell;
    logic [15:0]                   patterns;
  } lbist_reg_t;

  typedef struct packed {
    logic [19:0] reserved_high;
    logic [3:0]  outstanding;
    logic [1:0]  reserved_low;
    logic [5:0]  burst_len;
  } stream_burst_reg_t;

  typedef struct packed {
    logic [15:0] start_delay;
    logic [7:0]  reserved;
    logic [7:0]  period;
  } stream_timing_reg_t;

  lnl_cfg_t                                 cfg_q;
  lnl_stream_cfg_t                          stream_q;

  logic               [    MASK_WORD_W-1:0] mask_word;
  logic               [   DESC_INDEX_W-1:0] desc_index;
  logic               [     TP_INDEX_W-1:0] tp_index;

  logic               [       LNL_SE_W-1:0] new_setup;
  logic               [       LNL_SE_W-1:0] new_hold;
  logic               [  LNL_SE_PIPE_W-1:0] new_pipe;
  lbist_reg_t                               new_lbist;
  lnl_desc_t                                new_desc;
  stream_burst_reg_t                        new_burst;
  stream_timing_reg_t                       new_stream_timing;
  logic               [LNL_TP_PHASES_W-1:0] new_tp_phases;
  logic               [    LNL_DOMAINS-1:0] order_hit;
  logic                                     se_valid;
  logic                                     desc_valid;
  logic                                     burst_valid;
  logic                                     stream_timing_valid;
  logic                                     stream_valid;

  lbist_reg_t                               lbist_reg;
  logic               [         DATA_W-1:0] se_timing_reg;
  stream_burst_reg_t                        stream_burst_reg;
  stream_timing_reg_t                       stream_timing_reg;

  assign mask_word = addr[MASK_WORD_W-1:0];
  assign desc_index = addr[DESC_INDEX_W-1:0];
  assign tp_index = addr[TP_INDEX_W-1:0];

  // Write checks
  assign new_setup = wdata[LNL_SE_TIMING_SETUP_LSB+:LNL_SE_W];
  assign new_hold = wdata[LNL_SE_TIMING_HOLD_LSB+:LNL_SE_W];
  assign new_pipe = wdata[LNL_SE_TIMING_PIPE_LSB+:LNL_SE_PIPE_W];
  assign new_lbist = wdata;
  assign new_desc = wdata[LNL_DESC_W-1:0];
  assign new_burst = wdata;
  assign new_stream_timing = wdata;

  assign se_valid = (new_setup >= LNL_SE_W'(LNL_SE_MIN)) && (new_setup <= LNL_SE_W'(LNL_SE_MAX))
      && (new_hold >= LNL_SE_W'(LNL_SE_MIN)) && (new_hold <= LNL_SE_W'(LNL_SE_MAX))
      && (new_pipe <= LNL_SE_PIPE_W'(LNL_SE_PIPE_MAX));

  always_comb begin
    order_hit = '0;
    for (int i = 0; i < LNL_DOMAINS; i++) begin
      order_hit[new_desc.order[2*i+:2]] = 1'b1;
    end
  end
  assign desc_valid = (new_desc.domain_en != '0) && (order_hit == '1);

  assign burst_valid = (new_burst.burst_len != '0) && (new_burst.burst_len <= 6'(LNL_BURST_MAX))
      && (new_burst.outstanding != '0) && (new_burst.outstanding <= 4'(LNL_OUTSTANDING_MAX));
  assign stream_timing_valid = (new_stream_timing.period != '0)
      && (new_stream_timing.start_delay != '0);

  always_comb begin
    unique case (addr)
      LNL_REG_STREAM_BURST: stream_valid = burst_valid;
      LNL_REG_STREAM_TIMING: stream_valid = stream_timing_valid;
      default: stream_valid = 1'b1;
    endcase
  end

  always_comb begin
    unique case (area)
      AREA_CONFIG: value_ok = (addr != LNL_REG_SE_TIMING) || se_valid;
      AREA_DESC: value_ok = desc_valid;
      AREA_STREAM: value_ok = stream_valid;
      default: value_ok = 1'b1;
    endcase
  end

  // A phase count outside 1 to 8 is never refused, only taken as the nearest
  always_comb begin
    if (wdata[LNL_TP_PHASES_W-1:0] == '0) begin
      new_tp_phases = TP_PHASES_MIN;
    end else if (wdata[LNL_TP_PHASES_W-1:0] > TP_PHASES_MAX) begin
      new_tp_phases = TP_PHASES_MAX;
    end else begin
      new_tp_phases = wdata[LNL_TP_PHASES_W-1:0];
    end
  end

  // Configuration registers
  always_ff @(posedge clk) begin
    if (rst) begin
      cfg_q <= '0;
      cfg_q.se_setup <= SE_TIMING_RESET[LNL_SE_TIMING_SETUP_LSB+:LNL_SE_W];
      cfg_q.se_hold <= SE_TIMING_RESET[LNL_SE_TIMING_HOLD_LSB+:LNL_SE_W];
      cfg_q.se_pipe <= SE_TIMING_RESET[LNL_SE_TIMING_PIPE_LSB+:LNL_SE_PIPE_W];
      for (int i = 0; i < LNL_DESCRIPTORS; i++) begin
        cfg_q.desc[i] <= DESC_RESET[LNL_DESC_W-1:0];
      end
      cfg_q.tp_phases <= TP_PHASES_MIN;
    end else if (write) begin
      unique case (area)
        AREA_CONFIG: begin
          unique case (addr)
            LNL_REG_LBIST: begin
              cfg_q.lbist_patterns <= new_lbist.patterns;
              cfg_q.lbist_cell <= new_lbist.lbist_cell;
              cfg_q.lbist_capture_code <= new_lbist.capture_code;
              cfg_q.lbist_hold <= new_lbist.hold;
              cfg_q.lbist_only <= new_lbist.only;
            end
            LNL_REG_SE_TIMING: begin
              cfg_q.se_setup <= new_setup;
              cfg_q.se_hold  <= new_hold;
              cfg_q.se_pipe  <= new_pipe;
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
        AREA_STATIC_MASK: cfg_q.static_mask[mask_word*DATA_W+:DATA_W] <= wdata;
        AREA_CHAIN_POLARITY: cfg_q.chain_polarity[mask_word*DATA_W+:DATA_W] <= wdata;
        AREA_DESC: cfg_q.desc[desc_index] <= new_desc;
        AREA_TP: begin
          if (addr == LNL_REG_TP_CTRL) begin
            cfg_q.tp_phases <= new_tp_phases;
          end else begin
            cfg_q.tp_table[tp_index] <= wdata;
          end
        end
        default: ;
      endcase
    end
  end

  assign cfg = cfg_q;

  // Stream reader settings
  always_ff @(posedge clk) begin
    if (rst) begin
      stream_q <= '0;
      stream_q.burst_len <= BURST_RESET;
      stream_q.outstanding <= OUTSTANDING_RESET;
      stream_q.period <= PERIOD_RESET;
      stream_q.start_delay <= START_DELAY_RESET;
      stream_q.drain_limit <= DRAIN_RESET;
    end else if (write && (area == AREA_STREAM)) begin
      unique case (addr)
        LNL_REG_STREAM_BASE_LO: begin
          stream_q.base[DATA_W-1:0] <= {wdata[DATA_W-1:WORD_OFFSET_W], WORD_OFFSET_W'(0)};
        end
        LNL_REG_STREAM_BASE_HI: stream_q.base[LNL_AXI_ADDR_W-1:DATA_W] <= wdata[ADDR_HIGH_W-1:0];
        LNL_REG_STREAM_WORDS:   stream_q.words <= wdata;
        LNL_REG_STREAM_BURST: begin
          stream_q.burst_len   <= new_burst.burst_len;
          stream_q.outstanding <= new_burst.outstanding;
        end
        LNL_REG_STREAM_TIMING: begin
          stream_q.period      <= new_stream_timing.period;
          stream_q.start_delay <= new_stream_timing.start_delay;
        end
        LNL_REG_STREAM_DRAIN:   stream_q.drain_limit <= wdata[15:0];
        default:                ;
      endcase
    end
  end

  assign stream_cfg = stream_q;

  // Register views
  always_comb begin
    lbist_reg = '0;
    lbist_reg.patterns = cfg_q.lbist_patterns;
    lbist_reg.lbist_cell = cfg_q.lbist_cell;
    lbist_reg.capture_code = cfg_q.lbist_capture_code;
    lbist_reg.hold = cfg_q.lbist_hold;
    lbist_reg.only = cfg_q.lbist_only;

    se_timing_reg = '0;
    se_timing_reg[LNL_SE_TIMING_SETUP_LSB+:LNL_SE_W] = cfg_q.se_setup;
    se_timing_reg[LNL_SE_TIMING_HOLD_LSB+:LNL_SE_W] = cfg_q.se_hold;
    se_timing_reg[LNL_SE_TIMING_PIPE_LSB+:LNL_SE_PIPE_W] = cfg_q.se_pipe;

    stream_burst_reg = '0;
    stream_burst_reg.burst_len = stream_q.burst_len;
    stream_burst_reg.outstanding = stream_q.outstanding;

    stream_timing_reg = '0;
    stream_timing_reg.period = stream_q.period;
    stream_timing_reg.start_delay = stream_q.start_delay;
  end

  // Read mux
  always_comb begin
    value = '0;
    unique case (area)
      AREA_CONFIG: begin
        unique case (addr)
          LNL_REG_LBIST: value = lbist_reg;
          LNL_REG_SE_TIMING: value = se_timing_reg;
          LNL_REG_WATCHDOG: value = cfg_q.watchdog;
          LNL_REG_LBIST_SEED_LO: value = cfg_q.lbist_seed[31:0];
          LNL_REG_LBIST_SEED_HI: value = cfg_q.lbist_seed[63:32];
          LNL_REG_STREAM_SEED_LO: value = cfg_q.stream_seed[31:0];
          LNL_REG_STREAM_SEED_HI: value = cfg_q.stream_seed[63:32];
          LNL_REG_GOLDEN_LBIST_LO: value = cfg_q.golden_lbist[31:0];
          LNL_REG_GOLDEN_LBIST_HI: value = cfg_q.golden_lbist[63:32];
          LNL_REG_GOLDEN_FINAL_LO: value = cfg_q.golden_final[31:0];
          LNL_REG_GOLDEN_FINAL_HI: value = cfg_q.golden_final[63:32];
          default: value = '0;
        endcase
      end
      AREA_STATIC_MASK: value = cfg_q.static_mask[mask_word*DATA_W+:DATA_W];
      AREA_CHAIN_POLARITY: value = cfg_q.chain_polarity[mask_word*DATA_W+:DATA_W];
      AREA_DESC: value = DATA_W'(cfg_q.desc[desc_index]);
      AREA_TP: begin
        if (addr == LNL_REG_TP_CTRL) begin
          value = DATA_W'(cfg_q.tp_phases);
        end else begin
          value = cfg_q.tp_table[tp_index];
        end
      end
      AREA_STREAM: begin
        unique case (addr)
          LNL_REG_STREAM_BASE_LO: value = stream_q.base[DATA_W-1:0];
          LNL_REG_STREAM_BASE_HI: value = DATA_W'(stream_q.base[LNL_AXI_ADDR_W-1:DATA_W]);
          LNL_REG_STREAM_WORDS: value = stream_q.words;
          LNL_REG_STREAM_BURST: value = stream_burst_reg;
          LNL_REG_STREAM_TIMING: value = stream_timing_reg;
          LNL_REG_STREAM_DRAIN: value = DATA_W'(stream_q.drain_limit);
          default: value = '0;
        endcase
      end
      default: value = '0;
    endcase
  end

endmodule
