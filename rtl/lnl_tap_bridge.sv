// Clock-domain end of the TAP request handshake. We see the level request
// through a synchronizer, issue one register-bus request from the stable
// holding registers, and raise the acknowledge once the answer is latched. The
// acknowledge drops after the request has dropped, which ends the handshake.
// The bus carries the holding registers from the cycle before req, which the
// register file decodes ahead of the request.
module lnl_tap_bridge
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    input  logic                      request,
    input  logic                      write,
    input  logic [LNL_REG_ADDR_W-1:0] addr,
    input  logic [LNL_REG_DATA_W-1:0] wdata,
    output logic                      acknowledge,
    output logic                      error,
    output logic [LNL_REG_DATA_W-1:0] rdata,

    lnl_reg_if.host bus
);

  typedef enum logic [1:0] {
    BRIDGE_IDLE,
    BRIDGE_WAIT,
    BRIDGE_ACK
  } bridge_state_e;

  bridge_state_e state;
  logic          request_sync;

  lnl_sync_bit u_request_sync (
      .clk(clk),
      .rst(rst),
      .d  (request),
      .q  (request_sync)
  );

  assign bus.refuse = 1'b0;

  // We copy the holding registers in every idle cycle without a second
  // synchronizer. They change only with the request, before its synchronizer
  // first sees it, so the copy taken at the edge that raises request_sync is
  // clean, and req goes out one cycle later with the same copy. The
  // acknowledge has its own flop because it crosses into tck.
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= BRIDGE_IDLE;
      bus.req <= 1'b0;
      bus.write <= 1'b0;
      bus.addr <= '0;
      bus.wdata <= '0;
      acknowledge <= 1'b0;
      error <= 1'b0;
      rdata <= '0;
    end else begin
      bus.req <= 1'b0;
      unique case (state)
        BRIDGE_IDLE: begin
          bus.write <= write;
          bus.addr  <= addr;
          bus.wdata <= wdata;
          if (request_sync) begin
            bus.req <= 1'b1;
            state   <= BRIDGE_WAIT;
          end
        end
        BRIDGE_WAIT: begin
          if (bus.ack) begin
            error <= bus.error;
            rdata <= bus.rdata;
            acknowledge <= 1'b1;
            state <= BRIDGE_ACK;
          end
        end
        BRIDGE_ACK: begin
          if (!request_sync) begin
            acknowledge <= 1'b0;
            state <= BRIDGE_IDLE;
          end
        end
        default: state <= BRIDGE_IDLE;
      endcase
    end
  end

endmodule
