// APB4 handshake checks of the in-field access port
module lnl_apb_slave_chk
  import lnl_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [LNL_APB_ADDR_W-1:0] paddr,
    input logic [LNL_REG_DATA_W-1:0] pwdata,
    input logic [               3:0] pstrb,
    input logic [               2:0] pprot,
    input logic [LNL_REG_DATA_W-1:0] prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      strobe_refused,
    input logic                      req
);

  logic access_wait;

  assign access_wait = psel && penable && !pready;

  // Requester side: setup then access, with address and control held
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (rst) penable |-> psel);
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (rst) psel && !penable |=> psel && penable);
  a_access_held :
  assert property (@(posedge clk) disable iff (rst)
    psel && !(penable && pready) |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ) && (!pwrite || ($stable(
      pwdata
  ) && $stable(
      pstrb
  ))));

  // Completer side: exactly one wait state, and nothing in reset
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (rst) access_wait && !$past(access_wait) |=> pready);
  a_ready_after_access :
  assert property (@(posedge clk) disable iff (rst) pready |-> $past(psel && penable && !pready));
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (rst) pready |=> !pready);
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> pready);
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> prdata == '0);
  a_one_request :
  assert property (@(posedge clk) disable iff (rst) req |-> psel && penable && !pready && !$past(
      req
  ));

  c_read :
  cover property (@(posedge clk) disable iff (rst) pready && !pwrite && !pslverr);
  c_write :
  cover property (@(posedge clk) disable iff (rst) pready && pwrite && !pslverr);
  c_read_error :
  cover property (@(posedge clk) disable iff (rst) pready && !pwrite && pslverr);
  c_write_error :
  cover property (@(posedge clk) disable iff (rst) pready && pwrite && pslverr && !strobe_refused);
  c_strobe_refused :
  cover property (@(posedge clk) disable iff (rst) pready && strobe_refused);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) pready ##1 psel && !penable);
  c_access_through_reset :
  cover property (@(posedge clk) $fell(rst) && psel && penable);

endmodule

bind lnl_apb_slave lnl_apb_slave_chk u_lnl_apb_slave_chk (
    .clk           (clk),
    .rst           (rst),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .strobe_refused(strobe_refused),
    .req           (bus.req)
);
