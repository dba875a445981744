// ============================================================================
// tg_unpack_chk.sv : Decode pipeline assertions, bound to tg_unpack
// ============================================================================

module tg_unpack_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic    [ CTX_W-1:0] in_ctx,
    input logic                 in_half,
    input logic                 out_valid,
    input logic    [ CTX_W-1:0] out_ctx,
    input logic                 out_half,
    input logic    [LINE_W-1:0] out_line,
    input unpack_t              out_dec
);

  // ==========================================================================
  // Latency and tags
  // ==========================================================================
  logic [UNPACK_STAGES-1:0]            shadow_valid;
  logic [UNPACK_STAGES-1:0][CTX_W-1:0] shadow_ctx;
  logic [UNPACK_STAGES-1:0]            shadow_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[UNPACK_STAGES-2:0], in_valid};
    end
    shadow_ctx  <= {shadow_ctx[UNPACK_STAGES-2:0], in_ctx};
    shadow_half <= {shadow_half[UNPACK_STAGES-2:0], in_half};
  end

  a_unpack_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(in_valid) && !$isunknown(out_valid));

  a_unpack_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_unpack_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == shadow_valid[UNPACK_STAGES-1]);

  a_unpack_tags :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid |-> out_ctx == shadow_ctx[UNPACK_STAGES-1] && out_half == shadow_half[UNPACK_STAGES-1]
  );

  // ==========================================================================
  // Fields of a decodable line
  // ==========================================================================
  logic                decodable;
  logic                ordered;
  logic [PACK_IDS-1:0] count_mask;
  logic                image_clear;
  logic                keys_rise;

  assign decodable = out_valid && !out_dec.bad_header;
  assign ordered   = decodable && !out_dec.bad_key && !out_dec.bad_order;

  always_comb begin
    image_clear = 1'b1;
    keys_rise   = 1'b1;
    for (int s = 0; s < PACK_IDS; s++) begin
      count_mask[s] = 5'(s) < out_dec.count;
      if (!count_mask[s] && out_line[KEY_W*s+:KEY_W] != '0) begin
        image_clear = 1'b0;
      end
      if (s > 0 && count_mask[s] && out_line[KEY_W*s+:KEY_W] <= out_line[KEY_W*(s-1)+:KEY_W]) begin
        keys_rise = 1'b0;
      end
    end
  end

  a_unpack_blocks :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    decodable |-> out_dec.blocks >= 3'd1 && out_dec.blocks <= 3'(PACK_BLOCKS)
  );

  a_unpack_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    decodable |-> out_dec.count <= 5'(PACK_IDS)
                  && ((out_dec.count != '0) == (3'(out_dec.block) < out_dec.blocks))
                  && out_dec.valid == count_mask
                  && out_dec.last_block == (3'(out_dec.block) == out_dec.blocks - 3'd1)
  );

  a_unpack_image :
  assert property (@(posedge clk) disable iff (!rst_n) decodable |-> image_clear);

  a_unpack_sub :
  assert property (@(posedge clk) disable iff (!rst_n) decodable && BLOCK_IDS != 4 |-> out_dec.sub == '0);

  // Keys of a block rise by construction once no key overflows
  a_unpack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) decodable && !out_dec.bad_key |-> keys_rise);

  a_unpack_line_keys :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ordered |-> out_dec.line_first <= out_dec.line_last
                && (out_dec.block == '0 || out_dec.count == '0
                    || out_dec.prev_last < out_line[KEY_W-1:0])
                && (out_dec.count == '0 || out_line[KEY_W-1:0] >= out_dec.line_first)
  );

endmodule
