// ============================================================================
// tg_unpack_pick.sv : Block checks, block choice and line keys
// ============================================================================

module tg_unpack_pick
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                                             clk,
    input  logic         [PACK_BLOCKS-1:0][  PACK_SUM_W-1:0]                 last,
    input  logic         [PACK_BLOCKS-1:0][   PACK_SUBS-2:0][PACK_SUM_W-1:0] slot_key,
    input  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 first,
    input  pack_deltas_t [PACK_BLOCKS-1:0]                                   deltas,
    input  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0]                 count,
    input  logic         [            2:0]                                   blocks,
    input  logic                                                             bad_header,
    // The packed flag of the request is used ahead of the pipeline
    /* verilator lint_off UNUSEDSIGNAL */
    input  unpack_req_t                                                      req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [PACK_BLOCKS-1:0][       KEY_W-1:0]                 out_first,
    output pack_deltas_t [PACK_BLOCKS-1:0]                                   out_deltas,
    output logic         [   PACK_IDS-1:0][ PACK_BLOCKS-1:0]                 out_select,
    output unpack_t                                                          out_dec
);

  // ==========================================================================
  // Block checks
  // ==========================================================================
  logic [PACK_BLOCKS-1:0] named;
  logic [PACK_BLOCKS-1:0] reach;
  logic                   bad_key;
  logic                   bad_order;

  always_comb begin
    bad_key   = 1'b0;
    bad_order = 1'b0;
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      named[j] = 3'(j) < blocks;
      reach[j] = last[j] >= PACK_SUM_W'(req.target);
      if (named[j] && last[j][PACK_SUM_W-1:KEY_W] != '0) begin
        bad_key = 1'b1;
      end
      if (j > 0 && named[j] && PACK_SUM_W'(first[j]) <= last[j-1]) begin
        bad_order = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Block choice
  // ==========================================================================
  logic [1:0] lower;
  logic [1:0] final_block;
  logic [1:0] target_block;
  logic [1:0] block;

  assign lower       = req.lower_valid ? req.lower_block : 2'd0;
  assign final_block = 2'(blocks - 3'd1);

  always_comb begin
    target_block = final_block;
    for (int j = PACK_BLOCKS - 1; j >= 0; j--) begin
      if (named[j] && 2'(j) >= lower && reach[j]) begin
        target_block = 2'(j);
      end
    end
  end

  assign block = req.by_target ? target_block : lower;

  // ==========================================================================
  // Compare block choice, block4 build
  // ==========================================================================
  // A compare block is tested on its slot 3 key, or on the block's last key
  // when that slot lies past the count. Compare blocks past the count hold no
  // ID and are passed over.
  logic [PACK_BLOCKS-1:0][PACK_SUBS-1:0] sub_holds;
  logic [PACK_BLOCKS-1:0][PACK_SUBS-1:0] sub_reach;
  logic [            1:0]                sub_lower;
  logic [            1:0]                sub_final;
  logic [            1:0]                target_sub;
  logic [            1:0]                sub;

  always_comb begin
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      for (int c = 0; c < PACK_SUBS; c++) begin
        sub_holds[j][c] = PACK_COUNT_W'(4 * c) <= count[j];
        if (c < PACK_SUBS - 1 && PACK_COUNT_W'(4 * c + 3) <= count[j]) begin
          sub_reach[j][c] = slot_key[j][c] >= PACK_SUM_W'(req.target);
        end else begin
          sub_reach[j][c] = reach[j];
        end
      end
    end
  end

  assign sub_lower = (req.lower_valid && block == req.lower_block) ? req.lower_sub : 2'd0;
  assign sub_final = (count[block][PACK_COUNT_W-1:2] > sub_lower) ? count[block][PACK_COUNT_W-1:2] : sub_lower;

  always_comb begin
    target_sub = sub_final;
    for (int c = PACK_SUBS - 1; c >= 0; c--) begin
      if (sub_holds[block][c] && 2'(c) >= sub_lower && sub_reach[block][c]) begin
        target_sub = 2'(c);
      end
    end
  end

  always_comb begin
    if (BLOCK_IDS != 4) begin
      sub = 2'd0;
    end else if (req.by_target) begin
      sub = target_sub;
    end else begin
      sub = req.lower_valid ? req.lower_sub : 2'd0;
    end
  end

  // ==========================================================================
  // Line keys and the chosen block
  // ==========================================================================
  unpack_t dec;

  always_comb begin
    dec       = '0;
    dec.count = named[block] ? 5'(count[block]) + 5'd1 : 5'd0;
    for (int s = 0; s < PACK_IDS; s++) begin
      dec.valid[s] = 5'(s) < dec.count;
    end
    dec.line_first = first[0];
    dec.line_last  = last[final_block][KEY_W-1:0];
    dec.prev_last  = (block == 2'd0) ? '0 : last[block-2'd1][KEY_W-1:0];
    dec.block      = block;
    dec.sub        = sub;
    dec.blocks     = blocks;
    dec.last_block = block == final_block;
    dec.bad_header = bad_header;
    dec.bad_key    = bad_key;
    dec.bad_order  = bad_order;
  end

  always_ff @(posedge clk) begin
    out_first  <= first;
    out_deltas <= deltas;
    for (int k = 0; k < PACK_IDS; k++) begin
      out_select[k] <= PACK_BLOCKS'(1) << block;
    end
    out_dec <= dec;
  end

endmodule
