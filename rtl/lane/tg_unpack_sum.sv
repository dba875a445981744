// ============================================================================
// tg_unpack_sum.sv : Last key of every block by adder trees
// ============================================================================

module tg_unpack_sum
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                                             clk,
    input  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 first,
    input  pack_deltas_t [PACK_BLOCKS-1:0]                                   deltas,
    input  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0]                 count,
    input  logic         [            2:0]                                   blocks,
    input  logic                                                             bad_header,
    output logic         [PACK_BLOCKS-1:0][  PACK_SUM_W-1:0]                 out_last,
    output logic         [PACK_BLOCKS-1:0][   PACK_SUBS-2:0][PACK_SUM_W-1:0] out_slot_key,
    output logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 out_first,
    output pack_deltas_t [PACK_BLOCKS-1:0]                                   out_deltas,
    output logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0]                 out_count,
    output logic         [            2:0]                                   out_blocks,
    output logic                                                             out_bad_header
);

  localparam int TREE_OPERANDS = PACK_IDS + 1;

  // ==========================================================================
  // D5: block sums to carry-save pairs
  // ==========================================================================
  // The last key is the first key plus every delta plus n - 1. The deltas
  // past the count are zero, so the count field is the only extra operand.
  logic [PACK_BLOCKS-1:0][PACK_SUM_W-1:0] last_sum;
  logic [PACK_BLOCKS-1:0][PACK_SUM_W-1:0] last_carry;
  logic [PACK_BLOCKS-1:0][PACK_SUBS-2:0][PACK_SUM_W-1:0] slot_sum;
  logic [PACK_BLOCKS-1:0][PACK_SUBS-2:0][PACK_SUM_W-1:0] slot_carry;

  for (genvar j = 0; j < PACK_BLOCKS; j++) begin : g_block
    logic [TREE_OPERANDS-1:0][PACK_SUM_W-1:0] operand;

    always_comb begin
      operand[0] = PACK_SUM_W'(first[j]);
      for (int i = 1; i < PACK_IDS; i++) begin
        operand[i] = PACK_SUM_W'(deltas[j][i]);
      end
      operand[PACK_IDS] = PACK_SUM_W'(count[j]);
    end

    tg_unpack_csa #(
        .OPERANDS(TREE_OPERANDS),
        .WIDTH   (PACK_SUM_W)
    ) u_tree (
        .operand(operand),
        .sum    (last_sum[j]),
        .carry  (last_carry[j])
    );

    // Keys of slots 3, 7 and 11 for the compare block choice of the block4 build
    for (genvar c = 0; c < PACK_SUBS - 1; c++) begin : g_slot
      localparam int SLOT = 4 * c + 3;

      if (BLOCK_IDS == 4) begin : g_tree
        logic [SLOT+1:0][PACK_SUM_W-1:0] slot_operand;

        always_comb begin
          slot_operand[0] = PACK_SUM_W'(first[j]);
          for (int i = 1; i <= SLOT; i++) begin
            slot_operand[i] = PACK_SUM_W'(deltas[j][i]);
          end
          slot_operand[SLOT+1] = PACK_SUM_W'(SLOT);
        end

        tg_unpack_csa #(
            .OPERANDS(SLOT + 2),
            .WIDTH   (PACK_SUM_W)
        ) u_tree (
            .operand(slot_operand),
            .sum    (slot_sum[j][c]),
            .carry  (slot_carry[j][c])
        );
      end else begin : g_none
        assign slot_sum[j][c]   = '0;
        assign slot_carry[j][c] = '0;
      end
    end
  end

  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 d5_first;
  pack_deltas_t [PACK_BLOCKS-1:0]                                   d5_deltas;
  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0]                 d5_count;
  logic         [            2:0]                                   d5_blocks;
  logic                                                             d5_bad;
  logic         [PACK_BLOCKS-1:0][  PACK_SUM_W-1:0]                 d5_last_sum;
  logic         [PACK_BLOCKS-1:0][  PACK_SUM_W-1:0]                 d5_last_carry;
  logic         [PACK_BLOCKS-1:0][   PACK_SUBS-2:0][PACK_SUM_W-1:0] d5_slot_sum;
  logic         [PACK_BLOCKS-1:0][   PACK_SUBS-2:0][PACK_SUM_W-1:0] d5_slot_carry;

  always_ff @(posedge clk) begin
    d5_first      <= first;
    d5_deltas     <= deltas;
    d5_count      <= count;
    d5_blocks     <= blocks;
    d5_bad        <= bad_header;
    d5_last_sum   <= last_sum;
    d5_last_carry <= last_carry;
    d5_slot_sum   <= slot_sum;
    d5_slot_carry <= slot_carry;
  end

  // ==========================================================================
  // D6: final adds
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      out_last[j] <= d5_last_sum[j] + d5_last_carry[j];
      for (int c = 0; c < PACK_SUBS - 1; c++) begin
        out_slot_key[j][c] <= d5_slot_sum[j][c] + d5_slot_carry[j][c];
      end
    end
    out_first      <= d5_first;
    out_deltas     <= d5_deltas;
    out_count      <= d5_count;
    out_blocks     <= d5_blocks;
    out_bad_header <= d5_bad;
  end

endmodule
