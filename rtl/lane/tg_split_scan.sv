// ============================================================================
// tg_split_scan.sv : Per-depth work scan of a split operation
// ============================================================================

module tg_split_scan
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     p1_valid,
    input  op_e                                      p1_op,
    input  op_e                                      p1_pend,
    input  logic             [LEVEL_W-1:0]           p1_depth,
    // Only the driver iterators, bounds, masks and done flags are scanned.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t           [ DEPTHS-1:0]           frame_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [ LEVELS-1:0]           p5_work,
    output logic             [ LEVELS-1:0]           p5_drive,
    output logic             [ LEVELS-1:0]           p5_wide,
    output logic             [ LEVELS-1:0][POS_W-1:0] p5_start,
    output logic             [ LEVELS-1:0][POS_W-1:0] p5_half,
    output logic             [ LEVELS-1:0][POS_W-1:0] p5_stop,
    output logic             [ LEVELS-1:0][BLOCK_IDS-1:0] p5_mask
);

  // The driver range of every depth is scanned in four stages, so that the
  // increment, the 40-bit subtract and the halving add each get a stage.

  // ==========================================================================
  // P1: driver range of every depth
  // ==========================================================================
  logic                                  s2_scan;
  logic [LEVEL_W-1:0]                    s2_cur;
  op_e                                   s2_pend;
  logic [ LEVELS-1:0][    POS_W-1:0]     s2_pos;
  logic [ LEVELS-1:0][    POS_W-1:0]     s2_stop;
  logic [ LEVELS-1:0]                    s2_done;
  logic [ LEVELS-1:0][BLOCK_IDS-1:0]     s2_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_scan <= 1'b0;
    end else begin
      s2_scan <= p1_valid && (p1_op == OP_SPLIT);
    end
  end

  always_ff @(posedge clk) begin
    s2_cur  <= p1_depth;
    s2_pend <= p1_pend;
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
    for (int d = 0; d < LEVELS; d++) begin
      logic [POS_W-1:0] step;
      step = '0;
      if (s2_advance && (LEVEL_W'(d) == s2_cur)) begin
        step = (d == 0) ? POS_W'(BLOCK_IDS) : POS_W'(BLOCK_IDS) - POS_W'(s2_pos[d][SLOT_W-1:0]);
      end
      s3_start[d] <= s2_pos[d] + step;
    end
  end

  // ==========================================================================
  // P3: span beyond the current block
  // ==========================================================================
  logic                              s4_scan;
  logic [LEVEL_W-1:0]                s4_cur;
  op_e                               s4_pend;
  logic [ LEVELS-1:0][      POS_W:0] s4_span;
  logic [ LEVELS-1:0][    POS_W-1:0] s4_start;
  logic [ LEVELS-1:0][    POS_W-1:0] s4_stop;
  logic [ LEVELS-1:0]                s4_done;
  logic [ LEVELS-1:0][BLOCK_IDS-1:0] s4_mask;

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
    for (int d = 0; d < LEVELS; d++) s4_span[d] <= {1'b0, s3_stop[d]} - {1'b0, s3_start[d]};
  end

  // ==========================================================================
  // P4: work per depth and the halving point
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int d = 0; d < LEVELS; d++) begin
      logic entered;
      logic drive;
      logic survivors;
      // An entry still to be made leaves its frame stale.
      entered = (LEVEL_W'(d) < s4_cur)
            || ((LEVEL_W'(d) == s4_cur) && (s4_pend != OP_ENTER) && (s4_pend != OP_START));
      drive = !s4_done[d] && !s4_span[d][POS_W] && (s4_span[d] != '0);
      survivors = (s4_mask[d] != '0) && ((LEVEL_W'(d) < s4_cur) || (s4_pend == OP_BIND));
      p5_work[d]  <= s4_scan && entered && (drive || survivors);
      p5_drive[d] <= drive;
      p5_wide[d]  <= (s4_span[d][POS_W:5] != '0);
      p5_half[d]  <= (s4_start[d] + POS_W'(s4_span[d][POS_W:1])) & ~POS_W'(LINE_IDS - 1);
    end
    p5_start <= s4_start;
    p5_stop  <= s4_stop;
    p5_mask  <= s4_mask;
  end

endmodule
