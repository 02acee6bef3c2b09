// Unit testbench of lnl_rf_fifo on the register-file model, against a queue

module lnl_rf_fifo_tb #(
    parameter int unsigned WIDTH = 106,
    parameter int unsigned DEPTH = 64
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               clk = 1'b0;
  logic               rst = 1'b1;
  logic               clear = 1'b0;
  logic               push = 1'b0;
  logic [  WIDTH-1:0] push_data = '0;
  logic               pop = 1'b0;
  logic [  WIDTH-1:0] head;
  logic [  WIDTH-1:0] next;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  lnl_rf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .next     (next),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  always #5 clk = !clk;

  // Reference queue
  logic        [WIDTH-1:0] model             [$];
  int unsigned             cycle;
  int unsigned             errors;
  int unsigned             cycles_total;
  int unsigned             push_percent;
  int unsigned             pop_percent;
  int unsigned             clear_permille;

  // Cases seen
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             push_empty;
  int unsigned             push_one_then_pop;
  int unsigned             both_at_one;
  int unsigned             both_at_two;
  int unsigned             full_seen;
  int unsigned             refused_push;
  int unsigned             refused_pop;
  int unsigned             clears;
  int unsigned             pop_run;
  int unsigned             longest_pop_run;
  logic                    pushed_at_one;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic fail(string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    errors++;
    $finish;
  endtask

  // Outputs against the queue, late in the cycle
  always @(negedge clk) begin
    if (!rst) begin
      if (count != COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (empty != (model.size() == 0)) begin
        fail($sformatf("empty %b with %0d entries", empty, model.size()));
      end
      if (full != (model.size() == DEPTH)) begin
        fail($sformatf("full %b with %0d entries", full, model.size()));
      end
      if (model.size() != 0 && head !== model[0]) begin
        fail($sformatf("head %h, expected %h", head, model[0]));
      end
      if (model.size() > 1 && next !== model[1]) begin
        fail($sformatf("next %h, expected %h", next, model[1]));
      end
    end
  end

  // Queue update and case counts on the edge
  always @(posedge clk) begin
    logic take_push;
    logic take_pop;
    int   size;
    size = model.size();
    cycle <= cycle + 1;
    if (rst || clear) begin
      if (clear && size != 0) begin
        clears++;
      end
      model.delete();
      pushed_at_one = 1'b0;
      pop_run = 0;
    end else begin
      take_push = push && (size < DEPTH);
      take_pop  = pop && (size != 0);
      if (push && !take_push) refused_push++;
      if (pop && !take_pop) refused_pop++;
      if (take_push && size == 0) push_empty++;
      if (take_pop && pushed_at_one) push_one_then_pop++;
      if (take_push && take_pop && size == 1) both_at_one++;
      if (take_push && take_pop && size == 2) both_at_two++;
      pushed_at_one = take_push && !take_pop && (size == 1);
      pop_run = take_pop ? pop_run + 1 : 0;
      if (pop_run > longest_pop_run) longest_pop_run = pop_run;
      if (take_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (take_push) begin
        model.push_back(push_data);
        pushes++;
      end
      if (model.size() == DEPTH) full_seen++;
    end
  end

  // One cycle of stimulus, applied just after the edge
  task automatic step(logic do_push, logic do_pop, logic do_clear = 1'b0);
    @(posedge clk);
    #1;
    push      = do_push;
    pop       = do_pop;
    clear     = do_clear;
    push_data = random_word();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, 1'b0);
  endtask

  // Short-FIFO cases, each from empty
  task automatic directed();
    step(1'b1, 1'b0);  // push into empty
    step(1'b0, 1'b1);  // pop it at once
    step(1'b1, 1'b0);
    step(1'b1, 1'b0);  // push at count 1
    step(1'b0, 1'b1);  // then pop
    step(1'b1, 1'b1);  // push and pop at count 1
    step(1'b1, 1'b0);
    step(1'b1, 1'b1);  // push and pop at count 2
    step(1'b1, 1'b1);
    step(1'b0, 1'b1);
    step(1'b0, 1'b1);
    step(1'b0, 1'b1);  // pop from empty
    idle(2);

    // Fill past full, then drain one a cycle past empty
    repeat (DEPTH + 2) step(1'b1, 1'b0);
    step(1'b1, 1'b1);
    repeat (DEPTH + 2) step(1'b0, 1'b1);

    // Three entries, push and pop together, then a push right behind next
    for (int entries = 1; entries <= 5; entries++) begin
      repeat (entries) step(1'b1, 1'b0);
      repeat (4) step(1'b1, 1'b1);
      step(1'b0, 1'b1);
      step(1'b1, 1'b1);
      repeat (entries + 2) step(1'b0, 1'b1);
    end

    // Clear with entries, with a push in the same cycle
    repeat (5) step(1'b1, 1'b0);
    step(1'b1, 1'b1, 1'b1);
    step(1'b1, 1'b0);
    step(1'b0, 1'b1);
    idle(2);
  endtask

  // Random traffic in phases of changing push and pop rates
  task automatic random_traffic(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      if ((i % 200) == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      step(($urandom_range(99) < push_percent), ($urandom_range(99) < pop_percent), ($urandom_range(
           999) < clear_permille));
    end
  endtask

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 20000;
    void'($urandom(seed));
    clear_permille = 2;

    repeat (3) @(posedge clk);
    #1 rst = 1'b0;

    if (test == "directed") begin
      directed();
    end else begin
      directed();
      random_traffic(cycles_total);
    end
    step(1'b0, 1'b0);
    idle(2);

    $display("STATS pushes=%0d pops=%0d push_empty=%0d push_one_then_pop=%0d both_at_one=%0d",
             pushes, pops, push_empty, push_one_then_pop, both_at_one);
    $display("STATS2 both_at_two=%0d full_seen=%0d refused_push=%0d refused_pop=%0d clears=%0d",
             both_at_two, full_seen, refused_push, refused_pop, clears);
    $display("STATS3 longest_pop_run=%0d", longest_pop_run);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * (cycles_total + 10 * DEPTH + 1000));
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
