// ============================================================================
// tg_unpack_join.sv : Join of decoded and bypassing responses at P0
// ============================================================================

module tg_unpack_join
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Decoded lines from tg_unpack
    input  logic                       dec_valid,
    input  logic      [     CTX_W-1:0] dec_ctx,
    input  logic                       dec_half,
    input  logic      [    LINE_W-1:0] dec_line,
    input  unpack_t                    dec_fields,
    // Responses that bypass the decoder
    input  logic                       bypass_valid,
    input  line_rsp_t                  bypass_rsp,
    // Towards P0
    output logic                       out_valid,
    output line_rsp_t                  out_rsp,
    output logic                       out_decoded,
    output unpack_t                    out_fields,
    output logic      [JOIN_CNT_W-1:0] held
);

  // ==========================================================================
  // Held bypassing responses
  // ==========================================================================
  // A decoded line always passes. A bypassing response that meets one, or
  // finds older ones held, waits in a ring of UNPACK_STAGES entries, which a
  // window of W cycles with at most W + UNPACK_STAGES responses never fills.
  localparam int DEPTH = UNPACK_STAGES;
  localparam int PTR_W = $clog2(DEPTH);

  // Nine responses in flops, kept as a vector so that synthesis does not
  // take the ring for a RAM
  line_rsp_t [DEPTH-1:0] ring;
  logic      [PTR_W-1:0] head;
  logic      [PTR_W-1:0] tail;
  logic                  push;
  logic                  pop;
  logic                  through;

  assign through = bypass_valid && !dec_valid && held == '0;
  assign push    = bypass_valid && !through;
  assign pop     = !dec_valid && held != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + PTR_W'(1);
      end
      if (pop) begin
        head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + PTR_W'(1);
      end
      held <= held + JOIN_CNT_W'(push) - JOIN_CNT_W'(pop);
    end
  end

  // Entries are selected by compare with constant indices, so no index of
  // the four-bit pointers can reach past the nine entries.
  line_rsp_t held_rsp;

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && (tail == PTR_W'(i))) ring[i] <= bypass_rsp;
    end
  end

  always_comb begin
    held_rsp = ring[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (head == PTR_W'(i)) held_rsp = ring[i];
    end
  end

  // ==========================================================================
  // Output choice
  // ==========================================================================
  always_comb begin
    out_valid   = dec_valid || pop || through;
    out_decoded = dec_valid;
    out_fields  = dec_fields;
    if (dec_valid) begin
      out_rsp.tag    = {dec_ctx, dec_half};
      out_rsp.status = RSP_OK;
      out_rsp.data   = dec_line;
    end else if (pop) begin
      out_rsp = held_rsp;
    end else begin
      out_rsp = bypass_rsp;
    end
  end

endmodule
