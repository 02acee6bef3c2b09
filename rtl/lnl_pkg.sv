// Shared widths, field layouts, states and constants of the Lunel-LBIST core.
package lnl_pkg;

  // Partition geometry
  localparam int unsigned LNL_CHAINS = 256;
  localparam int unsigned LNL_CHAIN_COUNT_W = 9;
  localparam int unsigned LNL_CHAIN_LEN_MAX = 1024;
  localparam int unsigned LNL_CHAIN_LEN_W = 11;
  localparam int unsigned LNL_SLICE_IDX_W = 10;
  localparam int unsigned LNL_CLUSTER_BITS = 64;
  localparam int unsigned LNL_CLUSTERS_PER_SLICE = 4;
  localparam int unsigned LNL_CLUSTER_IDX_W = 2;
  localparam int unsigned LNL_BLOCK_BITS = 8;
  localparam int unsigned LNL_BLOCKS_PER_CLUSTER = 8;
  localparam int unsigned LNL_BLOCK_IDX_W = 3;
  localparam int unsigned LNL_PATTERN_CLUSTERS_W = 13;
  localparam int unsigned LNL_DOMAINS = 4;
  localparam int unsigned LNL_OUTPUTS = 16;
  localparam int unsigned LNL_CHAINS_PER_OUTPUT = 48;

  // Diagnosis unload: one pass of chain_length shifts per group of 16 chains
  localparam int unsigned LNL_PASSES_MAX = LNL_CHAINS / LNL_OUTPUTS;
  localparam int unsigned LNL_PASS_W = $clog2(LNL_PASSES_MAX);

  // Clocking
  localparam int unsigned LNL_TICK_CYCLES = 4;
  localparam int unsigned LNL_PHASE_W = 2;
  localparam logic [1:0] LNL_PHASE_DECIDE = 2'd0;
  localparam logic [1:0] LNL_PHASE_SAMPLE = 2'd1;
  localparam logic [1:0] LNL_PHASE_PULSE = 2'd2;
  localparam logic [1:0] LNL_PHASE_START = 2'd3;

  // Stream
  localparam int unsigned LNL_CHANNELS = 16;
  localparam logic [15:0] LNL_SYNC_WORD = 16'hB38F;
  localparam int unsigned LNL_STREAM_FIFO_DEPTH = 128;
  localparam int unsigned LNL_STREAM_FIFO_CNT_W = 8;
  localparam int unsigned LNL_WINDOW_BITS = 128;
  localparam int unsigned LNL_WINDOW_VIEW = 64;
  localparam int unsigned LNL_WINDOW_CNT_W = 8;
  localparam int unsigned LNL_CONSUME_W = 7;
  localparam int unsigned LNL_WORD_LANES_MAX = 4;
  localparam int unsigned LNL_LANE_CNT_W = 3;
  localparam int unsigned LNL_HEADER_BITS = 32;
  localparam int unsigned LNL_MASK_READS = 4;
  localparam int unsigned LNL_EXPECT_BITS = 32;

  // Huffman code
  localparam int unsigned LNL_CODES = 32;
  localparam int unsigned LNL_INDEX_W = 5;
  localparam int unsigned LNL_MAX_CODE_LEN = 16;
  localparam int unsigned LNL_CODE_LEN_W = 5;
  localparam int unsigned LNL_LEN_COUNT_W = 6;
  localparam int unsigned LNL_LIMIT_W = 17;
  localparam int unsigned LNL_LOG2_LEN_MAX = 12;
  localparam int unsigned LNL_LOG2_W = 4;
  localparam int unsigned LNL_GROUP_W = 13;
  localparam int unsigned LNL_TAP_W = 6;
  localparam int unsigned LNL_COMMIT_CYCLES_MAX = 24;

  // Decode row: a Cell codeword and up to four Block codewords in one cycle
  localparam int unsigned LNL_ROW_CODES = 5;
  localparam int unsigned LNL_ROW_BLOCKS = 4;
  localparam int unsigned LNL_ROW_CNT_W = 3;
  localparam int unsigned LNL_BLOCK_CNT_W = 4;

  // Queues
  localparam int unsigned LNL_CMD_DEPTH = 64;
  localparam int unsigned LNL_CMD_CNT_W = 7;
  localparam int unsigned LNL_REC_DEPTH = 3;
  localparam int unsigned LNL_REC_CNT_W = 2;
  localparam int unsigned LNL_EXPECT_DEPTH = 4;
  localparam int unsigned LNL_EXPECT_CNT_W = 3;
  localparam int unsigned LNL_FAIL_LOG_DEPTH = 16;
  localparam int unsigned LNL_FAIL_LOG_CNT_W = 5;
  localparam int unsigned LNL_DESCRIPTORS = 16;
  localparam int unsigned LNL_CAPTURE_CODE_W = 4;

  // Test-point groups and the phase table
  localparam int unsigned LNL_TP_GROUPS = 16;
  localparam int unsigned LNL_TP_ENTRIES = 8;
  localparam int unsigned LNL_TP_ENTRY_W = 3;
  localparam int unsigned LNL_TP_PHASES_W = 4;

  // Scan-enable timing limits
  localparam int unsigned LNL_SE_MIN = 4;
  localparam int unsigned LNL_SE_MAX = 64;
  localparam int unsigned LNL_SE_W = 7;

  // Scan-enable pipeline, the flop stages on clk between scan_enable and the
  // scan flops
  localparam int unsigned LNL_SE_PIPE_MAX = 4;
  localparam int unsigned LNL_SE_PIPE_W = 3;

  // SE_TIMING field positions
  localparam int unsigned LNL_SE_TIMING_SETUP_LSB = 0;
  localparam int unsigned LNL_SE_TIMING_HOLD_LSB = 8;
  localparam int unsigned LNL_SE_TIMING_PIPE_LSB = 16;

  // Launch forecast. LNL_FILL_LATE stands for more fill cycles than the
  // deepest pipeline leaves, and for clusters not yet in hand.
  localparam int unsigned LNL_FILL_CYCLES_W = 3;
  localparam logic [LNL_FILL_CYCLES_W-1:0] LNL_FILL_LATE = LNL_FILL_CYCLES_W'(LNL_SE_PIPE_MAX);

  // LFSR and MISR: internal XOR, x^64 + x^4 + x^3 + x + 1
  localparam int unsigned LNL_LFSR_W = 64;
  localparam logic [63:0] LNL_LFSR_POLY = 64'h0000_0000_0000_001B;
  localparam logic [63:0] LNL_MISR_POLY = 64'h0000_0000_0000_001B;

  // LBIST hold rate k: block b refreshes when cells LNL_HOLD_CELL_BASE + b + 8i,
  // i below k, of the state that generates its cluster are all 1
  localparam int unsigned LNL_LBIST_HOLD_W = 2;
  localparam int unsigned LNL_LBIST_HOLD_MAX = 3;
  localparam int unsigned LNL_HOLD_CELL_BASE = 40;

  function automatic logic [LNL_BLOCKS_PER_CLUSTER-1:0] lnl_lbist_refresh(
      logic [LNL_LFSR_W-1:0] state, logic [LNL_LBIST_HOLD_W-1:0] hold);
    logic [LNL_BLOCKS_PER_CLUSTER-1:0] refresh;
    for (int b = 0; b < LNL_BLOCKS_PER_CLUSTER; b++) begin
      refresh[b] = 1'b1;
      for (int i = 0; i < LNL_LBIST_HOLD_MAX; i++) begin
        if (LNL_LBIST_HOLD_W'(i) < hold) begin
          refresh[b] &= state[LNL_HOLD_CELL_BASE+LNL_BLOCKS_PER_CLUSTER*i+b];
        end
      end
    end
    return refresh;
  endfunction

  // Header layout
  localparam logic [3:0] LNL_HEADER_CHECK_SEED = 4'hA;

  // In-field stream reader
  localparam int unsigned LNL_AXI_ADDR_W = 40;
  localparam int unsigned LNL_AXI_DATA_W = 64;
  localparam int unsigned LNL_AXI_ID_W = 4;
  localparam int unsigned LNL_AXI_LEN_W = 8;
  localparam int unsigned LNL_PREFETCH_DEPTH = 32;
  localparam int unsigned LNL_PREFETCH_CNT_W = 6;
  // Two of the longest bursts fit the prefetch FIFO
  localparam int unsigned LNL_BURST_MAX = LNL_PREFETCH_DEPTH / 2;
  localparam int unsigned LNL_OUTSTANDING_MAX = 8;
  localparam int unsigned LNL_AXI_BOUNDARY = 4096;
  localparam int unsigned LNL_STREAM_WORDS_W = 32;
  localparam logic [1:0] LNL_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] LNL_AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] LNL_AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] LNL_AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] LNL_AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] LNL_AXI_SIZE_8 = 3'b011;
  localparam logic [3:0] LNL_AXI_CACHE = 4'b0010;
  localparam logic [2:0] LNL_AXI_PROT = 3'b000;

  // Interrupt sources
  localparam int unsigned LNL_IRQ_SOURCES = 5;
  localparam int unsigned LNL_IRQ_DONE = 0;
  localparam int unsigned LNL_IRQ_FAIL = 1;
  localparam int unsigned LNL_IRQ_ERROR = 2;
  localparam int unsigned LNL_IRQ_LOG_NOT_EMPTY = 3;
  localparam int unsigned LNL_IRQ_LOG_OVERFLOW = 4;

  // Access
  localparam int unsigned LNL_REG_ADDR_W = 12;
  localparam int unsigned LNL_APB_ADDR_W = LNL_REG_ADDR_W + 2;
  localparam int unsigned LNL_REG_DATA_W = 32;
  localparam logic [15:0] LNL_IDCODE_PART = 16'hA4E1;
  localparam logic [10:0] LNL_IDCODE_MANUFACTURER = 11'h600;
  localparam logic [31:0] LNL_BLOCK_ID = 32'h4C4E_4C31;
  localparam int unsigned LNL_IR_W = 4;
  localparam logic [3:0] LNL_IR_IDCODE = 4'b0001;
  localparam logic [3:0] LNL_IR_REG_ACCESS = 4'b1000;
  localparam logic [3:0] LNL_IR_BYPASS = 4'b1111;
  localparam int unsigned LNL_REG_DR_W = 46;

  // Release, also in the IDCODE version field, which holds the major number
  typedef struct packed {
    logic [15:0] major;
    logic [15:0] minor;
  } lnl_version_t;

  localparam lnl_version_t LNL_VERSION = '{major: 16'd1, minor: 16'd4};
  localparam logic [31:0] LNL_IDCODE = {
    LNL_VERSION.major[3:0], LNL_IDCODE_PART, LNL_IDCODE_MANUFACTURER, 1'b1
  };

  typedef enum logic [1:0] {
    LNL_MASK_NONE   = 2'd0,
    LNL_MASK_NEW    = 2'd1,
    LNL_MASK_REUSE  = 2'd2,
    LNL_MASK_STATIC = 2'd3
  } lnl_mask_mode_e;

  typedef enum logic {
    LNL_CAPTURE_LOC = 1'b0,
    LNL_CAPTURE_LOS = 1'b1
  } lnl_capture_mode_e;

  typedef enum logic [3:0] {
    LNL_ERR_NONE     = 4'd0,
    LNL_ERR_FRAMING  = 4'd1,
    LNL_ERR_PROFILE  = 4'd2,
    LNL_ERR_BUS      = 4'd3,
    LNL_ERR_UNDERRUN = 4'd4,
    LNL_ERR_TIMEOUT  = 4'd5,
    LNL_ERR_ABORT    = 4'd6
  } lnl_error_e;

  localparam int unsigned LNL_ERROR_W = $bits(lnl_error_e);

  typedef enum logic [1:0] {
    LNL_SHADOW_EMPTY      = 2'd0,
    LNL_SHADOW_COMMITTING = 2'd1,
    LNL_SHADOW_READY      = 2'd2
  } lnl_shadow_state_e;

  // Commit refusal reasons, checked in this order
  typedef enum logic [3:0] {
    LNL_COMMIT_OK           = 4'd0,
    LNL_COMMIT_SYMBOLS      = 4'd1,
    LNL_COMMIT_KRAFT        = 4'd2,
    LNL_COMMIT_LOG2_LEN     = 4'd3,
    LNL_COMMIT_FAIL_INDEX   = 4'd4,
    LNL_COMMIT_CHAIN_COUNT  = 4'd5,
    LNL_COMMIT_CHAIN_LENGTH = 4'd6,
    LNL_COMMIT_HOLD_BLOCK   = 4'd7
  } lnl_commit_reason_e;

  typedef enum logic [1:0] {
    LNL_CMD_GROUP   = 2'd0,
    LNL_CMD_LITERAL = 2'd1,
    LNL_CMD_PATTERN = 2'd2
  } lnl_cmd_kind_e;

  // Decoder operations requested by the decode controller
  typedef enum logic [1:0] {
    LNL_DEC_NONE  = 2'd0,
    LNL_DEC_STEP  = 2'd1,
    LNL_DEC_RAW32 = 2'd2,
    LNL_DEC_RAW64 = 2'd3
  } lnl_dec_op_e;

  // Decode mode of the first codeword of a row
  typedef enum logic [1:0] {
    LNL_MODE_CELL   = 2'd0,
    LNL_MODE_LENGTH = 2'd1,
    LNL_MODE_BLOCK  = 2'd2
  } lnl_dec_mode_e;

  typedef struct packed {
    logic [3:0]                check;
    logic [6:0]                reserved;
    logic [LNL_TP_ENTRY_W-1:0] tp_entry;
    logic                      diagnose;
    logic           last;
    logic           compare;
    logic           swap;
    lnl_mask_mode_e mask_mode;
    logic [3:0]     capture_code;
    logic [7:0]     seq;
  } lnl_header_t;

  typedef struct packed {
    logic                 inverted;
    logic [LNL_TAP_W-1:0] tap;
  } lnl_cell_t;

  // Cell table entry. A hold entry ignores its cell.
  typedef struct packed {
    logic      hold;
    lnl_cell_t select;
  } lnl_cell_entry_t;

  typedef struct packed {
    logic [LNL_CHAIN_COUNT_W-1:0] chain_count;
    logic [LNL_CHAIN_LEN_W-1:0]   chain_length;
  } lnl_geometry_t;

  // Profile bank as written by software
  typedef struct packed {
    logic [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count;
    lnl_cell_entry_t [LNL_CODES-1:0]                  cells;
    logic [LNL_INDEX_W-1:0]                           fail_cluster;
    logic [LNL_CODES-1:0][LNL_LOG2_W-1:0]             log2_len;
    logic [LNL_CODES-1:0][LNL_BLOCK_BITS-1:0]         dict;
    logic [LNL_INDEX_W-1:0]                           fail_block;
    logic                                             hold_block_enable;
    logic [LNL_INDEX_W-1:0]                           hold_block;
    lnl_geometry_t                                    geometry;
  } lnl_profile_t;

  // Decode tables derived at commit, one entry per code length 1 to 16
  typedef struct packed {
    logic [LNL_MAX_CODE_LEN-1:0][LNL_LIMIT_W-1:0] limit;
    logic [LNL_MAX_CODE_LEN-1:0][LNL_INDEX_W-1:0] delta;
    logic [LNL_MAX_CODE_LEN-1:0]                  fail_cluster_code;
    logic [LNL_MAX_CODE_LEN-1:0]                  fail_cluster_mask;
    logic [LNL_CODE_LEN_W-1:0]                    fail_cluster_len;
    logic [LNL_MAX_CODE_LEN-1:0]                  fail_block_code;
    logic [LNL_MAX_CODE_LEN-1:0]                  fail_block_mask;
    logic [LNL_CODE_LEN_W-1:0]                    fail_block_len;
  } lnl_dec_table_t;

  // block_mask holds the held blocks of a placement: every block of a hold
  // group, the hold blocks of a literal
  typedef struct packed {
    lnl_cmd_kind_e                     kind;
    logic [LNL_GROUP_W-1:0]            count;
    lnl_cell_t                         cell_sel;
    logic                              hold;
    logic [LNL_BLOCKS_PER_CLUSTER-1:0] block_mask;
    lnl_geometry_t                     geometry;
  } lnl_cmd_t;

  // Active decode state the pointer loop holds, reloaded at each swap
  typedef struct packed {
    lnl_dec_table_t                       codes;
    logic [LNL_CODES-1:0][LNL_LOG2_W-1:0] log2_len;
    lnl_geometry_t                        geometry;
  } lnl_loop_profile_t;

  localparam int unsigned LNL_LOOP_PROFILE_W = $bits(lnl_loop_profile_t);

  // Command stage of the decode controller, the edge of the pointer loop
  typedef enum logic [1:0] {
    LNL_STAGE_PATTERN  = 2'd0,
    LNL_STAGE_GROUP    = 2'd1,
    LNL_STAGE_CONTINUE = 2'd2,
    LNL_STAGE_LITERAL  = 2'd3
  } lnl_stage_kind_e;

  // Slot k of a block row holds block base + k, and a fail-cluster row has
  // its first block in slot 1
  typedef struct packed {
    logic                                         push;
    logic                                         blocks_valid;
    lnl_stage_kind_e                              kind;
    logic [LNL_GROUP_W-1:0]                       count;
    logic [LNL_INDEX_W-1:0]                       cell_index;
    logic [LNL_ROW_CODES-1:0]                     block_slot;
    logic [LNL_BLOCK_IDX_W-1:0]                   block_base;
    logic [LNL_ROW_CODES-1:0][LNL_INDEX_W-1:0]    index;
    logic [LNL_ROW_CODES-1:0]                     fail_block;
    logic [LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block;
    logic                                         short_cluster;
  } lnl_stage_t;

  localparam int unsigned LNL_STAGE_W = $bits(lnl_stage_t);

  // The test-point entry sits above the geometry, so the geometry and mask
  // keep their bit positions in the record
  typedef struct packed {
    logic [LNL_TP_ENTRY_W-1:0]    tp_entry;
    logic [15:0]                  pattern;
    logic [7:0]                   seq;
    logic [LNL_CAPTURE_CODE_W-1:0] capture_code;
    logic                         compare;
    logic                         diagnose;
    logic                         last;
    logic                         lbist;
    lnl_geometry_t                geometry;
    logic [LNL_CHAINS-1:0]        mask;
  } lnl_record_t;

  localparam int unsigned LNL_RECORD_W = $bits(lnl_record_t);

  typedef struct packed {
    logic [3:0]        gap;
    logic [7:0]        order;
    logic [7:0]        pulses_m1;
    logic [3:0]        domain_en;
    lnl_capture_mode_e mode;
  } lnl_desc_t;

  localparam int unsigned LNL_DESC_W = $bits(lnl_desc_t);

  typedef struct packed {
    logic                          diagnose;
    logic [LNL_PASS_W-1:0]         pass;
    logic [15:0]                   pattern;
    logic [LNL_SLICE_IDX_W-1:0]    slice;
    logic [LNL_OUTPUTS-1:0]        mismatch;
  } lnl_fail_entry_t;

  // Test-point table entry, as in TP_TABLE
  typedef struct packed {
    logic [15:0]              start;
    logic [LNL_TP_GROUPS-1:0] enables;
  } lnl_tp_entry_t;

  // Test-point state driven at the port, as in TP_STATUS
  typedef struct packed {
    logic                      stream;
    logic [LNL_TP_ENTRY_W-1:0] entry;
    logic [LNL_TP_GROUPS-1:0]  enables;
  } lnl_tp_status_t;

  // Configuration held by the register file
  typedef struct packed {
    logic [LNL_SE_W-1:0]                 se_setup;
    logic [LNL_SE_W-1:0]                 se_hold;
    logic [LNL_SE_PIPE_W-1:0]            se_pipe;
    logic [31:0]                         watchdog;
    logic                                lbist_only;
    logic [15:0]                         lbist_patterns;
    lnl_cell_t                           lbist_cell;
    logic [LNL_LBIST_HOLD_W-1:0]         lbist_hold;
    logic [LNL_CAPTURE_CODE_W-1:0]       lbist_capture_code;
    logic [LNL_LFSR_W-1:0]               lbist_seed;
    logic [LNL_LFSR_W-1:0]               stream_seed;
    logic [LNL_LFSR_W-1:0]               golden_lbist;
    logic [LNL_LFSR_W-1:0]               golden_final;
    logic [LNL_CHAINS-1:0]               static_mask;
    logic [LNL_CHAINS-1:0]               chain_polarity;
    lnl_desc_t [LNL_DESCRIPTORS-1:0]     desc;
    lnl_tp_entry_t [LNL_TP_ENTRIES-1:0]  tp_table;
    logic [LNL_TP_PHASES_W-1:0]          tp_phases;
  } lnl_cfg_t;

  // Stream reader settings of the in-field build
  typedef struct packed {
    logic [LNL_AXI_ADDR_W-1:0]     base;
    logic [LNL_STREAM_WORDS_W-1:0] words;
    logic [5:0]                    burst_len;
    logic [3:0]                    outstanding;
    logic [7:0]                    period;
    logic [15:0]                   start_delay;
    logic [15:0]                   drain_limit;
  } lnl_stream_cfg_t;

  // Stream reader state seen by the register file
  typedef struct packed {
    logic                          draining;
    logic [LNL_AXI_ADDR_W-1:0]     error_addr;
    logic [LNL_STREAM_WORDS_W-1:0] delivered;
  } lnl_reader_status_t;

  // Session status seen by the register file
  typedef struct packed {
    logic                          armed;
    logic                          running;
    logic                          done;
    logic                          pass;
    logic                          fail;
    lnl_error_e                    error;
    logic                          lbist_match;
    logic                          final_match;
    logic [63:0]                   cycles;
    logic [31:0]                   patterns;
    logic [31:0]                   stalls;
    logic [31:0]                   shifts;
    logic [LNL_LFSR_W-1:0]         misr;
    logic [LNL_LFSR_W-1:0]         lbist_misr;
    logic                          fail_log_valid;
    lnl_fail_entry_t               fail_log_head;
    logic [LNL_FAIL_LOG_CNT_W-1:0] fail_log_count;
    logic                          fail_log_overflow;
    logic [15:0]                   fail_log_dropped;
    lnl_tp_status_t                tp;
  } lnl_status_t;

  // Register map, word addresses
  localparam logic [11:0] LNL_REG_ID = 12'h000;
  localparam logic [11:0] LNL_REG_CTRL = 12'h001;
  localparam logic [11:0] LNL_REG_STATUS = 12'h002;
  localparam logic [11:0] LNL_REG_CYCLES_LO = 12'h004;
  localparam logic [11:0] LNL_REG_CYCLES_HI = 12'h005;
  localparam logic [11:0] LNL_REG_PATTERNS = 12'h006;
  localparam logic [11:0] LNL_REG_STALLS = 12'h007;
  localparam logic [11:0] LNL_REG_LBIST = 12'h008;
  localparam logic [11:0] LNL_REG_SE_TIMING = 12'h009;
  localparam logic [11:0] LNL_REG_WATCHDOG = 12'h00A;
  localparam logic [11:0] LNL_REG_SHIFTS = 12'h00B;
  localparam logic [11:0] LNL_REG_LBIST_SEED_LO = 12'h00C;
  localparam logic [11:0] LNL_REG_LBIST_SEED_HI = 12'h00D;
  localparam logic [11:0] LNL_REG_STREAM_SEED_LO = 12'h00E;
  localparam logic [11:0] LNL_REG_STREAM_SEED_HI = 12'h00F;
  localparam logic [11:0] LNL_REG_GOLDEN_LBIST_LO = 12'h010;
  localparam logic [11:0] LNL_REG_GOLDEN_LBIST_HI = 12'h011;
  localparam logic [11:0] LNL_REG_GOLDEN_FINAL_LO = 12'h012;
  localparam logic [11:0] LNL_REG_GOLDEN_FINAL_HI = 12'h013;
  localparam logic [11:0] LNL_REG_MISR_LO = 12'h014;
  localparam logic [11:0] LNL_REG_MISR_HI = 12'h015;
  localparam logic [11:0] LNL_REG_LBIST_MISR_LO = 12'h016;
  localparam logic [11:0] LNL_REG_LBIST_MISR_HI = 12'h017;
  localparam logic [11:0] LNL_REG_STATIC_MASK = 12'h018;
  localparam logic [11:0] LNL_REG_DESC = 12'h020;
  localparam logic [11:0] LNL_REG_FAIL_LOG0 = 12'h030;
  localparam logic [11:0] LNL_REG_FAIL_LOG1 = 12'h031;
  localparam logic [11:0] LNL_REG_FAIL_LOG_STATUS = 12'h032;
  localparam logic [11:0] LNL_REG_VERSION = 12'h03F;
  localparam logic [11:0] LNL_REG_STREAM_BASE_LO = 12'h050;
  localparam logic [11:0] LNL_REG_STREAM_BASE_HI = 12'h051;
  localparam logic [11:0] LNL_REG_STREAM_WORDS = 12'h052;
  localparam logic [11:0] LNL_REG_STREAM_BURST = 12'h053;
  localparam logic [11:0] LNL_REG_STREAM_TIMING = 12'h054;
  localparam logic [11:0] LNL_REG_STREAM_DRAIN = 12'h055;
  localparam logic [11:0] LNL_REG_STREAM_STATUS = 12'h056;
  localparam logic [11:0] LNL_REG_BUS_ERROR_LO = 12'h057;
  localparam logic [11:0] LNL_REG_BUS_ERROR_HI = 12'h058;
  localparam logic [11:0] LNL_REG_IRQ_ENABLE = 12'h05C;
  localparam logic [11:0] LNL_REG_IRQ_STATUS = 12'h05D;
  localparam logic [11:0] LNL_REG_CHAIN_POLARITY = 12'h060;
  localparam logic [11:0] LNL_REG_TP_TABLE = 12'h068;
  localparam logic [11:0] LNL_REG_TP_CTRL = 12'h070;
  localparam logic [11:0] LNL_REG_TP_STATUS = 12'h071;
  localparam logic [11:0] LNL_REG_PROFILE_CTRL = 12'h040;
  localparam logic [11:0] LNL_REG_PROFILE_STATUS = 12'h041;
  localparam logic [11:0] LNL_REG_PROF_LEN_COUNT = 12'h080;
  localparam logic [11:0] LNL_REG_PROF_CELL = 12'h088;
  localparam logic [11:0] LNL_REG_PROF_FAIL = 12'h090;
  localparam logic [11:0] LNL_REG_PROF_GEOMETRY = 12'h091;
  localparam logic [11:0] LNL_REG_PROF_LOG2_LEN = 12'h098;
  localparam logic [11:0] LNL_REG_PROF_DICT = 12'h0A0;

  // Phase shifter: output j is the XOR of cells j, 7j + 13 and 23j + 37 (mod 64)
  function automatic logic [LNL_LFSR_W-1:0] lnl_ps_row(int unsigned j);
    logic [LNL_LFSR_W-1:0] row;
    row = '0;
    row[j%64] = 1'b1;
    row[(7 * j + 13) % 64] = 1'b1;
    row[(23 * j + 37) % 64] = 1'b1;
    return row;
  endfunction

  // Compactor: chain 16q + r feeds outputs r, r + d1(q) and r + d2(q) (mod 16)
  localparam logic [15:0][3:0] LNL_COMPACT_D1 = {
    4'd2, 4'd2, 4'd2, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1,
    4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1
  };
  localparam logic [15:0][3:0] LNL_COMPACT_D2 = {
    4'd6, 4'd5, 4'd4, 4'd14, 4'd13, 4'd12, 4'd11, 4'd10,
    4'd9, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2
  };

  function automatic logic [LNL_OUTPUTS-1:0] lnl_compact_column(int unsigned chain);
    logic [LNL_OUTPUTS-1:0] column;
    int unsigned q;
    int unsigned r;
    q = chain / 16;
    r = chain % 16;
    column = '0;
    column[r] = 1'b1;
    column[(r + 32'(LNL_COMPACT_D1[q])) % 16] = 1'b1;
    column[(r + 32'(LNL_COMPACT_D2[q])) % 16] = 1'b1;
    return column;
  endfunction

  function automatic logic [LNL_LFSR_W-1:0] lnl_lfsr_step(logic [LNL_LFSR_W-1:0] state,
                                                          logic [LNL_LFSR_W-1:0] poly);
    return {state[LNL_LFSR_W-2:0], 1'b0} ^ (state[LNL_LFSR_W-1] ? poly : '0);
  endfunction

  function automatic logic [3:0] lnl_header_check(logic [27:0] body);
    logic [3:0] check;
    check = LNL_HEADER_CHECK_SEED;
    for (int n = 0; n < 7; n++) begin
      check ^= body[4*n+:4];
    end
    return check;
  endfunction

endpackage
