// Tester channels: cycle count from reset, stream drive and response compare.
module lnl_tb_tester #(
    parameter int unsigned CHANNELS = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic [CHANNELS-1:0] chan_in,
    input  logic [CHANNELS-1:0] chan_out,
    output int                  cycle
);

  import lnl_tb_pkg::*;

  localparam int unsigned TICK_CYCLES = 4;
  localparam realtime SAMPLE_DELAY = 0.5ns;

  int stream_index = 0;
  int checked_outputs = 0;
  out_check_t pending;
  bit pending_valid = 0;
  int pending_cycle = 0;
  int pending_start = -1;
  // +chan_idle=zero drives 0 in place of junk on the ticks after the sync tick
  bit idle_zero = 0;

  initial begin
    string idle;
    cycle   = -1;
    chan_in = '0;
    if ($value$plusargs("chan_idle=%s", idle)) begin
      if (idle == "zero") idle_zero = 1'b1;
      else if (idle != "junk") $fatal(1, "TEST FAILED: +chan_idle=%s, expected zero or junk", idle);
    end
  end

  function automatic logic [CHANNELS-1:0] junk(bit avoid_sync);
    logic [CHANNELS-1:0] word;
    word = CHANNELS'($urandom());
    if (avoid_sync && word == SYNC_WORD) word = ~word;
    return word;
  endfunction

  // Value of tick T: junk, the sync word, or the next stream word
  function automatic logic [CHANNELS-1:0] tick_value(int tick);
    if (sync_tick < 0 || tick < sync_tick) return junk(1'b1);
    if (tick == sync_tick) begin
      stream_index = 0;
      words_driven = 0;
      return SYNC_WORD;
    end
    if (active_case != null && stream_index < active_case.stream_tick.size() &&
        tick - sync_tick == active_case.stream_tick[stream_index]) begin
      stream_index++;
      words_driven++;
      return active_case.stream_word[stream_index-1];
    end
    return idle_zero ? '0 : junk(1'b0);
  endfunction

  // Edge n is the n-th rising edge with rst_n sampled high; cycle n follows it
  always @(posedge clk) begin
    last_edge_time  = $realtime;
    last_edge_cycle = rst_n ? cycle + 1 : -1;
    if (!rst_n) begin
      cycle   <= -1;
      chan_in <= junk(1'b1);
    end else begin
      if ((cycle + 1) % TICK_CYCLES == 1) begin
        chan_in <= tick_value((cycle + 1) / TICK_CYCLES);
      end
      cycle <= cycle + 1;
    end
  end

  // Compacted responses, checked from cycle k + 1 to the next unload shift
  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (session_checks && start_cycle >= 0 && active_case != null) begin
      int offset;
      offset = cycle - start_cycle;
      // A new start ends the check of the last response before it
      if (pending_start != start_cycle) pending_valid = 1'b0;
      pending_start = start_cycle;
      if (active_case.out_checks.exists(offset)) begin
        pending = active_case.out_checks[offset];
        pending_valid = 1'b1;
        pending_cycle = offset;
        if (fault_at.exists(offset)) pending.value ^= compact_column(fault_chain);
      end
      if (pending_valid) begin
        check_count++;
        checked_outputs++;
        if ((chan_out & pending.enable) != (pending.value & pending.enable)) begin
          fail($sformatf(
               "chan_out in cycle S+%0d (unload from S+%0d): expected %04h under %04h, seen %04h",
               offset,
               pending_cycle,
               pending.value,
               pending.enable,
               chan_out
               ));
        end
        if (offset >= pending.last) pending_valid = 1'b0;
      end
    end else begin
      pending_valid = 1'b0;
    end
  end

endmodule
