// ============================================================================
// tg_unpack_keys.sv : Prefix sum of the chosen block and its image
// ============================================================================

module tg_unpack_keys
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                            clk,
    input  logic         [PACK_BLOCKS-1:0][      KEY_W-1:0] first,
    input  pack_deltas_t [PACK_BLOCKS-1:0]                  deltas,
    input  logic         [   PACK_IDS-1:0][PACK_BLOCKS-1:0] select,
    input  unpack_t                                         dec,
    output logic         [     LINE_W-1:0]                  out_line,
    output unpack_t                                         out_dec
);

  // ==========================================================================
  // D8: chosen block and its keys as carry-save pairs
  // ==========================================================================
  logic         [KEY_W-1:0] block_first;
  pack_deltas_t             block_deltas;

  // Each word of the block takes its own copy of the one-hot select, which
  // keeps the fan-out of a select flop to one word's AND-OR gates.
  always_comb begin
    block_first  = '0;
    block_deltas = '0;
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      block_first = block_first | ({KEY_W{select[0][j]}} & first[j]);
      for (int k = 1; k < PACK_IDS; k++) begin
        block_deltas[k] = block_deltas[k] | ({KEY_W{select[k][j]}} & deltas[j][k]);
      end
    end
  end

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

  // Slots past the count are cleared here, which leaves D9 a bare add
  always_ff @(posedge clk) begin
    for (int s = 0; s < PACK_IDS; s++) begin
      d8_sum[s]   <= dec.valid[s] ? key_sum[s] : '0;
      d8_carry[s] <= dec.valid[s] ? key_carry[s] : '0;
    end
    d8_dec <= dec;
  end

  // ==========================================================================
  // D9: keys
  // ==========================================================================
  logic [PACK_IDS-1:0][KEY_W-1:0] key;
  logic [  LINE_W-1:0]            image;

  always_comb begin
    for (int s = 0; s < PACK_IDS; s++) begin
      key[s]                = d8_sum[s] + d8_carry[s];
      image[KEY_W*s+:KEY_W] = key[s];
    end
  end

  always_ff @(posedge clk) begin
    out_line <= image;
    out_dec  <= d8_dec;
  end

endmodule
