// ============================================================================
// tg_isect.sv : All-pairs compare of a candidate and a list block
// ============================================================================

module tg_isect
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  isect_in_t               in,
    input  logic       [LINE_W-1:0] line,
    input  unpack_t                 dec,
    output logic                    out_valid,
    output isect_out_t              out
);

  // ==========================================================================
  // Stage 1: block extract, valid positions, equality array
  // ==========================================================================
  block_t              keys;
  logic   [ POS_W-1:0] last_pos;
  logic   [ BLK_W-1:0] last_block;
  logic   [SLOT_W-1:0] end_slot;
  logic   [ BLK_W-1:0] from_block;
  logic   [SLOT_W-1:0] from_slot;
  logic                at_end;
  logic                here;
  logic                holds_last;
  logic   [SLOT_W-1:0] last_slot;
  logic   [       4:0] count_last;

  // A packed block is cut from the decoded image, and its list ends at the
  // last ID of the last block of the list's last line.
  always_comb begin
    keys       = line_block(line, in.is_packed ? dec.sub[SUB_W-1:0] : in.block[SUB_W-1:0]);
    last_pos   = in.end_pos - POS_W'(1);
    last_block = in.is_packed ? BLK_W'(last_pos[POS_W-1:6]) : last_pos[POS_W-1:SLOT_W];
    end_slot   = last_pos[SLOT_W-1:0];
    from_block = in.is_packed ? BLK_W'(in.from_pos[POS_W-1:6]) : in.from_pos[POS_W-1:SLOT_W];
    from_slot  = in.from_pos[SLOT_W-1:0];
    count_last = dec.count - 5'd1;
    holds_last = (BLOCK_IDS == PACK_IDS) || (2'(count_last >> 2) == dec.sub);
    here       = (in.block == from_block) && (!in.is_packed || ((dec.block == in.from_pos[5:4])
              && ((BLOCK_IDS == PACK_IDS) || (dec.sub == in.from_pos[3:2]))));
    at_end     = (in.block == last_block) && (!in.is_packed || (dec.last_block && holds_last));
    last_slot  = at_end ? end_slot : SLOT_W'(BLOCK_IDS - 1);
    if (in.is_packed) last_slot = holds_last ? count_last[SLOT_W-1:0] : SLOT_W'(BLOCK_IDS - 1);
  end

  logic                                  s1_valid;
  block_t                                s1_keys;
  block_t                                s1_cand;
  logic   [BLOCK_IDS-1:0]                s1_unres;
  logic   [BLOCK_IDS-1:0]                s1_list_valid;
  logic   [BLOCK_IDS-1:0][BLOCK_IDS-1:0] s1_equal;
  logic                                  s1_end;
  logic   [   SLOT_W-1:0]                s1_last_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_keys      <= keys;
    s1_cand      <= in.cand;
    s1_unres     <= in.unres;
    s1_end       <= at_end;
    s1_last_slot <= last_slot;
    for (int j = 0; j < BLOCK_IDS; j++) begin
      s1_list_valid[j] <= (in.is_packed ? dec.valid[(BLOCK_IDS*int'(dec.sub)+j)&(PACK_IDS-1)]
                                        : (!at_end || (SLOT_W'(j) <= end_slot)))
                       && (!here || (SLOT_W'(j) >= from_slot));
    end
    for (int i = 0; i < BLOCK_IDS; i++) begin
      for (int j = 0; j < BLOCK_IDS; j++) begin
        s1_equal[i][j] <= (in.cand[i] == keys[j]);
      end
    end
  end

  // The line keys and checks of a decoded line are used elsewhere.
  logic unused_dec;

  assign unused_dec = ^{dec.line_first, dec.line_last, dec.prev_last, dec.blocks, dec.bad_header,
                        dec.bad_key, dec.bad_order};

  // ==========================================================================
  // Stage 2: match reduction, last key
  // ==========================================================================
  logic                   s2_valid;
  block_t                 s2_cand;
  logic   [BLOCK_IDS-1:0] s2_unres;
  logic   [BLOCK_IDS-1:0] s2_match;
  logic                   s2_end;
  logic   [    KEY_W-1:0] s2_last_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_cand     <= s1_cand;
    s2_unres    <= s1_unres;
    s2_end      <= s1_end;
    s2_last_key <= s1_keys[s1_last_slot];
    for (int i = 0; i < BLOCK_IDS; i++) begin
      s2_match[i] <= s1_unres[i] && |(s1_equal[i] & s1_list_valid);
    end
  end

  // ==========================================================================
  // Stage 3: resolution and next seek key
  // ==========================================================================
  logic [BLOCK_IDS-1:0] resolved;
  logic [BLOCK_IDS-1:0] open;
  logic [    KEY_W-1:0] next_key;

  always_comb begin
    for (int i = 0; i < BLOCK_IDS; i++) begin
      resolved[i] = s2_unres[i] && (s2_end || (s2_cand[i] <= s2_last_key));
    end
    open     = s2_unres & ~resolved;
    next_key = '0;
    for (int i = BLOCK_IDS - 1; i >= 0; i--) begin
      if (open[i]) next_key = s2_cand[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out.match      <= s2_match;
    out.resolved   <= resolved;
    out.next_valid <= |open;
    out.next_key   <= next_key;
    out.list_end   <= s2_end;
    out.last_key   <= s2_last_key;
  end

endmodule
