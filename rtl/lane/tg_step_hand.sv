// ============================================================================
// tg_step_hand.sv : Write-back of the split and hand-over operations
// ============================================================================

module tg_step_hand
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input rel_t [QUERIES-1:0][RELATIONS-1:0] rel,
    // Only the atoms of the variable records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input var_t [QUERIES-1:0][   DEPTHS-1:0] plan_var,

    input step_t                p5,
    input frame_t               p5_fr,
    input keys_t                p5_keys,
    input scratch_t             p5_sc,
    input iter_t                p5_it,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [KEY_W-1:0] p5_prior_key,

    input scan_t scan,

    // The packed flag of the hand-over is used by the split unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input hand_t               hand,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [  POS_W-1:0] hand_prior,
    input logic                hand_group_valid,
    input logic  [GROUP_W-1:0] hand_group,

    output logic   hand_op,
    output wb_t    hand_wb,
    output frame_t hand_frame,
    output logic   hand_write
);

  logic       [  QID_W-1:0] q;
  logic       [LEVEL_W-1:0] d;
  // The depth of a filled beat reaches this stage in the step record.
  /* verilator lint_off UNUSEDSIGNAL */
  hand_beat_t               beat_in;
  /* verilator lint_on UNUSEDSIGNAL */
  hand_beat_t               beat_out;

  assign q = p5.query;
  assign d = p5.depth;
  assign beat_in = hand_beat_t'(p5.data[SPLIT_BEAT_W-1:0]);
  assign hand_op = (p5.op == OP_SPLIT) || (p5.op == OP_SEND) || (p5.op == OP_FILL)
                || (p5.op == OP_PRIOR) || (p5.op == OP_COPY) || (p5.op == OP_CUT);

  // ==========================================================================
  // Handed frame of the split depth and the donor's cut
  // ==========================================================================
  // SEND and COPY build the handed head alike, and SEND's head beat and CUT
  // write the same cut into the donor's frame.
  logic       range;
  logic       block;
  hand_head_t head_out;
  frame_t     cut_fr;

  assign range = (hand.form == HAND_HALF) || (hand.form == HAND_REST);
  assign block = (hand.form == HAND_BLOCK);

  always_comb begin
    head_out             = '0;
    head_out.form        = hand.form;
    head_out.driver      = p5_fr.driver;
    head_out.lb          = p5_fr.lb;
    head_out.ub          = ((d == '0) && range) ? BOUND_W'(hand.stop) : p5_fr.ub;
    head_out.key         = p5_fr.key;
    head_out.prior       = hand_prior;
    head_out.mask        = range ? '0 : hand.mask;
    head_out.unres       = (block && !hand.label) ? hand.mask : '0;
    head_out.lpend       = (block && hand.label) ? hand.mask : '0;
    head_out.ratom       = hand.ratom;
    head_out.label       = block && hand.label;
    head_out.rprior      = block && hand.rprior;
    head_out.drv_done    = !range;
    head_out.block_pos   = range ? hand.start : p5_fr.block_pos;
    head_out.group_valid = hand_group_valid;
    head_out.group       = hand_group;

    cut_fr = p5_fr;
    if (hand.form == HAND_SURV) begin
      cut_fr.mask = '0;
    end else if (block) begin
      cut_fr.mask  = p5_fr.mask & ~hand.mask;
      cut_fr.unres = p5_fr.unres & ~hand.mask;
      cut_fr.lpend = p5_fr.lpend & ~hand.mask;
    end else begin
      if (d == '0) cut_fr.ub = BOUND_W'(hand.start);
      else cut_fr.iter[p5_fr.driver].end_pos = hand.start;
      // A packed driver inside a line still loads the rest of that line.
      if ((hand.form == HAND_REST) && !hand.advance && !hand.midline) cut_fr.drv_done = 1'b1;
    end
  end

  // Handed iterator of one atom at the split depth
  function automatic iter_t handed(input iter_t it, input logic [ATOM_W-1:0] atom,
                                   input logic [ATOM_W-1:0] driver);
    iter_t r;
    r = it;
    if ((d == hand.depth) && range && ((d == '0) || (atom == driver))) begin
      r.pos             = hand.start;
      r.end_pos         = hand.stop;
      r.last_valid      = 1'b0;
      r.line_last_valid = 1'b0;
      if (d == '0) r.first_pos = hand.start;
    end
    // Between a compare and its gallop the last key already belongs to
    // the compared block, so the position moves past that block.
    if ((d == hand.depth) && hand.moved && (atom == hand.ratom)) r.pos = hand.rpos;
    return r;
  endfunction

  // ==========================================================================
  // Lowest pending label of a recipient's head
  // ==========================================================================
  // A recipient starts from the head beat of a FILL or from the head of a
  // COPY. The group fields of the head are taken by the counts unit.
  /* verilator lint_off UNUSEDSIGNAL */
  hand_head_t                 start_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       label_found;
  logic       [BLOCK_IDS-1:0] label_hot;
  logic       [   SLOT_W-1:0] label_slot;
  logic                       unused_pick;

  assign start_head = (p5.op == OP_COPY) ? head_out : hand_head_t'(beat_in.body);

  tg_first_set #(
      .WIDTH(BLOCK_IDS)
  ) u_label_pick (
      .set  (start_head.lpend),
      .found(label_found),
      .hot  (label_hot),
      .index(label_slot)
  );

  assign unused_pick = ^{label_found, label_hot};

  logic ratom_packed;
  logic driver_packed;

  assign ratom_packed  = rel[q][plan_var[q][d].atoms[start_head.ratom].rel].is_packed;
  assign driver_packed = rel[q][plan_var[q][d].atoms[start_head.driver].rel].is_packed;

  // ==========================================================================
  // Write-back
  // ==========================================================================
  always_comb begin
    wb_t        w;
    frame_t     nf;
    hand_cand_t cand;
    logic       start;

    w          = '0;
    w.ctx      = p5.ctx;
    w.depth    = d;
    nf         = p5_fr;
    hand_write = 1'b0;
    beat_out   = '0;
    cand       = '0;
    start      = 1'b0;

    unique case (p5.op)
      // ----------------------------------------------------------------------
      // Donor: pick the shallowest depth with work
      // ----------------------------------------------------------------------
      OP_SPLIT: begin
        logic [  LEVEL_W-1:0] sd;
        logic                 sd_work;
        logic                 sd_drive;
        logic                 sd_wide;
        logic [    POS_W-1:0] sd_start;
        logic [    POS_W-1:0] sd_half;
        logic [    POS_W-1:0] sd_stop;
        logic [BLOCK_IDS-1:0] sd_mask;
        logic                 sd_stuck;
        logic                 sd_midline;
        logic                 sd_packed;
        logic                 blocked;
        logic [   LEVELS-1:0] work;
        // Open candidates of the current depth are work once its driver has
        // nothing beyond the block. A resolving list at its end can match
        // none of them.
        for (int k = 0; k < LEVELS; k++) begin
          work[k] = scan.work[k] || ((LEVEL_W'(k) == d) && !scan.drive[k] && scan.block
                                     && (scan.label || !scan.rend));
        end
        // The fields of the split depth are selected in the same loop, so that
        // no select by a depth can pass LEVELS.
        sd       = '0;
        sd_work  = scan.work[0];
        sd_drive = scan.drive[0];
        sd_wide  = scan.wide[0];
        sd_start = scan.start[0];
        sd_half  = scan.half[0];
        sd_stop  = scan.stop[0];
        sd_mask  = scan.mask[0];
        sd_stuck  = scan.stuck[0];
        sd_midline = scan.midline[0];
        sd_packed = scan.packed_driver[0];
        for (int k = LEVELS - 1; k >= 0; k--) begin
          if (work[k]) begin
            sd       = LEVEL_W'(k);
            sd_work  = scan.work[k];
            sd_drive = scan.drive[k];
            sd_wide  = scan.wide[k];
            sd_start = scan.start[k];
            sd_half  = scan.half[k];
            sd_stop  = scan.stop[k];
            sd_mask  = scan.mask[k];
            sd_stuck  = scan.stuck[k];
            sd_midline = scan.midline[k];
            sd_packed = scan.packed_driver[k];
          end
        end
        // A gallop of the driver in progress holds probes of the old range.
        // Until MRET writes back, the frame holds the positions from before
        // the merge, and the merge may already have passed the cut.
        blocked = (sd == d) && ((sd_drive && (p5.pend == OP_SEEK) && p5_sc.driver)
                             || (p5.pend == OP_MRET));
        w.keep = 1'b1;
        w.split_done = 1'b1;
        // A split depth whose packed driver has only the rest of its line
        // left refuses, because its later blocks would follow handed keys.
        w.split_ok = (work != '0) && !blocked && !sd_stuck;
        w.hand.depth = sd;
        w.hand.advance = ((p5.pend == OP_LOAD) || (p5.pend == OP_ROOT) || (p5.pend == OP_PRIOR))
                      && (sd == d);
        w.hand.stop = sd_stop;
        w.hand.mask = sd_mask;
        w.hand.ratom = scan.ratom;
        w.hand.rpos = scan.rpos;
        w.hand.moved = scan.moved && (sd == d);
        w.hand.rprior = scan.rprior && !scan.label;
        w.hand.label = scan.label;
        w.hand.midline = sd_midline;
        w.hand.is_packed = sd_packed;
        if (!sd_drive && !sd_work) begin
          w.hand.form  = HAND_BLOCK;
          w.hand.start = sd_start;
          w.hand.mask  = scan.cut;
          w.hand.is_packed = scan.rpacked;
        end else if (!sd_drive) begin
          w.hand.form  = HAND_SURV;
          w.hand.start = sd_start;
        end else if (sd_wide) begin
          w.hand.form  = HAND_HALF;
          w.hand.start = sd_half;
        end else begin
          w.hand.form  = HAND_REST;
          w.hand.start = sd_start;
        end
        w.res_valid = w.split_ok;
        w.res.kind  = RES_SPLIT;
        w.res.depth = sd;
      end

      // ----------------------------------------------------------------------
      // Donor: one hand-over beat from the frames
      // ----------------------------------------------------------------------
      OP_SEND: begin
        w.keep         = 1'b1;
        w.beat_valid   = 1'b1;
        beat_out.kind  = p5.beat;
        beat_out.depth = d;
        beat_out.atom  = ATOM_W'(p5.sub);
        unique case (p5.beat)
          BEAT_KEY: beat_out.body = BEAT_BODY_W'(p5_keys[d]);
          BEAT_ITER: begin
            beat_out.body = BEAT_BODY_W'(handed(p5_fr.iter[ATOM_W'(p5.sub)], ATOM_W'(p5.sub),
                                                p5_fr.driver));
          end
          BEAT_CAND: begin
            cand.base = (SLOT_W + 1)'(CAND_BEAT * int'(p5.sub));
            for (int j = 0; j < CAND_BEAT; j++) begin
              int unsigned slot;
              slot = CAND_BEAT * int'(p5.sub) + j;
              if (slot < BLOCK_IDS) cand.keys[j] = p5_fr.cand[slot[SLOT_W-1:0]];
            end
            beat_out.body = BEAT_BODY_W'(cand);
          end
          default: begin
            beat_out.body = BEAT_BODY_W'(head_out);
            // The donor gives up what the beats carry.
            hand_write    = 1'b1;
            nf            = cut_fr;
          end
        endcase
        w.beat = beat_out;
      end

      // ----------------------------------------------------------------------
      // Recipient: one hand-over beat into the frames
      // ----------------------------------------------------------------------
      OP_FILL: begin
        hand_write = 1'b1;
        w.keep     = 1'b1;
        unique case (beat_in.kind)
          BEAT_KEY: begin
            nf          = '0;
            nf.key      = KEY_W'(beat_in.body);
            nf.drv_done = 1'b1;
          end
          BEAT_ITER: nf.iter[beat_in.atom] = iter_t'(beat_in.body[$bits(iter_t)-1:0]);
          BEAT_CAND: begin
            cand = hand_cand_t'(beat_in.body);
            for (int i = 0; i < BLOCK_IDS; i++) begin
              for (int j = 0; j < CAND_BEAT; j++) begin
                if (int'(cand.base) + j == i) nf.cand[i] = cand.keys[j];
              end
            end
          end
          default:   start = 1'b1;
        endcase
      end

      // ----------------------------------------------------------------------
      // Recipient within the lane: one donor frame into the recipient's
      // ----------------------------------------------------------------------
      OP_COPY: begin
        hand_write = 1'b1;
        w.ctx      = p5.dest;
        w.keep     = 1'b1;
        if (d < hand.depth) begin
          nf          = '0;
          nf.key      = p5_fr.key;
          nf.drv_done = 1'b1;
        end else if (d == hand.depth) begin
          for (int a = 0; a < ATOMS; a++) begin
            nf.iter[a] = handed(p5_fr.iter[a], ATOM_W'(a), p5_fr.driver);
          end
          start = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Donor within the lane: the cut, after the copies
      // ----------------------------------------------------------------------
      OP_CUT: begin
        hand_write = 1'b1;
        w.keep     = 1'b1;
        w.cut      = 1'b1;
        nf         = cut_fr;
      end

      // ----------------------------------------------------------------------
      // Recipient: last key below the handed driver range
      // ----------------------------------------------------------------------
      OP_PRIOR: begin
        logic [ATOM_W-1:0] atom;
        atom                     = ATOM_W'(p5.sub);
        hand_write               = 1'b1;
        nf.iter[atom].last_valid = 1'b1;
        // A packed PRIOR reads the whole line before the handed position.
        nf.iter[atom].last_key   = p5.is_packed ? p5.dec.line_last : p5_prior_key;
        w.op                     = (atom == p5_fr.driver) ? OP_LOAD : OP_ISECT;
        w.base                   = line_of(rel[q][plan_var[q][d].atoms[atom].rel].nbr_base);
        w.off_a                  = pos_line(p5.is_packed, p5_it.pos);
        w.unpack                 = decode_request(p5.is_packed, atom == p5_fr.driver, p5_fr.lb, 1'b1,
                                           p5_it.pos[5:2]);
      end

      default: ;
    endcase

    // ------------------------------------------------------------------------
    // Recipient start from the handed head
    // ------------------------------------------------------------------------
    if (start) begin
      w.keep       = 1'b0;
      nf.driver    = start_head.driver;
      nf.lb        = start_head.lb;
      nf.ub        = start_head.ub;
      nf.key       = start_head.key;
      nf.mask      = start_head.mask;
      nf.unres     = start_head.unres;
      nf.lpend     = start_head.lpend;
      nf.ratom     = start_head.ratom;
      nf.drv_done  = start_head.drv_done;
      nf.block_pos = start_head.block_pos;
      if (start_head.form == HAND_SURV) begin
        w.op       = OP_BIND;
        w.local_op = 1'b1;
      end else if ((start_head.form == HAND_BLOCK) && start_head.label) begin
        w.op    = OP_LABEL;
        w.base  = line_of(plan_var[q][d].label_base);
        w.off_a = LINE_ADDR_W'(nf.cand[label_slot][KEY_W-1:9]);
      end else if ((start_head.form == HAND_BLOCK) && !start_head.rprior) begin
        w.op     = OP_ISECT;
        w.base   = line_of(rel[q][plan_var[q][d].atoms[start_head.ratom].rel].nbr_base);
        w.off_a  = pos_line(ratom_packed, nf.iter[start_head.ratom].pos);
        w.unpack = decode_request(ratom_packed, 1'b0, '0, 1'b1, nf.iter[start_head.ratom].pos[5:2]);
      end else if (start_head.form == HAND_BLOCK) begin
        w.op     = OP_PRIOR;
        w.sub    = OPEN_W'(start_head.ratom);
        w.base   = line_of(rel[q][plan_var[q][d].atoms[start_head.ratom].rel].nbr_base);
        w.off_a  = pos_line(ratom_packed, start_head.prior);
        w.unpack = decode_request(ratom_packed, 1'b0, '0, 1'b0, '0);
      end else if (d == '0) begin
        w.op       = OP_ROOT;
        w.local_op = 1'b1;
      end else begin
        w.op     = OP_PRIOR;
        w.sub    = OPEN_W'(start_head.driver);
        w.base   = line_of(rel[q][plan_var[q][d].atoms[start_head.driver].rel].nbr_base);
        w.off_a  = pos_line(driver_packed, start_head.prior);
        w.unpack = decode_request(driver_packed, 1'b0, '0, 1'b0, '0);
      end
    end

    hand_wb    = w;
    hand_frame = nf;
  end

endmodule
