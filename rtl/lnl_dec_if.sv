// Decode controller to Huffman decoder: one operation a cycle
interface lnl_dec_if;
  import lnl_pkg::*;

  lnl_dec_op_e                op;
  logic                       go;
  logic                       take;
  logic                       invalid;
  logic [LNL_INDEX_W-1:0]     index;
  logic                       fail_cluster;
  logic                       fail_block;
  logic [LNL_BLOCK_BITS-1:0]  raw_block;
  logic [LNL_WINDOW_VIEW-1:0] raw;

  modport controller(
      output op,
      output go,
      input take,
      input invalid,
      input index,
      input fail_cluster,
      input fail_block,
      input raw_block,
      input raw
  );
  modport decoder(
      input op,
      input go,
      output take,
      output invalid,
      output index,
      output fail_cluster,
      output fail_block,
      output raw_block,
      output raw
  );
endinterface
