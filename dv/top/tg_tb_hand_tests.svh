// ============================================================================
// tg_tb_hand_tests.svh : split hand-overs within the lane, kills, bursts
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
longint hand_within_total;
longint hand_between_total;

function automatic longint hand_sum(ref longint counts[4]);
  longint total = 0;
  foreach (counts[q]) total += counts[q];
  return total;
endfunction

function automatic void hand_clear();
  tg_tb_hand_pkg::clear_hands();
  tg_tb_hand_pkg::clear_counts();
endfunction

// Prints the hand-overs since the last clear and returns those within the
// lane. The wait runs from the donor lane's take to the reply.
function automatic longint hand_report(string what);
  longint same  = hand_sum(tg_tb_hand_pkg::same_lane);
  longint other = hand_sum(tg_tb_hand_pkg::other_lane);
  longint refused = hand_sum(tg_tb_hand_pkg::refused);
  $display("hand-over: %s: %0d within the lane (%.0f cycles), %0d between lanes (%.0f cycles), %0d refused",
           what, same,
           same > 0 ? real'(hand_sum(tg_tb_hand_pkg::same_wait)) / real'(same) : 0.0,
           other,
           other > 0 ? real'(hand_sum(tg_tb_hand_pkg::other_wait)) / real'(other) : 0.0,
           refused);
  $display("hand-over: %s: %0d requests recorded under %0d chunk identifiers", what,
           tg_tb_hand_pkg::hands.size(), tg_tb_hand_pkg::identifiers());
  hand_within_total += same;
  hand_between_total += other;
  return same;
endfunction

// The lane takes a context for every split within the lane that it accepts
// and for split items, and for nothing else.
function automatic void hand_check_fills(string what);
  longint same = hand_sum(tg_tb_hand_pkg::same_lane);
  if (tg_tb_hand_pkg::fills < same || tg_tb_hand_pkg::fills > same + tg_tb_hand_pkg::items)
    fail($sformatf("%s: %0d recipients filled for %0d splits within the lane and %0d split items",
                   what, tg_tb_hand_pkg::fills, same, tg_tb_hand_pkg::items));
endfunction

// Runs one query beside the held slots and waits for it alone.
task automatic hand_run(int index, longint budget);
  int ids[$];
  ids.push_back(index);
  if (!queries[index].submitted) pending.push_back(index);
  wait_done(ids, budget, $sformatf("query %0d", index));
endtask

// With no query running, no context may hold work, so LANE_BUSY stops.
task automatic hand_check_quiet(string what);
  longint busy_start [LANES];
  longint busy;
  repeat (200) @(posedge clk);
  for (int q = 0; q < QUERIES; q++)
    if (tg_tb_hand_pkg::contexts_running(q) != 0)
      fail($sformatf("%s: %0d contexts still hold work of slot %0d", what,
                     tg_tb_hand_pkg::contexts_running(q), q));
  if (tg_tb_hand_pkg::contexts_filling() != 0)
    fail($sformatf("%s: %0d contexts left filling", what, tg_tb_hand_pkg::contexts_filling()));
  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  repeat (1000) @(posedge clk);
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    if (busy != busy_start[l])
      fail($sformatf("%s: LANE_BUSY of lane %0d rose by %0d with no query running", what, l,
                     busy - busy_start[l]));
  end
endtask

// ==========================================================================
// Slots held in their flush
// ==========================================================================
// Each other slot is given a query whose search has ended but whose last line
// waits for ring space: 17 pairs are two full lines and 8 bytes, on a ring of
// two lines that the host leaves. Such a slot holds no context, so the
// dispatcher keeps an idle context for it as for a free slot. On ctx4 the
// query under test therefore runs on one context beside three active slots,
// and a dispatcher that skipped their reserve would split it.
int hand_held[$];

task automatic hand_hold_slots(bit always_hold = 0);
  tb_rel_t tiny;
  int      q;
  hand_held.delete();
  if (CTX_TOTAL >= 2 * QUERIES && !always_hold) return;
  for (int i = 1; i <= 17; i++) tg_rel_edge(0, 3 * i);
  tiny = store_relation(1, 1'b1);
  for (int s = 1; s < QUERIES; s++) begin
    plan_clear();
    plan_rel[0] = tiny;
    plan_atom(1, 0, 0);
    q = query_new(0, 2, 1, .ring_log2(1));
    queries[q].consume = CONSUME_NONE;
    hand_held.push_back(q);
    pending.push_back(q);
  end
  foreach (hand_held[i]) wait_slot(hand_held[i]);
  repeat (5000) @(posedge clk);
  foreach (hand_held[i]) check_held(hand_held[i]);
endtask

// Contexts that a query alone in the block may hold
localparam int LONE_CONTEXTS = CTX_TOTAL - (QUERIES - 1);

// On a build where a query alone holds one context, no lane may take a split
// request of the query's slot since the last hand_clear.
function automatic void hand_check_alone(int index, string what);
  int     slot = queries[index].slot;
  longint requests;
  if (LONE_CONTEXTS != 1) return;
  if (slot < 0 || slot >= QUERIES) begin
    fail($sformatf("%s: query %0d was never seen in a slot", what, index));
    return;
  end
  requests = tg_tb_hand_pkg::same_lane[slot] + tg_tb_hand_pkg::other_lane[slot] +
      tg_tb_hand_pkg::refused[slot];
  foreach (tg_tb_hand_pkg::hands[key])
    if (tg_tb_hand_pkg::hands[key].query == slot && !tg_tb_hand_pkg::hands[key].replied) requests++;
  if (requests != 0 || tg_tb_hand_pkg::items != 0)
    fail($sformatf("%s: %0d split requests and %0d split items, with one context for a query alone",
                   what, requests, tg_tb_hand_pkg::items));
endfunction

task automatic hand_release_slots();
  foreach (hand_held[i]) queries[hand_held[i]].consume = CONSUME_NORMAL;
  host_until_done(budget_base);
  foreach (hand_held[i])
    if (queries[hand_held[i]].count != 17)
      fail($sformatf("held query %0d wrote %0d pairs, not 17", hand_held[i],
                     queries[hand_held[i]].count));
  hand_held.delete();
endtask

// ==========================================================================
// Splits within the lane
// ==========================================================================
// Every query runs alone. Root key 0 of the case is the densest, so idle
// contexts of the lane split its work throughout. On a build of one lane
// every split must stay within the lane, with no split item and no beats.
// On ctx4 a query alone holds one context, so none may be split at all.
// +ORDERED runs the listings in ordered mode and adds ordered groups.
task automatic test_hand_storm();
  tb_rel_t edges = load_graph(case_name);
  bit      ordered = $test$plusargs("ORDERED");
  int      q;
  longint  splits;
  string   what;
  setup_rings();
  hand_hold_slots();
  hand_within_total  = 0;
  hand_between_total = 0;

  for (int form = 0; form < 3; form++) begin
    bit in_order = ordered && form != 1;
    if (form == 2 && !ordered) continue;
    for (int shape = 0; shape < 3; shape++) begin
      longint root_hi = shape == 0 ? 1 : shape == 1 ? 4 : edges.n;
      int     nvars = shape == 0 ? 4 : 3;
      hand_clear();
      q = split_query(edges, form, nvars, 0, root_hi, in_order, form == 2 ? 2 : 8);
      if (form != 1 && shape == 0) queries[q].consume = CONSUME_SLOW;
      hand_run(q, 8 * budget_base);
      what = $sformatf("query %0d, form %0d%s, %0d variables, root keys 0 to %0d", q, form,
                       in_order ? " ordered" : "", nvars, root_hi - 1);
      splits = hand_report(what);
      if (LONE_CONTEXTS == 1) hand_check_alone(q, what);
      else if (splits == 0 && shape < 2) fail($sformatf("%s: no split within the lane", what));
      if (LANES == 1 && hand_sum(tg_tb_hand_pkg::other_lane) != 0)
        fail($sformatf("%s: %0d splits left the only lane as beats", what,
                       hand_sum(tg_tb_hand_pkg::other_lane)));
      hand_check_fills(what);
      if (form == 1 && shape == 2) check_scipy(q, "triangles_sorted");
    end
  end

  hand_release_slots();
  hand_check_quiet("after the storms");
  $display("hand-over: %0d within the lane and %0d between lanes in all", hand_within_total,
           hand_between_total);
endtask

// Both kinds of hand-over in one query. Root key 0 of rmat_hub holds 52,751
// sorted triangles. Its splits stay in the donor's lane until that lane has
// no free context, and the work then goes to the other lanes, whose contexts
// split within their own. The key is counted, listed up to a limit of 6,000
// tuples, and grouped, which writes one record. +ORDERED runs the listing
// and the group in ordered mode.
task automatic test_hand_mixed();
  tb_rel_t edges = load_graph(case_name);
  bit      ordered = $test$plusargs("ORDERED");
  int      q;
  string   what;
  setup_rings();

  for (int form = 0; form < 3; form++) begin
    bit in_order = ordered && form != 1;
    hand_clear();
    plan_triangle(edges, 1'b1);
    q = query_new(form, 3, 1, .limit(form == 0 ? 6000 : 0), .ordered(in_order), .ring_log2(8),
                  .root_lo(0), .root_hi(1));
    run_one(q, 40 * budget_base);
    what = $sformatf("query %0d, form %0d%s", q, form, in_order ? " ordered" : "");
    void'(hand_report(what));
    if (hand_sum(tg_tb_hand_pkg::same_lane) == 0 || hand_sum(tg_tb_hand_pkg::other_lane) == 0)
      fail($sformatf("%s: %0d hand-overs within the lane and %0d between lanes, both kinds needed",
                     what, hand_sum(tg_tb_hand_pkg::same_lane),
                     hand_sum(tg_tb_hand_pkg::other_lane)));
    hand_check_fills(what);
  end
  hand_check_quiet("after the storms");
endtask

// ==========================================================================
// Kills around a split within the lane
// ==========================================================================
// Each round starts a 4-clique storm over root keys 0 and 1, waits for two
// splits within the lane, stops the host, and aborts the query a chosen time
// after the next split request that a lane takes for its own contexts. The
// monitor names the phase that the kill met in every open split: before
// reg_ack, between reg_ack and the CUT's write-back, or after it. The aim of
// each round follows the offsets of reg_ack and of the CUT measured in the
// rounds before, and the run fails if a phase is never met. On ctx4 a query
// alone holds one context and is never split, so six rounds each abort the
// storm a random 500 to 4,000 cycles after it takes its slot.
longint hand_ack_offsets [$];
longint hand_cut_offsets [$];
longint hand_latencies   [$];

function automatic longint median(longint values[$], longint otherwise);
  longint sorted[$] = values;
  if (sorted.size() == 0) return otherwise;
  sorted.sort();
  return sorted[sorted.size()/2];
endfunction

// Checks the splits that the kill of the slot met and counts their phases.
function automatic void hand_settle(int slot, ref int reached[tg_tb_hand_pkg::KILL_PHASES]);
  foreach (tg_tb_hand_pkg::hands[i]) begin
    tg_tb_hand_pkg::hand_t       hand = tg_tb_hand_pkg::hands[i];
    tg_tb_hand_pkg::kill_phase_e phase;
    string                       name;
    bit                          own_lane;
    if (hand.query != slot || hand.settled) continue;
    tg_tb_hand_pkg::hands[i].settled = 1;
    name = $sformatf("split %0h (record %0d)", hand.chunk, i);
    if (!hand.replied) fail($sformatf("%s of slot %0d never answered", name, slot));
    own_lane = hand.target == hand.lane && !hand.item;
    if (own_lane && hand.accepted && hand.t_ack >= 0 && hand.t_cut > hand.t_ack) begin
      hand_ack_offsets.push_back(hand.t_ack - hand.t_take);
      hand_cut_offsets.push_back(hand.t_cut - hand.t_take);
    end
    if (hand.t_kill < 0 || hand.target != hand.lane) continue;
    phase = tg_tb_hand_pkg::phase_of(hand);
    if (phase != tg_tb_hand_pkg::KILL_BEFORE_ACK && !own_lane) continue;
    $display("hand-over kill: %s taken at %0d, reg_ack %0d, cut %0d, kill %0d, reply %0d (%s): %s",
             name, hand.t_take, hand.t_ack, hand.t_cut, hand.t_kill, hand.t_reply,
             hand.accepted ? "accepted" : "refused", tg_tb_hand_pkg::phase_name(phase));
    reached[phase]++;
    case (phase)
      tg_tb_hand_pkg::KILL_BEFORE_ACK: begin
        if (hand.accepted) fail($sformatf("%s killed before reg_ack was accepted", name));
        if (hand.t_cut >= 0) fail($sformatf("%s killed before reg_ack filled a recipient", name));
      end
      tg_tb_hand_pkg::KILL_BEFORE_CUT: begin
        if (!hand.accepted)
          fail($sformatf("%s killed after reg_ack was refused, its copies cut short", name));
        if (hand.t_cut < 0)
          fail($sformatf("%s killed after reg_ack left its recipient filling", name));
      end
      tg_tb_hand_pkg::KILL_AFTER_CUT:
        if (!hand.accepted) fail($sformatf("%s refused after its CUT", name));
      default: ;
    endcase
  end
endfunction

task automatic test_hand_kill();
  tb_rel_t edges = load_graph(case_name);
  int      reached [tg_tb_hand_pkg::KILL_PHASES];
  int      q, slot, after, round;
  longint  start, taken, trigger, delay, aim, ack, cut;
  string   missing;
  setup_rings();
  hand_hold_slots();
  reached = '{default: 0};
  hand_ack_offsets.delete();
  hand_cut_offsets.delete();
  hand_latencies.delete();

  for (round = 0; round < 24; round++) begin
    bit in_order = round % 4 == 3;
    int form = round % 2;
    if (reached[0] > 0 && reached[1] > 0 && reached[2] > 0 && round >= 6) break;
    if (LONE_CONTEXTS == 1 && round >= 6) break;

    // aim at a phase not yet met, from the measured offsets and latency
    ack = median(hand_ack_offsets, 20);
    cut = median(hand_cut_offsets, 38);
    case (reached[0] == 0 ? 0 : reached[1] == 0 ? 1 : reached[2] == 0 ? 2 : round % 3)
      0:       aim = ack / 2;
      1:       aim = (ack + cut) / 2;
      default: aim = cut + 8;
    endcase
    delay = aim - median(hand_latencies, 8);
    if (delay < 0) delay = 0;

    hand_clear();
    q = split_query(edges, form, 4, 0, 2, in_order);
    queries[q].expect_status = ST_ABORTED;
    queries[q].allow_ok      = 1;
    pending.push_back(q);
    wait_slot(q);
    slot = queries[q].slot;

    // one context, no split to aim at
    if (LONE_CONTEXTS == 1) begin
      repeat ($urandom_range(4000, 500)) @(posedge clk);
      if (!queries[q].done) abort_query(q);
      hand_run(q, budget_base);
      $display("hand-over kill: round %0d, form %0d%s, query alone on one context", round, form,
               in_order ? " ordered" : "");
      hand_check_alone(q, $sformatf("round %0d", round));
      if (slot >= 0 && tg_tb_hand_pkg::contexts_running(slot) != 0)
        fail($sformatf("round %0d: %0d contexts hold work of slot %0d after its record", round,
                       tg_tb_hand_pkg::contexts_running(slot), slot));
      continue;
    end

    start = cycle;
    while (!queries[q].done && slot >= 0 && tg_tb_hand_pkg::same_lane[slot] < 2 &&
           cycle - start < 200_000)
      @(posedge clk);
    if (queries[q].done || slot < 0 || tg_tb_hand_pkg::same_lane[slot] < 2) begin
      fail($sformatf("round %0d: query %0d made %0d splits within the lane before it ended", round,
                     q, slot < 0 ? 0 : tg_tb_hand_pkg::same_lane[slot]));
      if (!queries[q].done) abort_query(q);
      hand_run(q, budget_base);
      continue;
    end

    host_pause();
    taken = tg_tb_hand_pkg::takes_same[slot];
    start = cycle;
    while (tg_tb_hand_pkg::takes_same[slot] == taken && cycle - start < 50_000) @(posedge clk);
    trigger = tg_tb_hand_pkg::last_take[slot];
    repeat (delay) @(posedge clk);
    start = cycle;
    abort_query(q);
    host_run = 1;
    hand_run(q, budget_base);

    // latency from the abort write to the kill
    if (tg_tb_hand_pkg::kill_time[slot] - trigger > delay)
      hand_latencies.push_back(tg_tb_hand_pkg::kill_time[slot] - trigger - delay);
    $display("hand-over kill: round %0d, form %0d%s, kill aimed %0d cycles after a take, delay %0d, %0d requests recorded under %0d chunk identifiers",
             round, form, in_order ? " ordered" : "", aim, delay, tg_tb_hand_pkg::hands.size(),
             tg_tb_hand_pkg::identifiers());
    hand_settle(slot, reached);
    hand_check_fills($sformatf("round %0d", round));
    if (tg_tb_hand_pkg::contexts_running(slot) != 0)
      fail($sformatf("round %0d: %0d contexts hold work of slot %0d after its record", round,
                     tg_tb_hand_pkg::contexts_running(slot), slot));
  end

  missing = "";
  for (int p = 0; p < 3 && LONE_CONTEXTS != 1; p++) begin
    $display("hand-over kill: %0d kills met a split %s", reached[p],
             tg_tb_hand_pkg::phase_name(tg_tb_hand_pkg::kill_phase_e'(p)));
    if (reached[p] == 0)
      missing = {missing, missing == "" ? "" : ", ",
                 tg_tb_hand_pkg::phase_name(tg_tb_hand_pkg::kill_phase_e'(p))};
  end
  if (missing != "") fail($sformatf("no kill met a split within the lane %s", missing));

  // the freed slot and contexts serve a new listing
  hand_clear();
  after = split_query(edges, 0, 3, 0, 4);
  hand_run(after, 8 * budget_base);
  hand_check_alone(after, "listing after the kills");
  hand_release_slots();
  hand_check_quiet("after the kills");
endtask

// ==========================================================================
// Stream bursts on every read port
// ==========================================================================
// A burst of two to seven lines can only come from a stream, sized by the
// end of its list or of its 4 KiB page.
longint port_short [READ_PORTS];
longint port_long  [READ_PORTS];

always @(posedge clk)
  if (rst_n)
    for (int p = 0; p < READ_PORTS; p++)
      if (m_axi_arvalid[p] && m_axi_arready[p]) begin
        if (m_axi_arlen[p] >= 1 && m_axi_arlen[p] <= 6) port_short[p]++;
        if (m_axi_arlen[p] == 7) port_long[p]++;
      end

// Two-atom leaves of lists of 500 to 3,000 IDs at random line offsets, so
// that streams end, and cross 4 KiB pages, at varied places. Lists much
// shorter than that are not streamed. Rounds of merges run until the port of
// +STREAM_PORT (0 unless given) has taken a burst of two to seven lines.
// For another port, the memory holds ARREADY low on the other three for 2,000
// of every 3,000 cycles, so that their skid buffers fill and the ports
// cannot be chosen.
bit stream_hold_on;

task automatic hold_other_ports(int port);
  for (longint t = 0; stream_hold_on; t++) begin
    mem.ar_hold = (t % 3000 < 2000) ? ~(READ_PORTS'(1) << port) : '0;
    @(posedge clk);
  end
  mem.ar_hold = '0;
endtask

task automatic test_stream_ports();
  int keys = 4 * LANES;
  int ids [$];
  int port = 0;
  if (keys > 16) keys = 16;
  void'($value$plusargs("STREAM_PORT=%d", port));
  setup_rings();
  foreach (port_short[p]) begin
    port_short[p] = 0;
    port_long[p]  = 0;
  end

  for (int round = 0; round < 8 && port_short[port] == 0; round++) begin
    tb_rel_t left, right;
    for (int k = 0; k < keys; k++) begin
      int from = $urandom_range(0, 300);
      int length = $urandom_range(500, 3000);
      for (int i = 0; i < length; i++) tg_rel_edge(k, 2 * (from + i));
    end
    left = store_relation(keys, 1'b1);
    for (int k = 0; k < keys; k++) begin
      int from = $urandom_range(0, 300);
      int length = $urandom_range(500, 3000);
      for (int i = 0; i < length; i++) tg_rel_edge(k, 3 * (from + i));
    end
    right = store_relation(keys, 1'b1);

    plan_clear();
    plan_rel[0] = left;
    plan_rel[1] = right;
    plan_atom(1, 0, 0);
    plan_atom(1, 1, 0);
    ids.delete();
    ids.push_back(query_new(1, 2, 2));
    ids.push_back(query_new(0, 2, 2));
    // A fork draws on the random sequence, so port 0 runs without one
    stream_hold_on = port != 0;
    if (stream_hold_on)
      fork
        hold_other_ports(port);
      join_none
    run_queries(ids);
    stream_hold_on = 1'b0;
    $display("stream ports: round %0d, bursts of 2 to 7 lines %0d %0d %0d %0d, of 8 lines %0d %0d %0d %0d",
             round, port_short[0], port_short[1], port_short[2], port_short[3], port_long[0],
             port_long[1], port_long[2], port_long[3]);
  end
  if (port_short[port] == 0)
    fail($sformatf("no burst of two to seven lines was placed on read port %0d", port));
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
task automatic run_hand_test(string test);
  case (test)
    "hand_storm":   test_hand_storm();
    "hand_mixed":   test_hand_mixed();
    "hand_kill":    test_hand_kill();
    "stream_ports": test_stream_ports();
    default:        fail($sformatf("unknown hand-over test %s", test));
  endcase
endtask
