// Ping-pong slice hand-over, slice assembler to scan sequencer
interface lnl_slice_if;
  import lnl_pkg::*;

  logic                  valid;
  logic [LNL_CHAINS-1:0] data;
  logic                  take;

  modport producer(output valid, output data, input take);
  modport consumer(input valid, input data, output take);
endinterface
