// Active profile view and swap request at a pattern header
interface lnl_profile_if;
  import lnl_pkg::*;

  lnl_profile_t      active;
  lnl_dec_table_t    table_active;
  logic              swap_req;
  logic              swap_ok;
  // Reload source of the pointer loop's own copy: the shadow bank, or the
  // active bank in the cycle after an activate exchanged them
  lnl_loop_profile_t loop_source;
  logic              activated;

  modport tables(
      output active,
      output table_active,
      input swap_req,
      output swap_ok,
      output loop_source,
      output activated
  );
  modport user(input active, input table_active, output swap_req, input swap_ok);
  modport observer(input active, input table_active);
endinterface
