// Partition chains of the sequencer testbench, with inverting links
module seq_chain_model
  import lnl_pkg::*;
(
    input  logic                   clk,
    input  logic [LNL_DOMAINS-1:0] domain_clk,
    input  logic                   enable_at_flops,
    input  logic [ LNL_CHAINS-1:0] scan_in,
    output logic [ LNL_CHAINS-1:0] scan_out
);

  // Cell k of every chain, and link k into it (link 0 from scan_in, link
  // length from the last cell to scan_out). A set link bit complements the
  // bit that crosses it in a shift.
  logic        [LNL_CHAINS-1:0] cells                        [  LNL_CHAIN_LEN_MAX];
  logic        [LNL_CHAINS-1:0] captured                     [  LNL_CHAIN_LEN_MAX];
  logic        [LNL_CHAINS-1:0] links                        [LNL_CHAIN_LEN_MAX+1];
  logic        [LNL_CHAINS-1:0] suffix                       [LNL_CHAIN_LEN_MAX+1];
  int unsigned                  length = 1;
  logic        [          31:0] random_state = 32'h1234_5678;
  logic                         enable_mid = 1'b0;

  int unsigned                  shift_pulses = 0;
  int unsigned                  capture_pulses = 0;

  initial begin
    for (int k = 0; k < LNL_CHAIN_LEN_MAX; k++) begin
      cells[k]    = '0;
      captured[k] = '0;
    end
    for (int k = 0; k <= LNL_CHAIN_LEN_MAX; k++) begin
      links[k]  = '0;
      suffix[k] = '0;
    end
    scan_out = '0;
  end

  // Own generator, so that the testbench's random stream does not depend on
  // how many captures there were
  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic logic [LNL_CHAINS-1:0] random_chains();
    logic [LNL_CHAINS-1:0] bits;
    for (int w = 0; w < LNL_CHAINS / 32; w++) bits[32*w+:32] = next_random();
    return bits;
  endfunction

  // Suffix parity of links k to length, for the view of each unload shift
  function automatic void update_suffix();
    suffix[length] = links[length];
    for (int k = int'(length) - 1; k >= 0; k--) suffix[k] = suffix[k+1] ^ links[k];
    scan_out = cells[length-1] ^ links[length];
  endfunction

  function automatic void set_length(int unsigned chain_length);
    length = chain_length;
    update_suffix();
  endfunction

  // Up to three inverting links per chain, anywhere from link 0 to link span
  function automatic void randomize_links(int unsigned span, int unsigned seed);
    random_state = 32'(seed) ^ 32'h9E37_79B9;
    if (random_state == '0) random_state = 32'h1;
    for (int k = 0; k <= LNL_CHAIN_LEN_MAX; k++) links[k] = '0;
    for (int c = 0; c < LNL_CHAINS; c++) begin
      int unsigned count;
      int unsigned link;
      count = next_random() % 4;
      for (int i = 0; i < int'(count); i++) begin
        link           = next_random() % (span + 1);
        links[link][c] = !links[link][c];
      end
    end
    update_suffix();
  endfunction

  function automatic void clear_links();
    for (int k = 0; k <= LNL_CHAIN_LEN_MAX; k++) links[k] = '0;
    update_suffix();
  endfunction

  // Chains whose path from scan_in to scan_out inverts an odd number of times
  function automatic logic [LNL_CHAINS-1:0] parity();
    return suffix[0];
  endfunction

  // scan_out in unload shift j after the capture, before any recirculation
  function automatic logic [LNL_CHAINS-1:0] view(int unsigned j);
    return captured[length-1-j] ^ suffix[length-j];
  endfunction

  // Chains that do not hold their captured cells, each complemented once per
  // rotation where its polarity is wrong
  function automatic logic [LNL_CHAINS-1:0] rotation_error(int unsigned rotations,
                                                           logic [LNL_CHAINS-1:0] polarity);
    logic [LNL_CHAINS-1:0] flip;
    logic [LNL_CHAINS-1:0] error;
    flip  = (rotations % 2 == 1) ? (parity() ^ polarity) : '0;
    error = '0;
    for (int k = 0; k < int'(length); k++) error |= cells[k] ^ captured[k] ^ flip;
    return error;
  endfunction

  // Scan enable at the flops as the next clk edge samples it
  always @(negedge clk) enable_mid = enable_at_flops;

  // A pulse in every domain with scan enable high shifts. Any other pulse
  // captures new values into the chains of its domain (chain c in domain c
  // mod 4), and the cells after it are the captured response.
  always @(posedge clk) begin
    logic [LNL_CHAINS-1:0] pulsed;
    #1;
    if (domain_clk != '0) begin
      if (enable_mid) begin
        for (int k = int'(length) - 1; k > 0; k--) cells[k] = cells[k-1] ^ links[k];
        cells[0] = scan_in ^ links[0];
        shift_pulses++;
      end else begin
        for (int c = 0; c < LNL_CHAINS; c++) pulsed[c] = domain_clk[c%LNL_DOMAINS];
        for (int k = 0; k < int'(length); k++) begin
          cells[k]    = (cells[k] & ~pulsed) | (random_chains() & pulsed);
          captured[k] = cells[k];
        end
        capture_pulses++;
      end
      scan_out = cells[length-1] ^ links[length];
    end
  end

endmodule
