// ============================================================================
// tg_result_if.sv : Lane results to the output unit, with credits
// ============================================================================

interface tg_result_if
  import tg_pkg::*;
();
  logic             valid;
  logic             ready;
  result_t          result;
  logic             credit_valid;
  logic [QID_W-1:0] credit_query;

  modport lane (output valid, result, input  ready, credit_valid, credit_query);
  modport out  (input  valid, result, output ready, credit_valid, credit_query);
  modport mon  (input  valid, result, ready, credit_valid, credit_query);
endinterface
