// Pattern record queue read side, decode controller to scan sequencer
interface lnl_record_if;
  import lnl_pkg::*;

  logic        valid;
  lnl_record_t record;
  logic        pop;

  modport producer(output valid, output record, input pop);
  modport consumer(input valid, input record, output pop);
endinterface
