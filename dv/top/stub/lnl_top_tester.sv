// Stand-in for the tester top, used only to bring up the testbench. It runs
// one uncompressed LOC pattern whose slices are the raw channel words.
module lnl_top_tester (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         tck,
    input  logic         tms,
    input  logic         tdi,
    output logic         tdo,
    input  logic         trst_n,
    input  logic [ 15:0] chan_in,
    output logic [ 15:0] chan_out,
    output logic [255:0] scan_in,
    input  logic [255:0] scan_out,
    output logic         scan_enable,
    output logic [  3:0] domain_clk,
    output logic [ 15:0] tp_enable
);

  import lnl_pkg::*;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  // TAP
  tap_state_e tap_state;
  logic [3:0] ir_shift;
  logic [3:0] ir;
  logic [45:0] dr_shift;
  logic [31:0] regs[256];
  logic busy;
  logic last_error;
  logic refused;
  logic [31:0] read_data;
  logic [2:0] busy_count;
  logic [45:0] held_request;
  logic [1:0] core_alive_sync;
  logic armed_tck;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state <= TEST_LOGIC_RESET;
    end else begin
      unique case (tap_state)
        TEST_LOGIC_RESET: tap_state <= tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
        RUN_TEST_IDLE: tap_state <= tms ? SELECT_DR : RUN_TEST_IDLE;
        SELECT_DR: tap_state <= tms ? SELECT_IR : CAPTURE_DR;
        CAPTURE_DR: tap_state <= tms ? EXIT1_DR : SHIFT_DR;
        SHIFT_DR: tap_state <= tms ? EXIT1_DR : SHIFT_DR;
        EXIT1_DR: tap_state <= tms ? UPDATE_DR : PAUSE_DR;
        PAUSE_DR: tap_state <= tms ? EXIT2_DR : PAUSE_DR;
        EXIT2_DR: tap_state <= tms ? UPDATE_DR : SHIFT_DR;
        UPDATE_DR: tap_state <= tms ? SELECT_DR : RUN_TEST_IDLE;
        SELECT_IR: tap_state <= tms ? TEST_LOGIC_RESET : CAPTURE_IR;
        CAPTURE_IR: tap_state <= tms ? EXIT1_IR : SHIFT_IR;
        SHIFT_IR: tap_state <= tms ? EXIT1_IR : SHIFT_IR;
        EXIT1_IR: tap_state <= tms ? UPDATE_IR : PAUSE_IR;
        PAUSE_IR: tap_state <= tms ? EXIT2_IR : PAUSE_IR;
        EXIT2_IR: tap_state <= tms ? UPDATE_IR : SHIFT_IR;
        default: tap_state <= tms ? SELECT_DR : RUN_TEST_IDLE;
      endcase
    end
  end

  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) core_alive_sync <= '0;
    else core_alive_sync <= {core_alive_sync[0], 1'b1};
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir <= LNL_IR_IDCODE;
      ir_shift <= '0;
      dr_shift <= '0;
      refused <= 1'b0;
    end else begin
      if (tap_state == TEST_LOGIC_RESET) ir <= LNL_IR_IDCODE;
      if (tap_state == CAPTURE_IR) ir_shift <= 4'b0001;
      if (tap_state == SHIFT_IR) ir_shift <= {tdi, ir_shift[3:1]};
      if (tap_state == UPDATE_IR) ir <= ir_shift;
      if (tap_state == CAPTURE_DR) begin
        if (ir == LNL_IR_IDCODE) dr_shift <= 46'(LNL_IDCODE);
        else if (ir == LNL_IR_REG_ACCESS) begin
          dr_shift <= {read_data, 11'd0, refused, last_error, busy};
          refused  <= 1'b0;
        end else dr_shift <= '0;
      end
      if (tap_state == SHIFT_DR) begin
        if (ir == LNL_IR_IDCODE) dr_shift <= {14'd0, tdi, dr_shift[31:1]};
        else if (ir == LNL_IR_REG_ACCESS) dr_shift <= {tdi, dr_shift[45:1]};
        else dr_shift <= {45'd0, tdi};
      end
      if (tap_state == UPDATE_DR && ir == LNL_IR_REG_ACCESS && dr_shift[0]) begin
        if (busy || !core_alive_sync[1]) refused <= 1'b1;
      end
    end
  end

  always_ff @(negedge tck) begin
    tdo <= tap_state == SHIFT_IR ? ir_shift[0] : dr_shift[0];
  end

  // Toy register file on tck; the real design crosses into clk
  logic done_seen;
  logic [31:0] session_cycles;

  always_ff @(posedge tck) begin
    if (!core_alive_sync[1]) begin
      busy <= 1'b0;
      busy_count <= '0;
      armed_tck <= 1'b0;
      for (int n = 0; n < 256; n++) regs[n] <= '0;
      regs[9] <= 32'h0404;
      regs[0] <= LNL_BLOCK_ID;
    end else if (tap_state == UPDATE_DR && ir == LNL_IR_REG_ACCESS && dr_shift[0] && !busy) begin
      busy <= 1'b1;
      busy_count <= 3'd3;
      held_request <= dr_shift;
    end else if (busy && busy_count != 0) begin
      busy_count <= busy_count - 1;
    end else if (busy) begin
      busy <= 1'b0;
      last_error <= 1'b0;
      if (held_request[1]) begin
        if (held_request[13:2] == 12'h001) armed_tck <= held_request[14];
        else if (held_request[13:2] == 12'h000 || held_request[13:2] == 12'h002) last_error <= 1'b1;
        else regs[held_request[9:2]] <= held_request[45:14];
      end else begin
        unique case (held_request[13:2])
          12'h002: read_data <= {27'd0, done_seen, 1'b0, done_seen, 2'b00} | {31'd0, armed_tck};
          12'h004: read_data <= session_cycles;
          default: read_data <= regs[held_request[9:2]];
        endcase
      end
    end
  end

  // Core clock side
  logic [1:0] reset_sync;
  logic core_rst_n;
  logic [1:0] phase;
  logic [1:0] armed_sync;
  logic [15:0] chan_reg;
  logic [15:0] last_word;
  logic running;
  int rel;
  int load_end;
  int capture_first;
  int unload_first;
  int unload_last;
  int free_from;
  int setup;
  int hold;
  int pipe;
  int length;
  logic [255:0] mask;
  logic [255:0] sampled;
  logic [3:0] gate_enable;
  logic [3:0] gate_latch;
  logic unload_pending;

  always_ff @(posedge clk) begin
    reset_sync <= {reset_sync[0], rst_n};
  end
  assign core_rst_n = reset_sync[1];

  // No test points in the uncompressed pattern
  assign tp_enable  = '0;

  function automatic int first_shift_from(int earliest);
    return earliest + (7 - earliest % 4) % 4;
  endfunction

  function automatic logic [3:0] pulses_at(int t);
    if (t >= 7 && t <= load_end && t % 4 == 3) return 4'hF;
    if (t >= capture_first && t < capture_first + 4) return 4'(1 << (t - capture_first));
    if (t >= unload_first && t <= unload_last && t % 4 == 3) return 4'hF;
    return 4'h0;
  endfunction

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      phase <= '0;
      armed_sync <= '0;
      running <= 1'b0;
      rel <= 0;
      scan_enable <= 1'b0;
      scan_in <= '0;
      chan_out <= '0;
      gate_enable <= '1;
      done_seen <= 1'b0;
      session_cycles <= '0;
      unload_pending <= 1'b0;
    end else begin
      phase <= phase + 1;
      armed_sync <= {armed_sync[0], armed_tck};
      if (phase == 2'd1) chan_reg <= chan_in;
      if (phase == 2'd2) last_word <= chan_reg;
      if (!running && armed_sync[1] && !done_seen && phase == 2'd2 && chan_reg == LNL_SYNC_WORD) begin
        running <= 1'b1;
        rel <= 0;
        setup  = int'(regs[9][6:0]);
        hold   = int'(regs[9][14:8]);
        pipe   = int'(regs[9][18:16]);
        length = int'(regs[8'h91][26:16]);
        for (int n = 0; n < 8; n++) mask[32*n+:32] <= regs[8'h18+n];
        load_end <= 4 * length + 3;
        capture_first <= 4 * length + 3 + hold + setup;
        unload_first <= first_shift_from(4 * length + 6 + 2 * hold + 2 * setup);
        unload_last <= first_shift_from(4 * length + 6 + 2 * hold + 2 * setup) + 4 * (length - 1);
        free_from <= first_shift_from(
            4 * length + 6 + 2 * hold + 2 * setup
        ) + 4 * (length - 1) + hold + 1;
      end
      if (running) begin
        rel <= rel + 1;
        gate_enable <= rel + 1 + 1 >= free_from ? 4'hF : pulses_at(rel + 2);
        if (rel + 1 == 1) scan_enable <= 1'b1;
        // Edges go out Q cycles ahead of the flops, except the start rise
        if (rel + 1 == load_end + hold - pipe) scan_enable <= 1'b0;
        if (rel + 1 == capture_first + 3 + hold - pipe) scan_enable <= 1'b1;
        if (rel + 1 == unload_last + hold - pipe) scan_enable <= 1'b0;
        if (phase == 2'd0) scan_in <= rel + 2 <= load_end ? {16{last_word}} : '0;
        unload_pending <= 1'b0;
        if (pulses_at(rel + 1) == 4'hF && rel + 1 >= unload_first) begin
          sampled <= scan_out & ~mask;
          unload_pending <= 1'b1;
        end
        if (unload_pending) chan_out <= compact(sampled);
        if (rel + 1 == unload_last + 2) begin
          done_seen <= 1'b1;
          session_cycles <= unload_last + 2;
        end
        if (rel + 1 == free_from) running <= 1'b0;
      end
      if (!running) gate_enable <= 4'hF;
      if (!running && armed_sync[1] && !done_seen && phase == 2'd2 && chan_reg == LNL_SYNC_WORD) begin
        gate_enable <= 4'h0;
      end
    end
  end

  function automatic logic [15:0] compact(logic [255:0] chains);
    logic [15:0] out;
    out = '0;
    for (int c = 0; c < 256; c++) if (chains[c]) out ^= lnl_compact_column(c);
    return out;
  endfunction

  // Clock gates: latch open while clk is low, then AND
  for (genvar domain = 0; domain < 4; domain++) begin : g_gate
    always_latch begin
      if (!clk) gate_latch[domain] = gate_enable[domain] | !core_rst_n;
    end
    assign domain_clk[domain] = clk & gate_latch[domain];
  end

endmodule
