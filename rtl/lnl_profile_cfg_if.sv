// Register-side access to the profile shadow bank
interface lnl_profile_cfg_if;
  import lnl_pkg::*;

  logic                                   write;
  logic              [LNL_REG_ADDR_W-1:0] addr;
  logic              [LNL_REG_DATA_W-1:0] wdata;
  logic                                   commit;
  logic                                   activate;
  logic                                   accepted;
  logic              [LNL_REG_DATA_W-1:0] rdata;
  lnl_shadow_state_e                      shadow_state;
  logic                                   active_bank;
  logic                                   active_valid;
  logic                                   commit_error;
  logic              [               3:0] commit_reason;

  modport regs(
      output write,
      output addr,
      output wdata,
      output commit,
      output activate,
      input accepted,
      input rdata,
      input shadow_state,
      input active_bank,
      input active_valid,
      input commit_error,
      input commit_reason
  );
  modport tables(
      input write,
      input addr,
      input wdata,
      input commit,
      input activate,
      output accepted,
      output rdata,
      output shadow_state,
      output active_bank,
      output active_valid,
      output commit_error,
      output commit_reason
  );
endinterface
