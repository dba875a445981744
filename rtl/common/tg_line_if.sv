// ============================================================================
// tg_line_if.sv : Lane line reads through the adjacency cache
// ============================================================================

interface tg_line_if
  import tg_pkg::*;
();
  logic      req_valid;
  logic      req_ready;
  line_req_t req;
  logic      rsp_valid;
  line_rsp_t rsp;

  modport lane  (output req_valid, req, input  req_ready, rsp_valid, rsp);
  modport cache (input  req_valid, req, output req_ready, rsp_valid, rsp);
  modport mon   (input  req_valid, req, req_ready, rsp_valid, rsp);
endinterface
