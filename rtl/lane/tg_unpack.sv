// ============================================================================
// tg_unpack.sv : Decode pipeline of packed lines
// ============================================================================

module tg_unpack
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic        [ CTX_W-1:0] in_ctx,
    input  logic                     in_half,
    input  logic        [LINE_W-1:0] in_line,
    input  unpack_req_t              in_req,
    output logic                     out_valid,
    output logic        [ CTX_W-1:0] out_ctx,
    output logic                     out_half,
    output logic        [LINE_W-1:0] out_line,
    output unpack_t                  out_dec
);

  // The request is used by the block choice of D7, after six registers
  localparam int REQ_STAGES = 6;

  // ==========================================================================
  // Valid and tag registers
  // ==========================================================================
  logic        [UNPACK_STAGES-1:0]            stage_valid;
  logic        [UNPACK_STAGES-1:0][CTX_W-1:0] stage_ctx;
  logic        [UNPACK_STAGES-1:0]            stage_half;
  unpack_req_t [   REQ_STAGES-1:0]            stage_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[UNPACK_STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_ctx  <= {stage_ctx[UNPACK_STAGES-2:0], in_ctx};
    stage_half <= {stage_half[UNPACK_STAGES-2:0], in_half};
    stage_req  <= {stage_req[REQ_STAGES-2:0], in_req};
  end

  // Held low in the first cycle of a reset as well, before the edge that
  // clears the valid flops, so no line leaves while the lane is in reset
  assign out_valid = rst_n && stage_valid[UNPACK_STAGES-1];
  assign out_ctx   = stage_ctx[UNPACK_STAGES-1];
  assign out_half  = stage_half[UNPACK_STAGES-1];

  // ==========================================================================
  // D1 and D2
  // ==========================================================================
  logic [     LINE_W-1:0]                    head_line;
  logic [            2:0]                    head_blocks;
  logic [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] head_count;
  logic [PACK_BLOCKS-1:0][ PACK_WIDTH_W-1:0] head_width;
  logic [PACK_BLOCKS-1:0][PACK_OFFSET_W-1:0] head_ends;
  logic                                      head_bad;

  tg_unpack_head u_head (
      .clk       (clk),
      .in_line   (in_line),
      .line      (head_line),
      .blocks    (head_blocks),
      .count     (head_count),
      .width     (head_width),
      .ends      (head_ends),
      .bad_header(head_bad)
  );

  // ==========================================================================
  // D3 and D4
  // ==========================================================================
  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0] field_first;
  pack_deltas_t [PACK_BLOCKS-1:0]                   field_deltas;
  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0] field_count;
  logic         [            2:0]                   field_blocks;
  logic                                             field_bad;

  tg_unpack_fields u_fields (
      .clk           (clk),
      .line          (head_line),
      .blocks        (head_blocks),
      .count         (head_count),
      .width         (head_width),
      .ends          (head_ends),
      .bad_header    (head_bad),
      .out_first     (field_first),
      .out_deltas    (field_deltas),
      .out_count     (field_count),
      .out_blocks    (field_blocks),
      .out_bad_header(field_bad)
  );

  // ==========================================================================
  // D5 and D6
  // ==========================================================================
  logic         [PACK_BLOCKS-1:0][  PACK_SUM_W-1:0]                 sum_last;
  logic         [PACK_BLOCKS-1:0][   PACK_SUBS-2:0][PACK_SUM_W-1:0] sum_slot_key;
  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 sum_first;
  pack_deltas_t [PACK_BLOCKS-1:0]                                   sum_deltas;
  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0]                 sum_count;
  logic         [            2:0]                                   sum_blocks;
  logic                                                             sum_bad;

  tg_unpack_sum u_sum (
      .clk           (clk),
      .first         (field_first),
      .deltas        (field_deltas),
      .count         (field_count),
      .blocks        (field_blocks),
      .bad_header    (field_bad),
      .out_last      (sum_last),
      .out_slot_key  (sum_slot_key),
      .out_first     (sum_first),
      .out_deltas    (sum_deltas),
      .out_count     (sum_count),
      .out_blocks    (sum_blocks),
      .out_bad_header(sum_bad)
  );

  // ==========================================================================
  // D7
  // ==========================================================================
  logic         [PACK_BLOCKS-1:0][      KEY_W-1:0] pick_first;
  pack_deltas_t [PACK_BLOCKS-1:0]                  pick_deltas;
  logic         [   PACK_IDS-1:0][PACK_BLOCKS-1:0] pick_select;
  unpack_t                                         pick_dec;

  tg_unpack_pick u_pick (
      .clk       (clk),
      .last      (sum_last),
      .slot_key  (sum_slot_key),
      .first     (sum_first),
      .deltas    (sum_deltas),
      .count     (sum_count),
      .blocks    (sum_blocks),
      .bad_header(sum_bad),
      .req       (stage_req[REQ_STAGES-1]),
      .out_first (pick_first),
      .out_deltas(pick_deltas),
      .out_select(pick_select),
      .out_dec   (pick_dec)
  );

  // ==========================================================================
  // D8 and D9
  // ==========================================================================
  tg_unpack_keys u_keys (
      .clk     (clk),
      .first   (pick_first),
      .deltas  (pick_deltas),
      .select  (pick_select),
      .dec     (pick_dec),
      .out_line(out_line),
      .out_dec (out_dec)
  );

endmodule
