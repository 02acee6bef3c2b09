// Compacted response of one unload shift, to pins, MISR and response checker
interface lnl_resp_if;
  import lnl_pkg::*;

  logic                       valid;
  logic [    LNL_OUTPUTS-1:0] data;
  logic                       compare;
  logic [    LNL_OUTPUTS-1:0] expected;
  logic [    LNL_OUTPUTS-1:0] enable;
  logic                       diagnose;
  logic [     LNL_PASS_W-1:0] pass;
  logic [               15:0] pattern;
  logic [LNL_SLICE_IDX_W-1:0] slice;
  logic                       lbist_end;
  logic                       final_shift;
  // Pulse cycle of a pattern's last unload shift, a cycle ahead of its response
  logic                       last_pulse;

  modport source(
      output valid,
      output data,
      output compare,
      output expected,
      output enable,
      output diagnose,
      output pass,
      output pattern,
      output slice,
      output lbist_end,
      output final_shift,
      output last_pulse
  );
  modport sink(
      input valid,
      input data,
      input compare,
      input expected,
      input enable,
      input diagnose,
      input pass,
      input pattern,
      input slice,
      input lbist_end,
      input final_shift,
      input last_pulse
  );
endinterface
