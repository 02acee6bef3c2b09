// Command FIFO read side, decode controller to slice assembler
interface lnl_cmd_if;
  import lnl_pkg::*;

  logic                        valid;
  lnl_cmd_t                    cmd;
  logic [LNL_CLUSTER_BITS-1:0] literal;
  logic                        pop;

  modport producer(output valid, output cmd, output literal, input pop);
  modport consumer(input valid, input cmd, input literal, output pop);
endinterface
