// Bit-parallel evaluation of the synthesized cloud over every cell row at once.
package lnl_tb_cloud_pkg;

  localparam int unsigned CLOUD_CHAINS = 256;
  localparam int unsigned CLOUD_ROWS = 1024;
  localparam int unsigned CLOUD_X_SOURCES = 4;
  localparam int unsigned CLOUD_TP_GROUPS = 16;
  localparam int unsigned CLOUD_CONSTANTS = 2;
  localparam int unsigned CLOUD_INPUTS = CLOUD_CHAINS + CLOUD_X_SOURCES + CLOUD_CONSTANTS +
      CLOUD_TP_GROUPS;

  typedef logic [CLOUD_ROWS-1:0] row_vector_t;

  typedef enum int {
    GATE_AND    = 0,
    GATE_NAND   = 1,
    GATE_OR     = 2,
    GATE_NOR    = 3,
    GATE_XOR    = 4,
    GATE_XNOR   = 5,
    GATE_ANDNOT = 6,
    GATE_ORNOT  = 7,
    GATE_NOT    = 8,
    GATE_BUF    = 9
  } gate_op_e;

  // Gate table written by lnl_cloud.py; nets are [ROWS-1:0] vectors, one bit per row
  class lnl_tb_cloud_rows;
    int gate_op[$];
    int gate_out[$];
    int gate_a[$];
    int gate_b[$];
    int output_net[CLOUD_CHAINS];
    row_vector_t net[];
    // Cone of every output: the chains it reads and whether an X source is among its inputs
    bit x_cone[CLOUD_CHAINS];
    int cone_inputs[CLOUD_CHAINS][$];

    function new(string path);
      int fd;
      string line;
      string word;
      int values[4];
      int inputs;
      inputs = 0;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open the cloud gate table %s", path);
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", word) != 1) continue;
        case (word)
          "nets": begin
            void'($sscanf(line, "%s %d", word, values[0]));
            net = new[values[0]];
          end
          "inputs": begin
            void'($sscanf(line, "%s %d", word, values[0]));
            inputs = values[0];
          end
          "gate": begin
            void'($sscanf(
                line, "%s %d %d %d %d", word, values[0], values[1], values[2], values[3]
            ));
            gate_op.push_back(values[0]);
            gate_out.push_back(values[1]);
            gate_a.push_back(values[2]);
            gate_b.push_back(values[3]);
          end
          "out": begin
            void'($sscanf(line, "%s %d %d", word, values[0], values[1]));
            output_net[values[0]] = values[1];
          end
          default: $fatal(1, "TEST FAILED: bad line in %s: %s", path, line);
        endcase
      end
      $fclose(fd);
      if (net.size() == 0 || gate_op.size() == 0) begin
        $fatal(1, "TEST FAILED: empty cloud gate table %s", path);
      end
      if (inputs != CLOUD_INPUTS) begin
        $fatal(1, "TEST FAILED: %s has %0d input nets, expected %0d with the test-point enables",
               path, inputs, CLOUD_INPUTS);
      end
      find_cones();
    endfunction

    // Structural supports, net by net in table order. NOT and BUF read only
    // their first input, and their second field is a placeholder.
    local function void find_cones();
      logic [CLOUD_INPUTS-1:0] support[];
      logic [CLOUD_INPUTS-1:0] cone;
      support = new[net.size()];
      foreach (support[n]) support[n] = '0;
      for (int n = 0; n < CLOUD_INPUTS; n++) support[n][n] = 1'b1;
      foreach (gate_op[g]) begin
        support[gate_out[g]] = support[gate_a[g]];
        if (gate_op[g] != GATE_NOT && gate_op[g] != GATE_BUF) begin
          support[gate_out[g]] |= support[gate_b[g]];
        end
      end
      for (int chain = 0; chain < CLOUD_CHAINS; chain++) begin
        cone = support[output_net[chain]];
        x_cone[chain] = |cone[CLOUD_CHAINS+:CLOUD_X_SOURCES];
        cone_inputs[chain].delete();
        for (int input_chain = 0; input_chain < CLOUD_CHAINS; input_chain++) begin
          if (cone[input_chain]) cone_inputs[chain].push_back(input_chain);
        end
      end
    endfunction

    // Unknown flags after a capture, row by row. A chain is unknown where its
    // cone holds an X source or reads an unknown cell of a chain below count.
    // Chains at or above count are not modelled, so they are unknown.
    function void unknown_after(input row_vector_t unknown[CLOUD_CHAINS], input int count,
                                output row_vector_t result[CLOUD_CHAINS]);
      for (int chain = 0; chain < CLOUD_CHAINS; chain++) begin
        if (chain >= count || x_cone[chain]) begin
          result[chain] = '1;
          continue;
        end
        result[chain] = '0;
        foreach (cone_inputs[chain][n]) begin
          if (cone_inputs[chain][n] < count) result[chain] |= unknown[cone_inputs[chain][n]];
        end
      end
    endfunction

    function void evaluate(
        input row_vector_t cells[CLOUD_CHAINS], input row_vector_t x_value[CLOUD_X_SOURCES],
        input logic [CLOUD_TP_GROUPS-1:0] tp_enable, output row_vector_t captured[CLOUD_CHAINS]);
      for (int chain = 0; chain < CLOUD_CHAINS; chain++) net[chain] = cells[chain];
      for (int source = 0; source < CLOUD_X_SOURCES; source++) begin
        net[CLOUD_CHAINS+source] = x_value[source];
      end
      net[CLOUD_CHAINS+CLOUD_X_SOURCES]   = '0;
      net[CLOUD_CHAINS+CLOUD_X_SOURCES+1] = '1;
      for (int group = 0; group < CLOUD_TP_GROUPS; group++) begin
        net[CLOUD_CHAINS+CLOUD_X_SOURCES+CLOUD_CONSTANTS+group] = {CLOUD_ROWS{tp_enable[group]}};
      end

      foreach (gate_op[g]) begin
        row_vector_t a;
        row_vector_t b;
        a = net[gate_a[g]];
        b = net[gate_b[g]];
        case (gate_op[g])
          GATE_AND: net[gate_out[g]] = a & b;
          GATE_NAND: net[gate_out[g]] = ~(a & b);
          GATE_OR: net[gate_out[g]] = a | b;
          GATE_NOR: net[gate_out[g]] = ~(a | b);
          GATE_XOR: net[gate_out[g]] = a ^ b;
          GATE_XNOR: net[gate_out[g]] = ~(a ^ b);
          GATE_ANDNOT: net[gate_out[g]] = a & ~b;
          GATE_ORNOT: net[gate_out[g]] = a | ~b;
          GATE_NOT: net[gate_out[g]] = ~a;
          default: net[gate_out[g]] = a;
        endcase
      end

      for (int chain = 0; chain < CLOUD_CHAINS; chain++) begin
        captured[chain] = net[output_net[chain]];
      end
    endfunction
  endclass

endpackage
