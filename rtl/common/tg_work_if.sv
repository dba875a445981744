// ============================================================================
// tg_work_if.sv : Work items from the dispatcher to one lane
// ============================================================================

interface tg_work_if
  import tg_pkg::*;
();
  logic                    item_valid;
  logic                    item_ready;
  work_t                   item;
  logic                    beat_valid;
  logic                    beat_ready;
  logic                    beat_last;
  logic [SPLIT_BEAT_W-1:0] beat_data;
  logic [CTX_CNT_W-1:0]    idle;
  logic                    busy;
  logic [QUERIES-1:0]      holding;

  modport disp (output item_valid, item, beat_valid, beat_last, beat_data,
                input  item_ready, beat_ready, idle, busy, holding);
  modport lane (input  item_valid, item, beat_valid, beat_last, beat_data,
                output item_ready, beat_ready, idle, busy, holding);
  modport mon  (input  item_valid, item, item_ready, beat_valid, beat_ready, beat_last, beat_data,
                idle, busy, holding);
endinterface
