// ============================================================================
// tg_unpack_keys.sv : Prefix sum of the chosen block and its image
// ============================================================================

module tg_unpack_keys
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                      clk,
    input  logic         [PACK_BLOCKS-1:0][KEY_W-1:0] first,
    input  pack_deltas_t [PACK_BLOCKS-1:0]            deltas,
    input  unpack_t                                   dec,
    output logic         [     LINE_W-1:0]            out_line,
    output unpack_t                                   out_dec
);

  // ==========================================================================
  // D8: chosen block and its keys as carry-save pairs
  // ==========================================================================
  logic         [KEY_W-1:0] block_first;
  pack_deltas_t             block_deltas;

  assign block_first  = first[dec.block];
  assign block_deltas = deltas[dec.block];

  // Key i is the first key plus deltas 1 to i plus i. Only its low 32 bits
  // are handed on, so these trees are 32 bits wide and may wrap.
  logic [PACK_IDS-1:0][KEY_W-1:0] key_sum;
  logic [PACK_IDS-1:0][KEY_W-1:0] key_carry;

  assign key_sum[0]   = block_first;
  assign key_carry[0] = '0;

  for (genvar i = 1; i < PACK_IDS; i++) begin : g_key
    logic [i+1:0][KEY_W-1:0] operand;

    always_comb begin
      operand[0] = block_first;
      for (int k = 1; k <= i; k++) begin
        operand[k] = block_deltas[k];
      end
      operand[i+1] = KEY_W'(i);
    end

    tg_unpack_csa #(
        .OPERANDS(i + 2),
        .WIDTH   (KEY_W)
    ) u_tree (
        .operand(operand),
        .sum    (key_sum[i]),
        .carry  (key_carry[i])
    );
  end

  logic    [PACK_IDS-1:0][KEY_W-1:0] d8_sum;
  logic    [PACK_IDS-1:0][KEY_W-1:0] d8_carry;
  unpack_t                           d8_dec;

  always_ff @(posedge clk) begin
    d8_sum   <= key_sum;
    d8_carry <= key_carry;
    d8_dec   <= dec;
  end

  // ==========================================================================
  // D9: keys, cut to 32 bits, zero past the count
  // ==========================================================================
  logic [PACK_IDS-1:0][KEY_W-1:0] key;
  logic [  LINE_W-1:0]            image;

  always_comb begin
    for (int s = 0; s < PACK_IDS; s++) begin
      key[s]                = d8_sum[s] + d8_carry[s];
      image[KEY_W*s+:KEY_W] = d8_dec.valid[s] ? key[s] : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_line <= image;
    out_dec  <= d8_dec;
  end

endmodule
