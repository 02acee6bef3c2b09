// Scan sequencer to capture clock controller
interface lnl_capture_if;
  import lnl_pkg::*;

  logic      gated;
  logic      shift_pulse;
  logic      burst_start;
  lnl_desc_t desc;
  logic      burst_busy;
  logic      burst_last;

  modport sequencer(
      output gated,
      output shift_pulse,
      output burst_start,
      output desc,
      input burst_busy,
      input burst_last
  );
  modport clocks(
      input gated,
      input shift_pulse,
      input burst_start,
      input desc,
      output burst_busy,
      output burst_last
  );
endinterface
