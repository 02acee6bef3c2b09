// Safety manager: sm_start pulses and cycle checks of the session state and the interrupt.
module lnl_tb_safety_manager (
    input  logic        clk,
    input  int          cycle,
    output logic        sm_start,
    input  logic        sm_busy,
    input  logic        sm_done,
    input  logic        sm_pass,
    input  logic        sm_fail,
    input  logic [ 3:0] sm_error,
    input  logic [63:0] sm_cycles,
    input  logic        irq,
    input  logic        arvalid
);

  import lnl_tb_pkg::*;
  import lnl_tb_infield_pkg::*;

  localparam realtime DRIVE_DELAY = 0.2ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;
  // IRQ_STATUS takes the event at the end of its cycle, and irq follows a cycle later
  localparam int unsigned IRQ_DELAY = 2;

  initial sm_start = 1'b0;

  // Pulse in every requested cycle
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    sm_start = 1'b0;
    foreach (sm_pulse_cycles[n]) if (sm_pulse_cycles[n] == cycle) sm_start = 1'b1;
  end

  function automatic void check_bit(string name, int offset, logic seen, logic expected);
    check_count++;
    if (seen !== expected) begin
      fail($sformatf("cycle S+%0d: %s is %b, expected %b", offset, name, seen, expected));
    end
  endfunction

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (sm_checks && active_infield != null && start_cycle >= 0 && cycle > start_cycle) begin
      check_cycle(active_infield, cycle - start_cycle);
    end else if (sm_checks && tail_case != null && tail_start >= 0 && cycle > tail_start &&
                 cycle < start_cycle) begin
      // The previous session up to the cycle before the next start, which raises sm_busy
      lnl_tb_infield_case previous;
      if ($cast(previous, tail_case)) check_cycle(previous, cycle - tail_start);
    end
  end

  task automatic check_cycle(lnl_tb_infield_case expected, int offset);
    bit done;
    bit draining;
    longint unsigned count;
    done = offset >= expected.done_cycle;
    check_bit("sm_done", offset, sm_done, done);
    check_bit("sm_pass", offset, sm_pass, done && expected.expect_pass);
    check_bit("sm_fail", offset, sm_fail, done && expected.expect_fail);
    check_count++;
    if (sm_error !== (done ? 4'(expected.error_code) : 4'd0)) begin
      fail($sformatf(
           "cycle S+%0d: sm_error %0d, expected %0d",
           offset,
           sm_error,
           done ? expected.error_code : 0
           ));
    end
    count = longint'(offset) < expected.cycles ? longint'(offset) : expected.cycles;
    check_count++;
    if (sm_cycles !== 64'(count)) begin
      fail($sformatf("cycle S+%0d: sm_cycles %0d, expected %0d", offset, sm_cycles, count));
    end

    // Busy until done, then while beats of the session are still owed. A
    // burst counts from the cycle before it rises, so one rising now is owed.
    draining = offset > expected.end_of_session &&
        offset <= expected.end_of_session + expected.drain &&
        (outstanding_beats > 0 || (arvalid === 1'b1 && !request_pending));
    // Forgotten beats on the next tag
    if (next_tag_forgotten > 0) draining = 1'b1;
    check_bit("sm_busy", offset, sm_busy, !done || draining);

    if (expected.irq_enable != 0 && (expected.irq_enable & 5'b11000) == 0) begin
      if (irq_cleared_from < 0 || cycle < irq_cleared_from) begin
        check_bit("irq", offset, irq,
                  offset >= expected.done_cycle + IRQ_DELAY &&
                  (expected.irq_status & expected.irq_enable) != 0);
      end else begin
        check_bit("irq after IRQ_STATUS clear", offset, irq, 1'b0);
      end
    end
  endtask

endmodule
