// ============================================================================
// tg_ctl_if.sv : Query slot state, kill and error status
// ============================================================================

interface tg_ctl_if
  import tg_pkg::*;
();
  logic    [QUERIES-1:0]               active;
  logic    [QUERIES-1:0][EPOCH_W-1:0]  epoch;
  logic    [QUERIES-1:0]               kill;
  status_e [QUERIES-1:0]               err_code;
  logic    [QUERIES-1:0][ADDR_W-1:0]   err_addr;

  modport cmd  (output active, epoch, input  kill, err_code, err_addr);
  modport err  (output kill, err_code, err_addr, input  active, epoch);
  modport unit (input  active, epoch, kill);
endinterface
