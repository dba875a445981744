// ============================================================================
// tg_read_count_if.sv : Per-query line read counts from the read ports
// ============================================================================

interface tg_read_count_if
  import tg_pkg::*;
();
  logic        [READ_PORTS-1:0] valid;
  read_count_t [READ_PORTS-1:0] count;

  modport mem  (output valid, count);
  modport regs (input  valid, count);
endinterface
