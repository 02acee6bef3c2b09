// X-masking compactor. At the shift pulse edge we register scan_out with the
// unload mask already applied, together with the unload context. In the next
// cycle the 256 masked chains are XORed into 16 outputs, each chain feeding
// three, or in a diagnosis shift output r takes chain 16 * pass + r instead.
// The result is registered into chan_out, which is also the response handed to
// the MISR and the checker.
module lnl_xmask_compactor
  import lnl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                   [ LNL_CHAINS-1:0] scan_out,
           lnl_unload_if.compactor                   unload,
           lnl_resp_if.source                        resp,
    output logic                   [LNL_OUTPUTS-1:0] chan_out
);

  typedef struct packed {
    logic                       compare;
    logic                       diagnose;
    logic [LNL_PASS_W-1:0]      pass;
    logic [LNL_EXPECT_BITS-1:0] expect_word;
    logic [15:0]                pattern;
    logic [LNL_SLICE_IDX_W-1:0] slice;
    logic                       lbist_end;
    logic                       final_shift;
  } unload_context_t;

  // Output rows of the compaction matrix
  function automatic logic [LNL_OUTPUTS-1:0][LNL_CHAINS-1:0] compaction_rows();
    logic [LNL_OUTPUTS-1:0][LNL_CHAINS-1:0] rows;
    logic [LNL_OUTPUTS-1:0] column;
    rows = '0;
    for (int unsigned chain = 0; chain < LNL_CHAINS; chain++) begin
      column = lnl_compact_column(chain);
      for (int unsigned out = 0; out < LNL_OUTPUTS; out++) begin
        rows[out][chain] = column[out];
      end
    end
    return rows;
  endfunction

  localparam logic [LNL_OUTPUTS-1:0][LNL_CHAINS-1:0] ROWS = compaction_rows();

  logic                                                  captured_valid;
  logic            [    LNL_CHAINS-1:0]                  captured;
  unload_context_t                                       captured_context;
  logic                                                  captured_last;
  unload_context_t                                       unload_context;
  logic            [   LNL_OUTPUTS-1:0]                  compacted;
  logic            [LNL_PASSES_MAX-1:0][LNL_OUTPUTS-1:0] captured_groups;
  logic            [   LNL_OUTPUTS-1:0]                  bypassed;
  logic                                                  response_valid;
  unload_context_t                                       response_context;

  assign unload_context = '{
          compare: unload.compare,
          diagnose: unload.diagnose,
          pass: unload.pass,
          expect_word: unload.expect_word,
          pattern: unload.pattern,
          slice: unload.slice,
          lbist_end: unload.lbist_end,
          final_shift: unload.final_shift
      };

  // Capture at the pulse edge
  always_ff @(posedge clk) begin
    if (rst) begin
      captured_valid <= 1'b0;
    end else begin
      captured_valid <= unload.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (unload.sample) begin
      captured         <= scan_out & ~unload.mask;
      captured_context <= unload_context;
      captured_last    <= unload.last_shift;
    end
  end

  // XOR trees
  always_comb begin
    for (int unsigned out = 0; out < LNL_OUTPUTS; out++) begin
      compacted[out] = ^(captured & ROWS[out]);
    end
  end

  // Diagnosis bypass, one 16-to-1 multiplexer per output
  assign captured_groups = captured;
  assign bypassed        = captured_groups[captured_context.pass];

  // Response register
  always_ff @(posedge clk) begin
    if (rst) begin
      response_valid <= 1'b0;
      chan_out       <= '0;
    end else begin
      response_valid <= captured_valid;
      if (captured_valid) begin
        chan_out <= captured_context.diagnose ? bypassed : compacted;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (captured_valid) begin
      response_context <= captured_context;
    end
  end

  assign resp.valid       = response_valid;
  assign resp.data        = chan_out;
  assign resp.compare     = response_context.compare;
  assign resp.expected    = response_context.expect_word[LNL_OUTPUTS-1:0];
  assign resp.enable      = response_context.expect_word[LNL_EXPECT_BITS-1:LNL_OUTPUTS];
  assign resp.diagnose    = response_context.diagnose;
  assign resp.pass        = response_context.pass;
  assign resp.pattern     = response_context.pattern;
  assign resp.slice       = response_context.slice;
  assign resp.lbist_end   = response_context.lbist_end;
  assign resp.final_shift = response_context.final_shift;
  assign resp.last_pulse  = captured_valid && captured_last;

endmodule
