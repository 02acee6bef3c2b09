// Decode controller to Huffman decoder: one raw read or one row of codewords a
// cycle. Slot 0 decodes in the given mode at view bit 0, and each further slot
// starts where the previous one ends.
interface lnl_dec_if;
  import lnl_pkg::*;

  // Request, from registered state and queue counts
  lnl_dec_op_e                                   op;
  logic                                          go;
  lnl_dec_mode_e                                 mode;
  // Block codewords the failed cluster still needs: in Block mode those left,
  // in Cell mode those of the next cluster should it fail (1 to 8)
  logic          [           LNL_BLOCK_CNT_W-1:0] blocks_left;
  // A codeword that completes a command may be taken
  logic                                          room;

  // Outcome
  logic                                          take;
  logic          [             LNL_ROW_CODES-1:0] taken;
  logic                                          invalid;
  logic                                          complete;
  logic                                          fail_cluster;
  logic          [                LNL_LOG2_W-1:0] length_log2;
  logic          [             LNL_ROW_CNT_W-1:0] blocks_taken;
  logic          [LNL_ROW_CODES-1:0][LNL_INDEX_W-1:0] index;
  logic          [             LNL_ROW_CODES-1:0] fail_block;
  logic          [LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block;
  logic          [           LNL_WINDOW_VIEW-1:0] raw;

  modport controller(
      output op,
      output go,
      output mode,
      output blocks_left,
      output room,
      input take,
      input taken,
      input invalid,
      input complete,
      input fail_cluster,
      input length_log2,
      input blocks_taken,
      input index,
      input fail_block,
      input raw_block,
      input raw
  );
  modport decoder(
      input op,
      input go,
      input mode,
      input blocks_left,
      input room,
      output take,
      output taken,
      output invalid,
      output complete,
      output fail_cluster,
      output length_log2,
      output blocks_taken,
      output index,
      output fail_block,
      output raw_block,
      output raw
  );
  modport observer(
      input op,
      input go,
      input mode,
      input blocks_left,
      input room,
      input take,
      input taken,
      input invalid,
      input complete,
      input fail_cluster,
      input length_log2,
      input blocks_taken,
      input index,
      input fail_block,
      input raw_block,
      input raw
  );
endinterface
