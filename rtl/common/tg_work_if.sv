// ============================================================================
// tg_work_if.sv : Work items from the dispatcher to one lane
// ============================================================================

interface tg_work_if
  import tg_pkg::*;
();
  logic                 item_valid;
  logic                 item_ready;
  work_t                item;
  logic [CTX_CNT_W-1:0] idle;
  logic                 busy;

  modport disp (output item_valid, item, input  item_ready, idle, busy);
  modport lane (input  item_valid, item, output item_ready, idle, busy);
  modport mon  (input  item_valid, item, item_ready, idle, busy);
endinterface
