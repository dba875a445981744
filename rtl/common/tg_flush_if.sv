// ============================================================================
// tg_flush_if.sv : Query flush and completion records through output
// ============================================================================

interface tg_flush_if
  import tg_pkg::*;
();
  logic             flush_valid;
  logic             flush_ready;
  logic [QID_W-1:0] flush_query;
  logic             done_valid;
  logic [QID_W-1:0] done_query;
  flush_rsp_t       done;
  logic             rec_valid;
  logic             rec_ready;
  record_wr_t       rec;
  logic             rec_done_valid;
  logic             rec_done_err;

  modport cmd (output flush_valid, flush_query, rec_valid, rec,
               input  flush_ready, done_valid, done_query, done, rec_ready, rec_done_valid, rec_done_err);
  modport out (input  flush_valid, flush_query, rec_valid, rec,
               output flush_ready, done_valid, done_query, done, rec_ready, rec_done_valid, rec_done_err);
endinterface
