// ============================================================================
// tg_finish_if.sv : Chunk appends and finish notices, dispatcher and output
// ============================================================================

interface tg_finish_if
  import tg_pkg::*;
();
  logic    valid;
  finish_t finish;
  logic        append_valid;
  finish_t     append;
  logic        group_free_valid;
  group_free_t group_free;

  modport out  (output valid, finish, group_free_valid, group_free, input  append_valid, append);
  modport disp (input  valid, finish, group_free_valid, group_free, output append_valid, append);
endinterface
