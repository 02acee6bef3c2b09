// Synchronous FIFO on register-file macros that behaves exactly like lnl_fifo
// in every cycle. The head and next entries sit in flops and take push data
// directly while the FIFO is short, so the macro's one-cycle read only has to
// prefetch the entry behind next. We address that entry from the read pointer
// of the coming cycle, and keep a push that lands right behind next in a late
// register for one cycle, because the macro reads the old word on the edge
// that writes it.
module lnl_rf_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [  WIDTH-1:0] next,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned STORE_W = ((WIDTH + MACRO_W - 1) / MACRO_W) * MACRO_W;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);
  localparam logic [ADDR_W-1:0] FIRST_FETCH = ADDR_W'(2 % DEPTH);
  localparam logic [COUNT_W-1:0] HEAD_SLOT = COUNT_W'(0);
  localparam logic [COUNT_W-1:0] NEXT_SLOT = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] FETCH_SLOT = COUNT_W'(2);

  if (DEPTH < 4 || DEPTH > 64) begin : g_bad_depth
    $error("lnl_rf_fifo: DEPTH must lie between 4 and 64");
  end

  logic               do_push;
  logic               do_pop;
  logic [COUNT_W-1:0] slot;
  logic [ ADDR_W-1:0] write_ptr;
  logic [ ADDR_W-1:0] fetch_ptr;
  logic [ ADDR_W-1:0] fetch_addr;
  logic [STORE_W-1:0] store_data;
  // Bits past WIDTH pad the last macro
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STORE_W-1:0] fetch_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  WIDTH-1:0] next_entry;
  logic [  WIDTH-1:0] late_entry;
  logic               late_valid;
  logic [  WIDTH-1:0] fetched;

  assign empty   = (count == '0);
  assign full    = (count == COUNT_W'(DEPTH));
  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  // Position of a pushed entry once this cycle's pop is done
  assign slot    = count - COUNT_W'(do_pop);

  // Older entries in the macro
  assign fetch_addr = !do_pop ? fetch_ptr : (fetch_ptr == LAST) ? '0 : fetch_ptr + 1'b1;
  assign store_data = STORE_W'(push_data);

  lnl_rf_storage #(
      .WIDTH(STORE_W),
      .DEPTH(DEPTH)
  ) u_storage (
      .clk       (clk),
      .write     (do_push && (slot >= FETCH_SLOT)),
      .write_addr(write_ptr),
      .write_mask('1),
      .write_data(store_data),
      .read      (1'b1),
      .read_addr (fetch_addr),
      .read_data (fetch_data)
  );

  assign fetched = late_valid ? late_entry : fetch_data[WIDTH-1:0];
  assign next = next_entry;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      write_ptr  <= '0;
      fetch_ptr  <= FIRST_FETCH;
      count      <= '0;
      late_valid <= 1'b0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      fetch_ptr  <= fetch_addr;
      count      <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
      late_valid <= do_push && (slot == FETCH_SLOT);
    end
  end

  // Head, next and late entries, data only
  always_ff @(posedge clk) begin
    if (do_push && (slot == HEAD_SLOT)) begin
      head <= push_data;
    end else if (do_pop) begin
      head <= next_entry;
    end

    if (do_push && (slot == NEXT_SLOT)) begin
      next_entry <= push_data;
    end else if (do_pop) begin
      next_entry <= fetched;
    end

    if (do_push && (slot == FETCH_SLOT)) begin
      late_entry <= push_data;
    end
  end

endmodule
