// ============================================================================
// tg_step_wb.sv : Step write-back and next-operation choice
// ============================================================================

module tg_step_wb
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input query_t [QUERIES-1:0]                                             qry,
    input rel_t   [QUERIES-1:0][RELATIONS-1:0]                              rel,
    // Write-back reads the atoms, masks and label fields of the records.
    /* verilator lint_off UNUSEDSIGNAL */
    input var_t   [QUERIES-1:0][   DEPTHS-1:0]                              plan_var,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [QUERIES-1:0][   DEPTHS-1:0][OPEN_CNT_W-1:0]              open_n,
    input logic   [QUERIES-1:0][   DEPTHS-1:0][ MAX_OPENS-1:0][LEVEL_W-1:0] open_depth,
    input logic   [QUERIES-1:0][   DEPTHS-1:0][ MAX_OPENS-1:0][ ATOM_W-1:0] open_atom,

    // The line data and pair flags of the step record end at P2, and only
    // the position and last key of the iterator are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  p5_valid,
    input step_t                                 p5,
    input frame_t                                p5_fr,
    input keys_t                                 p5_keys,
    input scratch_t                              p5_sc,
    input iter_t                                 p5_it,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [    LEVEL_W-1:0]            p5_target_depth,
    input logic     [     ATOM_W-1:0]            p5_target_atom,
    input logic     [  BLOCK_IDS-1:0]            p5_lt_ub,
    input logic     [  BLOCK_IDS-1:0]            p5_ne_ok,
    input logic                                  p5_is_last,
    input logic     [      KEY_W-1:0]            p5_drv_last,
    input logic     [      BLK_W-1:0]            p5_block1,
    input logic     [      BLK_W-1:0]            p5_probe_a,
    input logic     [      BLK_W-1:0]            p5_probe_b,
    input logic                                  p5_probe_pair,
    input logic                                  p5_seek_mode,
    input logic     [  BLOCK_IDS-1:0][KEY_W-1:0] p5_root_cand,
    input logic     [  BLOCK_IDS-1:0]            p5_root_lt,
    input logic     [    BOUND_W-1:0]            p5_root_next,
    input logic                                  p5_root_done,
    input logic     [     ATOM_W-1:0]            p5_driver,
    input logic     [      KEY_W-1:0]            p5_gt,
    input logic     [    BOUND_W-1:0]            p5_lt,
    input logic                                  p5_has_gt,
    input logic     [     SLOT_W-1:0]            p5_bind_slot,
    input logic     [      KEY_W-1:0]            p5_bind_key,
    input logic                                  p5_bind_reject,
    input logic     [LINE_ADDR_W-1:0]            p5_bind_line,
    input logic     [LINE_ADDR_W-1:0]            p5_bind_line1,
    input logic     [LINE_ADDR_W-1:0]            p5_open_line,
    input logic     [LINE_ADDR_W-1:0]            p5_open_line1,
    input logic     [      POS_W-1:0]            p5_off_lo,
    input logic     [      POS_W-1:0]            p5_off_hi,
    input logic                                  p5_off_bad,
    input logic                                  p5_off_empty,
    input logic     [  BLOCK_IDS-1:0]            p5_label_hit,
    input logic     [  BLOCK_IDS-1:0]            p5_label_bit,
    input logic     [    BOUND_W-1:0]            p5_start_ub,
    input logic                                  p5_merge_ok,
    input logic                                  p5_pk_line_end,
    input logic     [      POS_W-1:0]            p5_pk_next,
    input logic     [  BLOCK_IDS-1:0]            p5_in_line,

    // Merge stream engine
    input  logic                     merge_busy,
    input  logic     [1:0][POS_W-1:0] merge_ret_pos,
    input  logic                     merge_ret_done,
    output logic                     merge_offer_valid,
    output merge_start_t             merge_offer,
    output logic                     mret_used,

    // The units have a fixed latency, and the lane uses only some of their
    // result fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input seek_out_t  seek_out,
    input isect_out_t isect_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       check_a_valid,
    input logic       check_a_bad,
    input logic       check_b_valid,
    input logic       check_b_bad,

    input logic   hand_op,
    input wb_t    hand_wb,
    input frame_t hand_frame,
    input logic   hand_write,

    output wb_t                    wb,
    output logic                   wr_frame,
    output logic     [LEVEL_W-1:0] wr_depth,
    output frame_t                 wr_data,
    output logic                   wr_scratch,
    output scratch_t               wr_scratch_data,
    output logic     [  CTX_W-1:0] wr_ctx,
    output logic                   wr_drv_packed
);

  function automatic logic [SLOT_W-1:0] first_survivor(input logic [BLOCK_IDS-1:0] mask);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int i = BLOCK_IDS - 1; i >= 0; i--) begin
      if (mask[i]) slot = SLOT_W'(i);
    end
    return slot;
  endfunction

  function automatic logic [CNT_IDS_W-1:0] popcount(input logic [BLOCK_IDS-1:0] mask);
    logic [CNT_IDS_W-1:0] total;
    total = '0;
    for (int k = 0; k < BLOCK_IDS; k++) total += CNT_IDS_W'(mask[k]);
    return total;
  endfunction

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_NEXT_ATOM,
    ACT_POST,
    ACT_BLOCK_DONE,
    ACT_ADVANCE
  } act_e;

  act_e                     act;
  frame_t                   nf;
  scratch_t                 nsc;
  logic     [BLOCK_IDS-1:0] m;
  logic                     atom_first;
  logic     [   ATOM_W-1:0] atom_from;
  wb_t                      w;
  // Write-back reads the atoms and label fields of the variable record.
  /* verilator lint_off UNUSEDSIGNAL */
  var_t                     wb_var;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    QID_W-1:0] wb_q;
  logic     [  LEVEL_W-1:0] wb_d;
  logic                     wb_leaf;
  logic                     group_leaf;
  logic                     list_bad;
  logic                     found_word;
  logic                     seek_found;
  logic                     merge_enter;
  logic     [    ATOMS-1:0] atom_packed;
  logic                     open_packed;
  logic                     pk_list_end;
  logic                     pk_in_line;
  logic                     pk_gallop;

  // ==========================================================================
  // Frame update and next operation
  // ==========================================================================
  always_comb begin
    wb_q       = p5.query;
    wb_d       = p5.depth;
    wb_var     = plan_var[wb_q][wb_d];
    wb_leaf    = (wb_d == qry[wb_q].nvars - LEVEL_W'(1));
    // A grouped query of one variable binds each root key, which counts one
    // and is reported as its own group.
    group_leaf = wb_leaf && (wb_d == '0) && (qry[wb_q].form == FORM_GROUPED);
    list_bad   = (check_a_valid && check_a_bad) || (check_b_valid && check_b_bad);

    // Pair buffer word of the block that a seek found, or of its new known-high block
    if (p5_sc.state.phase == SEEK_BINARY) begin
      found_word = (|seek_out.ge_a) ? p5.word : p5_sc.hold;
    end else begin
      found_word = p5_sc.state.pair && !(|seek_out.ge_a);
    end
    seek_found = (p5.op == OP_SEEK) && (seek_out.result == SEEK_FOUND);

    // Packed atoms, and the next step of a packed compare that leaves
    // candidates open: the same line again while the lowest lies at or
    // below its last key, else a gallop or the next line.
    for (int a = 0; a < ATOMS; a++) atom_packed[a] = rel[wb_q][wb_var.atoms[a].rel].is_packed;
    open_packed = rel[wb_q][plan_var[wb_q][p5_target_depth].atoms[p5_target_atom].rel].is_packed;
    pk_list_end = p5_is_last && p5_pk_line_end;
    pk_in_line  = !p5_pk_line_end && |(p5_fr.unres & ~isect_out.resolved & p5_in_line);
    pk_gallop   = p5_seek_mode && !p5_is_last;

    // A leaf of two atoms in merge mode and without a label goes to the engine
    merge_enter = (p5.op == OP_ENTER) && p5_merge_ok && wb_leaf && !wb_var.has_label
               && !merge_busy;

    nf         = p5_fr;
    nsc        = p5_sc;
    m          = p5_fr.mask;
    act        = ACT_NONE;
    atom_first = 1'b1;
    atom_from  = '0;
    wr_frame   = 1'b0;
    wr_depth   = wb_d;
    wr_scratch = 1'b0;
    w          = '0;
    w.valid    = p5_valid;
    w.ctx      = p5.ctx;
    w.depth    = wb_d;

    unique case (p5.op)
      OP_START: begin
        nf                   = '0;
        nf.iter[0].first_pos = POS_W'(p5.lo);
        nf.iter[0].pos       = POS_W'(p5.lo);
        nf.iter[0].end_pos   = POS_W'(p5.hi);
        nf.ub                = p5_start_ub;
        m                    = '0;
        wr_frame             = 1'b1;
        act                  = ACT_ADVANCE;
      end

      OP_ROOT: begin
        nf.cand        = p5_root_cand;
        m              = p5_root_lt;
        nf.block_pos   = POS_W'(p5_fr.iter[0].pos);
        nf.iter[0].pos = POS_W'(p5_root_next);
        nf.drv_done    = p5_root_done;
        wr_frame       = 1'b1;
        act            = ACT_POST;
      end

      OP_ENTER: begin
        // Every field is written, because the frame RAMs are not reset and
        // the split scan and the hand-over beats read whole frames.
        for (int a = 0; a < ATOMS; a++) begin
          if (3'(a) < wb_var.natoms) begin
            nf.iter[a].pos             = p5_fr.iter[a].first_pos;
            nf.iter[a].last_valid      = 1'b0;
            nf.iter[a].last_key        = '0;
            nf.iter[a].line_last_valid = 1'b0;
            nf.iter[a].line_last       = '0;
          end else begin
            nf.iter[a] = '0;
          end
        end
        m            = '0;
        nf.key       = '0;
        nf.cand      = '0;
        nf.block_pos = '0;
        nf.ratom     = '0;
        nf.driver    = p5_driver;
        nf.lb        = p5_has_gt ? ({1'b0, p5_gt} + BOUND_W'(1)) : '0;
        nf.ub        = p5_lt;
        nf.mask      = '0;
        nf.unres     = '0;
        nf.lpend     = '0;
        nf.drv_done  = 1'b0;
        wr_frame     = 1'b1;
        if (merge_enter) begin
          w.op = OP_MERGE;
        end else begin
          act = ACT_ADVANCE;
        end
      end

      OP_MRET: begin
        nf.iter[p5_fr.driver].pos         = merge_ret_pos[0];
        nf.iter[p5_fr.driver].last_valid  = 1'b0;
        nf.iter[p5_fr.driver ^ ATOM_W'(1)].pos        = merge_ret_pos[1];
        nf.iter[p5_fr.driver ^ ATOM_W'(1)].last_valid = 1'b0;
        nf.iter[p5_fr.driver].line_last_valid = 1'b0;
        nf.iter[p5_fr.driver ^ ATOM_W'(1)].line_last_valid = 1'b0;
        nf.drv_done                       = merge_ret_done;
        m                                 = '0;
        wr_frame                          = 1'b1;
        act                               = ACT_ADVANCE;
      end

      OP_LOAD: begin
        wr_frame = 1'b1;
        nf.iter[p5_fr.driver].last_valid = 1'b1;
        nf.iter[p5_fr.driver].last_key = p5_drv_last;
        if (p5.is_packed) begin
          nf.iter[p5_fr.driver].line_last_valid = 1'b1;
          nf.iter[p5_fr.driver].line_last       = p5.dec.line_last;
        end
        unique case (seek_out.result)
          SEEK_FOUND: begin
            m                         = seek_out.ge_a & p5_lt_ub & p5_ne_ok;
            nf.cand                   = seek_out.keys_a;
            nf.block_pos              = {p5_it.pos[POS_W-1:SLOT_W], SLOT_W'(0)};
            nf.iter[p5_fr.driver].pos = {p5_block1, SLOT_W'(0)};
            nf.drv_done               = p5_is_last || |(seek_out.valid_a & ~p5_lt_ub);
            // The decoder may hand on a later block of the line than the
            // position's, the first that reaches the lower bound.
            if (p5.is_packed) begin
              nf.block_pos = {seek_out.pos[POS_W-1:SLOT_W], SLOT_W'(0)};
              nf.iter[p5_fr.driver].pos = p5_pk_next;
              nf.iter[p5_fr.driver].line_last_valid = !p5_pk_line_end;
              nf.drv_done = pk_list_end || |(seek_out.valid_a & ~p5_lt_ub);
            end
            act                       = ACT_NEXT_ATOM;
          end
          SEEK_NEXT: begin
            nsc.state  = seek_out.next;
            nsc.target = p5_fr.lb;
            nsc.atom   = p5_fr.driver;
            nsc.driver = 1'b1;
            wr_scratch = 1'b1;
          end
          default: begin
            m           = '0;
            nf.drv_done = 1'b1;
            act         = ACT_ADVANCE;
          end
        endcase
      end

      OP_SEEK: begin
        wr_frame = 1'b1;
        unique case (seek_out.result)
          SEEK_FOUND: begin
            nf.iter[p5_sc.atom].pos = seek_out.pos;
            // The compare of the found block sets the line's last key again.
            nf.iter[p5_sc.atom].line_last_valid = 1'b0;
            if (seek_out.prior_valid) begin
              nf.iter[p5_sc.atom].last_valid = 1'b1;
              nf.iter[p5_sc.atom].last_key   = seek_out.prior_key;
            end
            if (p5_sc.driver) act = ACT_ADVANCE;
          end
          SEEK_NEXT: begin
            nsc.state  = seek_out.next;
            nsc.hold   = found_word;
            wr_scratch = 1'b1;
          end
          default: begin
            if (p5_sc.driver) begin
              m           = '0;
              nf.drv_done = 1'b1;
              act         = ACT_ADVANCE;
            end else begin
              // An exhausted list ends this entry of the depth, so later
              // driver blocks are not compared with it again.
              m           = p5_fr.mask & ~p5_fr.unres;
              nf.drv_done = 1'b1;
              atom_first  = 1'b0;
              atom_from   = p5_sc.atom;
              act         = ACT_NEXT_ATOM;
            end
          end
        endcase
      end

      OP_ISECT: begin
        logic [BLOCK_IDS-1:0] still;
        wr_frame                        = 1'b1;
        m                               = p5_fr.mask & ~(isect_out.resolved & ~isect_out.match);
        still                           = p5_fr.unres & ~isect_out.resolved & m;
        nf.iter[p5_fr.ratom].last_valid = 1'b1;
        nf.iter[p5_fr.ratom].last_key   = isect_out.last_key;
        if (p5.is_packed) begin
          nf.iter[p5_fr.ratom].line_last_valid = 1'b1;
          nf.iter[p5_fr.ratom].line_last       = p5.dec.line_last;
        end
        if (still == '0) begin
          nf.iter[p5_fr.ratom].last_valid = p5_it.last_valid;
          nf.iter[p5_fr.ratom].last_key   = p5_it.last_key;
          atom_first                      = 1'b0;
          atom_from                       = p5_fr.ratom;
          act                             = ACT_NEXT_ATOM;
        end else if (p5.is_packed) begin
          // The position moves past the compared block at once, so the last
          // key is always the key before the position.
          nf.unres                             = still;
          nf.iter[p5_fr.ratom].pos             = p5_pk_next;
          nf.iter[p5_fr.ratom].line_last_valid = !p5_pk_line_end;
          nsc                                  = '0;
          nsc.target                           = {1'b0, isect_out.next_key};
          nsc.atom                             = p5_fr.ratom;
          nsc.driver                           = 1'b0;
          if (pk_in_line) begin
            // The same line again, its block chosen by the lowest open
            // candidate. The blocks passed over hold no key that an open
            // candidate can match.
          end else if (p5_is_last) begin
            // Every open candidate lies above the list's last key, which
            // ends this entry of the depth as the end of a seek does.
            m           = m & ~still;
            nf.drv_done = 1'b1;
            atom_first  = 1'b0;
            atom_from   = p5_fr.ratom;
            act         = ACT_NEXT_ATOM;
          end else begin
            // The rest of the line holds no key that an open candidate can
            // match, so the position moves to the next line, whose first key
            // is then checked against this line's last key.
            nf.iter[p5_fr.ratom].pos             = {p5_block1[POS_W-7:0], 6'd0};
            nf.iter[p5_fr.ratom].last_key        = p5.dec.line_last;
            nf.iter[p5_fr.ratom].line_last_valid = 1'b0;
            if (pk_gallop) begin
              nsc.state.phase   = SEEK_GALLOP;
              nsc.state.origin  = BLK_W'(p5_it.pos[POS_W-1:6]);
              nsc.state.probe_a = p5_probe_a;
              nsc.state.probe_b = p5_probe_b;
              nsc.state.pair    = p5_probe_pair;
              wr_scratch        = 1'b1;
            end
          end
        end else if (p5_seek_mode) begin
          nf.unres          = still;
          nsc               = '0;
          nsc.state.phase   = SEEK_GALLOP;
          nsc.state.origin  = p5_it.pos[POS_W-1:SLOT_W];
          nsc.state.probe_a = p5_probe_a;
          nsc.state.probe_b = p5_probe_b;
          nsc.state.pair    = p5_probe_pair;
          nsc.target        = {1'b0, isect_out.next_key};
          nsc.atom          = p5_fr.ratom;
          nsc.driver        = 1'b0;
          wr_scratch        = 1'b1;
        end else begin
          nf.unres                 = still;
          nf.iter[p5_fr.ratom].pos = {p5_block1, SLOT_W'(0)};
        end
      end

      OP_LABEL: begin
        logic [BLOCK_IDS-1:0] reject;
        reject   = p5_label_hit & ~p5_label_bit;
        m        = p5_fr.mask & ~reject;
        nf.lpend = p5_fr.lpend & ~p5_label_hit;
        wr_frame = 1'b1;
        if (nf.lpend == '0) act = ACT_BLOCK_DONE;
      end

      OP_BIND: begin
        if (p5_fr.mask == '0) begin
          act = ACT_ADVANCE;
        end else begin
          m        = p5_fr.mask & ~(BLOCK_IDS'(1) << p5_bind_slot);
          nf.key   = p5_bind_key;
          wr_frame = 1'b1;
        end
      end

      // The whole iterator is written, because a hand-over sends the lists
      // that lower depths opened above the split depth before it is entered.
      OP_OPEN: begin
        nf.iter[p5_target_atom].first_pos  = open_packed ? (p5_off_lo << 6) : p5_off_lo;
        nf.iter[p5_target_atom].end_pos    = open_packed ? (p5_off_hi << 6) : p5_off_hi;
        nf.iter[p5_target_atom].pos        = open_packed ? (p5_off_lo << 6) : p5_off_lo;
        nf.iter[p5_target_atom].last_valid = 1'b0;
        nf.iter[p5_target_atom].last_key   = '0;
        nf.iter[p5_target_atom].line_last_valid = 1'b0;
        nf.iter[p5_target_atom].line_last       = '0;
        wr_frame                           = !p5_off_bad && !p5_off_empty;
        wr_depth                           = p5_target_depth;
      end

      default: ;
    endcase
    if (p5.op != OP_OPEN) nf.mask = m;

    // ------------------------------------------------------------------------
    // Next operation
    // ------------------------------------------------------------------------
    unique case (p5.op)
      OP_LOAD, OP_SEEK: begin
        if (act == ACT_NONE) begin
          if (seek_out.result == SEEK_NEXT) begin
            w.op     = OP_SEEK;
            w.base   = line_of(rel[wb_q][wb_var.atoms[nsc.atom].rel].nbr_base);
            w.off_a  = LINE_ADDR_W'(nsc.state.probe_a >> (p5.is_packed ? 0 : LINE_SHIFT));
            w.off_b  = LINE_ADDR_W'(nsc.state.probe_b >> (p5.is_packed ? 0 : LINE_SHIFT));
            w.pair   = nsc.state.pair;
            w.word   = (nsc.state.phase == SEEK_BINARY) && !found_word;
            w.unpack = decode_request(p5.is_packed, 1'b1, nsc.target, 1'b0, '0);
          end else begin
            // The found line is still in the pair buffer, so the compare
            // runs as a local operation with no read.
            w.op       = OP_ISECT;
            w.local_op = 1'b1;
            w.stored   = 1'b1;
            w.word     = found_word;
            w.base     = line_of(rel[wb_q][wb_var.atoms[p5_sc.atom].rel].nbr_base);
            w.off_a    = pos_line(p5.is_packed, seek_out.pos);
            w.unpack   = decode_request(p5.is_packed, 1'b0, '0, 1'b1, seek_out.pos[5:2]);
          end
        end
      end

      OP_ISECT: begin
        if ((act == ACT_NONE) && p5.is_packed) begin
          w.base = line_of(rel[wb_q][wb_var.atoms[p5_fr.ratom].rel].nbr_base);
          if (pk_in_line) begin
            w.op     = OP_ISECT;
            w.off_a  = LINE_ADDR_W'(p5_it.pos >> 6);
            w.unpack = decode_request(1'b1, 1'b1, nsc.target, 1'b1, p5_pk_next[5:2]);
          end else if (pk_gallop) begin
            w.op     = OP_SEEK;
            w.off_a  = LINE_ADDR_W'(p5_probe_a);
            w.off_b  = LINE_ADDR_W'(p5_probe_b);
            w.pair   = p5_probe_pair;
            w.unpack = decode_request(1'b1, 1'b1, nsc.target, 1'b0, '0);
          end else begin
            w.op     = OP_ISECT;
            w.off_a  = LINE_ADDR_W'(p5_block1);
            w.unpack = decode_request(1'b1, 1'b0, '0, 1'b1, '0);
          end
        end else if (act == ACT_NONE) begin
          if (p5_seek_mode) begin
            w.op    = OP_SEEK;
            w.base  = line_of(rel[wb_q][wb_var.atoms[p5_fr.ratom].rel].nbr_base);
            w.off_a = LINE_ADDR_W'(p5_probe_a >> LINE_SHIFT);
            w.off_b = LINE_ADDR_W'(p5_probe_b >> LINE_SHIFT);
            w.pair  = p5_probe_pair;
          end else begin
            w.op    = OP_ISECT;
            w.base  = line_of(rel[wb_q][wb_var.atoms[p5_fr.ratom].rel].nbr_base);
            w.off_a = LINE_ADDR_W'(p5_block1 >> LINE_SHIFT);
          end
        end
      end

      OP_LABEL: begin
        if (act == ACT_NONE) begin
          w.op    = OP_LABEL;
          w.base  = line_of(wb_var.label_base);
          w.off_a = LINE_ADDR_W'(p5_fr.cand[first_survivor(nf.lpend)][KEY_W-1:9]);
        end
      end

      OP_BIND: begin
        if (act == ACT_NONE) begin
          if (p5_bind_reject) begin
            w.op       = OP_BIND;
            w.local_op = 1'b1;
          end else if (group_leaf) begin
            w.count_valid = 1'b1;
            w.count_inc   = CNT_IDS_W'(1);
            w.op          = OP_GROUP;
            w.local_op    = 1'b1;
          end else if (open_n[wb_q][wb_d] == '0) begin
            w.op       = OP_ENTER;
            w.local_op = 1'b1;
            w.depth    = wb_d + LEVEL_W'(1);
          end else begin
            w.op = OP_OPEN;
            w.sub = '0;
            w.base = line_of(rel[wb_q][plan_var[wb_q][open_depth[wb_q][wb_d][0]].atoms[open_atom[wb_q][wb_d][0]].rel].off_base
                );
            w.off_a = p5_bind_line;
            w.off_b = p5_bind_line1;
            w.pair = (p5_bind_key[2:0] == 3'd7);
          end
        end
      end

      OP_OPEN: begin
        logic [OPEN_W-1:0] next_sub;
        next_sub = p5.sub + OPEN_W'(1);
        if (p5_off_empty) begin
          w.op       = OP_BIND;
          w.local_op = 1'b1;
        end else if (OPEN_CNT_W'(p5.sub) + OPEN_CNT_W'(1) >= open_n[wb_q][wb_d]) begin
          w.op       = OP_ENTER;
          w.local_op = 1'b1;
          w.depth    = wb_d + LEVEL_W'(1);
        end else begin
          w.op = OP_OPEN;
          w.sub = next_sub;
          w.base = line_of(rel[wb_q][plan_var[wb_q][open_depth[wb_q][wb_d][next_sub]].atoms[open_atom[wb_q][wb_d][next_sub]].rel].off_base
              );
          w.off_a = p5_open_line;
          w.off_b = p5_open_line1;
          w.pair = (p5_keys[wb_d][2:0] == 3'd7);
        end
      end

      OP_EMIT: begin
        w.res_valid = 1'b1;
        w.res.kind  = RES_BLOCK;
        w.res.depth = wb_d;
        for (int s = 0; s < LEVELS - 1; s++) begin
          w.res.prefix[s] = (LEVEL_W'(s) < wb_d) ? p5_keys[s] : '0;
        end
        w.res.keys = p5_fr.cand;
        w.res.mask = p5_fr.mask;
        act        = ACT_ADVANCE;
      end

      OP_FINISH: begin
        w.res_valid = 1'b1;
        w.res.kind  = RES_FINISH;
        w.free      = 1'b1;
      end

      OP_GROUP: begin
        w.res_valid     = 1'b1;
        w.res.kind      = RES_GROUP;
        w.res.prefix[0] = p5_keys[0];
        w.op            = OP_BIND;
        w.local_op      = 1'b1;
      end

      default: ;
    endcase

    if (act == ACT_NEXT_ATOM) begin
      logic              found;
      logic [ATOM_W-1:0] next_atom;
      found     = 1'b0;
      next_atom = '0;
      for (int a = ATOMS - 1; a >= 0; a--) begin
        if ((3'(a) < wb_var.natoms) && (ATOM_W'(a) != nf.driver)
            && (atom_first || (ATOM_W'(a) > atom_from))) begin
          found     = 1'b1;
          next_atom = ATOM_W'(a);
        end
      end
      if (found && (m != '0)) begin
        nf.ratom = next_atom;
        nf.unres = m;
        w.op     = OP_ISECT;
        w.base   = line_of(rel[wb_q][wb_var.atoms[next_atom].rel].nbr_base);
        w.off_a  = pos_line(atom_packed[next_atom], nf.iter[next_atom].pos);
        w.unpack = decode_request(atom_packed[next_atom], 1'b0, '0, 1'b1, nf.iter[next_atom].pos[5:2]);
      end else begin
        act = ACT_POST;
      end
    end

    if (act == ACT_POST) begin
      nf.unres = '0;
      if (wb_var.has_label && (m != '0)) begin
        nf.lpend = m;
        w.op     = OP_LABEL;
        w.base   = line_of(wb_var.label_base);
        w.off_a  = LINE_ADDR_W'(nf.cand[first_survivor(m)][KEY_W-1:9]);
      end else begin
        act = ACT_BLOCK_DONE;
      end
    end

    if (act == ACT_BLOCK_DONE) begin
      if (m == '0) begin
        act = ACT_ADVANCE;
      end else if (!wb_leaf || group_leaf) begin
        w.op       = OP_BIND;
        w.local_op = 1'b1;
      end else if (qry[wb_q].form != FORM_TUPLES) begin
        w.count_valid = 1'b1;
        w.count_inc   = popcount(m);
        act           = ACT_ADVANCE;
      end else begin
        w.op       = OP_EMIT;
        w.local_op = 1'b1;
      end
    end

    if (act == ACT_ADVANCE) begin
      if (!nf.drv_done) begin
        if (wb_d == '0) begin
          w.op       = OP_ROOT;
          w.local_op = 1'b1;
        end else begin
          w.op       = OP_LOAD;
          w.base     = line_of(rel[wb_q][wb_var.atoms[nf.driver].rel].nbr_base);
          w.off_a    = pos_line(atom_packed[nf.driver], nf.iter[nf.driver].pos);
          w.unpack   = decode_request(atom_packed[nf.driver], 1'b1, nf.lb, 1'b1, nf.iter[nf.driver].pos[5:2]);
          w.local_op = seek_found;
          w.stored   = seek_found;
          w.word     = found_word;
        end
      end else if (wb_d == '0) begin
        w.op       = OP_FINISH;
        w.local_op = 1'b1;
      end else begin
        w.op       = OP_BIND;
        w.local_op = 1'b1;
        w.depth    = wb_d - LEVEL_W'(1);
        if ((qry[wb_q].form == FORM_GROUPED) && (wb_d == LEVEL_W'(1))) w.op = OP_GROUP;
      end
    end

    // ------------------------------------------------------------------------
    // Split and hand-over operations
    // ------------------------------------------------------------------------
    if (hand_op) begin
      w          = hand_wb;
      w.valid    = p5_valid;
      nf         = hand_frame;
      wr_frame   = hand_write;
      wr_depth   = wb_d;
      wr_scratch = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Errors stop the context
    // ------------------------------------------------------------------------
    if (p5.memerr) begin
      w.free      = 1'b1;
      w.err_valid = 1'b1;
      w.err_code  = ST_MEM_ERROR;
      w.err_half  = p5.memerr_half;
    end else if (list_bad) begin
      w.free      = 1'b1;
      w.err_valid = 1'b1;
      w.err_code  = ST_LIST_ORDER;
      w.err_half  = !(check_a_valid && check_a_bad);
    end else if ((p5.op == OP_OPEN) && p5_off_bad) begin
      w.free      = 1'b1;
      w.err_valid = 1'b1;
      w.err_code  = ST_BOUNDS;
      w.err_half  = 1'b0;
    end
    if (w.free) begin
      w.res_valid   = w.res_valid && !w.err_valid;
      w.count_valid = 1'b0;
      wr_frame      = 1'b0;
      wr_scratch    = 1'b0;
    end

    wr_data         = nf;
    wr_scratch_data = nsc;
    wr_ctx          = (p5.op == OP_COPY) ? p5.dest : p5.ctx;
    wr_drv_packed   = (wr_depth != '0) && atom_packed[nf.driver];
    wr_frame        = wr_frame && p5_valid;
    wr_scratch      = wr_scratch && p5_valid;
  end

  // ==========================================================================
  // Merge hand-off record
  // ==========================================================================
  always_comb begin
    logic [ATOM_W-1:0] other;
    other                     = p5_driver ^ ATOM_W'(1);
    merge_offer_valid         = p5_valid && merge_enter;
    mret_used                 = p5_valid && (p5.op == OP_MRET);
    merge_offer               = '0;
    merge_offer.ctx           = p5.ctx;
    merge_offer.query         = wb_q;
    merge_offer.depth         = wb_d;
    merge_offer.tuples        = (qry[wb_q].form == FORM_TUPLES);
    merge_offer.base[0]       = line_of(rel[wb_q][wb_var.atoms[p5_driver].rel].nbr_base);
    merge_offer.base[1]       = line_of(rel[wb_q][wb_var.atoms[other].rel].nbr_base);
    merge_offer.pos[0]        = p5_fr.iter[p5_driver].first_pos;
    merge_offer.pos[1]        = p5_fr.iter[other].first_pos;
    merge_offer.end_pos[0]    = p5_fr.iter[p5_driver].end_pos;
    merge_offer.end_pos[1]    = p5_fr.iter[other].end_pos;
    merge_offer.lb            = nf.lb;
    merge_offer.ub            = nf.ub;
    merge_offer.ne_mask       = wb_var.ne_mask;
    for (int d = 0; d < LEVELS - 1; d++) begin
      merge_offer.prefix[d] = (LEVEL_W'(d) < wb_d) ? p5_keys[d] : '0;
    end
  end

  assign wb = w;

endmodule
