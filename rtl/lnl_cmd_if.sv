// Command FIFO read side, decode controller to slice assembler
interface lnl_cmd_if;
  import lnl_pkg::*;

  logic                            valid;
  lnl_cmd_t                        cmd;
  logic     [LNL_CLUSTER_BITS-1:0] literal;
  logic                            pop;

  // Launch forecast. Both come from the FIFO's own flops and show the state at
  // the start of the cycle, before this cycle's push or pop. next_cmd is the
  // entry behind the head and holds no meaning while count is below 2.
  logic     [   LNL_CMD_CNT_W-1:0] count;
  lnl_cmd_t                        next_cmd;

  modport producer(
      output valid,
      output cmd,
      output literal,
      output count,
      output next_cmd,
      input pop
  );
  modport consumer(input valid, input cmd, input literal, input count, input next_cmd, output pop);
endinterface
