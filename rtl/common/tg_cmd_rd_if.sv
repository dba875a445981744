// ============================================================================
// tg_cmd_rd_if.sv : Descriptor and plan line reads
// ============================================================================

interface tg_cmd_rd_if
  import tg_pkg::*;
();
  logic        req_valid;
  logic        req_ready;
  cmd_rd_req_t req;
  logic        rsp_valid;
  cmd_rd_rsp_t rsp;

  modport cmd (output req_valid, req, input  req_ready, rsp_valid, rsp);
  modport mem (input  req_valid, req, output req_ready, rsp_valid, rsp);
  modport mon (input  req_valid, req, req_ready, rsp_valid, rsp);
endinterface
