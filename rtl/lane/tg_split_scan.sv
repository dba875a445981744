// ============================================================================
// tg_split_scan.sv : Per-depth work scan of a split operation
// ============================================================================

module tg_split_scan
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 p1_valid,
    input  op_e                  p1_op,
    input  op_e                  p1_pend,
    input  logic   [LEVEL_W-1:0] p1_depth,
    input  logic                 p1_seek_other,
    input  logic   [ LEVELS-1:0] p1_drv_packed,
    input  logic                 p1_ratom_packed,
    input  logic                 p1_ordered,
    // Only the driver iterators, bounds, masks and done flags are scanned.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t [ DEPTHS-1:0] frame_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output scan_t                p5_scan
);

  // The driver range of every depth is scanned in four stages. The span and
  // the halving sum are each formed in 20-bit halves across P3 and P4, and
  // P4 tests the span from the halves without a carry across them.
  localparam int LOW_W = POS_W / 2;
  localparam int HIGH_W = POS_W - LOW_W;

  // ==========================================================================
  // P1: driver range of every depth
  // ==========================================================================
  logic                              s2_scan;
  logic [LEVEL_W-1:0]                s2_cur;
  op_e                               s2_pend;
  logic [ LEVELS-1:0][    POS_W-1:0] s2_pos;
  logic [ LEVELS-1:0][    POS_W-1:0] s2_stop;
  logic [ LEVELS-1:0]                s2_done;
  logic [ LEVELS-1:0][BLOCK_IDS-1:0] s2_mask;
  logic [ LEVELS-1:0]                s2_packed;
  logic                              s2_ordered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_scan <= 1'b0;
    end else begin
      s2_scan <= p1_valid && (p1_op == OP_SPLIT);
    end
  end

  always_ff @(posedge clk) begin
    s2_cur    <= p1_depth;
    s2_pend   <= p1_pend;
    s2_packed <= p1_drv_packed;
    s2_ordered <= p1_ordered;
    for (int d = 0; d < LEVELS; d++) begin
      if (d == 0) begin
        s2_pos[d]  <= frame_rd[d].iter[0].pos;
        s2_stop[d] <= POS_W'(frame_rd[d].ub);
      end else begin
        s2_pos[d]  <= frame_rd[d].iter[frame_rd[d].driver].pos;
        s2_stop[d] <= frame_rd[d].iter[frame_rd[d].driver].end_pos;
      end
      s2_done[d] <= frame_rd[d].drv_done;
      s2_mask[d] <= frame_rd[d].mask;
    end
  end

  // ==========================================================================
  // P2: first position beyond the current block
  // ==========================================================================
  // With the next driver block still to be loaded, that block counts as the
  // current one and stays with the donor. A recipient still to read the key
  // before its range is in the same state.
  logic                              s3_scan;
  logic [LEVEL_W-1:0]                s3_cur;
  op_e                               s3_pend;
  logic [ LEVELS-1:0][    POS_W-1:0] s3_start;
  logic [ LEVELS-1:0][    POS_W-1:0] s3_stop;
  logic [ LEVELS-1:0]                s3_done;
  logic [ LEVELS-1:0][BLOCK_IDS-1:0] s3_mask;
  logic [ LEVELS-1:0]                s3_packed;
  logic [ LEVELS-1:0]                s3_midline;
  logic                              s3_ordered;
  logic                              s2_advance;

  assign s2_advance = (s2_pend == OP_LOAD) || (s2_pend == OP_ROOT) || (s2_pend == OP_PRIOR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_scan <= 1'b0;
    end else begin
      s3_scan <= s2_scan;
    end
  end

  always_ff @(posedge clk) begin
    s3_cur  <= s2_cur;
    s3_pend <= s2_pend;
    s3_stop <= s2_stop;
    s3_done <= s2_done;
    s3_mask <= s2_mask;
    s3_packed <= s2_packed;
    s3_ordered <= s2_ordered;
    // A packed driver keeps the rest of its current line, so its first
    // position beyond the current block is a line boundary.
    for (int d = 0; d < LEVELS; d++) begin
      logic advance;
      logic midline;
      advance = s2_advance && (LEVEL_W'(d) == s2_cur);
      midline  = s2_packed[d] && (advance || (s2_pos[d][5:0] != '0));
      s3_start[d]  <= s2_pos[d];
      s3_midline[d] <= midline;
      if (midline) begin
        s3_start[d] <= {s2_pos[d][POS_W-1:6] + (POS_W - 6)'(1), 6'd0};
      end else if (advance) begin
        s3_start[d][POS_W-1:SLOT_W] <= s2_pos[d][POS_W-1:SLOT_W] + BLK_W'(1);
        if (d != 0) s3_start[d][SLOT_W-1:0] <= '0;
      end
    end
  end

  // ==========================================================================
  // P3: span beyond the current block
  // ==========================================================================
  logic                              s4_scan;
  logic [LEVEL_W-1:0]                s4_cur;
  op_e                               s4_pend;
  logic [ LEVELS-1:0][      LOW_W:0] s4_gap_low;
  logic [ LEVELS-1:0][     HIGH_W:0] s4_gap_high;
  logic [ LEVELS-1:0][      LOW_W:0] s4_sum_low;
  logic [ LEVELS-1:0][     HIGH_W:0] s4_sum_high;
  logic [ LEVELS-1:0][    POS_W-1:0] s4_start;
  logic [ LEVELS-1:0][    POS_W-1:0] s4_stop;
  logic [ LEVELS-1:0]                s4_done;
  logic [ LEVELS-1:0][BLOCK_IDS-1:0] s4_mask;
  logic [ LEVELS-1:0]                s4_packed;
  logic [ LEVELS-1:0]                s4_midline;
  logic                              s4_ordered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_scan <= 1'b0;
    end else begin
      s4_scan <= s3_scan;
    end
  end

  always_ff @(posedge clk) begin
    s4_cur   <= s3_cur;
    s4_pend  <= s3_pend;
    s4_start <= s3_start;
    s4_stop  <= s3_stop;
    s4_done  <= s3_done;
    s4_mask  <= s3_mask;
    s4_packed <= s3_packed;
    s4_midline <= s3_midline;
    s4_ordered <= s3_ordered;
    // Halves of stop - start and stop + start, each without the carry of
    // the lower half
    for (int d = 0; d < LEVELS; d++) begin
      s4_gap_low[d]  <= {1'b0, s3_stop[d][LOW_W-1:0]} - {1'b0, s3_start[d][LOW_W-1:0]};
      s4_gap_high[d] <= {1'b0, s3_stop[d][POS_W-1:LOW_W]} - {1'b0, s3_start[d][POS_W-1:LOW_W]};
      s4_sum_low[d]  <= {1'b0, s3_stop[d][LOW_W-1:0]} + {1'b0, s3_start[d][LOW_W-1:0]};
      s4_sum_high[d] <= {1'b0, s3_stop[d][POS_W-1:LOW_W]} + {1'b0, s3_start[d][POS_W-1:LOW_W]};
    end
  end

  // ==========================================================================
  // P4: work per depth and the halving point
  // ==========================================================================
  logic [LEVELS-1:0]                r5_work;
  logic [LEVELS-1:0]                r5_drive;
  logic [LEVELS-1:0]                r5_wide;
  logic [LEVELS-1:0][    POS_W-1:0] r5_start;
  logic [LEVELS-1:0][    POS_W-1:0] r5_half;
  logic [LEVELS-1:0][    POS_W-1:0] r5_stop;
  logic [LEVELS-1:0][BLOCK_IDS-1:0] r5_mask;
  logic [LEVELS-1:0]                r5_stuck;
  logic [LEVELS-1:0]                r5_midline;
  logic [LEVELS-1:0]                r5_packed;

  // The span stop - start is the upper gap less the lower borrow, so its
  // upper half is zero when the upper gap equals the borrow. The halving
  // point start + span / 2 equals (start + stop) / 2 for either sign of the
  // span, and only its upper half takes a carry here.
  always_ff @(posedge clk) begin
    logic passed;
    passed = 1'b0;
    for (int d = 0; d < LEVELS; d++) begin
      logic borrow;
      logic upper_zero;
      logic negative;
      logic [HIGH_W:0] sum_high;
      logic entered;
      logic drive;
      logic survivors;
      logic held;
      borrow = s4_gap_low[d][LOW_W];
      upper_zero = borrow ? (s4_gap_high[d] == (HIGH_W + 1)'(1)) : (s4_gap_high[d] == '0);
      negative = s4_gap_high[d][HIGH_W] || (borrow && (s4_gap_high[d] == '0));
      sum_high = s4_sum_high[d] + (HIGH_W + 1)'(s4_sum_low[d][LOW_W]);
      // An entry still to be made leaves its frame stale.
      entered = (LEVEL_W'(d) < s4_cur)
            || ((LEVEL_W'(d) == s4_cur) && (s4_pend != OP_ENTER) && (s4_pend != OP_START));
      drive = !s4_done[d] && !negative && !(upper_zero && (s4_gap_low[d][LOW_W-1:0] == '0));
      // GROUP leaves the mask to the BIND after it, so a context that waits
      // for a window credit with GROUP pending still gives its survivors.
      survivors = (s4_mask[d] != '0)
               && ((LEVEL_W'(d) < s4_cur) || (s4_pend == OP_BIND) || (s4_pend == OP_GROUP));
      // In an ordered query a packed driver with blocks of its line left
      // and no line beyond holds work that no form hands over. Elsewhere
      // the depth is passed over, because only the commit order depends on
      // those blocks.
      held = s4_midline[d] && !s4_done[d] && !drive;
      r5_stuck[d] <= s4_ordered && held;
      r5_work[d]  <= s4_scan && entered && ((drive && !passed) || survivors
                                           || (s4_ordered && s4_midline[d] && !s4_done[d]));
      r5_drive[d] <= drive && !passed;
      // No HALF or REST below a passed-over depth. Its cut of the driver's
      // end would outlast the donor's next binding at that depth, because an
      // entry restarts a list opened further up at its begin but keeps its end.
      passed = passed || (entered && held);
      if (s4_packed[d]) begin
        r5_wide[d] <= !(upper_zero && (s4_gap_low[d][LOW_W-1:7] == '0));
        r5_half[d] <= {sum_high, s4_sum_low[d][LOW_W-1:1]} & ~POS_W'(4 * LINE_IDS - 1);
      end else begin
        r5_wide[d] <= !(upper_zero && (s4_gap_low[d][LOW_W-1:5] == '0));
        r5_half[d] <= {sum_high, s4_sum_low[d][LOW_W-1:1]} & ~POS_W'(LINE_IDS - 1);
      end
    end
    r5_midline <= s4_midline;
    r5_packed <= s4_packed;
    r5_start <= s4_start;
    r5_stop  <= s4_stop;
    r5_mask  <= s4_mask;
  end

  // ==========================================================================
  // Open candidates of the current depth, P1 to P5
  // ==========================================================================
  // The candidates are ranked by slot, which is key order. The cut falls
  // after rank floor(n/2), where n candidates follow the key being sought.
  localparam int RANK_W = $clog2(BLOCK_IDS + 1);

  // Only the masks, the resolving atom and its iterator are read.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t                 cur_fr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   b2_resolving;
  logic                   b2_moved;
  logic                   b2_label;
  logic                   b2_rpacked;
  logic   [BLOCK_IDS-1:0] b2_open;
  logic   [   ATOM_W-1:0] b2_ratom;
  iter_t                  b2_it;

  assign cur_fr = frame_rd[p1_depth];

  // A depth still to be entered has a frame that was never written, or is
  // left from an earlier key, so nothing of it goes into the hand-over.
  logic p1_entered;

  assign p1_entered = (p1_pend != OP_ENTER) && (p1_pend != OP_START);

  always_ff @(posedge clk) begin
    b2_resolving <= (p1_pend == OP_ISECT) || (p1_pend == OP_LABEL) || p1_seek_other;
    b2_moved     <= p1_seek_other;
    b2_label     <= (p1_pend == OP_LABEL);
    b2_rpacked   <= p1_ratom_packed;
    b2_open      <= '0;
    b2_ratom     <= '0;
    b2_it        <= '0;
    if (p1_entered) begin
      b2_open  <= cur_fr.mask & ((p1_pend == OP_LABEL) ? cur_fr.lpend : cur_fr.unres);
      b2_ratom <= cur_fr.ratom;
      b2_it    <= cur_fr.iter[cur_fr.ratom];
    end
  end

  logic                              b3_resolving;
  logic                              b3_moved;
  logic                              b3_label;
  logic                              b3_rpacked;
  logic  [BLOCK_IDS-1:0]             b3_open;
  logic  [BLOCK_IDS-1:0][RANK_W-1:0] b3_rank;
  logic  [   RANK_W-1:0]             b3_total;
  logic  [   ATOM_W-1:0]             b3_ratom;
  iter_t                             b3_it;
  logic  [    POS_W-1:0]             b3_next;

  always_ff @(posedge clk) begin
    logic [RANK_W-1:0] count;
    count = '0;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      b3_rank[i] <= count;
      count = count + RANK_W'(b2_open[i]);
    end
    b3_total     <= count;
    b3_resolving <= b2_resolving;
    b3_moved     <= b2_moved;
    b3_label     <= b2_label;
    b3_rpacked   <= b2_rpacked;
    b3_open      <= b2_open;
    b3_ratom     <= b2_ratom;
    b3_it        <= b2_it;
    b3_next      <= {b2_it.pos[POS_W-1:SLOT_W] + BLK_W'(1), SLOT_W'(0)};
  end

  logic                  b4_block;
  logic  [BLOCK_IDS-1:0] b4_cut;
  logic  [   ATOM_W-1:0] b4_ratom;
  // The last key itself is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  iter_t                 b4_it;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [    POS_W-1:0] b4_rpos;
  logic                  b4_moved;
  logic                  b4_label;
  logic                  b4_rpacked;

  // A pending gallop of the resolving atom starts after the compared block,
  // whose last key the frame already holds.
  always_ff @(posedge clk) begin
    logic [RANK_W-1:0] keep;
    keep = (b3_total - RANK_W'(1)) >> 1;
    for (int i = 0; i < BLOCK_IDS; i++) b4_cut[i] <= b3_open[i] && (b3_rank[i] > keep);
    b4_block <= b3_resolving && (b3_total >= RANK_W'(2));
    b4_ratom <= b3_ratom;
    b4_it    <= b3_it;
    b4_moved <= b3_moved;
    b4_label <= b3_label;
    b4_rpacked <= b3_rpacked;
    // A packed iterator has already moved past the compared block.
    if (!b3_moved || b3_rpacked) b4_rpos <= b3_it.pos;
    else if (b3_next < b3_it.end_pos) b4_rpos <= b3_next;
    else b4_rpos <= b3_it.end_pos;
  end

  logic                 r5_block;
  logic [BLOCK_IDS-1:0] r5_cut;
  logic [   ATOM_W-1:0] r5_ratom;
  logic [    POS_W-1:0] r5_rpos;
  logic                 r5_moved;
  logic                 r5_rprior;
  logic                 r5_rend;
  logic                 r5_label;
  logic                 r5_rpacked;

  always_ff @(posedge clk) begin
    r5_rpacked <= b4_rpacked;
    r5_block  <= b4_block;
    r5_cut    <= b4_cut;
    r5_ratom  <= b4_ratom;
    r5_rpos   <= b4_rpos;
    r5_moved  <= b4_moved;
    r5_label  <= b4_label;
    r5_rend   <= (b4_rpos >= b4_it.end_pos);
    r5_rprior <= !b4_moved && !b4_it.last_valid && (b4_it.pos != b4_it.first_pos);
  end

  always_comb begin
    p5_scan.work   = r5_work;
    p5_scan.drive  = r5_drive;
    p5_scan.wide   = r5_wide;
    p5_scan.start  = r5_start;
    p5_scan.half   = r5_half;
    p5_scan.stop   = r5_stop;
    p5_scan.mask   = r5_mask;
    p5_scan.block  = r5_block;
    p5_scan.cut    = r5_cut;
    p5_scan.ratom  = r5_ratom;
    p5_scan.rpos   = r5_rpos;
    p5_scan.moved  = r5_moved;
    p5_scan.rprior = r5_rprior;
    p5_scan.rend   = r5_rend;
    p5_scan.label  = r5_label;
    p5_scan.stuck  = r5_stuck;
    p5_scan.midline = r5_midline;
    p5_scan.packed_driver = r5_packed;
    p5_scan.rpacked = r5_rpacked;
  end

endmodule
