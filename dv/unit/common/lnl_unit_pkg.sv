// Shared checks and reference functions of the unit testbenches
package lnl_unit_pkg;
  import lnl_pkg::*;

  // Failure count and the final verdict
  int unsigned errors = 0;
  int unsigned print_limit = 20;

  function automatic void fail(string why);
    errors++;
    if (errors <= print_limit) begin
      $display("TEST FAILED: %s", why);
    end
  endfunction

  function automatic void verdict();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
  endfunction

  // Random stimulus
  function automatic logic [LNL_CHAINS-1:0] random_chains();
    logic [LNL_CHAINS-1:0] chains;
    for (int w = 0; w < LNL_CHAINS / 32; w++) begin
      chains[32*w+:32] = $urandom;
    end
    return chains;
  endfunction

  function automatic logic [7:0] order_word(int unsigned a, int unsigned b, int unsigned c,
                                            int unsigned d);
    return {2'(d), 2'(c), 2'(b), 2'(a)};
  endfunction

  function automatic logic [7:0] random_order();
    int unsigned slots[LNL_DOMAINS];
    int unsigned j;
    int unsigned t;
    for (int i = 0; i < LNL_DOMAINS; i++) slots[i] = i;
    for (int i = LNL_DOMAINS - 1; i > 0; i--) begin
      j        = $urandom_range(i, 0);
      t        = slots[i];
      slots[i] = slots[j];
      slots[j] = t;
    end
    return order_word(slots[0], slots[1], slots[2], slots[3]);
  endfunction

  // Capture burst rules: entry i holds the domains that pulse i cycles after
  // the burst's first pulse cycle
  typedef logic [LNL_DOMAINS-1:0] pulse_list_t[$];

  function automatic pulse_list_t capture_pulses(lnl_desc_t desc);
    pulse_list_t pulses;
    int unsigned next;
    int unsigned last;
    int unsigned domain;
    int unsigned count;
    logic        any;
    next = 0;
    last = 0;
    any  = 1'b0;
    if (desc.mode == LNL_CAPTURE_LOS) begin
      for (int d = 0; d < LNL_DOMAINS; d++) begin
        if (desc.domain_en[d]) begin
          count = desc.pulses_m1[2*d+:2] + 1;
          while (pulses.size() < count) pulses.push_back('0);
          for (int unsigned p = 0; p < count; p++) pulses[p][d] = 1'b1;
        end
      end
    end else begin
      for (int i = 0; i < LNL_DOMAINS; i++) begin
        domain = desc.order[2*i+:2];
        if (desc.domain_en[domain]) begin
          if (any) next = last + desc.gap + 1;
          count = desc.pulses_m1[2*domain+:2] + 1;
          while (pulses.size() < next + count) pulses.push_back('0);
          for (int unsigned p = 0; p < count; p++) pulses[next+p][domain] = 1'b1;
          last = next + count - 1;
          any  = 1'b1;
        end
      end
    end
    return pulses;
  endfunction

  // Compaction: chain 16q + r feeds r, r + d1(q) and r + d2(q), modulo 16
  function automatic logic [LNL_OUTPUTS-1:0] compact_column(int unsigned chain);
    int unsigned                   q;
    int unsigned                   r;
    int unsigned                   d1;
    int unsigned                   d2;
    logic        [LNL_OUTPUTS-1:0] column;
    q = chain / 16;
    r = chain % 16;
    if (q <= 12) begin
      d1 = 1;
      d2 = q + 2;
    end else begin
      d1 = 2;
      d2 = (q == 13) ? 4 : ((q == 14) ? 5 : 6);
    end
    column = '0;
    column[r] = 1'b1;
    column[(r+d1)%16] = 1'b1;
    column[(r+d2)%16] = 1'b1;
    return column;
  endfunction

  function automatic logic [LNL_OUTPUTS-1:0] compact(logic [LNL_CHAINS-1:0] chains,
                                                     logic [LNL_CHAINS-1:0] mask);
    logic [LNL_OUTPUTS-1:0] outputs;
    outputs = '0;
    for (int unsigned c = 0; c < LNL_CHAINS; c++) begin
      if (chains[c] && !mask[c]) outputs ^= compact_column(c);
    end
    return outputs;
  endfunction

endpackage
