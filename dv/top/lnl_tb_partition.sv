// Scan chains of the partition under test, with the cloud as capture logic.
module lnl_tb_partition #(
    parameter int unsigned CHAINS = 256,
    parameter int unsigned ROWS = 1024,
    parameter int unsigned DOMAINS = 4,
    parameter int unsigned X_SOURCES = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ CHAINS-1:0] scan_in,
    output logic [ CHAINS-1:0] scan_out,
    input  logic               scan_enable,
    output logic               scan_enable_flops,
    input  logic [DOMAINS-1:0] domain_clk
);

  import lnl_tb_cloud_pkg::*;
  import lnl_tb_pkg::partition_count;
  import lnl_tb_pkg::partition_length;
  import lnl_tb_pkg::fault_active;
  import lnl_tb_pkg::fault_chain;
  import lnl_tb_pkg::se_stages;
  import lnl_tb_pkg::SE_PIPE_MAX;

  localparam int unsigned DOMAIN_CHAINS = CHAINS / DOMAINS;

  lnl_tb_cloud_rows cloud;
  row_vector_t cells[CHAINS];
  row_vector_t captured[CHAINS];
  row_vector_t x_value[X_SOURCES];
  longint unsigned shift_pulses[DOMAINS];
  longint unsigned capture_pulses[DOMAINS];
  logic [DOMAINS-1:0] handled = '0;
  realtime evaluated_at = -1.0;
  logic rst;
  logic [SE_PIPE_MAX:1] se_stage;

  initial begin
    string path;
    if (!$value$plusargs("cloud_table=%s", path)) path = "build/cloud/cloud_gates.txt";
    cloud = new(path);
    for (int domain = 0; domain < DOMAINS; domain++) begin
      shift_pulses[domain]   = 0;
      capture_pulses[domain] = 0;
    end
  end

  // Scan-enable stages on clk, reset with the core
  lnl_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  always_ff @(posedge clk) begin
    if (rst) se_stage <= '0;
    else se_stage <= {se_stage[SE_PIPE_MAX-1:1], scan_enable};
  end

  // The stage count follows the case, and changes only between sessions
  assign scan_enable_flops = se_stages == 0 ? scan_enable : se_stage[se_stages];

  // Cloud values from the state before this edge, with fresh X-source values
  function automatic void evaluate_once();
    row_vector_t present[CHAINS];
    if (evaluated_at == $realtime) return;
    evaluated_at = $realtime;
    for (int source = 0; source < X_SOURCES; source++) begin
      for (int word = 0; word < ROWS / 32; word++) x_value[source][32*word+:32] = $urandom();
    end
    for (int chain = 0; chain < CHAINS; chain++) begin
      present[chain] = chain < partition_count ? cells[chain] : '0;
    end
    cloud.evaluate(present, x_value, captured);
  endfunction

  // Scan flops. Domains can rise in different deltas of one edge, so each
  // domain is taken once per clk high phase.
  always @(posedge domain_clk[0] or posedge domain_clk[1] or posedge domain_clk[2] or
           posedge domain_clk[3]) begin
    for (int domain = 0; domain < DOMAINS; domain++) begin
      if (domain_clk[domain] && !handled[domain]) begin
        handled[domain] = 1'b1;
        if (scan_enable_flops) begin
          for (
              int chain = domain * DOMAIN_CHAINS; chain < (domain + 1) * DOMAIN_CHAINS; chain++
          ) begin
            cells[chain] <= {cells[chain][ROWS-2:0], scan_in[chain]};
          end
          shift_pulses[domain]++;
        end else begin
          evaluate_once();
          for (
              int chain = domain * DOMAIN_CHAINS; chain < (domain + 1) * DOMAIN_CHAINS; chain++
          ) begin
            cells[chain] <= captured[chain];
          end
          capture_pulses[domain]++;
        end
      end
    end
  end

  always @(negedge clk) handled = '0;

  // Chains past the chain count are absent and read as zero
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_scan_out
    assign scan_out[chain] = (chain < partition_count ? cells[chain][partition_length-1] : 1'b0) ^
        (fault_active && chain == fault_chain);
  end

endmodule
