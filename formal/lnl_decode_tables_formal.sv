// Decode tables of an accepted profile, derived as a profile commit does
module lnl_decode_tables_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = LNL_MAX_CODE_LEN
) (
    input  logic           [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input  logic           [     LNL_INDEX_W-1:0]                      fail_cluster,
    input  logic           [     LNL_INDEX_W-1:0]                      fail_block,
    output lnl_dec_table_t                                             tables
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;
  localparam int unsigned CodeW = 18;
  localparam int unsigned KraftW = 24;

  logic [ CodeW-1:0] symbols;
  logic [KraftW-1:0] kraft;

  always_comb begin
    logic [CodeW-1:0] code;
    code    = '0;
    symbols = '0;
    kraft   = '0;
    tables  = '0;
    for (int l = 1; l <= Lengths; l++) begin
      tables.limit[l-1] = LNL_LIMIT_W'((code + CodeW'(len_count[l-1])) << (Lengths - l));
      tables.delta[l-1] = LNL_INDEX_W'(symbols - code);
      if ((CodeW'(fail_cluster) >= symbols)
          && (CodeW'(fail_cluster) < symbols + CodeW'(len_count[l-1]))) begin
        tables.fail_cluster_code =
            Lengths'((code + CodeW'(fail_cluster) - symbols) << (Lengths - l));
        tables.fail_cluster_mask = ~({Lengths{1'b1}} >> l);
        tables.fail_cluster_len = LNL_CODE_LEN_W'(l);
      end
      if ((CodeW'(fail_block) >= symbols)
          && (CodeW'(fail_block) < symbols + CodeW'(len_count[l-1]))) begin
        tables.fail_block_code = Lengths'((code + CodeW'(fail_block) - symbols) << (Lengths - l));
        tables.fail_block_mask = ~({Lengths{1'b1}} >> l);
        tables.fail_block_len  = LNL_CODE_LEN_W'(l);
      end
      kraft   = kraft + (KraftW'(len_count[l-1]) << (Lengths - l));
      symbols = symbols + CodeW'(len_count[l-1]);
      code    = (code + CodeW'(len_count[l-1])) << 1;
    end
  end

  // Accepted code of at most MAX_LENGTH bits with both fail codewords in it
  always_comb begin
    assume (kraft <= (KraftW'(1) << Lengths));
    assume ((symbols != '0) && (symbols <= CodeW'(LNL_CODES)));
    for (int l = MAX_LENGTH + 1; l <= Lengths; l++) begin
      assume (len_count[l-1] == '0);
    end
    assume (CodeW'(fail_cluster) < symbols);
    assume (CodeW'(fail_block) < symbols);
  end

endmodule
