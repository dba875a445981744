// ============================================================================
// tg_seek.sv : One galloping seek step over one or two blocks
// ============================================================================

module tg_seek
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  seek_in_t               in,
    input  logic      [LINE_W-1:0] line_a,
    input  logic      [LINE_W-1:0] line_b,
    input  unpack_t                dec_a,
    input  unpack_t                dec_b,
    output logic                   out_valid,
    output seek_out_t              out
);

  // A stride beyond the block index width sets every bit. The room test
  // clips every such probe to the last block.
  function automatic logic [BLK_W-1:0] pow2(input int unsigned exponent);
    logic [BLK_W-1:0] value;
    value = '1;
    if (exponent < BLK_W) begin
      value           = '0;
      value[exponent] = 1'b1;
    end
    return value;
  endfunction

  // A gallop probe origin + 2^k lies below the last block exactly when the
  // room above the origin exceeds 2^k. That test is a masked OR of the room
  // rather than a 37-bit compare, and a probe at or past the last block (or
  // one whose stride saturates) is clipped to it.
  function automatic logic exceeds_pow2(input logic [BLK_W-1:0] value, input int unsigned exponent);
    logic above;
    logic at;
    logic under;
    above = 1'b0;
    at    = 1'b0;
    under = 1'b0;
    for (int i = 0; i < BLK_W; i++) begin
      if (i > exponent) above = above | value[i];
      else if (i == exponent) at = value[i];
      else under = under | value[i];
    end
    return above || (at && under);
  endfunction

  // Every sum on block indices is formed in two halves. Stage 1 adds the
  // lower halves with their carry out and the upper halves without a carry
  // in, and stage 2 adds that carry, so no 36-bit carry chain lies in
  // either stage.
  localparam int LOW_W = BLK_W / 2;
  localparam int HIGH_W = BLK_W - LOW_W;

  typedef struct packed {
    logic [HIGH_W:0]  high;
    logic [LOW_W+1:0] low;
  } part_t;

  function automatic part_t part_sum(input logic [BLK_W-1:0] first, input logic [BLK_W-1:0] second,
                                     input logic [BLK_W-1:0] third, input logic [1:0] carry);
    part_t part;
    part.high = (HIGH_W + 1)'(first[BLK_W-1:LOW_W]) + (HIGH_W + 1)'(second[BLK_W-1:LOW_W])
        + (HIGH_W + 1)'(third[BLK_W-1:LOW_W]);
    part.low = (LOW_W + 2)'(first[LOW_W-1:0]) + (LOW_W + 2)'(second[LOW_W-1:0])
        + (LOW_W + 2)'(third[LOW_W-1:0]) + (LOW_W + 2)'(carry);
    return part;
  endfunction

  function automatic logic [BLK_W:0] whole_sum(input part_t part);
    return {part.high + (HIGH_W + 1)'(part.low[LOW_W+1:LOW_W]), part.low[LOW_W-1:0]};
  endfunction

  // Position of a slot in a block (plain) or in a decoded block of a line
  // (packed, line x 64 + block x 16 + slot)
  function automatic logic [POS_W-1:0] slot_pos(input logic is_packed, input logic [BLK_W-1:0] index,
                                                input logic [1:0] block, input logic [1:0] sub,
                                                input logic [SLOT_W-1:0] slot);
    logic [POS_W-1:0] pos;
    pos = {index, slot};
    if (is_packed) begin
      pos      = {index[POS_W-7:0], 6'd0};
      pos[5:4] = block;
      if (BLOCK_IDS < PACK_IDS) pos[3:2] = sub;
      pos[SLOT_W-1:0] = slot;
    end
    return pos;
  endfunction

  // Valid slots of the compare block that a decoded line hands on
  function automatic logic [BLOCK_IDS-1:0] packed_valid(input logic [PACK_IDS-1:0] valid,
                                                        input logic [1:0] sub);
    return BLOCK_IDS'(valid >> (BLOCK_IDS * int'(sub) & (PACK_IDS - 1)));
  endfunction

  // Key before the first slot of the compare block: the slot before it in the
  // image where BLOCK_IDS = 4, else the last key of the block before
  function automatic logic [KEY_W-1:0] packed_before(input logic [LINE_W-1:0] line,
                                                     input logic [KEY_W-1:0] prev_last,
                                                     input logic [1:0] sub);
    logic [KEY_W-1:0] key;
    key = prev_last;
    if ((BLOCK_IDS < PACK_IDS) && (sub != '0)) begin
      key = line[KEY_W*((BLOCK_IDS*int'(sub)-1)&(PACK_IDS-1))+:KEY_W];
    end
    return key;
  endfunction

  // The slots of a decoded compare block below from_pos are not valid when it
  // is the compare block of from_pos
  function automatic logic [BLOCK_IDS-1:0] packed_here(input logic [BLK_W-1:0] index,
                                                       input logic [1:0] block,
                                                       input logic [1:0] sub,
                                                       input logic [POS_W-1:0] from_pos);
    logic                 here;
    logic [BLOCK_IDS-1:0] keep;
    here = (index == BLK_W'(from_pos[POS_W-1:6])) && (block == from_pos[5:4])
        && ((BLOCK_IDS == PACK_IDS) || (sub == from_pos[3:2]));
    for (int s = 0; s < BLOCK_IDS; s++) begin
      keep[s] = !here || (SLOT_W'(s) >= from_pos[SLOT_W-1:0]);
    end
    return keep;
  endfunction

  // ==========================================================================
  // Stage 1: key compares, last block, every probe and span of the step
  // ==========================================================================
  // Every add on block indices and positions starts here from the input
  // registers. The binary probes of both decide candidates are formed as
  // (W + X) / 2, which equals W + (X - W) / 2 because a decided block X
  // never lies below W.
  block_t              keys_a;
  block_t              keys_b;
  logic   [ POS_W-1:0] last_pos;
  logic   [ BLK_W-1:0] last_block;
  logic   [ BLK_W-1:0] end_index;
  logic   [SLOT_W-1:0] end_slot;
  logic   [SLOT_W-1:0] from_slot;
  logic   [ BLK_W-1:0] gallop_origin;
  logic   [STEP_W-1:0] gallop_step;
  logic   [ BLK_W-1:0] gallop_far_a;
  logic   [ BLK_W-1:0] gallop_far_b;
  logic   [ BLK_W-1:0] low_offset;
  logic   [ BLK_W-1:0] quarter_span;
  logic                end_carry;

  always_comb begin
    keys_a        = line_block(line_a, in.is_packed ? dec_a.sub[SUB_W-1:0]
                                                    : in.state.probe_a[SUB_W-1:0]);
    keys_b        = line_block(line_b, in.is_packed ? dec_b.sub[SUB_W-1:0]
                                                    : in.state.probe_b[SUB_W-1:0]);
    last_pos      = in.end_pos - POS_W'(1);
    last_block    = in.is_packed ? BLK_W'(last_pos[POS_W-1:6]) : last_pos[POS_W-1:SLOT_W];
    end_index     = in.is_packed ? BLK_W'(in.end_pos[POS_W-1:6]) : in.end_pos[POS_W-1:SLOT_W];
    end_slot      = last_pos[SLOT_W-1:0];
    from_slot     = in.from_pos[SLOT_W-1:0];
    gallop_origin = (in.state.phase == SEEK_CHECK) ? in.state.probe_a : in.state.origin;
    gallop_step   = (in.state.phase == SEEK_CHECK) ? '0 : in.state.step + STEP_W'(1);
    gallop_far_a  = (in.state.phase == SEEK_CHECK) ? pow2(0) : pow2(2 * int'(in.state.step) + 2);
    gallop_far_b  = (in.state.phase == SEEK_CHECK) ? pow2(1) : pow2(2 * int'(in.state.step) + 3);
    low_offset    = (in.state.step == '0) ? '0 : pow2(2 * int'(in.state.step) - 1);
    quarter_span  = in.state.span >> 2;
    end_carry     = in.is_packed ? (in.end_pos[5:0] != '0) : (in.end_pos[SLOT_W-1:0] != '0);
  end

  logic                        s1_valid;
  seek_state_t                 s1_state;
  logic        [    POS_W-1:0] s1_end_pos;
  logic        [    POS_W-1:0] s1_from_pos;
  logic                        s1_packed;
  logic        [BLOCK_IDS-1:0] s1_pvalid_a;
  logic        [BLOCK_IDS-1:0] s1_pvalid_b;
  logic        [          1:0] s1_block_a;
  logic        [          1:0] s1_block_b;
  logic        [          1:0] s1_sub_a;
  logic        [          1:0] s1_sub_b;
  logic                        s1_head_a;
  logic                        s1_head_b;
  logic        [    KEY_W-1:0] s1_before_a;
  logic        [    KEY_W-1:0] s1_before_b;
  block_t                      s1_keys_a;
  block_t                      s1_keys_b;
  logic        [BLOCK_IDS-1:0] s1_ge_a;
  logic        [BLOCK_IDS-1:0] s1_ge_b;
  logic        [    BLK_W-1:0] s1_last_block;
  logic        [   SLOT_W-1:0] s1_end_slot;
  logic        [   SLOT_W-1:0] s1_from_slot;
  logic        [   STEP_W-1:0] s1_next_step;
  logic        [    BLK_W-1:0] s1_next_origin;
  part_t                       s1_next_a;
  part_t                       s1_next_b;
  part_t                       s1_room;
  part_t                       s1_low_a;
  part_t                       s1_span_a;
  part_t                       s1_span_b;
  part_t                       s1_split_a;
  part_t                       s1_split_b;
  logic        [    BLK_W-1:0] s1_half;
  part_t                       s1_rest;
  part_t                       s1_up_lo;
  part_t                       s1_up_probe;
  part_t                       s1_mid_lo;
  part_t                       s1_mid_probe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_state       <= in.state;
    s1_end_pos     <= in.end_pos;
    s1_from_pos    <= in.from_pos;
    s1_packed      <= in.is_packed;
    s1_pvalid_a    <= packed_valid(dec_a.valid, dec_a.sub)
                    & packed_here(in.state.probe_a, dec_a.block, dec_a.sub, in.from_pos);
    s1_pvalid_b    <= packed_valid(dec_b.valid, dec_b.sub)
                    & packed_here(in.state.probe_b, dec_b.block, dec_b.sub, in.from_pos);
    s1_block_a     <= dec_a.block;
    s1_block_b     <= dec_b.block;
    s1_sub_a       <= dec_a.sub;
    s1_sub_b       <= dec_b.sub;
    s1_head_a      <= (dec_a.block == '0) && (dec_a.sub == '0);
    s1_head_b      <= (dec_b.block == '0) && (dec_b.sub == '0);
    s1_before_a    <= packed_before(line_a, dec_a.prev_last, dec_a.sub);
    s1_before_b    <= packed_before(line_b, dec_b.prev_last, dec_b.sub);
    s1_keys_a      <= keys_a;
    s1_keys_b      <= keys_b;
    s1_last_block  <= last_block;
    s1_end_slot    <= end_slot;
    s1_from_slot   <= from_slot;
    s1_next_step   <= gallop_step;
    s1_next_origin <= gallop_origin;

    // Next gallop probes before clipping, and the distance from their origin
    // to the last block. The distance takes the last block's borrow as a
    // carry in, so the subtract of end_pos is not in series with it.
    s1_next_a      <= part_sum(gallop_origin, gallop_far_a, '0, 2'd0);
    s1_next_b      <= part_sum(gallop_origin, gallop_far_b, '0, 2'd0);
    s1_room        <= part_sum(end_index, ~gallop_origin, '0, {1'b0, end_carry});

    // Decide on probe_a above W = origin + low_offset, or on probe_b above
    // W = probe_a
    s1_low_a       <= part_sum(in.state.origin, low_offset, '0, 2'd0);
    s1_span_a      <= part_sum(in.state.probe_a, ~in.state.origin, ~low_offset, 2'd2);
    s1_split_a     <= part_sum(in.state.origin, in.state.probe_a, low_offset, 2'd0);
    s1_span_b      <= part_sum(in.state.probe_b, ~in.state.probe_a, '0, 2'd1);
    s1_split_b     <= part_sum(in.state.probe_a, in.state.probe_b, '0, 2'd0);

    // Binary narrowing. The upper probe lo + floor(floor(span/2)/2) is
    // lo + floor(span/4), and the lower one probe_a + floor(ceil(span/2)/2)
    // is probe_a + floor((span + 1)/4).
    s1_half        <= in.state.span >> 1;
    s1_rest        <= part_sum(in.state.span >> 1, '0, '0, {1'b0, in.state.span[0]});
    s1_up_lo       <= part_sum(in.state.lo, '0, '0, 2'd1);
    s1_up_probe    <= part_sum(in.state.lo, quarter_span, '0, 2'd0);
    s1_mid_lo      <= part_sum(in.state.probe_a, '0, '0, 2'd1);
    s1_mid_probe   <= part_sum(in.state.probe_a, quarter_span, '0, {1'b0, &in.state.span[1:0]});

    for (int i = 0; i < BLOCK_IDS; i++) begin
      s1_ge_a[i] <= ({1'b0, keys_a[i]} >= in.target);
      s1_ge_b[i] <= ({1'b0, keys_b[i]} >= in.target);
    end
  end

  // ==========================================================================
  // Stage 2: masks, priority encode, upper halves, clipped gallop probes
  // ==========================================================================
  // The last block is compared here, a stage after its subtract, so no
  // 40-bit compare sits behind the subtract.
  logic [BLOCK_IDS-1:0] ge_a;
  logic [BLOCK_IDS-1:0] ge_b;
  logic [BLOCK_IDS-1:0] valid_a;
  logic [BLOCK_IDS-1:0] valid_b;
  logic                 last_a;
  logic                 last_b;

  always_comb begin
    last_a = (s1_state.probe_a == s1_last_block);
    last_b = (s1_state.probe_b == s1_last_block);
    for (int i = 0; i < BLOCK_IDS; i++) begin
      valid_a[i] = (!last_a || (SLOT_W'(i) <= s1_end_slot))
                && ((s1_state.phase != SEEK_CHECK) || (SLOT_W'(i) >= s1_from_slot));
      valid_b[i] = !last_b || (SLOT_W'(i) <= s1_end_slot);
    end
    if (s1_packed) begin
      valid_a = s1_pvalid_a;
      valid_b = s1_pvalid_b;
    end
  end

  assign ge_a = s1_ge_a & valid_a;
  assign ge_b = s1_ge_b & valid_b;

  // First key at or above the target in each probed block
  logic                 found_a;
  logic                 found_b;
  logic [BLOCK_IDS-1:0] hot_a;
  logic [BLOCK_IDS-1:0] hot_b;
  logic [   SLOT_W-1:0] slot_a;
  logic [   SLOT_W-1:0] slot_b;
  logic                 unused_hot;

  tg_first_set #(
      .WIDTH(BLOCK_IDS)
  ) u_pick_a (
      .set  (ge_a),
      .found(found_a),
      .hot  (hot_a),
      .index(slot_a)
  );

  tg_first_set #(
      .WIDTH(BLOCK_IDS)
  ) u_pick_b (
      .set  (ge_b),
      .found(found_b),
      .hot  (hot_b),
      .index(slot_b)
  );

  assign unused_hot = ^{hot_a, hot_b};

  // The line keys, counts and checks of a decoded line are used by the step
  // datapath and the list checker, not here.
  logic unused_dec;

  assign unused_dec = ^{dec_a.line_first, dec_a.line_last, dec_a.count, dec_a.blocks,
                        dec_a.last_block, dec_a.bad_header, dec_a.bad_key, dec_a.bad_order,
                        dec_b.line_first, dec_b.line_last, dec_b.count, dec_b.blocks,
                        dec_b.last_block, dec_b.bad_header, dec_b.bad_key, dec_b.bad_order};

  // Gallop probes below the last block
  logic [BLK_W-1:0] room;
  logic [BLK_W-1:0] next_a;
  logic [BLK_W-1:0] next_b;
  logic [BLK_W-1:0] split_a;
  logic [BLK_W-1:0] split_b;
  logic             inside_a;
  logic             inside_b;

  always_comb begin
    room     = BLK_W'(whole_sum(s1_room));
    next_a   = BLK_W'(whole_sum(s1_next_a));
    next_b   = BLK_W'(whole_sum(s1_next_b));
    split_a  = BLK_W'(whole_sum(s1_split_a) >> 1);
    split_b  = BLK_W'(whole_sum(s1_split_b) >> 1);
    inside_a = exceeds_pow2(room, 2 * int'(s1_next_step));
    inside_b = exceeds_pow2(room, 2 * int'(s1_next_step) + 1);
  end

  logic                        s2_valid;
  seek_state_t                 s2_state;
  logic        [    POS_W-1:0] s2_end_pos;
  logic        [    POS_W-1:0] s2_from_pos;
  logic                        s2_packed;
  logic        [          1:0] s2_block_a;
  logic        [          1:0] s2_block_b;
  logic        [          1:0] s2_sub_a;
  logic        [          1:0] s2_sub_b;
  logic                        s2_head_a;
  logic        [    KEY_W-1:0] s2_before_a;
  logic        [    KEY_W-1:0] s2_before_b;
  block_t                      s2_keys_a;
  block_t                      s2_keys_b;
  logic        [BLOCK_IDS-1:0] s2_ge_a;
  logic        [BLOCK_IDS-1:0] s2_valid_a;
  logic                        s2_any_a;
  logic                        s2_any_b;
  logic                        s2_first_a;
  logic                        s2_first_b;
  logic        [   SLOT_W-1:0] s2_slot_a;
  logic        [   SLOT_W-1:0] s2_slot_b;
  logic                        s2_last_a;
  logic                        s2_last_b;
  logic        [   SLOT_W-1:0] s2_from_slot;
  logic        [   STEP_W-1:0] s2_next_step;
  logic        [    BLK_W-1:0] s2_next_origin;
  logic        [    BLK_W-1:0] s2_next_a;
  logic        [    BLK_W-1:0] s2_next_b;
  logic                        s2_next_pair;
  logic        [    BLK_W-1:0] s2_low_a;
  logic        [    BLK_W-1:0] s2_span_a;
  logic        [    BLK_W-1:0] s2_span_b;
  logic        [    BLK_W-1:0] s2_half;
  logic        [    BLK_W-1:0] s2_rest;
  logic        [    BLK_W-1:0] s2_up_lo;
  logic        [    BLK_W-1:0] s2_up_probe;
  logic        [    BLK_W-1:0] s2_mid_lo;
  logic        [    BLK_W-1:0] s2_mid_probe;
  logic        [    BLK_W-1:0] s2_split_a;
  logic        [    BLK_W-1:0] s2_split_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_state       <= s1_state;
    s2_end_pos     <= s1_end_pos;
    s2_from_pos    <= s1_from_pos;
    s2_packed      <= s1_packed;
    s2_block_a     <= s1_block_a;
    s2_block_b     <= s1_block_b;
    s2_sub_a       <= s1_sub_a;
    s2_sub_b       <= s1_sub_b;
    s2_head_a      <= s1_head_a;
    s2_before_a    <= s1_before_a;
    s2_before_b    <= s1_before_b;
    s2_keys_a      <= s1_keys_a;
    s2_keys_b      <= s1_keys_b;
    s2_ge_a        <= ge_a;
    s2_valid_a     <= valid_a;
    s2_any_a       <= found_a;
    s2_any_b       <= found_b;
    s2_first_a     <= ge_a[0] && (!s1_packed || s1_head_a);
    s2_first_b     <= ge_b[0] && (!s1_packed || s1_head_b);
    s2_slot_a      <= slot_a;
    s2_slot_b      <= slot_b;
    s2_last_a      <= last_a;
    s2_last_b      <= last_b;
    s2_from_slot   <= s1_from_slot;
    s2_next_step   <= s1_next_step;
    s2_next_origin <= s1_next_origin;
    s2_next_a      <= inside_a ? next_a : s1_last_block;
    s2_next_b      <= inside_b ? next_b : s1_last_block;
    s2_next_pair   <= inside_a;
    s2_low_a       <= BLK_W'(whole_sum(s1_low_a));
    s2_span_a      <= BLK_W'(whole_sum(s1_span_a));
    s2_span_b      <= BLK_W'(whole_sum(s1_span_b));
    s2_half        <= s1_half;
    s2_rest        <= BLK_W'(whole_sum(s1_rest));
    s2_up_lo       <= BLK_W'(whole_sum(s1_up_lo));
    s2_up_probe    <= BLK_W'(whole_sum(s1_up_probe));
    s2_mid_lo      <= BLK_W'(whole_sum(s1_mid_lo));
    s2_mid_probe   <= BLK_W'(whole_sum(s1_mid_probe));
    s2_split_a     <= split_a;
    s2_split_b     <= split_b;
  end

  // ==========================================================================
  // Stage 3: step decision
  // ==========================================================================
  seek_out_t              result;
  logic                   decide;
  logic      [ BLK_W-1:0] decide_block;
  logic      [ BLK_W-1:0] decide_low;
  logic      [ BLK_W-1:0] decide_span;
  logic      [ BLK_W-1:0] decide_probe;
  logic                   decide_first;
  logic      [SLOT_W-1:0] decide_slot;
  block_t                 decide_keys;
  logic      [       1:0] decide_dec_block;
  logic      [       1:0] decide_dec_sub;
  logic      [ KEY_W-1:0] decide_before;
  logic      [ KEY_W-1:0] prior_a;
  logic      [ KEY_W-1:0] prior_decide;

  always_comb begin
    result           = '0;
    result.keys_a    = s2_keys_a;
    result.valid_a   = s2_valid_a;
    result.ge_a      = s2_ge_a;
    result.next      = s2_state;
    result.next.pair = 1'b0;
    decide           = 1'b0;
    decide_block     = s2_state.probe_a;
    decide_low       = s2_low_a;
    decide_span      = s2_span_a;
    decide_probe     = s2_split_a;
    decide_first     = s2_first_a;
    decide_slot      = s2_slot_a;
    decide_keys      = s2_keys_a;
    decide_dec_block = s2_block_a;
    decide_dec_sub   = s2_sub_a;
    decide_before    = s2_before_a;
    prior_decide     = '0;
    prior_a          = (s2_packed && (s2_slot_a == '0)) ? s2_before_a
                                                        : s2_keys_a[s2_slot_a-SLOT_W'(1)];

    unique case (s2_state.phase)
      SEEK_CHECK: begin
        if (s2_any_a) begin
          result.result      = SEEK_FOUND;
          result.pos         = slot_pos(s2_packed, s2_state.probe_a, s2_block_a, s2_sub_a, s2_slot_a);
          result.prior_valid = s2_packed ? ((s2_slot_a != '0) || !s2_head_a)
                                         : (s2_slot_a > s2_from_slot);
          result.prior_key   = prior_a;
        end else if (s2_last_a) begin
          result.result = SEEK_END;
          result.pos    = s2_end_pos;
        end else begin
          result.result       = SEEK_NEXT;
          result.next.phase   = SEEK_GALLOP;
          result.next.step    = s2_next_step;
          result.next.origin  = s2_next_origin;
          result.next.probe_a = s2_next_a;
          result.next.probe_b = s2_next_b;
          result.next.pair    = s2_next_pair;
        end
      end

      SEEK_GALLOP: begin
        if (s2_any_a) begin
          decide = 1'b1;
        end else if (s2_state.pair && s2_any_b) begin
          decide       = 1'b1;
          decide_block = s2_state.probe_b;
          decide_low   = s2_state.probe_a;
          decide_span  = s2_span_b;
          decide_probe = s2_split_b;
          decide_first = s2_first_b;
          decide_slot  = s2_slot_b;
          decide_keys  = s2_keys_b;
          decide_dec_block = s2_block_b;
          decide_dec_sub   = s2_sub_b;
          decide_before    = s2_before_b;
        end else if (s2_state.pair ? s2_last_b : s2_last_a) begin
          result.result = SEEK_END;
          result.pos    = s2_end_pos;
        end else begin
          result.result       = SEEK_NEXT;
          result.next.phase   = SEEK_GALLOP;
          result.next.step    = s2_next_step;
          result.next.origin  = s2_next_origin;
          result.next.probe_a = s2_next_a;
          result.next.probe_b = s2_next_b;
          result.next.pair    = s2_next_pair;
        end

        // A packed block other than block 0 may be found at its slot 0, with
        // the last key of the block before as the prior key.
        prior_decide = (s2_packed && (decide_slot == '0)) ? decide_before
                                                          : decide_keys[decide_slot-SLOT_W'(1)];
        if (decide) begin
          if (!decide_first) begin
            result.result      = SEEK_FOUND;
            result.pos         = slot_pos(s2_packed, decide_block, decide_dec_block, decide_dec_sub,
                                          decide_slot);
            result.prior_valid = 1'b1;
            result.prior_key   = prior_decide;
          end else if (decide_span == BLK_W'(1)) begin
            result.result = SEEK_FOUND;
            result.pos    = slot_pos(s2_packed, decide_block, '0, '0, '0);
          end else begin
            result.result       = SEEK_NEXT;
            result.next.phase   = SEEK_BINARY;
            result.next.lo      = decide_low;
            result.next.span    = decide_span;
            result.next.probe_a = decide_probe;
          end
        end
      end

      SEEK_BINARY: begin
        if (!s2_any_a) begin
          if (s2_rest == BLK_W'(1)) begin
            result.result = SEEK_FOUND;
            result.pos    = slot_pos(s2_packed, s2_mid_lo, '0, '0, '0);
          end else begin
            result.result       = SEEK_NEXT;
            result.next.lo      = s2_state.probe_a;
            result.next.span    = s2_rest;
            result.next.probe_a = s2_mid_probe;
          end
        end else if (s2_first_a) begin
          if (s2_half == BLK_W'(1)) begin
            result.result = SEEK_FOUND;
            result.pos    = slot_pos(s2_packed, s2_up_lo, '0, '0, '0);
          end else begin
            result.result       = SEEK_NEXT;
            result.next.lo      = s2_state.lo;
            result.next.span    = s2_half;
            result.next.probe_a = s2_up_probe;
          end
        end else begin
          result.result      = SEEK_FOUND;
          result.pos         = slot_pos(s2_packed, s2_state.probe_a, s2_block_a, s2_sub_a, s2_slot_a);
          result.prior_valid = 1'b1;
          result.prior_key   = prior_a;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  // The iterator position is kept to the output for the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W-1:0] out_from_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    out          <= result;
    out_from_pos <= s2_from_pos;
  end

endmodule
