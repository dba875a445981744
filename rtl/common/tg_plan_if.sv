// ============================================================================
// tg_plan_if.sv : Plan table load broadcast
// ============================================================================

interface tg_plan_if
  import tg_pkg::*;
();
  logic     valid;
  plan_wr_t wr;

  modport cmd  (output valid, wr);
  modport unit (input  valid, wr);
endinterface
