// ============================================================================
// tg_result_if.sv : Lane results to the output unit, with credits
// ============================================================================

interface tg_result_if
  import tg_pkg::*;
();
  logic                              valid;
  logic                              ready;
  result_t                           result;
  logic                              credit_valid;
  logic [QID_W-1:0]                  credit_query;
  logic                              credit_window;
  logic                              reg_ack;
  logic [QUERIES-1:0]                window_wait;
  logic [QUERIES-1:0]                head_valid;
  logic [QUERIES-1:0][CHUNK_W-1:0]   head_chunk;

  modport lane (output valid, result, window_wait,
                input  ready, credit_valid, credit_query, credit_window, reg_ack, head_valid,
                       head_chunk);
  modport out  (input  valid, result, window_wait,
                output ready, credit_valid, credit_query, credit_window, reg_ack, head_valid,
                       head_chunk);
  modport mon  (input  valid, result, window_wait, ready, credit_valid, credit_query, credit_window, reg_ack,
                       head_valid, head_chunk);
endinterface
