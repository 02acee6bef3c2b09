// Slice assembler unit testbench. Commands and expected slices come from a
// session file; a cycle model of the assembly rules predicts every pop, every
// cycle in which a slot is full, and the fill cycles of the launch forecast.
module tb_slice_assembler;
  import lnl_pkg::*;

  localparam int CMD_DEPTH = 64;
  localparam int SESSION_TIMEOUT = 400000;
  localparam int DRAIN_CYCLES = 40;

  typedef struct {
    lnl_cmd_t    cmd;
    logic [63:0] literal;
  } tb_cmd_t;

  typedef enum int {
    MODEL_IDLE,
    MODEL_LBIST,
    MODEL_STREAM
  } model_phase_e;

  logic clk;
  logic rst;
  lnl_cfg_t cfg;

  lnl_session_if session ();
  lnl_cmd_if cmd ();
  lnl_slice_if slice ();

  lnl_slice_assembler u_dut (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .cfg    (cfg),
      .cmd    (cmd.consumer),
      .slice  (slice.producer)
  );

  lnl_unit_clock #(.PERIOD(10.0)) u_clock (.clk(clk));

  // Session description
  logic [63:0] h_patterns;
  logic [63:0] h_chain_count;
  logic [63:0] h_chain_length;
  logic [63:0] h_tap;
  logic [63:0] h_inverted;
  logic [63:0] h_lbist_seed;
  logic [63:0] h_stream_seed;
  logic [63:0] h_commands;
  logic [63:0] h_slices;
  logic [63:0] h_stop_after;
  logic [63:0] h_take_percent;
  logic [63:0] h_push_percent;
  logic [63:0] h_reset_after;
  logic [63:0] h_lbist_hold;

  tb_cmd_t commands[$];
  logic [LNL_CHAINS-1:0] expected[$];

  // Command FIFO in front of the assembler
  tb_cmd_t fifo[$];
  int next_push;

  // Cycle model of the assembler
  model_phase_e m_phase;
  logic [1:0] m_full;
  int m_fill;
  int m_take;
  int m_fill_index;
  int m_last_index;
  int m_lbist_left;
  int m_group_done;
  int m_stream_last_index;

  // Decisions of the current cycle
  logic d_place;
  logic d_pop;
  logic d_take;
  logic d_pattern;
  logic d_push;
  logic d_start;
  logic d_stop;
  logic d_reset;

  int fd;
  int fields;
  int session_index;
  int taken;
  int cycle;
  int places;
  int stop_cycle;
  string path;

  task automatic fail(string reason);
    $display("TEST FAILED: session %0d cycle %0d: %s", session_index, cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic int last_index_of(logic [63:0] chain_count);
    return int'((chain_count + 63) / 64) - 1;
  endfunction

  task automatic read_session(output bit ok);
    logic [63:0] kind;
    logic [63:0] count;
    logic [63:0] tap;
    logic [63:0] inverted;
    logic [63:0] chain_count;
    logic [63:0] chain_length;
    logic [63:0] literal;
    logic [63:0] hold;
    logic [63:0] block_mask;
    logic [LNL_CHAINS-1:0] data;
    tb_cmd_t entry;

    ok = 0;
    fields = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        h_patterns,
        h_chain_count,
        h_chain_length,
        h_tap,
        h_inverted,
        h_lbist_seed,
        h_stream_seed,
        h_commands,
        h_slices,
        h_stop_after,
        h_take_percent,
        h_push_percent,
        h_reset_after,
        h_lbist_hold
    );
    if (fields != 14) begin
      return;
    end
    commands.delete();
    expected.delete();
    for (int n = 0; n < int'(h_commands); n++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          kind,
          count,
          tap,
          inverted,
          chain_count,
          chain_length,
          literal,
          hold,
          block_mask
      );
      if (fields != 9) begin
        fail("short command list");
      end
      entry.cmd.kind = lnl_cmd_kind_e'(kind[1:0]);
      entry.cmd.count = count[LNL_GROUP_W-1:0];
      entry.cmd.cell_sel.tap = tap[5:0];
      entry.cmd.cell_sel.inverted = inverted[0];
      entry.cmd.hold = hold[0];
      entry.cmd.block_mask = block_mask[LNL_BLOCKS_PER_CLUSTER-1:0];
      entry.cmd.geometry.chain_count = chain_count[LNL_CHAIN_COUNT_W-1:0];
      entry.cmd.geometry.chain_length = chain_length[LNL_CHAIN_LEN_W-1:0];
      entry.literal = literal;
      commands.push_back(entry);
    end
    for (int n = 0; n < int'(h_slices); n++) begin
      fields = $fscanf(fd, "%h\n", data);
      if (fields != 1) begin
        fail("short slice list");
      end
      expected.push_back(data);
    end
    ok = 1;
  endtask

  // FIFO head onto the command port. The next entry is noise while the FIFO
  // holds fewer than two, as in the register-file FIFO.
  task automatic drive_fifo();
    cmd.valid = (fifo.size() > 0);
    cmd.count = LNL_CMD_CNT_W'(fifo.size());
    cmd.next_cmd = lnl_cmd_t'({$urandom, $urandom});
    if (fifo.size() > 0) begin
      cmd.cmd = fifo[0].cmd;
      cmd.literal = fifo[0].literal;
    end else begin
      cmd.cmd = '0;
      cmd.literal = '0;
    end
    if (fifo.size() > 1) begin
      cmd.next_cmd = fifo[1].cmd;
    end
  endtask

  // Fill cycles from the definition: the clusters the take slot lacks, and
  // whether the whole FIFO gives them
  function automatic int model_fill();
    int lacking;
    int supply;
    int pattern_head;
    if (m_full[m_take]) begin
      return 0;
    end
    pattern_head = (m_phase == MODEL_STREAM) && (fifo.size() > 0)
        && (fifo[0].cmd.kind == LNL_CMD_PATTERN);
    if (m_phase == MODEL_LBIST) begin
      lacking = last_index_of(h_chain_count) + 1 - m_fill_index;
    end else if (pattern_head) begin
      lacking = last_index_of(64'(fifo[0].cmd.geometry.chain_count)) + 1 - m_fill_index;
    end else begin
      lacking = m_stream_last_index + 1 - m_fill_index;
    end
    if (m_phase == MODEL_IDLE) begin
      return LNL_FILL_LATE;
    end
    if (m_phase == MODEL_LBIST) begin
      return (lacking > LNL_FILL_LATE) ? LNL_FILL_LATE : lacking;
    end
    supply = 0;
    foreach (fifo[n]) begin
      case (fifo[n].cmd.kind)
        LNL_CMD_GROUP: supply += int'(fifo[n].cmd.count) - ((n == 0) ? m_group_done : 0);
        LNL_CMD_LITERAL: supply += 1;
        default: ;
      endcase
    end
    if (supply < lacking || lacking + pattern_head > LNL_FILL_LATE) begin
      return LNL_FILL_LATE;
    end
    return lacking + pattern_head;
  endfunction

  // Model decision from the state at the start of the cycle
  task automatic decide();
    logic free;
    d_place   = 1'b0;
    d_pop     = 1'b0;
    d_pattern = 1'b0;
    free      = !m_full[m_fill] && !d_start && !d_stop && !d_reset;
    if (m_phase == MODEL_LBIST && free) begin
      d_place = 1'b1;
    end else if (m_phase == MODEL_STREAM && free && fifo.size() > 0) begin
      case (fifo[0].cmd.kind)
        LNL_CMD_PATTERN: begin
          d_pop = 1'b1;
          d_pattern = 1'b1;
        end
        LNL_CMD_LITERAL: begin
          d_place = 1'b1;
          d_pop   = 1'b1;
        end
        default: begin
          d_place = 1'b1;
          d_pop   = (m_group_done + 1 == int'(fifo[0].cmd.count));
        end
      endcase
    end
  endtask

  // Model and FIFO update at the end of the cycle
  task automatic update();
    if (d_reset) begin
      m_phase = MODEL_IDLE;
      m_full = '0;
      m_fill = 0;
      m_take = 0;
      m_fill_index = 0;
      m_group_done = 0;
      m_stream_last_index = LNL_CLUSTERS_PER_SLICE - 1;
      fifo.delete();
      return;
    end
    if (d_start) begin
      m_phase = (h_patterns == 0) ? MODEL_STREAM : MODEL_LBIST;
      m_full = '0;
      m_fill = 0;
      m_take = 0;
      m_fill_index = 0;
      m_group_done = 0;
      m_lbist_left = int'(h_patterns) * int'(h_chain_length) * (last_index_of(h_chain_count) + 1);
      fifo.delete();
      next_push = 0;
      return;
    end

    if (d_place) begin
      places++;
      m_last_index = (m_phase == MODEL_LBIST) ? last_index_of(h_chain_count) : m_stream_last_index;
      if (m_fill_index == m_last_index) begin
        m_full[m_fill] = 1'b1;
        m_fill = 1 - m_fill;
        m_fill_index = 0;
      end else begin
        m_fill_index++;
      end
      if (m_phase == MODEL_LBIST) begin
        m_lbist_left--;
        if (m_lbist_left == 0) begin
          m_phase = MODEL_STREAM;
        end
      end else if (fifo[0].cmd.kind == LNL_CMD_GROUP) begin
        m_group_done = d_pop ? 0 : m_group_done + 1;
      end
    end
    if (d_pattern) begin
      m_stream_last_index = last_index_of(64'(fifo[0].cmd.geometry.chain_count));
    end
    if (d_take) begin
      m_full[m_take] = 1'b0;
      m_take = 1 - m_take;
    end
    if (d_stop) begin
      m_phase = MODEL_IDLE;
    end
    if (d_pop) begin
      void'(fifo.pop_front());
    end
    if (d_push) begin
      fifo.push_back(commands[next_push]);
      next_push++;
    end
  endtask

  // One cycle: drive at the falling edge, check before the rising edge
  task automatic run_cycle(input bit start, input bit stop, input bit pushing, input bit reset);
    d_start = start;
    d_stop = stop;
    d_reset = reset;
    rst = reset;
    session.start = start;
    session.stop = stop;
    drive_fifo();
    d_take = slice.valid && !reset && (($urandom % 100) < h_take_percent);
    slice.take = d_take;
    d_push = pushing && !start && !reset && (next_push < commands.size()) && (fifo.size() < CMD_DEPTH)
        && (($urandom % 100) < h_push_percent);
    decide();
    #1;
    if (slice.valid !== m_full[m_take]) begin
      fail($sformatf("slice valid %b, model expects %b", slice.valid, m_full[m_take]));
    end
    if (cmd.pop !== d_pop) begin
      fail($sformatf("command pop %b, model expects %b", cmd.pop, d_pop));
    end
    if (slice.fill_cycles !== LNL_FILL_CYCLES_W'(model_fill())) begin
      fail($sformatf("fill cycles %0d, model expects %0d", slice.fill_cycles, model_fill()));
    end
    if (d_take) begin
      if (taken >= expected.size()) begin
        fail("slice taken beyond the expected list");
      end
      if (slice.data !== expected[taken]) begin
        fail($sformatf("slice %0d is\n  %h\nexpected\n  %h", taken, slice.data, expected[taken]));
      end
      taken++;
    end
    @(negedge clk);
    update();
    cycle++;
  endtask

  task automatic run_session();
    int limit;
    taken = 0;
    places = 0;
    cycle = 0;
    cfg.lbist_seed = h_lbist_seed;
    cfg.stream_seed = h_stream_seed;
    cfg.lbist_cell.tap = h_tap[5:0];
    cfg.lbist_cell.inverted = h_inverted[0];
    cfg.lbist_hold = h_lbist_hold[LNL_LBIST_HOLD_W-1:0];
    session.lbist_patterns = h_patterns[15:0];
    session.lbist_geometry.chain_count = h_chain_count[LNL_CHAIN_COUNT_W-1:0];
    session.lbist_geometry.chain_length = h_chain_length[LNL_CHAIN_LEN_W-1:0];
    session.running = 1'b1;

    run_cycle(1'b1, 1'b0, 1'b0, 1'b0);
    stop_cycle = int'(h_stop_after);
    limit = SESSION_TIMEOUT;
    while (taken < expected.size()) begin
      if (stop_cycle != 0 && cycle == stop_cycle) begin
        run_cycle(1'b0, 1'b1, 1'b1, 1'b0);
        break;
      end
      if (h_reset_after != 0 && cycle == int'(h_reset_after)) begin
        // The next session starts in the first cycle after the reset
        run_cycle(1'b0, 1'b0, 1'b0, 1'b1);
        run_cycle(1'b0, 1'b0, 1'b0, 1'b1);
        $display("session %0d: reset after %0d slices", session_index, taken);
        return;
      end
      run_cycle(1'b0, 1'b0, 1'b1, 1'b0);
      limit--;
      if (limit == 0) begin
        fail($sformatf("timeout with %0d of %0d slices taken", taken, expected.size()));
      end
    end

    // Nothing moves once the stream is used up or stopped
    repeat (DRAIN_CYCLES) begin
      run_cycle(1'b0, 1'b0, 1'b1, 1'b0);
    end
    if (stop_cycle == 0 && (fifo.size() != 0 || next_push != commands.size())) begin
      fail("commands left over");
    end
    if (stop_cycle == 0 && m_full != '0) begin
      fail("slices left over");
    end
    $display("session %0d: %0d slices, %0d clusters in %0d cycles", session_index, taken, places,
             cycle);
  endtask

  initial begin
    bit ok;
    if (!$value$plusargs("sessions=%s", path)) begin
      fail("no +sessions= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end

    rst = 1'b1;
    cfg = '0;
    session.phase = '0;
    session.armed = 1'b0;
    session.start = 1'b0;
    session.running = 1'b0;
    session.stop = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_geometry = '0;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    cmd.literal = '0;
    cmd.count = '0;
    cmd.next_cmd = '0;
    slice.take = 1'b0;
    m_phase = MODEL_IDLE;
    m_full = '0;
    m_fill = 0;
    m_take = 0;
    m_fill_index = 0;
    m_group_done = 0;
    m_stream_last_index = LNL_CLUSTERS_PER_SLICE - 1;
    d_start = 1'b0;
    d_stop = 1'b0;
    d_reset = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    session_index = 0;
    forever begin
      read_session(ok);
      if (!ok) begin
        break;
      end
      run_session();
      session_index++;
    end
    $fclose(fd);

    if (session_index == 0) begin
      fail("no session read");
    end
    $display("%0d sessions checked", session_index);
    $display("TEST PASSED");
    $finish;
  end

endmodule
