// ============================================================================
// tg_step_frames.sv : Frame RAMs, operands, compare units and split scan
// ============================================================================

module tg_step_frames
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  query_t [QUERIES-1:0]                                          qry,
    input  rel_t   [QUERIES-1:0][RELATIONS-1:0]                           rel,
    input  var_t   [QUERIES-1:0][DEPTHS-1:0]                              plan_var,
    output logic   [QUERIES-1:0][DEPTHS-1:0][OPEN_CNT_W-1:0]              open_n,
    output logic   [QUERIES-1:0][DEPTHS-1:0][ MAX_OPENS-1:0][LEVEL_W-1:0] open_depth,
    output logic   [QUERIES-1:0][DEPTHS-1:0][ MAX_OPENS-1:0][ ATOM_W-1:0] open_atom,
    input  logic                                                          step_valid,
    input  step_t                                                         step,

    // P2 operands
    output logic                   p2_valid,
    output step_t                  p2,
    output frame_t                 p2_fr,
    output keys_t                  p2_keys,
    output scratch_t               p2_sc,
    output iter_t                  p2_it,
    output logic     [  BLK_W-1:0] p2_index,
    output logic                   p2_drv_packed,
    output logic     [  POS_W-1:0] p2_drv_pos,
    output logic     [  POS_W-1:0] p2_drv_end,
    output logic     [LEVEL_W-1:0] p2_target_depth,
    output logic     [ ATOM_W-1:0] p2_target_atom,
    output logic     [ LINE_W-1:0] p2_line_b,

    // relation sizes and ends of the lists that a binding opens
    output logic [MAX_OPENS-1:0]              p2_open_live,
    output logic [MAX_OPENS-1:0][BOUND_W-1:0] p2_open_n,
    output logic [MAX_OPENS-1:0][  POS_W-1:0] p2_open_e,

    // compare units at P5
    output seek_out_t  seek_out,
    output isect_out_t isect_out,
    output logic       check_a_valid,
    output logic       check_a_bad,
    output logic       check_b_valid,
    output logic       check_b_bad,

    // split scan at P5
    output scan_t                            scan,

    // P6 writes
    input  logic                   wr_frame,
    input  logic     [LEVEL_W-1:0] wr_depth,
    input  frame_t                 wr_data,
    input  logic                   wr_scratch,
    input  scratch_t               wr_scratch_data,
    input  logic     [  CTX_W-1:0] wr_ctx,
    output frame_t                 pw_data
);

  // ==========================================================================
  // Open table: lists that a binding at each depth opens
  // ==========================================================================

  // Plans change only while a slot is loading, so the table is derived and
  // registered here instead of searching the variable records per binding.
  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int s = 0; s < DEPTHS; s++) begin
        int unsigned found;
        found = 0;
        open_depth[q][s] <= '0;
        open_atom[q][s]  <= '0;
        for (int e = 1; e < LEVELS; e++) begin
          for (int a = 0; a < ATOMS; a++) begin
            if ((e > s) && (LEVEL_W'(e) < qry[q].nvars) && (3'(a) < plan_var[q][e].natoms)
                && (plan_var[q][e].atoms[a].src == LEVEL_W'(s)) && (found < MAX_OPENS)) begin
              open_depth[q][s][found] <= LEVEL_W'(e);
              open_atom[q][s][found]  <= ATOM_W'(a);
              found++;
            end
          end
        end
        open_n[q][s] <= OPEN_CNT_W'(found);
      end
    end
  end

  // Packed atoms of every variable, for the split scan
  logic [QUERIES-1:0][DEPTHS-1:0][ATOMS-1:0] atom_packed;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int s = 0; s < DEPTHS; s++) begin
        for (int a = 0; a < ATOMS; a++) begin
          atom_packed[q][s][a] <= rel[q][plan_var[q][s].atoms[a].rel].is_packed;
        end
      end
    end
  end

  // ==========================================================================
  // PR: step record registered, frame and pair buffer reads
  // ==========================================================================
  // Every RAM gets its own read enable and read address register, so that no
  // flop drives more than one RAM's macros and the enable logic ends at a flop.
  localparam int COPY_SCRATCH = LEVELS;
  localparam int COPY_PAIR = LEVELS + 1;
  localparam int COPIES = LEVELS + 2;

  logic                          pr_valid;
  logic                          pr_read;
  step_t                         pr;
  (* keep *)logic  [COPIES-1:0]            pr_re;
  (* keep *)logic  [COPIES-1:0][CTX_W-1:0] pr_addr;
  logic                          pr_partner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pr_valid <= 1'b0;
      pr_read  <= 1'b0;
      pr_re    <= '0;
    end else begin
      pr_valid <= step_valid;
      pr_read  <= step_valid && !step.partial;
      for (int k = 0; k < COPIES; k++) begin
        pr_re[k] <= step_valid && !step.partial && ((k != COPY_PAIR) || step.pair || step.stored);
      end
    end
  end

  always_ff @(posedge clk) begin
    pr <= step;
    pr_addr    <= {COPIES{step.ctx}};
    pr_partner <= step.stored ? step.word : !step.half;
  end

  frame_t   [DEPTHS-1:0]            frame_rd;
  scratch_t                         scratch_rd;
  logic     [LINE_W-1:0]            partner_rd;
  unpack_t                          partner_dec;


  (* keep *)logic     [  LEVELS:0]            pw_we;
  (* keep *)logic     [  LEVELS:0][CTX_W-1:0] pw_addr;
  scratch_t                         pw_scratch_data;

  for (genvar d = LEVELS; d < DEPTHS; d++) begin : g_frame_pad
    assign frame_rd[d] = '0;
  end

  for (genvar d = 0; d < LEVELS; d++) begin : g_frame
    tg_ram_1r1w #(
        .WORDS(CTX_PER_LANE),
        .WIDTH($bits(frame_t))
    ) u_frame (
        .clk  (clk),
        .we   (pw_we[d]),
        .waddr(pw_addr[d]),
        .wdata(pw_data),
        .re   (pr_re[d]),
        .raddr(pr_addr[d]),
        .rdata(frame_rd[d])
    );
  end

  tg_ram_1r1w #(
      .WORDS(CTX_PER_LANE),
      .WIDTH($bits(scratch_t))
  ) u_scratch (
      .clk  (clk),
      .we   (pw_we[LEVELS]),
      .waddr(pw_addr[LEVELS]),
      .wdata(pw_scratch_data),
      .re   (pr_re[COPY_SCRATCH]),
      .raddr(pr_addr[COPY_SCRATCH]),
      .rdata(scratch_rd)
  );

  // Every line of a seek step is kept as well, in the word that the step
  // record names, so that the block a seek finds is used without a re-read.
  // A packed line is kept decoded, with the fields of its block.
  tg_ram_1r1w #(
      .WORDS(2 * CTX_PER_LANE),
      .WIDTH(PAIR_W)
  ) u_pair (
      .clk  (clk),
      .we   (pr_valid && (pr.partial || (pr.op == OP_SEEK))),
      .waddr({pr.ctx, pr.half ^ pr.word}),
      .wdata({pr.dec, pr.data}),
      .re   (pr_re[COPY_PAIR]),
      .raddr({pr_addr[COPY_PAIR], pr_partner}),
      .rdata({partner_dec, partner_rd})
  );

  logic  p1_valid;
  step_t p1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= pr_read;
    end
  end

  always_ff @(posedge clk) begin
    p1 <= pr;
  end

  // ==========================================================================
  // P1: operand select
  // ==========================================================================
  logic      [LEVEL_W-1:0] p1_target_depth;
  logic      [ ATOM_W-1:0] p1_target_atom;
  frame_t                  p1_fr;
  frame_t                  p1_frd;
  keys_t                   p1_keys;
  logic      [ ATOM_W-1:0] p1_index;
  iter_t                   p1_it;
  logic      [ LINE_W-1:0] p1_line_a;
  logic      [ LINE_W-1:0] p1_line_b;
  unpack_t                 p1_dec_a;
  unpack_t                 p1_dec_b;
  seek_in_t                p1_seek;
  isect_in_t               p1_isect;
  seek_in_t                p2_seek;
  isect_in_t               p2_isect;
  unpack_t                 p2_dec_b;


  always_comb begin
    p1_target_depth = open_depth[p1.query][p1.depth][p1.sub];
    p1_target_atom  = open_atom[p1.query][p1.depth][p1.sub];
    p1_frd          = frame_rd[p1.depth];
    p1_fr           = (p1.op == OP_OPEN) ? frame_rd[p1_target_depth] : p1_frd;
    for (int d = 0; d < DEPTHS; d++) p1_keys[d] = frame_rd[d].key;

    unique case (p1.op)
      OP_LOAD:  p1_index = p1_frd.driver;
      OP_ISECT: p1_index = p1_frd.ratom;
      OP_SEEK:  p1_index = scratch_rd.atom;
      OP_PRIOR: p1_index = ATOM_W'(p1.sub);
      default:  p1_index = '0;
    endcase
    p1_it            = p1_frd.iter[p1_index];

    p1_line_a        = ((p1.pair && p1.half) || p1.stored) ? partner_rd : p1.data;
    p1_line_b        = (p1.pair && !p1.half) ? partner_rd : p1.data;
    p1_dec_a         = ((p1.pair && p1.half) || p1.stored) ? partner_dec : p1.dec;
    p1_dec_b         = (p1.pair && !p1.half) ? partner_dec : p1.dec;

    p1_seek          = '0;
    p1_seek.is_packed = p1.is_packed;
    p1_seek.from_pos = p1_it.pos;
    p1_seek.end_pos  = p1_it.end_pos;
    if (p1.op == OP_LOAD) begin
      p1_seek.state.phase   = SEEK_CHECK;
      p1_seek.state.probe_a = p1.is_packed ? BLK_W'(p1_it.pos[POS_W-1:6])
                                           : p1_it.pos[POS_W-1:SLOT_W];
      p1_seek.target        = p1_frd.lb;
    end else begin
      p1_seek.state  = scratch_rd.state;
      p1_seek.target = scratch_rd.target;
    end

    p1_isect.cand     = p1_frd.cand;
    p1_isect.unres    = p1_frd.unres;
    p1_isect.is_packed = p1.is_packed;
    p1_isect.block    = p1.is_packed ? BLK_W'(p1_it.pos[POS_W-1:6]) : p1_it.pos[POS_W-1:SLOT_W];
    p1_isect.from_pos = p1_it.pos;
    p1_isect.end_pos  = p1_it.end_pos;
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    p2              <= p1;
    p2.data         <= p1_line_a;
    p2.dec          <= p1_dec_a;
    p2_line_b       <= p1_line_b;
    p2_dec_b        <= p1_dec_b;
    p2_fr           <= p1_fr;
    p2_keys         <= p1_keys;
    p2_sc           <= scratch_rd;
    p2_it           <= p1_it;
    // Block index of the position, a line index for a packed list
    p2_index        <= p1.is_packed ? BLK_W'(p1_it.pos[POS_W-1:6]) : p1_it.pos[POS_W-1:SLOT_W];
    p2_drv_packed   <= atom_packed[p1.query][p1.depth][p1_frd.driver];
    // The driver's position has already moved past the block being resolved,
    // so its remainder is counted from the block's first position.
    p2_drv_pos      <= p1_frd.block_pos;
    p2_drv_end      <= p1_frd.iter[p1_frd.driver].end_pos;
    p2_target_depth <= p1_target_depth;
    p2_target_atom  <= p1_target_atom;
    p2_seek         <= p1_seek;
    p2_isect        <= p1_isect;
  end

  // Bounds of every opened list
  // The relation size and end are looked up here, two stages ahead of their
  // compares at P3, because the query and depth selects fan out over the
  // whole plan.
  always_ff @(posedge clk) begin
    for (int i = 0; i < MAX_OPENS; i++) begin
      logic [LEVEL_W-1:0] depth;
      logic [ ATOM_W-1:0] atom;
      logic [  REL_W-1:0] r;
      depth = open_depth[p1.query][p1.depth][i];
      atom  = open_atom[p1.query][p1.depth][i];
      r     = plan_var[p1.query][depth].atoms[atom].rel;
      p2_open_live[i] <= (OPEN_CNT_W'(i) < open_n[p1.query][p1.depth]);
      p2_open_n[i]    <= rel[p1.query][r].n;
      p2_open_e[i]    <= rel[p1.query][r].e;
    end
  end

  // ==========================================================================
  // P2 to P4: seek, compare, list checks
  // ==========================================================================
  // The units have a fixed latency, so their valid outputs and some result
  // fields are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             seek_valid;
  logic             isect_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             list_op;
  logic [BLK_W-1:0] check_block_a;
  logic [BLK_W-1:0] line_pos;
  logic [BLK_W-1:0] line_read;
  logic             after_a;
  logic             after_b;

  // A packed line lies wholly at or after the position when it is a later
  // line, or the position's own line with the position at its first slot.
  // A PRIOR reads the line before the position.
  always_comb begin
    line_pos  = BLK_W'(p2_it.pos[POS_W-1:6]);
    line_read = (p2.op == OP_SEEK) ? p2_sc.state.probe_a : line_pos;
    after_a   = (p2.op != OP_PRIOR) && ((line_read > line_pos)
             || ((line_read == line_pos) && (p2_it.pos[5:0] == '0)));
    after_b   = (p2_sc.state.probe_b > line_pos)
             || ((p2_sc.state.probe_b == line_pos) && (p2_it.pos[5:0] == '0));
  end

  // Every packed line read is checked, a PRIOR's included.
  assign list_op       = (p2.op == OP_LOAD) || (p2.op == OP_SEEK) || (p2.op == OP_ISECT)
                      || ((p2.op == OP_PRIOR) && p2.is_packed);
  assign check_block_a = (p2.op == OP_SEEK) ? p2_sc.state.probe_a : p2_it.pos[POS_W-1:SLOT_W];

  tg_seek u_seek (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p2_valid && ((p2.op == OP_LOAD) || (p2.op == OP_SEEK))),
      .in       (p2_seek),
      .line_a   (p2.data),
      .line_b   (p2_line_b),
      .dec_a    (p2.dec),
      .dec_b    (p2_dec_b),
      .out_valid(seek_valid),
      .out      (seek_out)
  );

  tg_isect u_isect (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p2_valid && (p2.op == OP_ISECT)),
      .in       (p2_isect),
      .line     (p2.data),
      .dec      (p2.dec),
      .out_valid(isect_valid),
      .out      (isect_out)
  );

  tg_err_lane u_check_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (p2_valid && list_op),
      .line      (p2.data),
      .block     (check_block_a),
      .from_pos  (p2_it.pos),
      .end_pos   (p2_it.end_pos),
      .last_valid(p2_it.last_valid),
      .last_key  (p2_it.last_key),
      .is_packed (p2.is_packed),
      .dec       (p2.dec),
      .line_after(after_a),
      .pair      (1'b0),
      .pair_line ('0),
      .pair_block('0),
      .pair_line_last('0),
      .out_valid (check_a_valid),
      .bad       (check_a_bad)
  );

  tg_err_lane u_check_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (p2_valid && (p2.op == OP_SEEK) && p2_sc.state.pair),
      .line      (p2_line_b),
      .block     (p2_sc.state.probe_b),
      .from_pos  (p2_it.pos),
      .end_pos   (p2_it.end_pos),
      .last_valid(p2_it.last_valid),
      .last_key  (p2_it.last_key),
      .is_packed (p2.is_packed),
      .dec       (p2_dec_b),
      .line_after(after_b),
      .pair      (1'b1),
      .pair_line (p2.data),
      .pair_block(p2_sc.state.probe_a),
      .pair_line_last(p2.dec.line_last),
      .out_valid (check_b_valid),
      .bad       (check_b_bad)
  );

  // ==========================================================================
  // Split scan, P1 to P5
  // ==========================================================================
  // The root range of depth 0 is never packed.
  logic [LEVELS-1:0] scan_drv_packed;

  always_comb begin
    for (int d = 0; d < LEVELS; d++) begin
      scan_drv_packed[d] = (d != 0) && atom_packed[p1.query][d][frame_rd[d].driver];
    end
  end

  tg_split_scan u_scan (
      .clk     (clk),
      .rst_n   (rst_n),
      .p1_valid(p1_valid),
      .p1_op   (p1.op),
      .p1_pend (p1.pend),
      .p1_depth(p1.depth),
      .p1_seek_other((p1.pend == OP_SEEK) && !scratch_rd.driver),
      .p1_drv_packed(scan_drv_packed),
      .p1_ratom_packed(atom_packed[p1.query][p1.depth][frame_rd[p1.depth].ratom]),
      .p1_ordered(qry[p1.query].ordered),
      .frame_rd(frame_rd),
      .p5_scan (scan)
  );

  // ==========================================================================
  // P6: frame and scratch writes
  // ==========================================================================
  // Writes get a write enable and address register per RAM, for the same
  // fan-out reason as the reads. The next read of the context is at least
  // four cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pw_we <= '0;
    end else begin
      for (int d = 0; d < LEVELS; d++) pw_we[d] <= wr_frame && (wr_depth == LEVEL_W'(d));
      pw_we[LEVELS] <= wr_scratch;
    end
  end

  always_ff @(posedge clk) begin
    pw_addr         <= {(LEVELS + 1) {wr_ctx}};
    pw_data         <= wr_data;
    pw_scratch_data <= wr_scratch_data;
  end

endmodule
