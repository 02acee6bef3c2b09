// Fill forecast of the slice assembler, one table case at a time
module tb_fill_forecast;
  import lnl_pkg::*;

  localparam int MAX_ENTRIES = 16;
  localparam int RUN_LIMIT = 8;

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

  // Case fields
  int c_clusters;
  int c_prefix;
  int c_head_done;
  int c_hold_full;
  int c_entries;
  int c_expected;
  lnl_cmd_t entries[MAX_ENTRIES];

  // FIFO in front of the assembler, how much of it shows, and the sink
  lnl_cmd_t fifo[$];
  bit shown;
  bit solo;
  bit taking;

  int fd;
  int fields;
  int case_index;
  int checked;
  int short_checked;
  string path;

  task automatic fail(string reason);
    $display("TEST FAILED: case %0d: %s", case_index, reason);
    $fatal(1, reason);
  endtask

  function automatic lnl_cmd_t make_cmd(int kind, int count, int chain_count);
    lnl_cmd_t value;
    value = '0;
    value.kind = lnl_cmd_kind_e'(kind);
    value.count = LNL_GROUP_W'(count);
    value.cell_sel.tap = 6'($urandom);
    value.geometry.chain_count = LNL_CHAIN_COUNT_W'(chain_count);
    value.geometry.chain_length = LNL_CHAIN_LEN_W'(1);
    return value;
  endfunction

  function automatic lnl_cmd_t noise();
    return lnl_cmd_t'({$urandom, $urandom});
  endfunction

  // Head, next and count as the register-file FIFO shows them
  task automatic present();
    int size;
    size = shown ? fifo.size() : 0;
    if (solo && size > 1) begin
      size = 1;
    end
    cmd.valid = (size > 0);
    cmd.count = LNL_CMD_CNT_W'(size);
    cmd.cmd = (size > 0) ? fifo[0] : noise();
    cmd.next_cmd = (size > 1) ? fifo[1] : noise();
    cmd.literal = 64'({$urandom, $urandom});
  endtask

  // One clock: drive after the falling edge, pop on the rising edge
  task automatic advance();
    bit popped;
    slice.take = taking && slice.valid;
    #1;
    popped = cmd.pop;
    @(negedge clk);
    if (popped) begin
      void'(fifo.pop_front());
    end
    session.start = 1'b0;
  endtask

  task automatic step();
    present();
    advance();
  endtask

  task automatic run_case();
    int cycles;
    int seen;
    logic [LNL_FILL_CYCLES_W-1:0] first;

    // Clean stream session with the case's slice shape
    rst = 1'b1;
    session.start = 1'b0;
    fifo.delete();
    shown  = 1'b0;
    taking = 1'b0;
    repeat (2) step();
    rst = 1'b0;
    session.start = 1'b1;
    step();

    // Prefix: the pattern command and literals, every full slice taken
    // unless the case keeps one
    fifo.push_back(make_cmd(int'(LNL_CMD_PATTERN), 0, 64 * c_clusters - 5));
    repeat (c_prefix) fifo.push_back(make_cmd(int'(LNL_CMD_LITERAL), 1, 0));
    shown  = 1'b1;
    taking = !c_hold_full;
    cycles = 0;
    while (fifo.size() != 0) begin
      step();
      cycles++;
      if (cycles > 64) fail("prefix did not drain");
    end

    // The case list arrives at once, after part of the head group when the
    // case has one. Entries behind a shown head are never hidden again,
    // because a real FIFO cannot lose them.
    for (int n = 0; n < c_entries; n++) begin
      fifo.push_back(entries[n]);
    end
    if (c_head_done != 0) begin
      shown = 1'b1;
      solo  = 1'b1;
      repeat (c_head_done) step();
      solo = 1'b0;
    end else begin
      shown = 1'b0;
      step();
      step();
    end

    // Forecast, twice over when the next entry is noise. The slot must then
    // fill after exactly that many cycles with no push, and not within three
    // when the forecast says late.
    shown  = 1'b1;
    taking = 1'b0;
    seen   = -1;
    for (int n = 0; n <= RUN_LIMIT; n++) begin
      present();
      #1;
      if (n == 0) begin
        first = slice.fill_cycles;
        if (int'(first) != c_expected) begin
          fail($sformatf("fill cycles %0d, expected %0d", first, c_expected));
        end
        if (fifo.size() < 2) begin
          cmd.next_cmd = noise();
          #1;
          if (slice.fill_cycles !== first) begin
            fail($sformatf("fill cycles %0d with other noise in the next entry", slice.fill_cycles
                 ));
          end
          cmd.next_cmd = ~cmd.next_cmd;
          #1;
          if (slice.fill_cycles !== first) begin
            fail($sformatf("fill cycles %0d with other noise in the next entry", slice.fill_cycles
                 ));
          end
          short_checked++;
        end
      end
      if (slice.valid) begin
        seen = n;
        break;
      end
      advance();
    end
    if (c_expected < int'(LNL_FILL_LATE) && seen != c_expected) begin
      fail($sformatf("slot full after %0d cycles, forecast %0d", seen, c_expected));
    end
    if (c_expected == int'(LNL_FILL_LATE) && seen >= 0 && seen < int'(LNL_FILL_LATE)) begin
      fail($sformatf("slot full after %0d cycles, forecast late", seen));
    end
    checked++;
  endtask

  initial begin
    int kind;
    int count;
    int chain_count;
    if (!$value$plusargs("cases=%s", path)) begin
      fail("no +cases= file");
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
    session.running = 1'b1;
    session.stop = 1'b0;
    session.lbist_active = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_geometry = '0;
    slice.take = 1'b0;
    shown = 1'b0;
    solo = 1'b0;
    present();
    repeat (3) @(posedge clk);
    @(negedge clk);

    case_index = 0;
    forever begin
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          c_clusters,
          c_prefix,
          c_head_done,
          c_hold_full,
          c_expected,
          c_entries
      );
      if (fields != 6) begin
        break;
      end
      if (c_entries > MAX_ENTRIES) begin
        fail("too many entries");
      end
      for (int n = 0; n < c_entries; n++) begin
        fields = $fscanf(fd, "%d %d %d", kind, count, chain_count);
        if (fields != 3) begin
          fail("short entry list");
        end
        entries[n] = make_cmd(kind, count, chain_count);
      end
      run_case();
      case_index++;
    end
    $fclose(fd);

    if (checked == 0) begin
      fail("no case read");
    end
    $display("%0d cases checked, %0d with the next entry as noise", checked, short_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
