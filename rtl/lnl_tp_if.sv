// First load shifts and the session end, scan sequencer to test-point control
interface lnl_tp_if;
  import lnl_pkg::*;

  // load is high in the decision cycle of a pattern's first load shift
  logic                      load;
  logic                      lbist;
  logic [              15:0] pattern;
  logic [LNL_TP_ENTRY_W-1:0] entry;
  // flush is high in the decision cycle of the last flush shift
  logic                      flush;

  modport sequencer(
      output load,
      output lbist,
      output pattern,
      output entry,
      output flush
  );
  modport unit(
      input load,
      input lbist,
      input pattern,
      input entry,
      input flush
  );
endinterface
