// Ping-pong slice hand-over, slice assembler to scan sequencer
interface lnl_slice_if;
  import lnl_pkg::*;

  logic                         valid;
  logic [       LNL_CHAINS-1:0] data;
  logic                         take;

  // Launch forecast: the cycles, this one included, that the assembler needs
  // to make the slice of the next take full, placing one cluster a cycle
  // from the sources it holds at the start of this cycle (the PRPG, or the
  // command FIFO entries present). 0 when that slice is full. LNL_FILL_LATE
  // when four or more, or when its clusters are not all in hand. It is a
  // function of flops only, so no push, pop or take of this cycle reaches it.
  logic [LNL_FILL_CYCLES_W-1:0] fill_cycles;

  modport producer(output valid, output data, output fill_cycles, input take);
  modport consumer(input valid, input data, input fill_cycles, output take);
endinterface
