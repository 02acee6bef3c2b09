// Unit testbench of the response checker and the failure log
module tb_fail_log;
  import lnl_pkg::*;

  logic                                     clk;
  logic                                     rst;
  logic                                     pop;
  logic                                     log_push;
  lnl_fail_entry_t                          log_entry;
  logic                                     response_fail;
  logic                                     valid;
  lnl_fail_entry_t                          head;
  logic            [LNL_FAIL_LOG_CNT_W-1:0] count;
  logic                                     overflow;
  logic            [                  15:0] dropped;

  int unsigned                              cycle;
  int unsigned                              logged;

  lnl_session_if session ();
  lnl_resp_if resp ();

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

  // Failure log model: 16 entries, keeps the oldest
  lnl_fail_entry_t model          [$];
  bit              model_overflow;
  int unsigned     model_dropped;
  bit              model_fail;

  lnl_unit_clock #(.PERIOD(2.0)) u_clock (.clk(clk));

  always @(posedge clk) begin
    if (!rst) begin
      cycle++;
    end
  end

  task automatic report_error(string reason);
    lnl_unit_pkg::fail($sformatf("%s (cycle %0d)", reason, cycle));
  endtask

  task automatic step();
    @(posedge clk);
    #0.2;
    pop           = 1'b0;
    session.start = 1'b0;
    resp.valid    = 1'b0;
    resp.compare  = 1'($urandom);
    resp.data     = 16'($urandom);
  endtask

  task automatic model_push(lnl_fail_entry_t entry);
    if (model.size() < LNL_FAIL_LOG_DEPTH) begin
      model.push_back(entry);
    end else begin
      model_overflow = 1'b1;
      if (model_dropped < 65535) begin
        model_dropped++;
      end
    end
  endtask

  task automatic model_clear();
    model.delete();
    model_overflow = 1'b0;
    model_dropped  = 0;
    model_fail     = 1'b0;
  endtask

  // One response in the current cycle
  task automatic response(bit compare, int unsigned mismatch_odds);
    logic [15:0] mismatch;
    lnl_fail_entry_t entry;
    resp.valid    = 1'b1;
    resp.compare  = compare;
    resp.data     = 16'($urandom);
    resp.enable   = 16'($urandom);
    resp.pattern  = 16'($urandom);
    resp.slice    = 10'($urandom);
    resp.diagnose = 1'($urandom);
    resp.pass     = resp.diagnose ? 4'($urandom) : '0;
    resp.expected = resp.data;
    if (mismatch_odds > 100) begin
      resp.enable[0] = 1'b1;
      resp.expected  = resp.data ^ 16'h0001;
    end else if ($urandom_range(1, 100) <= mismatch_odds) begin
      resp.expected = resp.data ^ 16'($urandom);
    end
    mismatch = (resp.data ^ resp.expected) & resp.enable;
    if (compare && mismatch != '0) begin
      entry = '{
          diagnose: resp.diagnose,
          pass: resp.pass,
          pattern: resp.pattern,
          slice: resp.slice,
          mismatch: mismatch
      };
      model_push(entry);
      model_fail = 1'b1;
      logged++;
    end
  endtask

  // Let pushes land, then compare with the model
  task automatic settle_and_check();
    repeat (4) step();
    if (count !== LNL_FAIL_LOG_CNT_W'(model.size())) begin
      report_error($sformatf("count %0d, model %0d", count, model.size()));
    end
    if (valid !== (model.size() != 0)) report_error("valid");
    if (model.size() != 0 && head !== model[0]) begin
      report_error($sformatf("head %h, model %h", head, model[0]));
    end
    if (overflow !== model_overflow) report_error("overflow");
    if (dropped !== 16'(model_dropped)) begin
      report_error($sformatf("dropped %0d, model %0d", dropped, model_dropped));
    end
    if (response_fail !== model_fail) report_error("response_fail");
  endtask

  task automatic pop_entries(int unsigned n);
    repeat (n) begin
      pop = 1'b1;
      if (model.size() != 0) begin
        model.delete(0);
      end
      step();
      step();
      if (count !== LNL_FAIL_LOG_CNT_W'(model.size())) report_error("count after pop");
      if (model.size() != 0 && head !== model[0]) report_error("head after pop");
    end
  endtask

  task automatic start_session();
    session.start = 1'b1;
    model_clear();
    step();
  endtask

  initial begin
    logged                 = 0;
    cycle                  = 0;
    rst                    = 1'b1;
    pop                    = 1'b0;
    session.phase          = '0;
    session.armed          = 1'b0;
    session.start          = 1'b0;
    session.running        = 1'b0;
    session.stop           = 1'b0;
    session.lbist_active   = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_only     = 1'b0;
    session.ended          = 1'b0;
    session.lbist_geometry = '0;
    resp.valid             = 1'b0;
    resp.compare           = 1'b0;
    resp.data              = '0;
    resp.expected          = '0;
    resp.enable            = '0;
    resp.pattern           = '0;
    resp.slice             = '0;
    resp.diagnose          = 1'b0;
    resp.pass              = '0;
    resp.lbist_end         = 1'b0;
    resp.final_shift       = 1'b0;
    model_clear();
    repeat (3) @(posedge clk);
    #0.2;
    rst   = 1'b0;
    cycle = 1;
    settle_and_check();

    // Responses without compare are never logged
    for (int n = 0; n < 200; n++) begin
      response(1'b0, 100);
      step();
    end
    settle_and_check();

    // A few mismatches, then pops down to empty and one pop too many
    for (int n = 0; n < 12; n++) begin
      response(1'b1, 50);
      step();
    end
    settle_and_check();
    pop_entries(model.size() + 1);
    settle_and_check();

    // Overflow keeps the oldest and counts the dropped entries
    for (int n = 0; n < 60; n++) begin
      response(1'b1, 80);
      repeat ($urandom_range(0, 3)) step();
      step();
    end
    settle_and_check();
    if (!model_overflow) report_error("overflow not reached");
    pop_entries(5);
    for (int n = 0; n < 10; n++) begin
      response(1'b1, 100);
      step();
    end
    settle_and_check();

    // Session start clears the log, overflow, dropped count and the fail flag
    start_session();
    settle_and_check();
    if (count !== 0 || overflow || dropped !== 0 || response_fail) report_error("start clear");

    // A pop in the cycle that writes the checker's entry
    for (int n = 0; n < 3; n++) begin
      response(1'b1, 100);
      step();
    end
    settle_and_check();
    for (int n = 0; n < 8; n++) begin
      response(1'b1, 100);
      step();
      pop = 1'b1;
      model.delete(0);
      step();
    end
    settle_and_check();
    start_session();
    settle_and_check();

    // Random traffic with pops
    for (int n = 0; n < 3000; n++) begin
      response(1'($urandom_range(0, 3) != 0), 30);
      step();
      if ($urandom_range(0, 9) == 0) begin
        settle_and_check();
        pop_entries($urandom_range(0, 6));
        settle_and_check();
      end
      if ($urandom_range(0, 499) == 0) begin
        settle_and_check();
        start_session();
      end
    end
    settle_and_check();

    // Dropped count saturates
    start_session();
    for (int n = 0; n < 65535 + 40; n++) begin
      response(1'b1, 101);
      step();
    end
    settle_and_check();
    if (dropped !== 16'hFFFF) report_error("dropped count did not saturate");

    // Reset with pushes in flight, then a pop and a push in the first cycle
    response(1'b1, 100);
    step();
    response(1'b1, 100);
    @(posedge clk);
    #0.2;
    rst = 1'b1;
    resp.valid = 1'b0;
    repeat (3) @(posedge clk);
    #0.2;
    rst   = 1'b0;
    cycle = 1;
    model_clear();
    pop = 1'b1;
    response(1'b1, 100);
    step();
    settle_and_check();

    if (logged < 1000) report_error("too few mismatches logged");
    $display("mismatches logged: %0d", logged);
    lnl_unit_pkg::verdict();
    $finish;
  end

endmodule
