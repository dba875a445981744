// ============================================================================
// tg_tb_hand_pkg.sv : Split hand-over records and kill phases
// ============================================================================

package tg_tb_hand_pkg;

  // Phase of a split that a kill met
  typedef enum int {
    KILL_BEFORE_ACK,
    KILL_BEFORE_CUT,
    KILL_AFTER_CUT,
    KILL_EDGE,
    KILL_PHASES
  } kill_phase_e;

  // A kill that lands this many cycles after the CUT's write-back still
  // meets a recipient that has only just started.
  localparam int AFTER_CUT_SPAN = 64;

  // One split request, from its take by the donor lane to the finish notice
  // of its chunk
  typedef struct {
    int     query;
    int     chunk;
    int     lane;
    int     target;
    bit     item;
    longint t_take;
    longint t_ack;
    longint t_cut;
    longint t_reply;
    bit     replied;
    bit     accepted;
    longint t_finish;
    longint t_kill;
    bit     settled;
  } hand_t;

  // Every request taken since the last clear, in order. An identifier returns
  // to the pool at its chunk's finish notice or at a refusal and then names a
  // new record, so events of a chunk go to the latest record of its
  // identifier, and a reply goes to the open request of its lane.
  hand_t  hands        [$];
  int     latest       [int];
  int     asking       [int];

  // Per query slot, since the last clear
  longint same_lane  [4];
  longint other_lane [4];
  longint refused    [4];
  longint same_wait  [4];
  longint other_wait [4];
  longint takes_same [4];
  longint last_take  [4];
  longint kill_time  [4];

  // Whole block
  longint fills      = 0;
  longint items      = 0;
  int     lanes_seen = 0;
  int     running    [int][4];
  int     filling    [int];

  function automatic int key_of(int query, int chunk);
    return (query << 16) | chunk;
  endfunction

  function automatic void clear_hands();
    hands.delete();
    latest.delete();
    asking.delete();
  endfunction

  // Chunk identifiers named by the records, each counted once
  function automatic int identifiers();
    bit seen[int];
    foreach (hands[i]) seen[key_of(hands[i].query, hands[i].chunk)] = 1;
    return seen.size();
  endfunction

  function automatic void clear_counts();
    foreach (same_lane[q]) begin
      same_lane[q]  = 0;
      other_lane[q] = 0;
      refused[q]    = 0;
      same_wait[q]  = 0;
      other_wait[q] = 0;
      takes_same[q] = 0;
    end
    fills = 0;
    items = 0;
  endfunction

  // Lane instances register once, so their context counts can be summed
  function automatic int register_lane();
    return lanes_seen++;
  endfunction

  function automatic int contexts_running(int query);
    int total = 0;
    foreach (running[l]) total += running[l][query];
    return total;
  endfunction

  function automatic int contexts_filling();
    int total = 0;
    foreach (filling[l]) total += filling[l];
    return total;
  endfunction

  // ==========================================================================
  // Events
  // ==========================================================================
  function automatic void take(int query, int chunk, int lane, int target, longint now);
    hand_t hand;
    hand.query    = query;
    hand.chunk    = chunk;
    hand.lane     = lane;
    hand.target   = target;
    hand.item     = 0;
    hand.t_take   = now;
    hand.t_ack    = -1;
    hand.t_cut    = -1;
    hand.t_reply  = -1;
    hand.replied  = 0;
    hand.accepted = 0;
    hand.t_finish = -1;
    hand.t_kill   = -1;
    hand.settled  = 0;
    hands.push_back(hand);
    latest[key_of(query, chunk)] = hands.size() - 1;
    asking[lane] = hands.size() - 1;
    if (target == lane) begin
      takes_same[query]++;
      last_take[query] = now;
    end
  endfunction

  function automatic void acked(int query, int chunk, longint now);
    int key = key_of(query, chunk);
    if (latest.exists(key) && hands[latest[key]].t_ack < 0) hands[latest[key]].t_ack = now;
  endfunction

  function automatic void item_taken(int query, int chunk);
    int key = key_of(query, chunk);
    items++;
    if (latest.exists(key)) hands[latest[key]].item = 1;
  endfunction

  // The recipient leaves filling at the write-back of its CUT, or of its
  // last beat when handed over between lanes.
  function automatic void cut(int query, int chunk, longint now);
    int key = key_of(query, chunk);
    if (latest.exists(key) && hands[latest[key]].t_cut < 0) hands[latest[key]].t_cut = now;
  endfunction

  // A refused record keeps its identifier until the next take of it, so that
  // a recipient filled in error is still seen.
  function automatic void reply(int query, int lane, bit accepted, longint now);
    int index;
    if (!asking.exists(lane)) return;
    index = asking[lane];
    asking.delete(lane);
    hands[index].replied  = 1;
    hands[index].accepted = accepted;
    hands[index].t_reply  = now;
    if (!accepted) refused[query]++;
    else if (hands[index].target == lane && !hands[index].item) begin
      same_lane[query]++;
      same_wait[query] += now - hands[index].t_take;
    end else begin
      other_lane[query]++;
      other_wait[query] += now - hands[index].t_take;
    end
  endfunction

  // The finish notice ends the chunk, and the identifier may then be taken
  // again.
  function automatic void finished(int query, int chunk, longint now);
    int key = key_of(query, chunk);
    if (!latest.exists(key)) return;
    hands[latest[key]].t_finish = now;
    latest.delete(key);
  endfunction

  // Every split of the query still open, or whose recipient has only just
  // started and not yet finished, is met by a kill that rises now.
  function automatic void kill(int query, longint now);
    kill_time[query] = now;
    foreach (hands[i]) begin
      if (hands[i].query != query || hands[i].t_kill >= 0 || hands[i].settled) continue;
      if (hands[i].t_finish >= 0) continue;
      if (!hands[i].replied || (hands[i].t_cut >= 0 && now - hands[i].t_cut <= AFTER_CUT_SPAN))
        hands[i].t_kill = now;
    end
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================
  // The lane acts on a kill a cycle after it rises, so a kill within a cycle
  // of reg_ack or of the CUT's write-back is counted in no phase.
  function automatic kill_phase_e phase_of(hand_t hand);
    if (hand.t_ack < 0 || hand.t_ack > hand.t_kill + 1) return KILL_BEFORE_ACK;
    if (hand.t_ack >= hand.t_kill) return KILL_EDGE;
    if (hand.t_cut < 0 || hand.t_cut > hand.t_kill + 1) return KILL_BEFORE_CUT;
    if (hand.t_cut >= hand.t_kill) return KILL_EDGE;
    return KILL_AFTER_CUT;
  endfunction

  function automatic string phase_name(kill_phase_e phase);
    case (phase)
      KILL_BEFORE_ACK: return "before reg_ack";
      KILL_BEFORE_CUT: return "between reg_ack and the CUT's write-back";
      KILL_AFTER_CUT:  return "after the CUT's write-back";
      default:         return "within a cycle of a phase edge";
    endcase
  endfunction

endpackage
