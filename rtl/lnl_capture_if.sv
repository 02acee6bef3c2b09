// Scan sequencer to capture clock controller
interface lnl_capture_if;
  import lnl_pkg::*;

  // Requests are high in the cycle before the edge they open a gate for. A
  // burst requested in cycle x has its first capture pulse in cycle x + 2.
  logic      gated;
  logic      halt;
  logic      shift;
  logic      burst_start;
  lnl_desc_t desc;

  // Reports of the cycle in which a gated pulse, or the last burst pulse, occurs
  logic      pulse;
  logic      burst_done;
  // High in the cycle before the last pulse of a burst, from the burst
  // walker's flops, so that a scan-enable rise can be driven ahead of it
  logic      burst_ending;

  modport sequencer(
      output gated,
      output halt,
      output shift,
      output burst_start,
      output desc,
      input pulse,
      input burst_done,
      input burst_ending
  );
  modport clocks(
      input gated,
      input halt,
      input shift,
      input burst_start,
      input desc,
      output pulse,
      output burst_done,
      output burst_ending
  );
endinterface
