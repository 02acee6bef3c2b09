// Diagnosis and ordinary unload shifts from the compactor to the MISR and the failure log
module tb_diagnosis;
  import lnl_pkg::*;
  import lnl_unit_pkg::random_chains;

  logic                                     clk;
  logic                                     rst;
  logic            [        LNL_CHAINS-1:0] scan_out;
  logic            [       LNL_OUTPUTS-1:0] chan_out;
  logic            [        LNL_LFSR_W-1:0] signature;
  logic                                     log_push;
  lnl_fail_entry_t                          log_entry;
  logic                                     response_fail;
  logic                                     pop;
  logic                                     valid;
  lnl_fail_entry_t                          head;
  logic            [LNL_FAIL_LOG_CNT_W-1:0] count;
  logic                                     overflow;
  logic            [                  15:0] dropped;

  lnl_unload_if unload ();
  lnl_resp_if resp ();
  lnl_session_if session ();

  lnl_xmask_compactor u_compactor (
      .clk     (clk),
      .rst     (rst),
      .scan_out(scan_out),
      .unload  (unload),
      .resp    (resp),
      .chan_out(chan_out)
  );

  lnl_misr u_misr (
      .clk      (clk),
      .rst      (rst),
      .clear    (session.start),
      .resp     (resp),
      .signature(signature)
  );

  lnl_response_checker u_checker (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .resp         (resp),
      .log_push     (log_push),
      .log_entry    (log_entry),
      .response_fail(response_fail)
  );

  lnl_fail_log u_log (
      .clk       (clk),
      .rst       (rst),
      .clear     (session.start),
      .push      (log_push),
      .push_entry(log_entry),
      .pop       (pop),
      .valid     (valid),
      .head      (head),
      .count     (count),
      .overflow  (overflow),
      .dropped   (dropped)
  );

  lnl_unit_clock #(.PERIOD(2.0)) u_clock (.clk(clk));

  typedef struct {
    int unsigned            due;
    logic [LNL_OUTPUTS-1:0] data;
    logic                   diagnose;
    logic [LNL_PASS_W-1:0]  pass;
    logic [LNL_LFSR_W-1:0]  signature;
  } response_t;

  response_t                         pending          [$];
  response_t                         signatures       [$];
  lnl_fail_entry_t                   expected_entries [$];
  logic            [LNL_OUTPUTS-1:0] model_chan_out;

  int unsigned                       cycle;
  int unsigned                       shifts;
  int unsigned                       diagnosis_shifts;
  int unsigned                       responses;
  int unsigned                       entries_checked;
  logic            [           15:0] passes_seen;

  task automatic fail(string reason);
    lnl_unit_pkg::fail($sformatf("%s (cycle %0d)", reason, cycle));
  endtask

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Responses and signatures, sampled just after each edge
  always @(posedge clk) begin
    response_t r;
    #0.1;
    if (!rst) begin
      if (signatures.size() > 0 && signatures[0].due == cycle) begin
        r = signatures.pop_front();
        if (signature !== r.signature) begin
          fail($sformatf("signature %h, expected %h", signature, r.signature));
        end
      end
      if (pending.size() > 0 && pending[0].due == cycle) begin
        r = pending.pop_front();
        model_chan_out = r.data;
        responses++;
        if (!resp.valid) fail("resp.valid missing");
        if (resp.data !== r.data) fail($sformatf("data %h, expected %h", resp.data, r.data));
        if (resp.diagnose !== r.diagnose) fail("resp.diagnose");
        if (resp.pass !== r.pass) fail($sformatf("resp.pass %0d, expected %0d", resp.pass, r.pass));
        r.due = cycle + 1;
        signatures.push_back(r);
      end else if (resp.valid) begin
        fail("unexpected resp.valid");
      end
      if (chan_out !== model_chan_out) begin
        fail($sformatf("chan_out %h, expected %h", chan_out, model_chan_out));
      end
    end
  end

  // Pop and compare every logged entry
  always @(posedge clk) begin
    #0.3;
    pop = 1'b0;
    if (!rst && valid) begin
      if (expected_entries.size() == 0) begin
        fail($sformatf("unexpected entry %h", head));
      end else begin
        if (head !== expected_entries[0]) begin
          fail($sformatf("entry %h, expected %h", head, expected_entries[0]));
        end
        void'(expected_entries.pop_front());
        entries_checked++;
      end
      pop = 1'b1;
      @(posedge clk);
      #0.3;
      pop = 1'b0;
    end
  end

  // Between shifts the sampled inputs change at random
  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.2;
      scan_out           = random_chains();
      unload.mask        = random_chains();
      unload.diagnose    = 1'($urandom);
      unload.pass        = 4'($urandom);
      unload.compare     = 1'($urandom);
      unload.expect_word = $urandom;
    end
  endtask

  // Vector fields
  int                           fd;
  int                           fields;
  string                        path;
  int unsigned                  v_gap;
  logic        [           3:0] v_diagnose;
  logic        [           3:0] v_pass;
  logic        [           3:0] v_compare;
  logic        [          15:0] v_pattern;
  logic        [          15:0] v_slice;
  logic        [          31:0] v_expect_word;
  logic        [LNL_CHAINS-1:0] v_mask;
  logic        [LNL_CHAINS-1:0] v_scan_out;
  logic        [          15:0] v_data;
  logic        [LNL_LFSR_W-1:0] v_signature;
  logic        [          15:0] v_mismatch;

  initial begin
    cycle                  = 0;
    shifts                 = 0;
    diagnosis_shifts       = 0;
    responses              = 0;
    entries_checked        = 0;
    passes_seen            = '0;
    model_chan_out         = '0;
    pop                    = 1'b0;
    rst                    = 1'b1;
    scan_out               = '0;
    unload.sample          = 1'b0;
    unload.mask            = '0;
    unload.compare         = 1'b0;
    unload.diagnose        = 1'b0;
    unload.pass            = '0;
    unload.expect_word     = '0;
    unload.pattern         = '0;
    unload.slice           = '0;
    unload.last_shift      = 1'b0;
    unload.lbist_end       = 1'b0;
    unload.final_shift     = 1'b0;
    session.phase          = '0;
    session.armed          = 1'b0;
    session.start          = 1'b0;
    session.running        = 1'b1;
    session.stop           = 1'b0;
    session.lbist_active   = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_only     = 1'b0;
    session.ended          = 1'b0;
    session.lbist_geometry = '0;

    // Expected failure-log entries, in log order
    if (!$value$plusargs("entries=%s", path)) fail("no +entries= file");
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while (fd != 0 && !$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h\n", v_diagnose, v_pass, v_pattern, v_slice, v_mismatch);
      if (fields != 5) break;
      expected_entries.push_back('{diagnose: v_diagnose[0], pass: v_pass, pattern: v_pattern,
                                 slice: v_slice[LNL_SLICE_IDX_W-1:0], mismatch: v_mismatch});
    end
    if (fd != 0) $fclose(fd);

    repeat (3) @(posedge clk);
    #0.2;
    rst = 1'b0;

    // One shift per vector, after its gap of idle cycles
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors= file");
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while (fd != 0 && !$feof(
        fd
    )) begin
      response_t r;
      fields = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h\n",
          v_gap,
          v_diagnose,
          v_pass,
          v_compare,
          v_pattern,
          v_slice,
          v_expect_word,
          v_mask,
          v_scan_out,
          v_data,
          v_signature
      );
      if (fields != 11) break;
      idle(v_gap);
      unload.sample      = 1'b1;
      scan_out           = v_scan_out;
      unload.mask        = v_mask;
      unload.diagnose    = v_diagnose[0];
      unload.pass        = v_pass;
      unload.compare     = v_compare[0];
      unload.expect_word = v_expect_word;
      unload.pattern     = v_pattern;
      unload.slice       = v_slice[LNL_SLICE_IDX_W-1:0];
      r.due              = cycle + 2;
      r.data             = v_data;
      r.diagnose         = v_diagnose[0];
      r.pass             = v_pass;
      r.signature        = v_signature;
      pending.push_back(r);
      shifts++;
      if (v_diagnose[0]) begin
        diagnosis_shifts++;
        passes_seen[v_pass] = 1'b1;
      end
      @(posedge clk);
      #0.2;
      unload.sample = 1'b0;
    end
    if (fd != 0) $fclose(fd);

    idle(8);
    if (pending.size() != 0 || signatures.size() != 0) fail("responses never seen");
    if (expected_entries.size() != 0) begin
      fail($sformatf("%0d entries never logged", expected_entries.size()));
    end
    if (overflow) fail("log overflowed");
    if (response_fail !== (entries_checked != 0)) fail("response_fail");
    $display("shifts: %0d, diagnosis shifts: %0d, passes seen: %04h, entries checked: %0d", shifts,
             diagnosis_shifts, passes_seen, entries_checked);
    lnl_unit_pkg::verdict();
    $finish;
  end

endmodule
