// Register bus shared by the TAP and APB bridges, one request at a time. A host
// holds write, addr and wdata from the cycle before its req pulse to the end
// of it, as an APB setup phase does.
interface lnl_reg_if;
  import lnl_pkg::*;

  logic                      req;
  logic                      write;
  logic [LNL_REG_ADDR_W-1:0] addr;
  logic [LNL_REG_DATA_W-1:0] wdata;
  // The device answers a refused request with an error and leaves every register alone
  logic                      refuse;
  logic                      ack;
  logic                      error;
  logic [LNL_REG_DATA_W-1:0] rdata;

  modport host(
      output req,
      output write,
      output addr,
      output wdata,
      output refuse,
      input ack,
      input error,
      input rdata
  );
  modport device(
      input req,
      input write,
      input addr,
      input wdata,
      input refuse,
      output ack,
      output error,
      output rdata
  );
endinterface
