// ============================================================================
// tg_step.sv : Lane step datapath from frame read to write-back
// ============================================================================

module tg_step
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  query_t [QUERIES-1:0]                qry,
    input  rel_t   [QUERIES-1:0][RELATIONS-1:0] rel,
    input  var_t   [QUERIES-1:0][   LEVELS-1:0] vars,
    input  logic                                step_valid,
    input  step_t                               step,
    output wb_t                                 wb,
    input  hand_t                               hand,
    input  logic   [  POS_W-1:0]                hand_prior,
    input  logic                                hand_group_valid,
    input  logic   [GROUP_W-1:0]                hand_group,
    output logic                                sum_valid,
    output logic   [  CTX_W-1:0]                sum_ctx,
    output logic   [LEVEL_W-1:0]                sum_depth,
    output logic                                sum_survivors,
    output logic                                sum_deeper,
    output frame_t                              sum_frame,
    output logic                                sum_packed,

    // Merge stream engine hand-off and return
    input  logic                          merge_busy,
    output logic                          merge_offer_valid,
    output merge_start_t                  merge_offer,
    input  logic         [1:0][POS_W-1:0] merge_ret_pos,
    input  logic                          merge_ret_done,
    output logic                          mret_used
);

  // A list length or the positions left of an iterator are subtracted in
  // two halves, the high one both with and without the borrow, and put
  // together in the next stage.
  localparam int LEN_LO_W = POS_W / 2;
  localparam int LEN_HI_W = POS_W - LEN_LO_W;

  // A plain list counts ceil(n / 16) lines. The low half of n + 15 is formed
  // offset by 2^LEN_LO_W, so its top two bits less one are the carry (-1 to
  // +1) into the high half, which is formed for each of the three carries.
  function automatic logic [LEN_LO_W+1:0] ceil_low(input logic [LEN_LO_W-1:0] stop,
                                                   input logic [LEN_LO_W-1:0] start);
    logic [LEN_LO_W-1:0] start_inv;
    start_inv = ~start;
    return (LEN_LO_W + 2)'(stop) + (LEN_LO_W + 2)'(start_inv) + (LEN_LO_W + 2)'(LINE_IDS);
  endfunction

  function automatic logic [POS_W-1:0] ceil_lines(input logic [LEN_LO_W+1:0] low,
                                                  input logic [LEN_HI_W-1:0] high_less,
                                                  input logic [LEN_HI_W-1:0] high,
                                                  input logic [LEN_HI_W-1:0] high_more);
    logic [LEN_HI_W-1:0] upper;
    unique case (low[LEN_LO_W+1:LEN_LO_W])
      2'd0:    upper = high_less;
      2'd1:    upper = high;
      default: upper = high_more;
    endcase
    return {upper, low[LEN_LO_W-1:0]} >> 4;
  endfunction

  var_t [QUERIES-1:0][DEPTHS-1:0] plan_var;

  for (genvar q = 0; q < QUERIES; q++) begin : g_plan_var
    for (genvar d = 0; d < DEPTHS; d++) begin : g_depth
      if (d < LEVELS) begin : g_used
        assign plan_var[q][d] = vars[q][d];
      end else begin : g_pad
        assign plan_var[q][d] = '0;
      end
    end
  end

  // ==========================================================================
  // PR to P4: frames, operands, compare units and split scan
  // ==========================================================================
  logic                                                                 p2_valid;
  step_t                                                                p2;
  frame_t                                                               p2_fr;
  keys_t                                                                p2_keys;
  scratch_t                                                             p2_sc;
  iter_t                                                                p2_it;
  logic       [  BLK_W-1:0]                                             p2_block;
  logic                                                                 p2_drv_packed;
  logic       [  POS_W-1:0]                                             p2_drv_pos;
  logic       [  POS_W-1:0]                                             p2_drv_end;
  logic       [LEVEL_W-1:0]                                             p2_target_depth;
  logic       [ ATOM_W-1:0]                                             p2_target_atom;
  // Only the first offset word of the second line is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ LINE_W-1:0]                                             p2_line_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [MAX_OPENS-1:0]                                           p2_open_live;
  logic       [MAX_OPENS-1:0][BOUND_W-1:0]                              p2_open_n;
  logic       [MAX_OPENS-1:0][  POS_W-1:0]                              p2_open_e;
  seek_out_t                                                            seek_out;
  isect_out_t                                                           isect_out;
  logic                                                                 check_a_valid;
  logic                                                                 check_a_bad;
  logic                                                                 check_b_valid;
  logic                                                                 check_b_bad;
  logic       [QUERIES-1:0][   DEPTHS-1:0][OPEN_CNT_W-1:0]              open_n;
  logic       [QUERIES-1:0][   DEPTHS-1:0][ MAX_OPENS-1:0][LEVEL_W-1:0] open_depth;
  logic       [QUERIES-1:0][   DEPTHS-1:0][ MAX_OPENS-1:0][ ATOM_W-1:0] open_atom;
  scan_t                                                                scan;
  logic                                                                 wr_frame;
  logic       [LEVEL_W-1:0]                                             wr_depth;
  frame_t                                                               wr_data;
  logic                                                                 wr_scratch;
  scratch_t                                                             wr_scratch_data;
  logic       [  CTX_W-1:0]                                             wr_ctx;

  tg_step_frames u_frames (
      .clk            (clk),
      .rst_n          (rst_n),
      .qry            (qry),
      .rel            (rel),
      .plan_var       (plan_var),
      .open_n         (open_n),
      .open_depth     (open_depth),
      .open_atom      (open_atom),
      .step_valid     (step_valid),
      .step           (step),
      .p2_valid       (p2_valid),
      .p2             (p2),
      .p2_fr          (p2_fr),
      .p2_keys        (p2_keys),
      .p2_sc          (p2_sc),
      .p2_it          (p2_it),
      .p2_index       (p2_block),
      .p2_drv_packed  (p2_drv_packed),
      .p2_drv_pos     (p2_drv_pos),
      .p2_drv_end     (p2_drv_end),
      .p2_target_depth(p2_target_depth),
      .p2_target_atom (p2_target_atom),
      .p2_line_b      (p2_line_b),
      .p2_open_live   (p2_open_live),
      .p2_open_n      (p2_open_n),
      .p2_open_e      (p2_open_e),
      .seek_out       (seek_out),
      .isect_out      (isect_out),
      .check_a_valid  (check_a_valid),
      .check_a_bad    (check_a_bad),
      .check_b_valid  (check_b_valid),
      .check_b_bad    (check_b_bad),
      .scan           (scan),
      .wr_frame       (wr_frame),
      .wr_depth       (wr_depth),
      .wr_data        (wr_data),
      .wr_scratch     (wr_scratch),
      .wr_scratch_data(wr_scratch_data),
      .wr_ctx         (wr_ctx),
      .pw_data        (sum_frame)
  );

  // ==========================================================================
  // P2: local stage 1
  // ==========================================================================
  // Only the masks and atom counts of the variable record are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  var_t                   p2_var;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  LEVEL_W-1:0] p2_d;
  logic   [   LEVELS-1:0] below;
  logic   [    POS_W-1:0] p2_last_pos;
  logic   [    BLK_W-1:0] p2_last_index;
  logic   [    ATOMS-1:0] p2_atom_packed;
  logic   [    POS_W-1:0] p2_rem_from;
  logic   [    POS_W-1:0] p2_drv_from;
  logic   [          3:0] pk_count_last;
  logic                   pk_holds_last;
  logic   [    POS_W-1:0] pk_next_in_line;
  block_t                 drv_keys;
  logic   [  BOUND_W-1:0] root_cur;
  logic   [    KEY_W-1:0] open_key;
  logic   [          2:0] open_slot;
  logic   [          2:0] open_next;
  logic   [   SLOT_W-1:0] label_slot;
  logic   [BLOCK_IDS-1:0] lpend_now;
  logic   [          3:0] prior_slot;

  always_comb begin
    p2_d   = p2.depth;
    p2_var = plan_var[p2.query][p2_d];
    for (int s = 0; s < LEVELS; s++) below[s] = (LEVEL_W'(s) < p2_d);
    // A packed list is indexed by lines, and its compare block is the one
    // that the decoder handed on.
    for (int a = 0; a < ATOMS; a++) begin
      p2_atom_packed[a] = rel[p2.query][p2_var.atoms[a].rel].is_packed;
    end
    p2_last_pos   = p2_it.end_pos - POS_W'(1);
    p2_last_index = p2.is_packed ? BLK_W'(p2_last_pos[POS_W-1:6]) : p2_last_pos[POS_W-1:SLOT_W];
    drv_keys      = line_block(p2.data, p2.is_packed ? p2.dec.sub[SUB_W-1:0] : p2_block[SUB_W-1:0]);
    p2_rem_from   = p2.is_packed ? {p2_it.pos[POS_W-1:6], 6'd0} : p2_it.pos;
    p2_drv_from   = p2_drv_packed ? {p2_drv_pos[POS_W-1:6], 6'd0} : p2_drv_pos;

    // Position after the compared block inside its line
    pk_count_last   = 4'(p2.dec.count - 5'd1);
    pk_holds_last   = (BLOCK_IDS == PACK_IDS) || (pk_count_last[3:2] == p2.dec.sub);
    pk_next_in_line = {p2_it.pos[POS_W-1:6], 6'd0};
    if (pk_holds_last) begin
      pk_next_in_line[5:4] = p2.dec.block + 2'd1;
    end else begin
      pk_next_in_line[5:4] = p2.dec.block;
      pk_next_in_line[3:2] = p2.dec.sub + 2'd1;
    end
    root_cur    = p2_fr.iter[0].pos[BOUND_W-1:0];
    open_key    = p2_keys[p2_d];
    open_slot   = open_key[2:0];
    open_next   = open_slot + 3'd1;
    lpend_now   = p2_fr.lpend;
    prior_slot  = p2_it.pos[3:0] - 4'd1;
  end

  // Lowest pending label and lowest surviving candidate
  logic                 label_found;
  logic [BLOCK_IDS-1:0] label_hot;
  logic                 bind_found;
  logic [BLOCK_IDS-1:0] bind_hot;
  logic [   SLOT_W-1:0] bind_slot;
  logic                 unused_pick;

  tg_first_set #(
      .WIDTH(BLOCK_IDS)
  ) u_label_pick (
      .set  (lpend_now),
      .found(label_found),
      .hot  (label_hot),
      .index(label_slot)
  );

  tg_first_set #(
      .WIDTH(BLOCK_IDS)
  ) u_bind_pick (
      .set  (p2_fr.mask),
      .found(bind_found),
      .hot  (bind_hot),
      .index(bind_slot)
  );

  assign unused_pick = ^{label_found, label_hot, bind_found, bind_hot};

  // stage 1 registers
  logic                                           p3_valid;
  step_t                                          p3;
  frame_t                                         p3_fr;
  keys_t                                          p3_keys;
  scratch_t                                       p3_sc;
  iter_t                                          p3_it;
  logic     [    LEVEL_W-1:0]                     p3_target_depth;
  logic     [     ATOM_W-1:0]                     p3_target_atom;
  block_t                                         p3_drv_keys;
  logic     [  BLOCK_IDS-1:0]                     p3_lt_ub;
  logic     [     LEVELS-1:0][     BLOCK_IDS-1:0] p3_ne_hit;
  logic                                           p3_is_last;
  logic     [     SLOT_W-1:0]                     p3_end_slot;
  logic     [      BLK_W-1:0]                     p3_block1;
  logic     [        BLK_W:0]                     p3_block2;
  logic     [      BLK_W-1:0]                     p3_last_block;
  logic     [  BLOCK_IDS-1:0][       BOUND_W-1:0] p3_root_cand;
  logic     [    BOUND_W-1:0]                     p3_root_next;
  logic     [      ATOMS-1:0]                     p3_len_ok;
  logic     [      ATOMS-1:0][        LEN_LO_W:0] p3_len_lo;
  logic     [      ATOMS-1:0][POS_W-LEN_LO_W-1:0] p3_len_hi;
  logic     [      ATOMS-1:0][POS_W-LEN_LO_W-1:0] p3_len_hi1;
  logic     [      ATOMS-1:0][         POS_W-1:0] p3_len;
  logic     [      ATOMS-1:0][      LEN_LO_W+1:0] p3_len_ceil_lo;
  logic     [      ATOMS-1:0][POS_W-LEN_LO_W-1:0] p3_len_hi2;
  logic     [      ATOMS-1:0]                     p3_atom_packed;
  logic                                           p3_drv_packed;
  logic                                           p3_pk_line_end;
  logic     [     SLOT_W-1:0]                     p3_pk_slot;
  logic     [      POS_W-1:0]                     p3_pk_next;
  logic     [  BLOCK_IDS-1:0]                     p3_in_line;
  logic     [            2:0][         KEY_W-1:0] p3_gt;
  logic     [            2:0][       BOUND_W-1:0] p3_lt;
  logic                                           p3_has_gt;
  logic     [     SLOT_W-1:0]                     p3_bind_slot;
  logic     [      KEY_W-1:0]                     p3_bind_key;
  logic     [  MAX_OPENS-1:0]                     p3_open_live;
  logic     [  MAX_OPENS-1:0][       BOUND_W-1:0] p3_open_n;
  logic     [      POS_W-1:0]                     p3_target_e;
  logic     [           63:0]                     p3_off_lo;
  logic     [           63:0]                     p3_off_hi;
  logic     [LINE_ADDR_W-1:0]                     p3_open_line;
  logic     [LINE_ADDR_W-1:0]                     p3_open_line1;
  logic     [      KEY_W-1:9]                     p3_label_key;
  logic     [  BLOCK_IDS-1:0][              63:0] p3_label_word;
  logic     [    BOUND_W-1:0]                     p3_start_ub;
  logic     [      KEY_W-1:0]                     p3_prior_key;

  // Positions left of the iterator and of the driver, in halves
  logic [       LEN_LO_W:0] p3_rem_lo;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_hi;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_hi1;
  logic [       LEN_LO_W:0] p3_rem_drv_lo;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_drv_hi;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_drv_hi1;
  logic [       LEN_LO_W+1:0] p3_rem_ceil_lo;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_hi2;
  logic [       LEN_LO_W+1:0] p3_rem_drv_ceil_lo;
  logic [POS_W-LEN_LO_W-1:0] p3_rem_drv_hi2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p3              <= p2;
    p3_fr           <= p2_fr;
    p3_keys         <= p2_keys;
    p3_sc           <= p2_sc;
    p3_it           <= p2_it;
    p3_target_depth <= p2_target_depth;
    p3_target_atom  <= p2_target_atom;

    // driver block and list geometry
    p3_drv_keys     <= drv_keys;
    p3_is_last      <= (p2_block == p2_last_index);
    p3_end_slot     <= p2_last_pos[SLOT_W-1:0];
    p3_block1       <= p2_block + BLK_W'(1);
    p3_block2       <= {1'b0, p2_block} + (BLK_W + 1)'(2);
    p3_last_block   <= p2_last_index;
    p3_rem_lo       <= {1'b0, p2_it.end_pos[LEN_LO_W-1:0]} - {1'b0, p2_rem_from[LEN_LO_W-1:0]};
    p3_rem_hi       <= p2_it.end_pos[POS_W-1:LEN_LO_W] - p2_rem_from[POS_W-1:LEN_LO_W];
    p3_rem_hi1      <= p2_it.end_pos[POS_W-1:LEN_LO_W] + ~p2_rem_from[POS_W-1:LEN_LO_W];
    p3_rem_hi2      <= p2_it.end_pos[POS_W-1:LEN_LO_W] - p2_rem_from[POS_W-1:LEN_LO_W]
                     + LEN_HI_W'(1);
    p3_rem_ceil_lo  <= ceil_low(p2_it.end_pos[LEN_LO_W-1:0], p2_rem_from[LEN_LO_W-1:0]);
    p3_rem_drv_lo   <= {1'b0, p2_drv_end[LEN_LO_W-1:0]} - {1'b0, p2_drv_from[LEN_LO_W-1:0]};
    p3_rem_drv_hi   <= p2_drv_end[POS_W-1:LEN_LO_W] - p2_drv_from[POS_W-1:LEN_LO_W];
    p3_rem_drv_hi1  <= p2_drv_end[POS_W-1:LEN_LO_W] + ~p2_drv_from[POS_W-1:LEN_LO_W];
    p3_rem_drv_hi2  <= p2_drv_end[POS_W-1:LEN_LO_W] - p2_drv_from[POS_W-1:LEN_LO_W]
                     + LEN_HI_W'(1);
    p3_rem_drv_ceil_lo <= ceil_low(p2_drv_end[LEN_LO_W-1:0], p2_drv_from[LEN_LO_W-1:0]);
    p3_atom_packed  <= p2_atom_packed;
    p3_drv_packed   <= p2_drv_packed;
    p3_pk_line_end  <= p2.dec.last_block && pk_holds_last;
    p3_pk_slot      <= pk_holds_last ? pk_count_last[SLOT_W-1:0] : SLOT_W'(BLOCK_IDS - 1);
    p3_pk_next      <= pk_next_in_line;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      p3_in_line[i] <= (p2_fr.cand[i] <= p2.dec.line_last);
    end
    for (int i = 0; i < BLOCK_IDS; i++) begin
      p3_lt_ub[i] <= ({1'b0, drv_keys[i]} < p2_fr.ub);
      for (int s = 0; s < LEVELS; s++) begin
        p3_ne_hit[s][i] <= below[s] && p2_var.ne_mask[s] && (drv_keys[i] == p2_keys[s]);
      end
    end

    // root block
    for (int i = 0; i < BLOCK_IDS; i++) begin
      p3_root_cand[i] <= root_cur + BOUND_W'(i);
    end
    p3_root_next <= root_cur + BOUND_W'(BLOCK_IDS);
    p3_start_ub  <= (plan_var[p2.query][0].has_label && (plan_var[p2.query][0].label_n < p2.hi))
                  ? plan_var[p2.query][0].label_n : p2.hi;

    // entry: list lengths and the first level of the bound trees
    for (int a = 0; a < ATOMS; a++) begin
      p3_len_ok[a] <= (3'(a) < p2_var.natoms);
      p3_len_lo[a]  <= {1'b0, p2_fr.iter[a].end_pos[LEN_LO_W-1:0]}
                     - {1'b0, p2_fr.iter[a].first_pos[LEN_LO_W-1:0]};
      p3_len_hi[a]  <= p2_fr.iter[a].end_pos[POS_W-1:LEN_LO_W]
                     - p2_fr.iter[a].first_pos[POS_W-1:LEN_LO_W];
      p3_len_hi1[a] <= p2_fr.iter[a].end_pos[POS_W-1:LEN_LO_W]
                     + ~p2_fr.iter[a].first_pos[POS_W-1:LEN_LO_W];
      p3_len_hi2[a] <= p2_fr.iter[a].end_pos[POS_W-1:LEN_LO_W]
                     - p2_fr.iter[a].first_pos[POS_W-1:LEN_LO_W] + LEN_HI_W'(1);
      p3_len_ceil_lo[a] <= ceil_low(p2_fr.iter[a].end_pos[LEN_LO_W-1:0],
                                    p2_fr.iter[a].first_pos[LEN_LO_W-1:0]);
    end
    begin
      logic [LEVELS-2:0][  KEY_W-1:0] gt_in;
      logic [LEVELS-1:0][BOUND_W-1:0] lt_in;
      for (int s = 0; s < LEVELS - 1; s++) begin
        gt_in[s] = (below[s] && p2_var.gt_mask[s]) ? p2_keys[s] : '0;
        lt_in[s] = (below[s] && p2_var.lt_mask[s]) ? {1'b0, p2_keys[s]} : {1'b1, {KEY_W{1'b0}}};
      end
      lt_in[LEVELS-1] = p2_var.has_label ? p2_var.label_n : {1'b1, {KEY_W{1'b0}}};
      p3_gt[0]  <= (gt_in[0] > gt_in[1]) ? gt_in[0] : gt_in[1];
      p3_gt[1]  <= (gt_in[2] > gt_in[3]) ? gt_in[2] : gt_in[3];
      p3_gt[2]  <= gt_in[4];
      p3_lt[0]  <= (lt_in[0] < lt_in[1]) ? lt_in[0] : lt_in[1];
      p3_lt[1]  <= (lt_in[2] < lt_in[3]) ? lt_in[2] : lt_in[3];
      p3_lt[2]  <= (lt_in[4] < lt_in[5]) ? lt_in[4] : lt_in[5];
      p3_has_gt <= |(below & p2_var.gt_mask);
    end

    // binding
    p3_bind_slot  <= bind_slot;
    p3_bind_key   <= p2_fr.cand[bind_slot];
    p3_open_live  <= p2_open_live;
    p3_open_n     <= p2_open_n;
    p3_target_e   <= p2_open_e[p2.sub];

    // offsets
    p3_off_lo     <= p2.data[64*int'(open_slot)+:64];
    p3_off_hi     <= (open_slot == 3'd7) ? p2_line_b[63:0] : p2.data[64*int'(open_next)+:64];
    p3_open_line  <= LINE_ADDR_W'(open_key[KEY_W-1:3]);
    p3_open_line1 <= LINE_ADDR_W'(open_key[KEY_W-1:3]) + LINE_ADDR_W'(1);

    // key before a handed range
    p3_prior_key  <= p2.data[KEY_W*int'(prior_slot)+:KEY_W];

    // label words
    p3_label_key  <= p2_fr.cand[label_slot][KEY_W-1:9];
    for (int i = 0; i < BLOCK_IDS; i++) begin
      p3_label_word[i] <= p2.data[64*int'(p2_fr.cand[i][8:6])+:64];
    end
  end

  // ==========================================================================
  // P3: local stage 2
  // ==========================================================================
  logic                                    p4_valid;
  step_t                                   p4;
  frame_t                                  p4_fr;
  keys_t                                   p4_keys;
  scratch_t                                p4_sc;
  iter_t                                   p4_it;
  logic     [    LEVEL_W-1:0]              p4_target_depth;
  logic     [     ATOM_W-1:0]              p4_target_atom;
  logic     [  BLOCK_IDS-1:0]              p4_lt_ub;
  logic     [  BLOCK_IDS-1:0]              p4_ne_ok;
  logic                                    p4_is_last;
  logic     [      KEY_W-1:0]              p4_drv_last;
  logic     [      BLK_W-1:0]              p4_block1;
  logic     [      BLK_W-1:0]              p4_probe_a;
  logic     [      BLK_W-1:0]              p4_probe_b;
  logic                                    p4_probe_pair;
  logic                                    p4_seek_mode;
  logic     [  BLOCK_IDS-1:0][  KEY_W-1:0] p4_root_cand;
  logic     [  BLOCK_IDS-1:0]              p4_root_lt;
  logic     [    BOUND_W-1:0]              p4_root_next;
  logic                                    p4_root_done;
  logic     [            1:0][  POS_W-1:0] p4_len;
  logic     [            1:0][  POS_W-1:0] p4_lines;
  logic     [            1:0]              p4_len_packed;
  logic     [            1:0][ ATOM_W-1:0] p4_len_atom;
  logic                                    p4_pk_line_end;
  logic     [      POS_W-1:0]              p4_pk_next;
  logic     [  BLOCK_IDS-1:0]              p4_in_line;
  logic     [            1:0][  KEY_W-1:0] p4_gt;
  logic     [            1:0][BOUND_W-1:0] p4_lt;
  logic                                    p4_has_gt;
  logic     [     SLOT_W-1:0]              p4_bind_slot;
  logic     [      KEY_W-1:0]              p4_bind_key;
  logic     [  MAX_OPENS-1:0]              p4_bind_out;
  logic     [LINE_ADDR_W-1:0]              p4_bind_line;
  logic     [LINE_ADDR_W-1:0]              p4_bind_line1;
  logic     [LINE_ADDR_W-1:0]              p4_open_line;
  logic     [LINE_ADDR_W-1:0]              p4_open_line1;
  logic     [      POS_W-1:0]              p4_off_lo;
  logic     [      POS_W-1:0]              p4_off_hi;
  logic                                    p4_off_bad;
  logic                                    p4_off_empty;
  logic     [  BLOCK_IDS-1:0]              p4_label_hit;
  logic     [  BLOCK_IDS-1:0]              p4_label_bit;
  logic     [    BOUND_W-1:0]              p4_start_ub;
  logic                                    p4_merge_ok;
  logic     [      KEY_W-1:0]              p4_prior_key;

  // List lengths and positions left, high half chosen by the borrow of the
  // low half
  logic [POS_W-1:0] p3_rem;
  logic [POS_W-1:0] p3_rem_drv;
  logic [POS_W-1:0] p3_rem_lines;
  logic [POS_W-1:0] p3_rem_drv_lines;
  logic [ATOMS-1:0][POS_W-1:0] p3_lines;
  logic             p3_seek_lines;

  // Lengths and remainders in lines: a packed span over whole lines, a
  // plain one of n IDs as ceil(n / 16)
  always_comb begin
    p3_rem     = {p3_rem_lo[LEN_LO_W] ? p3_rem_hi1 : p3_rem_hi, p3_rem_lo[LEN_LO_W-1:0]};
    p3_rem_drv = {
      p3_rem_drv_lo[LEN_LO_W] ? p3_rem_drv_hi1 : p3_rem_drv_hi, p3_rem_drv_lo[LEN_LO_W-1:0]
    };
    p3_rem_lines = p3.is_packed ? (p3_rem >> 6)
        : ceil_lines(p3_rem_ceil_lo, p3_rem_hi1, p3_rem_hi, p3_rem_hi2);
    p3_rem_drv_lines = p3_drv_packed ? (p3_rem_drv >> 6)
        : ceil_lines(p3_rem_drv_ceil_lo, p3_rem_drv_hi1, p3_rem_drv_hi, p3_rem_drv_hi2);
    p3_seek_lines = p3.is_packed || p3_drv_packed;
    for (int a = 0; a < ATOMS; a++) begin
      p3_len[a] = {
        p3_len_lo[a][LEN_LO_W] ? p3_len_hi1[a] : p3_len_hi[a], p3_len_lo[a][LEN_LO_W-1:0]
      };
      p3_lines[a] = p3_atom_packed[a] ? (p3_len[a] >> 6)
          : ceil_lines(p3_len_ceil_lo[a], p3_len_hi1[a], p3_len_hi[a], p3_len_hi2[a]);
      if (!p3_len_ok[a]) begin
        p3_len[a]   = '1;
        p3_lines[a] = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    p4              <= p3;
    p4_fr           <= p3_fr;
    p4_keys         <= p3_keys;
    p4_sc           <= p3_sc;
    p4_it           <= p3_it;
    p4_target_depth <= p3_target_depth;
    p4_target_atom  <= p3_target_atom;
    p4_lt_ub        <= p3_lt_ub;
    p4_is_last      <= p3_is_last;
    p4_block1       <= p3_block1;
    p4_start_ub     <= p3_start_ub;
    p4_prior_key    <= p3_prior_key;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      logic hit;
      hit = 1'b0;
      for (int s = 0; s < LEVELS; s++) hit |= p3_ne_hit[s][i];
      p4_ne_ok[i] <= !hit;
    end
    p4_drv_last   <= p3_drv_keys[p3.is_packed ? p3_pk_slot
                               : p3_is_last ? p3_end_slot : SLOT_W'(BLOCK_IDS - 1)];
    p4_pk_line_end <= p3_pk_line_end;
    p4_pk_next    <= p3_pk_line_end ? {p3_block1[POS_W-7:0], 6'd0} : p3_pk_next;
    p4_in_line    <= p3_in_line;
    // two plain lists of at least 8 lines, neither SEEK_RATIO times the other
    p4_merge_ok   <= MERGE_BUILT && (p3_len_ok == 4'b0011) && (p3_atom_packed[1:0] == 2'b00)
                  && (p3_len[0] >= POS_W'(MERGE_MIN_IDS)) && (p3_len[1] >= POS_W'(MERGE_MIN_IDS))
                  && (p3_len[0] <= (p3_len[1] << $clog2(SEEK_RATIO)))
                  && (p3_len[1] <= (p3_len[0] << $clog2(SEEK_RATIO)));
    p4_probe_a    <= (p3_block1 < p3_last_block) ? p3_block1 : p3_last_block;
    p4_probe_b    <= (p3_block2 < {1'b0, p3_last_block}) ? p3_block2[BLK_W-1:0] : p3_last_block;
    p4_probe_pair <= (p3_block1 < p3_last_block);
    p4_seek_mode  <= p3_seek_lines
                   ? (p3_rem_lines > (p3_rem_drv_lines << $clog2(SEEK_RATIO)))
                   : (p3_rem > (p3_rem_drv << $clog2(SEEK_RATIO)));

    for (int i = 0; i < BLOCK_IDS; i++) begin
      p4_root_cand[i] <= p3_root_cand[i][KEY_W-1:0];
      p4_root_lt[i]   <= (p3_root_cand[i] < p3_fr.ub);
    end
    p4_root_next <= p3_root_next;
    p4_root_done <= (p3_root_next >= p3_fr.ub);

    // Two lists compare in lines when either is packed
    for (int k = 0; k < 2; k++) begin
      logic shorter;
      shorter = (p3_atom_packed[2*k] || p3_atom_packed[2*k+1])
              ? (p3_lines[2*k+1] < p3_lines[2*k]) : (p3_len[2*k+1] < p3_len[2*k]);
      if (shorter) begin
        p4_len[k]        <= p3_len[2*k+1];
        p4_lines[k]      <= p3_lines[2*k+1];
        p4_len_packed[k] <= p3_atom_packed[2*k+1];
        p4_len_atom[k]   <= ATOM_W'(2 * k + 1);
      end else begin
        p4_len[k]        <= p3_len[2*k];
        p4_lines[k]      <= p3_lines[2*k];
        p4_len_packed[k] <= p3_atom_packed[2*k];
        p4_len_atom[k]   <= ATOM_W'(2 * k);
      end
    end
    p4_gt[0] <= (p3_gt[0] > p3_gt[1]) ? p3_gt[0] : p3_gt[1];
    p4_gt[1] <= p3_gt[2];
    p4_lt[0] <= (p3_lt[0] < p3_lt[1]) ? p3_lt[0] : p3_lt[1];
    p4_lt[1] <= p3_lt[2];
    p4_has_gt <= p3_has_gt;

    p4_bind_slot <= p3_bind_slot;
    p4_bind_key <= p3_bind_key;
    p4_bind_line <= LINE_ADDR_W'(p3_bind_key[KEY_W-1:3]);
    p4_bind_line1 <= LINE_ADDR_W'(p3_bind_key[KEY_W-1:3]) + LINE_ADDR_W'(1);
    for (int i = 0; i < MAX_OPENS; i++) begin
      p4_bind_out[i] <= p3_open_live[i] && ({1'b0, p3_bind_key} >= p3_open_n[i]);
    end
    p4_open_line  <= p3_open_line;
    p4_open_line1 <= p3_open_line1;

    p4_off_lo    <= p3_off_lo[POS_W-1:0];
    p4_off_hi    <= p3_off_hi[POS_W-1:0];
    p4_off_bad   <= (p3_off_lo[63:POS_W] != '0) || (p3_off_hi[63:POS_W] != '0)
                 || (p3_off_lo[POS_W-1:0] > p3_off_hi[POS_W-1:0]) || (p3_off_hi[POS_W-1:0] > p3_target_e);
    p4_off_empty <= (p3_off_lo[POS_W-1:0] == p3_off_hi[POS_W-1:0]);

    for (int i = 0; i < BLOCK_IDS; i++) begin
      p4_label_hit[i] <= p3_fr.lpend[i] && (p3_fr.cand[i][KEY_W-1:9] == p3_label_key);
      p4_label_bit[i] <= p3_label_word[i][p3_fr.cand[i][5:0]];
    end
  end

  // ==========================================================================
  // P4: local stage 3
  // ==========================================================================
  logic                                  p5_valid;
  step_t                                 p5;
  frame_t                                p5_fr;
  keys_t                                 p5_keys;
  scratch_t                              p5_sc;
  iter_t                                 p5_it;
  logic     [    LEVEL_W-1:0]            p5_target_depth;
  logic     [     ATOM_W-1:0]            p5_target_atom;
  logic     [  BLOCK_IDS-1:0]            p5_lt_ub;
  logic     [  BLOCK_IDS-1:0]            p5_ne_ok;
  logic                                  p5_is_last;
  logic     [      KEY_W-1:0]            p5_drv_last;
  logic     [      BLK_W-1:0]            p5_block1;
  logic     [      BLK_W-1:0]            p5_probe_a;
  logic     [      BLK_W-1:0]            p5_probe_b;
  logic                                  p5_probe_pair;
  logic                                  p5_seek_mode;
  logic     [  BLOCK_IDS-1:0][KEY_W-1:0] p5_root_cand;
  logic     [  BLOCK_IDS-1:0]            p5_root_lt;
  logic     [    BOUND_W-1:0]            p5_root_next;
  logic                                  p5_root_done;
  logic     [     ATOM_W-1:0]            p5_driver;
  logic     [      KEY_W-1:0]            p5_gt;
  logic     [    BOUND_W-1:0]            p5_lt;
  logic                                  p5_has_gt;
  logic     [     SLOT_W-1:0]            p5_bind_slot;
  logic     [      KEY_W-1:0]            p5_bind_key;
  logic                                  p5_bind_reject;
  logic     [LINE_ADDR_W-1:0]            p5_bind_line;
  logic     [LINE_ADDR_W-1:0]            p5_bind_line1;
  logic     [LINE_ADDR_W-1:0]            p5_open_line;
  logic     [LINE_ADDR_W-1:0]            p5_open_line1;
  logic     [      POS_W-1:0]            p5_off_lo;
  logic     [      POS_W-1:0]            p5_off_hi;
  logic                                  p5_off_bad;
  logic                                  p5_off_empty;
  logic     [  BLOCK_IDS-1:0]            p5_label_hit;
  logic     [  BLOCK_IDS-1:0]            p5_label_bit;
  logic     [    BOUND_W-1:0]            p5_start_ub;
  logic                                  p5_merge_ok;
  logic     [      KEY_W-1:0]            p5_prior_key;
  logic                                  p5_pk_line_end;
  logic     [      POS_W-1:0]            p5_pk_next;
  logic     [  BLOCK_IDS-1:0]            p5_in_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_valid <= 1'b0;
    end else begin
      p5_valid <= p4_valid;
    end
  end

  always_ff @(posedge clk) begin
    p5              <= p4;
    p5_fr           <= p4_fr;
    p5_keys         <= p4_keys;
    p5_sc           <= p4_sc;
    p5_it           <= p4_it;
    p5_target_depth <= p4_target_depth;
    p5_target_atom  <= p4_target_atom;
    p5_lt_ub        <= p4_lt_ub;
    p5_ne_ok        <= p4_ne_ok;
    p5_is_last      <= p4_is_last;
    p5_drv_last     <= p4_drv_last;
    p5_block1       <= p4_block1;
    p5_probe_a      <= p4_probe_a;
    p5_probe_b      <= p4_probe_b;
    p5_probe_pair   <= p4_probe_pair;
    p5_seek_mode    <= p4_seek_mode;
    p5_root_cand    <= p4_root_cand;
    p5_root_lt      <= p4_root_lt;
    p5_root_next    <= p4_root_next;
    p5_root_done    <= p4_root_done;
    p5_driver       <= ((p4_len_packed != 2'b00) ? (p4_lines[1] < p4_lines[0]) : (p4_len[1] < p4_len[0]))
                     ? p4_len_atom[1] : p4_len_atom[0];
    p5_pk_line_end  <= p4_pk_line_end;
    p5_pk_next      <= p4_pk_next;
    p5_in_line      <= p4_in_line;
    p5_gt           <= (p4_gt[0] > p4_gt[1]) ? p4_gt[0] : p4_gt[1];
    p5_lt           <= (p4_lt[0] < p4_lt[1]) ? p4_lt[0] : p4_lt[1];
    p5_has_gt       <= p4_has_gt;
    p5_bind_slot    <= p4_bind_slot;
    p5_bind_key     <= p4_bind_key;
    p5_bind_reject  <= |p4_bind_out;
    p5_bind_line    <= p4_bind_line;
    p5_bind_line1   <= p4_bind_line1;
    p5_open_line    <= p4_open_line;
    p5_open_line1   <= p4_open_line1;
    p5_off_lo       <= p4_off_lo;
    p5_off_hi       <= p4_off_hi;
    p5_off_bad      <= p4_off_bad;
    p5_off_empty    <= p4_off_empty;
    p5_label_hit    <= p4_label_hit;
    p5_label_bit    <= p4_label_bit;
    p5_start_ub     <= p4_start_ub;
    p5_merge_ok     <= p4_merge_ok;
    p5_prior_key    <= p4_prior_key;
  end

  // ==========================================================================
  // P5: write-back
  // ==========================================================================
  logic   wr_drv_packed;
  logic   hand_op;
  wb_t    hand_wb;
  frame_t hand_frame;
  logic   hand_write;

  tg_step_hand u_hand (
      .rel             (rel),
      .plan_var        (plan_var),
      .p5              (p5),
      .p5_fr           (p5_fr),
      .p5_keys         (p5_keys),
      .p5_sc           (p5_sc),
      .p5_it           (p5_it),
      .p5_prior_key    (p5_prior_key),
      .scan            (scan),
      .hand            (hand),
      .hand_prior      (hand_prior),
      .hand_group_valid(hand_group_valid),
      .hand_group      (hand_group),
      .hand_op         (hand_op),
      .hand_wb         (hand_wb),
      .hand_frame      (hand_frame),
      .hand_write      (hand_write)
  );

  tg_step_wb u_wb (
      .qry              (qry),
      .rel              (rel),
      .plan_var         (plan_var),
      .open_n           (open_n),
      .open_depth       (open_depth),
      .open_atom        (open_atom),
      .p5_valid         (p5_valid),
      .p5               (p5),
      .p5_fr            (p5_fr),
      .p5_keys          (p5_keys),
      .p5_sc            (p5_sc),
      .p5_it            (p5_it),
      .p5_target_depth  (p5_target_depth),
      .p5_target_atom   (p5_target_atom),
      .p5_lt_ub         (p5_lt_ub),
      .p5_ne_ok         (p5_ne_ok),
      .p5_is_last       (p5_is_last),
      .p5_drv_last      (p5_drv_last),
      .p5_block1        (p5_block1),
      .p5_probe_a       (p5_probe_a),
      .p5_probe_b       (p5_probe_b),
      .p5_probe_pair    (p5_probe_pair),
      .p5_seek_mode     (p5_seek_mode),
      .p5_root_cand     (p5_root_cand),
      .p5_root_lt       (p5_root_lt),
      .p5_root_next     (p5_root_next),
      .p5_root_done     (p5_root_done),
      .p5_driver        (p5_driver),
      .p5_gt            (p5_gt),
      .p5_lt            (p5_lt),
      .p5_has_gt        (p5_has_gt),
      .p5_bind_slot     (p5_bind_slot),
      .p5_bind_key      (p5_bind_key),
      .p5_bind_reject   (p5_bind_reject),
      .p5_bind_line     (p5_bind_line),
      .p5_bind_line1    (p5_bind_line1),
      .p5_open_line     (p5_open_line),
      .p5_open_line1    (p5_open_line1),
      .p5_off_lo        (p5_off_lo),
      .p5_off_hi        (p5_off_hi),
      .p5_off_bad       (p5_off_bad),
      .p5_off_empty     (p5_off_empty),
      .p5_label_hit     (p5_label_hit),
      .p5_label_bit     (p5_label_bit),
      .p5_start_ub      (p5_start_ub),
      .p5_merge_ok      (p5_merge_ok),
      .p5_pk_line_end   (p5_pk_line_end),
      .p5_pk_next       (p5_pk_next),
      .p5_in_line       (p5_in_line),
      .merge_busy       (merge_busy),
      .merge_ret_pos    (merge_ret_pos),
      .merge_ret_done   (merge_ret_done),
      .merge_offer_valid(merge_offer_valid),
      .merge_offer      (merge_offer),
      .mret_used        (mret_used),
      .seek_out         (seek_out),
      .isect_out        (isect_out),
      .check_a_valid    (check_a_valid),
      .check_a_bad      (check_a_bad),
      .check_b_valid    (check_b_valid),
      .check_b_bad      (check_b_bad),
      .hand_op          (hand_op),
      .hand_wb          (hand_wb),
      .hand_frame       (hand_frame),
      .hand_write       (hand_write),
      .wb               (wb),
      .wr_frame         (wr_frame),
      .wr_depth         (wr_depth),
      .wr_data          (wr_data),
      .wr_scratch       (wr_scratch),
      .wr_scratch_data  (wr_scratch_data),
      .wr_ctx           (wr_ctx),
      .wr_drv_packed    (wr_drv_packed)
  );

  // ==========================================================================
  // P6: summary of the frame write
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      // An opened list or a partial hand-over does not change the work of a depth.
      sum_valid <= wr_frame && (p5.op != OP_OPEN)
                && (((p5.op != OP_FILL) && (p5.op != OP_COPY)) || !wb.keep);
    end
  end

  always_ff @(posedge clk) begin
    sum_ctx       <= wr_ctx;
    sum_depth     <= wr_depth;
    sum_survivors <= (p5.op == OP_BIND) || (p5.op == OP_FILL) || (p5.op == OP_SEND)
                  || (p5.op == OP_COPY) || (p5.op == OP_CUT);
    sum_deeper    <= (p5.op == OP_SEND) || (p5.op == OP_CUT);
    sum_packed    <= wr_drv_packed;
  end

endmodule
