// PRPG and MISR unit testbench, driven by a vector file of one cycle per line
module tb_prpg_misr;
  import lnl_pkg::*;

  logic                       clk;
  logic                       rst;
  logic                       load;
  logic                       step;
  lnl_cell_t                  cell_sel;
  logic      [LNL_LFSR_W-1:0] seed;
  logic      [LNL_LFSR_W-1:0] cluster;
  logic      [LNL_LFSR_W-1:0] state;
  logic                       clear;
  logic      [LNL_LFSR_W-1:0] signature;

  lnl_resp_if resp ();

  lnl_prpg u_prpg (
      .clk     (clk),
      .rst     (rst),
      .load    (load),
      .seed    (seed),
      .step    (step),
      .cell_sel(cell_sel),
      .cluster (cluster),
      .state   (state)
  );

  lnl_misr u_misr (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .resp     (resp.sink),
      .signature(signature)
  );

  lnl_unit_clock #(.PERIOD(10.0)) u_clock (.clk(clk));

  // Vector fields
  logic [63:0] v_load;
  logic [63:0] v_step;
  logic [63:0] v_tap;
  logic [63:0] v_inverted;
  logic [63:0] v_seed;
  logic [63:0] v_state;
  logic [63:0] v_cluster;
  logic [63:0] v_clear;
  logic [63:0] v_valid;
  logic [63:0] v_compare;
  logic [63:0] v_data;
  logic [63:0] v_enable;
  logic [63:0] v_signature;
  logic [63:0] v_reset;

  int fd;
  int fields;
  int line;
  int errors;
  string path;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  initial begin
    errors = 0;
    line   = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end

    // Reset
    rst = 1'b1;
    load = 1'b0;
    step = 1'b0;
    cell_sel = '0;
    seed = '0;
    clear = 1'b0;
    resp.valid = 1'b0;
    resp.data = '0;
    resp.compare = 1'b0;
    resp.expected = '0;
    resp.enable = '0;
    resp.pattern = '0;
    resp.slice = '0;
    resp.lbist_end = 1'b0;
    resp.final_shift = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    // One vector per cycle, checked before the edge
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          v_load,
          v_step,
          v_tap,
          v_inverted,
          v_seed,
          v_state,
          v_cluster,
          v_clear,
          v_valid,
          v_compare,
          v_data,
          v_enable,
          v_signature,
          v_reset
      );
      if (fields != 14) begin
        break;
      end
      rst = v_reset[0];
      load = v_load[0];
      step = v_step[0];
      cell_sel.tap = v_tap[5:0];
      cell_sel.inverted = v_inverted[0];
      seed = v_seed;
      clear = v_clear[0];
      resp.valid = v_valid[0];
      resp.compare = v_compare[0];
      resp.data = v_data[15:0];
      resp.enable = v_enable[15:0];
      #1;
      if (state !== v_state) begin
        fail($sformatf("line %0d: state %h, expected %h", line, state, v_state));
      end
      if (cluster !== v_cluster) begin
        fail($sformatf(
             "line %0d: cluster %h, expected %h (tap %0d inverted %0d)",
             line,
             cluster,
             v_cluster,
             v_tap,
             v_inverted
             ));
      end
      if (signature !== v_signature) begin
        fail($sformatf("line %0d: signature %h, expected %h", line, signature, v_signature));
      end
      line++;
      @(negedge clk);
    end
    $fclose(fd);

    if (line < 100) begin
      fail($sformatf("only %0d vectors read", line));
    end
    $display("%0d vectors checked", line);
    $display("TEST PASSED");
    $finish;
  end

endmodule
