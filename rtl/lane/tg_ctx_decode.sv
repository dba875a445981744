// ============================================================================
// tg_ctx_decode.sv : Decode requests, packed line decode and join at P0
// ============================================================================

module tg_ctx_decode
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line responses from stage B
    input logic      rsp_valid,
    input line_rsp_t rsp,

    // Requests written at P6 with the next operation
    input  logic                           req_write,
    input  logic        [       CTX_W-1:0] req_ctx,
    input  unpack_req_t                    req_data,
    output logic        [CTX_PER_LANE-1:0] packed_read,

    // Towards P0
    output logic      out_valid,
    output line_rsp_t out_rsp,
    output unpack_t   out_dec,
    output logic      busy
);

  // ==========================================================================
  // Decode requests
  // ==========================================================================
  // Only the packed flag steers responses, so only it is reset.
  unpack_req_t [CTX_PER_LANE-1:0] request;
  unpack_req_t                    rsp_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_read <= '0;
    end else if (req_write) begin
      packed_read[req_ctx] <= req_data.is_packed;
    end
  end

  always_ff @(posedge clk) begin
    if (req_write) request[req_ctx] <= req_data;
  end

  always_comb begin
    rsp_request           = request[rsp.tag[LANE_TAG_W-1:1]];
    rsp_request.is_packed = packed_read[rsp.tag[LANE_TAG_W-1:1]];
  end

  // ==========================================================================
  // Decode pipeline and bypass
  // ==========================================================================
  // A retry or an error response carries no line and bypasses the decoder.
  logic    [     CTX_W-1:0] rsp_ctx;
  logic                     to_decode;
  logic                     dec_valid;
  logic    [     CTX_W-1:0] dec_ctx;
  logic                     dec_half;
  logic    [    LINE_W-1:0] dec_line;
  unpack_t                  dec_fields;
  logic    [JOIN_CNT_W-1:0] held;
  logic                     unused_decoded;

  assign rsp_ctx   = rsp.tag[LANE_TAG_W-1:1];
  assign to_decode = rsp_valid && (rsp.status == RSP_OK) && rsp_request.is_packed;

  tg_unpack u_unpack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (to_decode),
      .in_ctx   (rsp_ctx),
      .in_half  (rsp.tag[0]),
      .in_line  (rsp.data),
      .in_req   (rsp_request),
      .out_valid(dec_valid),
      .out_ctx  (dec_ctx),
      .out_half (dec_half),
      .out_line (dec_line),
      .out_dec  (dec_fields)
  );

  tg_unpack_join u_join (
      .clk         (clk),
      .rst_n       (rst_n),
      .dec_valid   (dec_valid),
      .dec_ctx     (dec_ctx),
      .dec_half    (dec_half),
      .dec_line    (dec_line),
      .dec_fields  (dec_fields),
      .bypass_valid(rsp_valid && !to_decode),
      .bypass_rsp  (rsp),
      .out_valid   (out_valid),
      .out_rsp     (out_rsp),
      .out_decoded (unused_decoded),
      .out_fields  (out_dec),
      .held        (held)
  );

  // A local operation takes P0 only in a cycle in which the join passes no
  // response.
  assign busy = (rsp_valid && !to_decode) || dec_valid || (held != '0);

endmodule
