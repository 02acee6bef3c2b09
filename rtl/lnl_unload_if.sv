// Unload strobe and context, scan sequencer to compactor
interface lnl_unload_if;
  import lnl_pkg::*;

  // sample is high in the cycle before the shift pulse edge at which scan_out is taken
  logic                       sample;
  logic [LNL_CHAINS-1:0]      mask;
  logic                       compare;
  // Diagnosis shifts bypass the XOR trees with the chains of this pass
  logic                       diagnose;
  logic [     LNL_PASS_W-1:0] pass;
  logic [LNL_EXPECT_BITS-1:0] expect_word;
  logic [15:0]                pattern;
  logic [LNL_SLICE_IDX_W-1:0] slice;
  logic                       last_shift;
  logic                       lbist_end;
  logic                       final_shift;

  modport sequencer(
      output sample,
      output mask,
      output compare,
      output diagnose,
      output pass,
      output expect_word,
      output pattern,
      output slice,
      output last_shift,
      output lbist_end,
      output final_shift
  );
  modport compactor(
      input sample,
      input mask,
      input compare,
      input diagnose,
      input pass,
      input expect_word,
      input pattern,
      input slice,
      input last_shift,
      input lbist_end,
      input final_shift
  );
endinterface
