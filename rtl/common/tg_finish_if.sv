// ============================================================================
// tg_finish_if.sv : Chunk finish notices from output to dispatcher
// ============================================================================

interface tg_finish_if
  import tg_pkg::*;
();
  logic    valid;
  finish_t finish;

  modport out  (output valid, finish);
  modport disp (input  valid, finish);
endinterface
