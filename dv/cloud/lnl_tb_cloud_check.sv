// Cloud RTL against its synthesized gate table on random rows.
`timescale 1ns / 1ps

module lnl_tb_cloud_check;

  import lnl_tb_cloud_pkg::*;

  localparam int unsigned PRINTED_ROWS = 5;

  logic [CLOUD_CHAINS-1:0] cell_value;
  logic [CLOUD_X_SOURCES-1:0] x_source;
  logic [CLOUD_TP_GROUPS-1:0] tp_enable;
  logic [CLOUD_CHAINS-1:0] capture_value;

  lnl_tb_cloud u_cloud (
      .cell_value(cell_value),
      .x_source(x_source),
      .tp_enable(tp_enable),
      .capture_value(capture_value)
  );

  initial begin
    lnl_tb_cloud_rows rows;
    row_vector_t cells[CLOUD_CHAINS];
    row_vector_t x_value[CLOUD_X_SOURCES];
    row_vector_t captured[CLOUD_CHAINS];
    logic [CLOUD_TP_GROUPS-1:0] vectors[$];
    string table_path;
    string dump_path;
    int dump;
    int errors;
    errors = 0;
    if (!$value$plusargs("cloud_table=%s", table_path)) table_path = "build/cloud/cloud_gates.txt";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "build/top/cloud_rows.txt";
    rows = new(table_path);

    for (int chain = 0; chain < CLOUD_CHAINS; chain++) begin
      for (int word = 0; word < CLOUD_ROWS / 32; word++) cells[chain][32*word+:32] = $urandom();
    end
    for (int source = 0; source < CLOUD_X_SOURCES; source++) begin
      for (int word = 0; word < CLOUD_ROWS / 32; word++) x_value[source][32*word+:32] = $urandom();
    end

    // Every group alone, all off, all on and two random vectors
    vectors.push_back('0);
    for (int group = 0; group < CLOUD_TP_GROUPS; group++) vectors.push_back(1 << group);
    vectors.push_back('1);
    vectors.push_back(CLOUD_TP_GROUPS'($urandom()));
    vectors.push_back(CLOUD_TP_GROUPS'($urandom()));

    // Row by row through the RTL, dumped for the kyupy comparison
    dump = $fopen(dump_path, "w");
    foreach (vectors[n]) begin
      rows.evaluate(cells, x_value, vectors[n], captured);
      tp_enable = vectors[n];
      for (int row = 0; row < CLOUD_ROWS; row++) begin
        logic [CLOUD_CHAINS-1:0] expected;
        for (int chain = 0; chain < CLOUD_CHAINS; chain++) begin
          cell_value[chain] = cells[chain][row];
          expected[chain]   = captured[chain][row];
        end
        for (int source = 0; source < CLOUD_X_SOURCES; source++) begin
          x_source[source] = x_value[source][row];
        end
        #1;
        if (capture_value !== expected) begin
          errors++;
          if (errors <= PRINTED_ROWS) begin
            $display("ERROR: enables %h row %0d: RTL %h, gate table %h", tp_enable, row,
                     capture_value, expected);
          end
        end
        $fdisplay(dump, "%h %h %h %h", cell_value, x_source, tp_enable, expected);
      end
    end
    $fclose(dump);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d rows differ", errors);
    $finish;
  end

endmodule
