// At-speed capture clock controller. Four latch-based gates pass clk straight
// through while no session runs, and during a session open only for the shift
// pulses and capture bursts that the scan sequencer requests one cycle ahead.
// A LOC burst walks the descriptor's domain order, giving each enabled domain
// its pulses back to back with gap idle cycles in between, while a LOS burst
// pulses every enabled domain from the cycle after the launch.
module lnl_capture_clock
  import lnl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst,
           lnl_capture_if.clocks                   cap,
    output logic                 [LNL_DOMAINS-1:0] domain_clk
);

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned PULSE_W = 2;
  localparam int unsigned GAP_W = 4;

  typedef enum logic [1:0] {
    BURST_IDLE  = 2'd0,
    BURST_PULSE = 2'd1,
    BURST_GAP   = 2'd2,
    BURST_LOS   = 2'd3
  } burst_state_e;

  burst_state_e                                state;
  burst_state_e                                state_next;
  logic         [            7:0]              order_q;
  logic         [            7:0]              pulses_m1_q;
  logic         [      GAP_W-1:0]              gap_q;
  logic         [LNL_DOMAINS-1:0]              slots_left;
  logic         [LNL_DOMAINS-1:0]              slots_left_next;
  logic         [    PULSE_W-1:0]              pulses_left;
  logic         [    PULSE_W-1:0]              pulses_left_next;
  logic         [      GAP_W-1:0]              gap_left;
  logic         [      GAP_W-1:0]              gap_left_next;
  logic         [LNL_DOMAINS-1:0][PULSE_W-1:0] los_left;
  logic         [LNL_DOMAINS-1:0][PULSE_W-1:0] los_left_next;
  logic         [LNL_DOMAINS-1:0]              capture_en;
  logic         [LNL_DOMAINS-1:0]              capture_en_next;
  logic         [LNL_DOMAINS-1:0]              start_slots;
  logic         [LNL_DOMAINS-1:0]              gate_enable;
  logic                                        pulse_q;
  logic                                        burst_done_q;
  logic         [LNL_DOMAINS-1:0]              los_more;
  logic                                        last_enable;

  // Slot helpers
  function automatic logic [SLOT_W-1:0] slot_domain(logic [7:0] order, logic [SLOT_W-1:0] slot);
    return order[2*slot+:SLOT_W];
  endfunction

  function automatic logic [PULSE_W-1:0] domain_pulses_m1(logic [7:0] pulses_m1,
                                                          logic [SLOT_W-1:0] domain);
    return pulses_m1[2*domain+:PULSE_W];
  endfunction

  function automatic logic [LNL_DOMAINS-1:0] enabled_slots(logic [LNL_DOMAINS-1:0] domain_en,
                                                           logic [7:0] order);
    logic [LNL_DOMAINS-1:0] slots;
    for (int i = 0; i < LNL_DOMAINS; i++) begin
      slots[i] = domain_en[order[2*i+:SLOT_W]];
    end
    return slots;
  endfunction

  function automatic logic [SLOT_W-1:0] lowest_slot(logic [LNL_DOMAINS-1:0] slots);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int i = LNL_DOMAINS - 1; i >= 0; i--) begin
      if (slots[i]) begin
        slot = SLOT_W'(i);
      end
    end
    return slot;
  endfunction

  assign start_slots = enabled_slots(cap.desc.domain_en, cap.desc.order);

  // Burst walker
  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] domain;

    state_next       = state;
    slots_left_next  = slots_left;
    pulses_left_next = pulses_left;
    gap_left_next    = gap_left;
    los_left_next    = los_left;
    capture_en_next  = capture_en;
    slot             = lowest_slot(slots_left);
    domain           = slot_domain(order_q, slot);

    unique case (state)
      BURST_IDLE: begin
        if (cap.burst_start && cap.desc.mode == LNL_CAPTURE_LOS) begin
          state_next      = BURST_LOS;
          capture_en_next = cap.desc.domain_en;
          for (int d = 0; d < LNL_DOMAINS; d++) begin
            los_left_next[d] = domain_pulses_m1(cap.desc.pulses_m1, SLOT_W'(d));
          end
        end else if (cap.burst_start && start_slots != '0) begin
          slot                    = lowest_slot(start_slots);
          domain                  = slot_domain(cap.desc.order, slot);
          state_next              = BURST_PULSE;
          slots_left_next         = start_slots;
          slots_left_next[slot]   = 1'b0;
          pulses_left_next        = domain_pulses_m1(cap.desc.pulses_m1, domain);
          capture_en_next         = '0;
          capture_en_next[domain] = 1'b1;
        end
      end

      BURST_PULSE: begin
        if (pulses_left != '0) begin
          pulses_left_next = pulses_left - 1'b1;
        end else if (slots_left == '0) begin
          state_next      = BURST_IDLE;
          capture_en_next = '0;
        end else if (gap_q == '0) begin
          slots_left_next[slot]   = 1'b0;
          pulses_left_next        = domain_pulses_m1(pulses_m1_q, domain);
          capture_en_next         = '0;
          capture_en_next[domain] = 1'b1;
        end else begin
          state_next      = BURST_GAP;
          gap_left_next   = gap_q - 1'b1;
          capture_en_next = '0;
        end
      end

      BURST_GAP: begin
        if (gap_left != '0) begin
          gap_left_next = gap_left - 1'b1;
        end else begin
          state_next              = BURST_PULSE;
          slots_left_next[slot]   = 1'b0;
          pulses_left_next        = domain_pulses_m1(pulses_m1_q, domain);
          capture_en_next[domain] = 1'b1;
        end
      end

      BURST_LOS: begin
        for (int d = 0; d < LNL_DOMAINS; d++) begin
          if (los_left[d] == '0) begin
            capture_en_next[d] = 1'b0;
          end else begin
            los_left_next[d] = los_left[d] - 1'b1;
          end
        end
        if (capture_en_next == '0) begin
          state_next = BURST_IDLE;
        end
      end

      default: begin
        state_next      = BURST_IDLE;
        capture_en_next = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst || cap.halt || !cap.gated) begin
      state        <= BURST_IDLE;
      capture_en   <= '0;
      slots_left   <= '0;
      pulses_left  <= '0;
      gap_left     <= '0;
      los_left     <= '0;
      burst_done_q <= 1'b0;
    end else begin
      state <= state_next;
      capture_en <= capture_en_next;
      slots_left <= slots_left_next;
      pulses_left <= pulses_left_next;
      gap_left <= gap_left_next;
      los_left <= los_left_next;
      burst_done_q <= (state != BURST_IDLE && state_next == BURST_IDLE)
          || (state == BURST_IDLE && cap.burst_start && start_slots == '0
              && cap.desc.mode == LNL_CAPTURE_LOC);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      order_q     <= '0;
      pulses_m1_q <= '0;
      gap_q       <= '0;
    end else if (state == BURST_IDLE && cap.burst_start) begin
      order_q     <= cap.desc.order;
      pulses_m1_q <= cap.desc.pulses_m1;
      gap_q       <= cap.desc.gap;
    end
  end

  // Pulse report
  always_ff @(posedge clk) begin
    if (rst) begin
      pulse_q <= 1'b0;
    end else begin
      pulse_q <= cap.gated && !cap.halt && (cap.shift || capture_en != '0);
    end
  end

  assign cap.pulse      = pulse_q;
  assign cap.burst_done = burst_done_q;

  // Last burst pulse next
  // We decode this from the walker's flops and never from burst_start, so
  // the sequencer can register a scan-enable rise on it in the same cycle.
  always_comb begin
    for (int d = 0; d < LNL_DOMAINS; d++) begin
      los_more[d] = capture_en[d] && (los_left[d] != '0);
    end
  end

  always_comb begin
    unique case (state)
      BURST_PULSE: last_enable = (pulses_left == '0) && (slots_left == '0);
      BURST_LOS:   last_enable = (capture_en != '0) && (los_more == '0);
      default:     last_enable = 1'b0;
    endcase
  end

  assign cap.burst_ending = !rst && cap.gated && !cap.halt && last_enable;

  // Gates
  // The enable may change right after a rising edge (reset or halt). The gate
  // latch holds it until clk falls, so a pulse in flight always completes.
  for (genvar d = 0; d < LNL_DOMAINS; d++) begin : g_gate
    assign gate_enable[d] = rst || !cap.gated || (!cap.halt && (cap.shift || capture_en[d]));

    lnl_clock_gate u_gate (
        .clk   (clk),
        .enable(gate_enable[d]),
        .gclk  (domain_clk[d])
    );
  end

endmodule
