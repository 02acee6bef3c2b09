// IEEE 1149.1 TAP with IDCODE, BYPASS and a 46-bit register-access data
// register. A REG_ACCESS update loads the holding registers and raises a level
// request, which lnl_tap_bridge carries into clk and answers with a level
// acknowledge. The holding registers and both ends of the handshake are reset
// by the core reset only, so a TAP reset in mid-request lets the request finish.
module lnl_jtag_tap
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_n,

    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,

    lnl_reg_if.host bus
);

  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned DR_W = LNL_REG_DR_W;
  localparam int unsigned STATUS_ZERO_W = DR_W - LNL_REG_DATA_W - 3;
  localparam logic [LNL_IR_W-1:0] IR_CAPTURE = 4'b0001;

  // A major number above 15 does not fit the four-bit IDCODE version field
  if (LNL_VERSION.major > 16'd15) begin : g_version_check
    $fatal(1, "LNL_VERSION.major does not fit the IDCODE version field");
  end

  // REG_ACCESS layouts, shifted in and captured
  typedef struct packed {
    logic [LNL_REG_DATA_W-1:0] wdata;
    logic [LNL_REG_ADDR_W-1:0] addr;
    logic                      write;
    logic                      request;
  } access_request_t;

  typedef struct packed {
    logic [LNL_REG_DATA_W-1:0] rdata;
    logic [STATUS_ZERO_W-1:0]  zero;
    logic                      refused;
    logic                      error;
    logic                      busy;
  } access_status_t;

  typedef enum logic [3:0] {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  tap_state_e                           state;
  tap_state_e                           state_next;

  logic            [      LNL_IR_W-1:0] ir_shift;
  logic            [      LNL_IR_W-1:0] ir;
  logic                                 bypass_shift;
  logic            [      IDCODE_W-1:0] idcode_shift;
  logic            [          DR_W-1:0] access_shift;
  logic                                 refused;
  access_request_t                      access_request;
  access_status_t                       access_status;
  logic                                 dr_out;

  logic                                 tck_rst;
  logic                                 hold_req;
  logic                                 hold_write;
  logic            [LNL_REG_ADDR_W-1:0] hold_addr;
  logic            [LNL_REG_DATA_W-1:0] hold_wdata;
  logic                                 ack_sync;
  logic                                 busy;
  logic                                 last_error;
  logic            [LNL_REG_DATA_W-1:0] last_rdata;
  logic                                 bridge_ack;
  logic                                 bridge_error;
  logic            [LNL_REG_DATA_W-1:0] bridge_rdata;

  logic                                 sel_idcode;
  logic                                 sel_access;
  logic                                 access_update;
  logic                                 access_refuse;

  // Controller
  always_comb begin
    unique case (state)
      TAP_RESET: state_next = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE: state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR: state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR: state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR: state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR: state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR: state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR: state_next = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR: state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR: state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR: state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR: state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      default: state_next = TAP_RESET;
    endcase
  end

  // TRST_N is asynchronous by IEEE 1149.1, so the TAP-reset flops are the one
  // place in the design with an asynchronous reset.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TAP_RESET;
    end else begin
      state <= state_next;
    end
  end

  // Instruction register
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift <= '0;
      ir <= LNL_IR_IDCODE;
    end else begin
      unique case (state)
        TAP_RESET: begin
          ir_shift <= '0;
          ir <= LNL_IR_IDCODE;
        end
        TAP_CAPTURE_IR: ir_shift <= IR_CAPTURE;
        TAP_SHIFT_IR: ir_shift <= {tdi, ir_shift[LNL_IR_W-1:1]};
        TAP_UPDATE_IR: ir <= ir_shift;
        default: ;
      endcase
    end
  end

  assign sel_idcode = (ir == LNL_IR_IDCODE);
  assign sel_access = (ir == LNL_IR_REG_ACCESS);

  // Data registers
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      bypass_shift <= 1'b0;
      idcode_shift <= '0;
      access_shift <= '0;
    end else begin
      unique case (state)
        TAP_RESET: begin
          bypass_shift <= 1'b0;
          idcode_shift <= '0;
          access_shift <= '0;
        end
        TAP_CAPTURE_DR: begin
          if (sel_idcode) begin
            idcode_shift <= LNL_IDCODE;
          end else if (sel_access) begin
            access_shift <= access_status;
          end else begin
            bypass_shift <= 1'b0;
          end
        end
        TAP_SHIFT_DR: begin
          if (sel_idcode) begin
            idcode_shift <= {tdi, idcode_shift[IDCODE_W-1:1]};
          end else if (sel_access) begin
            access_shift <= {tdi, access_shift[DR_W-1:1]};
          end else begin
            bypass_shift <= tdi;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (sel_idcode) begin
      dr_out = idcode_shift[0];
    end else if (sel_access) begin
      dr_out = access_shift[0];
    end else begin
      dr_out = bypass_shift;
    end
  end

  // TDO on the falling edge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
    end else if (state == TAP_SHIFT_IR) begin
      tdo <= ir_shift[0];
    end else if (state == TAP_SHIFT_DR) begin
      tdo <= dr_out;
    end else begin
      tdo <= 1'b0;
    end
  end

  // Core reset seen on tck
  lnl_reset_sync u_tck_reset_sync (
      .clk  (tck),
      .rst_n(rst_n),
      .rst  (tck_rst)
  );

  lnl_sync_bit u_ack_sync (
      .clk(tck),
      .rst(tck_rst),
      .d  (bridge_ack),
      .q  (ack_sync)
  );

  assign busy = hold_req || ack_sync;
  assign access_request = access_shift;
  assign access_status = '{
          rdata: last_rdata,
          zero: '0,
          refused: refused,
          error: last_error,
          busy: busy
      };
  assign access_update = (state == TAP_UPDATE_DR) && sel_access && access_request.request;
  assign access_refuse = access_update && (busy || tck_rst);

  // Refused flag
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      refused <= 1'b0;
    end else if (state == TAP_RESET) begin
      refused <= 1'b0;
    end else if (access_refuse) begin
      refused <= 1'b1;
    end else if ((state == TAP_CAPTURE_DR) && sel_access) begin
      refused <= 1'b0;
    end
  end

  // Holding registers and the TCK end of the handshake
  always_ff @(posedge tck) begin
    if (tck_rst) begin
      hold_req   <= 1'b0;
      hold_write <= 1'b0;
      hold_addr  <= '0;
      hold_wdata <= '0;
      last_error <= 1'b0;
      last_rdata <= '0;
    end else if (hold_req && ack_sync) begin
      hold_req   <= 1'b0;
      last_error <= bridge_error;
      last_rdata <= bridge_rdata;
    end else if (access_update && !busy) begin
      hold_req   <= 1'b1;
      hold_write <= access_request.write;
      hold_addr  <= access_request.addr;
      hold_wdata <= access_request.wdata;
    end
  end

  lnl_tap_bridge u_bridge (
      .clk        (clk),
      .rst        (rst),
      .request    (hold_req),
      .write      (hold_write),
      .addr       (hold_addr),
      .wdata      (hold_wdata),
      .acknowledge(bridge_ack),
      .error      (bridge_error),
      .rdata      (bridge_rdata),
      .bus        (bus)
  );

endmodule
