// ============================================================================
// tg_lane_pkg.sv : Lane operation, seek and compare types
// ============================================================================

package tg_lane_pkg;
  import tg_pkg::*;

  // ==========================================================================
  // Block geometry
  // ==========================================================================
  // A module that is linted alone, such as a checker, uses only some of these.
  /* verilator lint_off UNUSEDPARAM */
  localparam int BLK_W = POS_W - SLOT_W;
  localparam int BLOCKS_LINE = LINE_IDS / BLOCK_IDS;
  localparam int SUB_W = (BLOCKS_LINE > 1) ? $clog2(BLOCKS_LINE) : 1;
  localparam int STEP_W = 5;
  localparam int CNT_IDS_W = $clog2(BLOCK_IDS + 1);
  localparam int LINE_SHIFT = 4 - SLOT_W;
  localparam int OPEN_W = $clog2(MAX_OPENS);
  localparam int OPEN_CNT_W = $clog2(MAX_OPENS + 1);
  localparam int RES_QUEUE = 4;
  localparam int DEPTHS = 2 ** LEVEL_W;
  /* verilator lint_on UNUSEDPARAM */

  // Arrays selected by a depth are padded to a power of two, so that every
  // value of a depth field selects a defined entry.
  typedef logic [DEPTHS-1:0][KEY_W-1:0] keys_t;

  typedef logic [BLOCK_IDS-1:0][KEY_W-1:0] block_t;

  // Block of a line
  // The block index is unused when a block is a whole line.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic block_t line_block(input logic [LINE_W-1:0] data,
                                        input logic [SUB_W-1:0] index);
    block_t keys;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      keys[i] = data[KEY_W*((int'(index)&(BLOCKS_LINE-1))*BLOCK_IDS+i)+:KEY_W];
    end
    return keys;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Packed line decode
  // ==========================================================================
  /* verilator lint_off UNUSEDPARAM */
  localparam int UNPACK_STAGES = 9;
  localparam int PACK_BLOCKS   = 4;
  localparam int PACK_IDS      = 16;
  localparam int PACK_COUNT_W  = 4;
  localparam int PACK_WIDTH_W  = 6;
  localparam int PACK_LENGTH_W = 10;
  localparam int PACK_OFFSET_W = 12;
  localparam int PACK_HEADER_W = 43;
  localparam int PACK_SUM_W    = 37;
  localparam int PACK_SUBS     = PACK_IDS / 4;
  localparam int JOIN_CNT_W    = $clog2(UNPACK_STAGES + 1);
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [PACK_IDS-1:1][KEY_W-1:0] pack_deltas_t;

  typedef struct packed {
    logic               is_packed;
    logic               by_target;
    logic [BOUND_W-1:0] target;
    logic               lower_valid;
    logic [1:0]         lower_block;
    logic [1:0]         lower_sub;
  } unpack_req_t;

  typedef struct packed {
    logic [PACK_IDS-1:0] valid;
    logic [KEY_W-1:0]    line_first;
    logic [KEY_W-1:0]    line_last;
    logic [KEY_W-1:0]    prev_last;
    logic [1:0]          block;
    logic [1:0]          sub;
    logic [4:0]          count;
    logic [2:0]          blocks;
    logic                last_block;
    logic                bad_header;
    logic                bad_key;
    logic                bad_order;
  } unpack_t;

  // A pair buffer word keeps a line with the decode fields of its block
  localparam int PAIR_W = LINE_W + $bits(unpack_t);

  // Line address of a byte address
  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [ADDR_W-1:0] addr);
    return LINE_ADDR_W'(addr >> 6);
  endfunction

  // Line of a position, 16 IDs to a plain line and 64 positions to a packed one
  function automatic logic [LINE_ADDR_W-1:0] pos_line(input logic is_packed,
                                                      input logic [POS_W-1:0] pos);
    logic [POS_W-1:0] line;
    line = is_packed ? (pos >> 6) : (pos >> 4);
    return LINE_ADDR_W'(line);
  endfunction

  // Decode request of a read, with the lower limit given by position bits 5:2
  function automatic unpack_req_t decode_request(input logic is_packed, input logic by_target,
                                                 input logic [BOUND_W-1:0] target,
                                                 input logic lower_valid,
                                                 input logic [5:2] lower);
    unpack_req_t req;
    req.is_packed   = is_packed;
    req.by_target   = by_target;
    req.target      = target;
    req.lower_valid = lower_valid;
    req.lower_block = lower[5:4];
    req.lower_sub   = (BLOCK_IDS < PACK_IDS) ? lower[3:2] : 2'd0;
    return req;
  endfunction

  // ==========================================================================
  // Galloping seek
  // ==========================================================================
  typedef enum logic [1:0] {
    SEEK_CHECK  = 2'd0,
    SEEK_GALLOP = 2'd1,
    SEEK_BINARY = 2'd2
  } seek_phase_e;

  typedef enum logic [1:0] {
    SEEK_FOUND = 2'd0,
    SEEK_END   = 2'd1,
    SEEK_NEXT  = 2'd2
  } seek_result_e;

  typedef struct packed {
    seek_phase_e       phase;
    logic [STEP_W-1:0] step;
    logic [BLK_W-1:0]  origin;
    logic [BLK_W-1:0]  lo;
    logic [BLK_W-1:0]  span;
    logic [BLK_W-1:0]  probe_a;
    logic [BLK_W-1:0]  probe_b;
    logic              pair;
  } seek_state_t;

  typedef struct packed {
    seek_state_t        state;
    logic               is_packed;
    logic [BOUND_W-1:0] target;
    logic [POS_W-1:0]   from_pos;
    logic [POS_W-1:0]   end_pos;
  } seek_in_t;

  typedef struct packed {
    seek_result_e                    result;
    logic [POS_W-1:0]                pos;
    logic                            prior_valid;
    logic [KEY_W-1:0]                prior_key;
    seek_state_t                     next;
    logic [BLOCK_IDS-1:0][KEY_W-1:0] keys_a;
    logic [BLOCK_IDS-1:0]            valid_a;
    logic [BLOCK_IDS-1:0]            ge_a;
  } seek_out_t;

  // ==========================================================================
  // Block compare
  // ==========================================================================
  typedef struct packed {
    logic [BLOCK_IDS-1:0][KEY_W-1:0] cand;
    logic [BLOCK_IDS-1:0]            unres;
    logic                            is_packed;
    logic [BLK_W-1:0]                block;
    logic [POS_W-1:0]                from_pos;
    logic [POS_W-1:0]                end_pos;
  } isect_in_t;

  typedef struct packed {
    logic [BLOCK_IDS-1:0] match;
    logic [BLOCK_IDS-1:0] resolved;
    logic                 next_valid;
    logic [KEY_W-1:0]     next_key;
    logic                 list_end;
    logic [KEY_W-1:0]     last_key;
  } isect_out_t;

  // ==========================================================================
  // Context operations
  // ==========================================================================
  typedef enum logic [4:0] {
    OP_START  = 5'd0,
    OP_ROOT   = 5'd1,
    OP_ENTER  = 5'd2,
    OP_LOAD   = 5'd3,
    OP_SEEK   = 5'd4,
    OP_ISECT  = 5'd5,
    OP_LABEL  = 5'd6,
    OP_BIND   = 5'd7,
    OP_OPEN   = 5'd8,
    OP_EMIT   = 5'd9,
    OP_FINISH = 5'd10,
    OP_SPLIT  = 5'd11,
    OP_SEND   = 5'd12,
    OP_FILL   = 5'd13,
    OP_PRIOR  = 5'd14,
    OP_GROUP  = 5'd15,
    OP_MERGE  = 5'd16,
    OP_MRET   = 5'd17,
    OP_COPY   = 5'd18,
    OP_CUT    = 5'd19
  } op_e;

  typedef enum logic [1:0] {
    CTX_IDLE = 2'd0,
    CTX_RUN  = 2'd1,
    CTX_WAIT = 2'd2
  } ctx_state_e;

  // ==========================================================================
  // Split hand-over
  // ==========================================================================
  typedef enum logic [1:0] {
    HAND_HALF  = 2'd0,
    HAND_REST  = 2'd1,
    HAND_SURV  = 2'd2,
    HAND_BLOCK = 2'd3
  } hand_form_e;

  typedef enum logic [1:0] {
    BEAT_KEY  = 2'd0,
    BEAT_ITER = 2'd1,
    BEAT_CAND = 2'd2,
    BEAT_HEAD = 2'd3
  } beat_kind_e;

  localparam int CAND_BEAT = 7;
  localparam int CAND_BEATS = (BLOCK_IDS + CAND_BEAT - 1) / CAND_BEAT;
  localparam int BEAT_BODY_W = SPLIT_BEAT_W - 2 - LEVEL_W - ATOM_W;

  // Decision of a split operation, held by the donor until the hand-over ends.
  // The resolving atom's fields are used by BLOCK, and by any form whose
  // split depth has that atom's gallop pending (moved).
  typedef struct packed {
    logic [LEVEL_W-1:0]   depth;
    hand_form_e           form;
    logic                 advance;
    logic [POS_W-1:0]     start;
    logic [POS_W-1:0]     stop;
    logic [BLOCK_IDS-1:0] mask;
    logic [ATOM_W-1:0]    ratom;
    logic [POS_W-1:0]     rpos;
    logic                 moved;
    logic                 rprior;
    logic                 label;
    logic                 midline;
    logic                 is_packed;
  } hand_t;

  // Split scan of every depth, and the open candidates of the current one
  typedef struct packed {
    logic [LEVELS-1:0]                work;
    logic [LEVELS-1:0]                drive;
    logic [LEVELS-1:0]                wide;
    logic [LEVELS-1:0][POS_W-1:0]     start;
    logic [LEVELS-1:0][POS_W-1:0]     half;
    logic [LEVELS-1:0][POS_W-1:0]     stop;
    logic [LEVELS-1:0][BLOCK_IDS-1:0] mask;
    logic                             block;
    logic [BLOCK_IDS-1:0]             cut;
    logic [ATOM_W-1:0]                ratom;
    logic [POS_W-1:0]                 rpos;
    logic                             moved;
    logic                             rprior;
    logic                             rend;
    logic                             label;
    logic [LEVELS-1:0]                stuck;
    logic [LEVELS-1:0]                midline;
    logic [LEVELS-1:0]                packed_driver;
    logic                             rpacked;
  } scan_t;

  typedef struct packed {
    beat_kind_e             kind;
    logic [LEVEL_W-1:0]     depth;
    logic [ATOM_W-1:0]      atom;
    logic [BEAT_BODY_W-1:0] body;
  } hand_beat_t;

  typedef struct packed {
    logic [BEAT_BODY_W-SLOT_W-1-CAND_BEAT*KEY_W-1:0] pad;
    logic [SLOT_W:0]                                 base;
    logic [CAND_BEAT-1:0][KEY_W-1:0]                 keys;
  } hand_cand_t;

  localparam int HEAD_W = GROUP_W + 1 + 3 * BLOCK_IDS + 2 * ATOM_W + KEY_W + 2 * BOUND_W + 2
                       + 3 + 2 * POS_W;

  typedef struct packed {
    logic [BEAT_BODY_W-HEAD_W-1:0] pad;
    logic                          rprior;
    logic [POS_W-1:0]              prior;
    logic [POS_W-1:0]              block_pos;
    logic                          drv_done;
    logic                          label;
    hand_form_e                    form;
    logic [ATOM_W-1:0]             driver;
    logic [BOUND_W-1:0]            lb;
    logic [BOUND_W-1:0]            ub;
    logic [KEY_W-1:0]              key;
    logic [ATOM_W-1:0]             ratom;
    logic [BLOCK_IDS-1:0]          unres;
    logic [BLOCK_IDS-1:0]          lpend;
    logic [BLOCK_IDS-1:0]          mask;
    logic                          group_valid;
    logic [GROUP_W-1:0]            group;
  } hand_head_t;

  // ==========================================================================
  // Frame, one per depth per context
  // ==========================================================================
  // The line last key sits above the begin, so a hand-over beat carries it in
  // bits 185:153.
  typedef struct packed {
    logic             line_last_valid;
    logic [KEY_W-1:0] line_last;
    logic [POS_W-1:0] first_pos;
    logic [POS_W-1:0] end_pos;
    logic [POS_W-1:0] pos;
    logic             last_valid;
    logic [KEY_W-1:0] last_key;
  } iter_t;

  typedef struct packed {
    logic [KEY_W-1:0]                key;
    logic [BLOCK_IDS-1:0][KEY_W-1:0] cand;
    logic [BLOCK_IDS-1:0]            mask;
    logic [BLOCK_IDS-1:0]            unres;
    logic [BLOCK_IDS-1:0]            lpend;
    logic [POS_W-1:0]                block_pos;
    logic [ATOM_W-1:0]               driver;
    logic [ATOM_W-1:0]               ratom;
    logic                            drv_done;
    logic [BOUND_W-1:0]              lb;
    logic [BOUND_W-1:0]              ub;
    iter_t [ATOMS-1:0]               iter;
  } frame_t;

  // hold names the pair buffer word with the lowest block known to reach the
  // target, kept for the binary phase.
  typedef struct packed {
    seek_state_t        state;
    logic [BOUND_W-1:0] target;
    logic [ATOM_W-1:0]  atom;
    logic               driver;
    logic               hold;
  } scratch_t;

  // ==========================================================================
  // Merge stream engine
  // ==========================================================================
  // The engine takes whole lines, so it is built only where a block is a line.
  localparam bit MERGE_BUILT = (BLOCK_IDS == LINE_IDS);
  localparam int MERGE_MIN_IDS = 8 * LINE_IDS;
  localparam int MERGE_OUT = 4;

  // List 0 is the driver atom's list, list 1 the other atom's.
  typedef struct packed {
    logic [CTX_W-1:0]             ctx;
    logic [QID_W-1:0]             query;
    logic [LEVEL_W-1:0]           depth;
    logic                         tuples;
    logic [1:0][LINE_ADDR_W-1:0]  base;
    logic [1:0][POS_W-1:0]        pos;
    logic [1:0][POS_W-1:0]        end_pos;
    logic [BOUND_W-1:0]           lb;
    logic [BOUND_W-1:0]           ub;
    logic [LEVELS-1:0]            ne_mask;
    logic [LEVELS-2:0][KEY_W-1:0] prefix;
  } merge_start_t;

  typedef enum logic [1:0] {
    MRET_RESUME = 2'd0,
    MRET_ERROR  = 2'd1,
    MRET_KILLED = 2'd2
  } mret_kind_e;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    mret_kind_e        kind;
    status_e           code;
    logic [ADDR_W-1:0] addr;
  } merge_ret_t;

  // ==========================================================================
  // Records between context control and the step datapath
  // ==========================================================================
  // dest names the recipient of a COPY, whose frame is written at P6.
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [CTX_W-1:0]   dest;
    logic               half;
    logic               partial;
    op_e                op;
    logic [LEVEL_W-1:0] depth;
    logic [OPEN_W-1:0]  sub;
    logic [QID_W-1:0]   query;
    logic               pair;
    logic               word;
    logic               stored;
    logic               memerr;
    logic               memerr_half;
    logic [BOUND_W-1:0] lo;
    logic [BOUND_W-1:0] hi;
    op_e                pend;
    beat_kind_e         beat;
    logic               is_packed;
    unpack_t            dec;
    logic [LINE_W-1:0]  data;
  } step_t;

  typedef struct packed {
    logic                    valid;
    logic [CTX_W-1:0]        ctx;
    logic                    free;
    op_e                     op;
    logic                    local_op;
    logic [LEVEL_W-1:0]      depth;
    logic [OPEN_W-1:0]       sub;
    logic [LINE_ADDR_W-1:0]  base;
    logic [LINE_ADDR_W-1:0]  off_a;
    logic [LINE_ADDR_W-1:0]  off_b;
    logic                    pair;
    logic                    word;
    logic                    stored;
    logic                    res_valid;
    result_t                 res;
    logic                    err_valid;
    status_e                 err_code;
    logic                    err_half;
    logic                    count_valid;
    logic [CNT_IDS_W-1:0]    count_inc;
    logic                    keep;
    logic                    split_done;
    logic                    split_ok;
    logic                    cut;
    hand_t                   hand;
    logic                    beat_valid;
    logic [SPLIT_BEAT_W-1:0] beat;
    unpack_req_t             unpack;
  } wb_t;

endpackage
