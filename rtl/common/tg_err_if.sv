// ============================================================================
// tg_err_if.sv : Query error events into the error unit
// ============================================================================

interface tg_err_if
  import tg_pkg::*;
();
  logic       valid;
  err_event_t ev;

  modport src (output valid, ev);
  modport err (input  valid, ev);
endinterface
