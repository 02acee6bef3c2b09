// Expect word queue read side, decode controller to scan sequencer
interface lnl_expect_if;
  import lnl_pkg::*;

  logic                       valid;
  logic [LNL_EXPECT_BITS-1:0] word;
  logic                       pop;

  modport producer(output valid, output word, input pop);
  modport consumer(input valid, input word, output pop);
endinterface
