// Session control broadcast from the session controller to every unit
interface lnl_session_if;
  import lnl_pkg::*;

  logic [LNL_PHASE_W-1:0] phase;
  logic                   armed;
  logic                   start;
  logic                   running;
  logic                   stop;
  logic                   lbist_active;
  logic [15:0]            lbist_patterns;
  lnl_geometry_t          lbist_geometry;

  modport control(
      output phase,
      output armed,
      output start,
      output running,
      output stop,
      output lbist_active,
      output lbist_patterns,
      output lbist_geometry
  );
  modport unit(
      input phase,
      input armed,
      input start,
      input running,
      input stop,
      input lbist_active,
      input lbist_patterns,
      input lbist_geometry
  );
endinterface
