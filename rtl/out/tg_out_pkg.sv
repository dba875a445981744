// ============================================================================
// tg_out_pkg.sv : Output unit widths, packer entry and word table
// ============================================================================

package tg_out_pkg;
  import tg_pkg::*;

  localparam int SLOT_DEPTH = 5;
  localparam int RESV_W = $clog2(SLOT_DEPTH + 1);
  localparam int TUPLE_W = $clog2(BLOCK_IDS + 1);
  localparam int WORD_W = $clog2(BLOCK_IDS * LEVELS + 1);
  localparam int SHARER_W = $clog2(CTX_TOTAL + 2);

  // Order list nodes: root chunks by their identifier modulo ROOT_NODES, split
  // chunks by the low bits of theirs, with the split flag on top
  localparam int ROOT_NODES = 1 << (($clog2(CTX_TOTAL) > 4) ? $clog2(CTX_TOTAL) : 4);
  localparam int NODE_IDX_W = $clog2(ROOT_NODES);
  localparam int NODE_W = NODE_IDX_W + 1;
  localparam int NODE_COUNT = 1 << NODE_W;
  localparam int NODE_ADDR_W = QID_W + NODE_W;
  localparam int RUN_MARGIN = 8;
  localparam int HCOUNT_W = $clog2(NODE_COUNT + 1);

  // Reorder window
  localparam int WIN_W = $clog2(WINDOW_WORDS);
  localparam int WIN_SHARE = WINDOW_WORDS * 3 / 4;
  localparam int WIN_ADMIT = WIN_SHARE * 3 / 4;
  localparam int WIN_CNT_W = $clog2(WINDOW_WORDS + 1);
  localparam int GRANT_W = $clog2(CTX_PER_LANE + 1);
  localparam int PAIRS = LANES * QUERIES;
  localparam int PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;

  // A group record packs as a tuple of four words: key, zero, count low, count high
  localparam int RECORD_WORDS = 4;

  // Compacted block, finish, count or group entry of one query's packer slot
  typedef struct packed {
    result_kind_e                    kind;
    logic [CHUNK_W-1:0]              chunk;
    logic                            group_valid;
    logic [GROUP_W-1:0]              group;
    logic [LEVELS-2:0][KEY_W-1:0]    prefix;
    logic [BLOCK_IDS-1:0][KEY_W-1:0] keys;
    logic [TUPLE_W-1:0]              tuples;
    logic [WORD_W-1:0]               words;
    logic [COUNT_W-1:0]              count;
  } slot_t;

  // Quotient and remainder of a word offset below 32 by the tuple size, as a
  // constant table. The entries are ORed rather than chosen in turn, so the
  // table builds as a flat decode and not as a chain of selects.
  function automatic logic [7:0] split_words(input logic [2:0] size, input logic [4:0] words);
    logic [7:0] entry;
    entry = '0;
    for (int n = 1; n <= LEVELS; n++) begin
      for (int w = 0; w < 32; w++) begin
        if ((size == 3'(n)) && (words == 5'(w))) begin
          entry = entry | {5'(w / n), 3'(w % n)};
        end
      end
    end
    return entry;
  endfunction

  // Tuple phase at the end of the next line, from the phase at the end of
  // this one: a line holds 16 words, which leave 16 mod nvars words over.
  function automatic logic [2:0] line_step(input logic [2:0] size, input logic [2:0] phase);
    logic [2:0] over;
    logic [3:0] sum;
    case (size)
      3'd3, 3'd5: over = 3'd1;
      3'd6:       over = 3'd4;
      default:    over = 3'd0;
    endcase
    sum = 4'(phase) + 4'(over);
    if (sum >= 4'(size)) begin
      sum = sum - 4'(size);
    end
    return sum[2:0];
  endfunction

  // Round robin pick over up to PAIRS entries: the lowest ready entry above
  // the last pick, else the lowest ready entry. A caller with fewer entries
  // passes the others clear. Both candidates are found side by side and the
  // choice comes last, so the pick is one priority encode deep. The after
  // field holds the entries above the pick, for the caller's next call.
  typedef struct packed {
    logic              valid;
    logic [PAIR_W-1:0] index;
    logic [PAIRS-1:0]  hot;
    logic [PAIRS-1:0]  after;
  } pick_t;

  function automatic pick_t rotate_pick(input logic [PAIRS-1:0] ready,
                                        input logic [PAIRS-1:0] after);
    logic  [ PAIRS-1:0] masked;
    logic  [ PAIRS-1:0] masked_hot;
    logic  [ PAIRS-1:0] ready_hot;
    logic  [PAIR_W-1:0] masked_index;
    logic  [PAIR_W-1:0] ready_index;
    logic  [ PAIRS-1:0] masked_after;
    logic  [ PAIRS-1:0] ready_after;
    logic               wrap;
    pick_t              pick;
    masked       = ready & after;
    masked_index = '0;
    ready_index  = '0;
    masked_after = '0;
    ready_after  = '0;
    for (int i = 0; i < PAIRS; i++) begin
      logic [PAIRS-1:0] below;
      logic [PAIRS-1:0] above;
      below         = (PAIRS'(1) << i) - PAIRS'(1);
      above         = ~(below | (PAIRS'(1) << i));
      masked_hot[i] = masked[i] && ((masked & below) == '0);
      ready_hot[i]  = ready[i] && ((ready & below) == '0);
      masked_index  = masked_index | ({PAIR_W{masked_hot[i]}} & PAIR_W'(i));
      ready_index   = ready_index | ({PAIR_W{ready_hot[i]}} & PAIR_W'(i));
      masked_after  = masked_after | ({PAIRS{masked_hot[i]}} & above);
      ready_after   = ready_after | ({PAIRS{ready_hot[i]}} & above);
    end
    wrap       = (masked == '0);
    pick.valid = (ready != '0);
    pick.index = wrap ? ready_index : masked_index;
    pick.hot   = wrap ? ready_hot : masked_hot;
    pick.after = wrap ? ready_after : masked_after;
    return pick;
  endfunction

  function automatic logic [NODE_W-1:0] node_of(input logic [CHUNK_W-1:0] chunk);
    return {chunk[CHUNK_W-1], chunk[NODE_IDX_W-1:0]};
  endfunction

endpackage
