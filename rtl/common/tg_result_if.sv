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
  logic                              reg_ack;
  logic [QUERIES-1:0]                head_valid;
  logic [QUERIES-1:0][CHUNK_W-1:0]   head_chunk;

  // Window requests and their answers
  logic                              window_request;
  logic [QID_W-1:0]                  window_query;
  logic [CHUNK_W-1:0]                window_chunk;
  logic [CTX_W-1:0]                  window_context;
  logic                              window_answer;
  logic                              window_granted;
  logic [CTX_W-1:0]                  window_answer_context;

  // Chunks admitted to the horizon
  logic                              horizon_valid;
  logic [QID_W-1:0]                  horizon_query;
  logic [CHUNK_W-1:0]                horizon_chunk;

  modport lane (output valid, result, window_request, window_query, window_chunk, window_context,
                input  ready, credit_valid, credit_query, reg_ack, head_valid, head_chunk,
                       window_answer, window_granted, window_answer_context, horizon_valid,
                       horizon_query, horizon_chunk);
  modport out  (input  valid, result, window_request, window_query, window_chunk, window_context,
                output ready, credit_valid, credit_query, reg_ack, head_valid, head_chunk,
                       window_answer, window_granted, window_answer_context, horizon_valid,
                       horizon_query, horizon_chunk);
  modport mon  (input  valid, result, window_request, window_query, window_chunk, window_context,
                       ready, credit_valid, credit_query, reg_ack, head_valid, head_chunk,
                       window_answer, window_granted, window_answer_context, horizon_valid,
                       horizon_query, horizon_chunk);
endinterface
