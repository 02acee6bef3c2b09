// PRPG and MISR on the basis vectors and on listed states, printed one value a
// line for the GF(2) comparison in test_model_galois.py
module tb_prpg_basis;
  import lnl_pkg::*;

  localparam int unsigned Width = LNL_LFSR_W;
  localparam int unsigned StatesMax = 64;

  logic                  clk;
  logic                  rst;
  logic                  load;
  logic                  step;
  lnl_cell_t             cell_sel;
  logic      [Width-1:0] seed;
  logic      [Width-1:0] cluster;
  logic      [Width-1:0] state;
  logic                  clear;
  logic      [Width-1:0] signature;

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

  logic  [Width-1:0] listed       [StatesMax];
  int                listed_count;
  int                fd;
  string             path;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // One clock edge with the inputs set in the low phase
  task automatic cycle();
    @(posedge clk);
    @(negedge clk);
    load       = 1'b0;
    step       = 1'b0;
    clear      = 1'b0;
    resp.valid = 1'b0;
  endtask

  task automatic load_state(logic [Width-1:0] value);
    seed = value;
    load = 1'b1;
    cycle();
    if (state !== value) begin
      fail($sformatf("loaded %h, state %h", value, state));
    end
  endtask

  // Clusters of the held state for every tap, plain and inverted
  task automatic print_clusters(string name, int column);
    for (int tap = 0; tap < Width; tap++) begin
      for (int inverted = 0; inverted < 2; inverted++) begin
        cell_sel.tap = LNL_TAP_W'(tap);
        cell_sel.inverted = inverted[0];
        #1;
        $display("%s %0d %0d %0d %h", name, column, tap, inverted, cluster);
      end
    end
  endtask

  task automatic misr_enter(logic [LNL_OUTPUTS-1:0] data, logic compare,
                            logic [LNL_OUTPUTS-1:0] enable);
    resp.valid = 1'b1;
    resp.data = data;
    resp.compare = compare;
    resp.enable = enable;
    cycle();
  endtask

  task automatic misr_clear();
    clear = 1'b1;
    cycle();
  endtask

  initial begin
    listed_count = 0;
    if (!$value$plusargs("states=%s", path)) begin
      fail("no +states= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end
    while (listed_count < StatesMax && $fscanf(
        fd, "%h\n", listed[listed_count]
    ) == 1) begin
      listed_count++;
    end
    $fclose(fd);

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

    // Generator: zero state, basis states, then listed states
    print_clusters("zero_cluster", 0);
    for (int i = 0; i < Width; i++) begin
      load_state(Width'(1) << i);
      print_clusters("basis_cluster", i);
      step = 1'b1;
      cycle();
      $display("basis_step %0d %h", i, state);
    end
    for (int n = 0; n < listed_count; n++) begin
      load_state(listed[n]);
      print_clusters("listed_cluster", n);
      step = 1'b1;
      cycle();
      $display("listed_step %0d %h", n, state);
    end

    // MISR inputs, plain and with the output's compare enable low
    for (int k = 0; k < LNL_OUTPUTS; k++) begin
      misr_clear();
      misr_enter(LNL_OUTPUTS'(1) << k, 1'b0, '0);
      $display("misr_input %0d %h", k, signature);
      misr_clear();
      misr_enter(LNL_OUTPUTS'(1) << k, 1'b1, ~(LNL_OUTPUTS'(1) << k));
      $display("misr_masked %0d %h", k, signature);
    end

    // MISR step on each basis signature, reached by shifting in bit 0
    for (int i = 0; i < Width; i++) begin
      misr_clear();
      misr_enter(LNL_OUTPUTS'(1), 1'b0, '0);
      for (int s = 0; s < i; s++) begin
        misr_enter('0, 1'b0, '0);
      end
      $display("misr_basis %0d %h", i, signature);
      misr_enter('0, 1'b0, '0);
      $display("misr_step %0d %h", i, signature);
    end

    // MISR over listed words: data, compare and enables from each listed state
    misr_clear();
    for (int n = 0; n < listed_count; n++) begin
      misr_enter(listed[n][LNL_OUTPUTS-1:0], listed[n][LNL_OUTPUTS],
                 listed[n][2*LNL_OUTPUTS+:LNL_OUTPUTS]);
      $display("misr_listed %0d %h", n, signature);
    end

    $display("%0d listed states", listed_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
