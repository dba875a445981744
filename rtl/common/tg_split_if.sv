// ============================================================================
// tg_split_if.sv : Split requests, replies and hand-over beats of one lane
// ============================================================================

interface tg_split_if
  import tg_pkg::*;
();
  logic                  req_valid;
  logic                  req_ready;
  split_req_t            req;
  logic                  rep_valid;
  split_rep_t            rep;
  logic                  beat_valid;
  logic                  beat_ready;
  split_beat_t           beat;
  logic [QUERIES-1:0]                  splittable;
  logic [QUERIES-1:0][WORK_LOG_W-1:0]  work_left;
  logic [QUERIES-1:0][1:0]             donor_class;
  logic [QUERIES-1:0]                  waiting;

  modport disp (output req_valid, req, beat_ready,
                input  req_ready, rep_valid, rep, beat_valid, beat, splittable, work_left, donor_class,
                       waiting);
  modport lane (input  req_valid, req, beat_ready,
                output req_ready, rep_valid, rep, beat_valid, beat, splittable, work_left, donor_class,
                       waiting);
  modport mon  (input  req_valid, req, req_ready, rep_valid, rep, beat_valid, beat, beat_ready,
                splittable, work_left, donor_class, waiting);
endinterface
