// ============================================================================
// tg_tb_ahead_tests.svh : ordered root hand-out, splits and fairness
// ============================================================================

// ==========================================================================
// Root items and split replies per slot
// ==========================================================================
// Taken at the dispatcher's work and split buses. A root item carries its key
// range, so the last root item of a query is the one whose range ends at the
// query's root bound.
longint ahead_root_time  [QUERIES][$];
longint ahead_root_hi    [QUERIES][$];
longint ahead_split_time [QUERIES][$];
longint ahead_taken      [QUERIES];
longint ahead_refused    [QUERIES];

logic       [LANES-1:0] ahead_item_take;
work_t      [LANES-1:0] ahead_item;
logic       [LANES-1:0] ahead_req_take;
split_req_t [LANES-1:0] ahead_req;
logic       [LANES-1:0] ahead_rep_valid;
split_rep_t [LANES-1:0] ahead_rep;

// The gate-level netlist has no unit interfaces, so there the probes read
// zero and the tests of this file are not run.
`ifndef TG_TB_NETLIST
for (genvar l = 0; l < LANES; l++) begin : g_ahead_bus
  assign ahead_item_take[l] = dut.work[l].item_valid && dut.work[l].item_ready;
  assign ahead_item[l]      = dut.work[l].item;
  assign ahead_req_take[l]  = dut.split_bus[l].req_valid && dut.split_bus[l].req_ready;
  assign ahead_req[l]       = dut.split_bus[l].req;
  assign ahead_rep_valid[l] = dut.split_bus[l].rep_valid;
  assign ahead_rep[l]       = dut.split_bus[l].rep;
end
`else
assign ahead_item_take = '0;
assign ahead_item      = '0;
assign ahead_req_take  = '0;
assign ahead_req       = '0;
assign ahead_rep_valid = '0;
assign ahead_rep       = '0;
`endif

always @(posedge clk) begin
  if (rst_n)
    for (int l = 0; l < LANES; l++) begin
      if (ahead_item_take[l] && !ahead_item[l].split) begin
        ahead_root_time[int'(ahead_item[l].query)].push_back(cycle);
        ahead_root_hi[int'(ahead_item[l].query)].push_back(longint'(ahead_item[l].hi));
      end
      if (ahead_req_take[l]) ahead_taken[int'(ahead_req[l].query)]++;
      if (ahead_rep_valid[l]) begin
        if (ahead_rep[l].accepted) ahead_split_time[int'(ahead_rep[l].query)].push_back(cycle);
        else ahead_refused[int'(ahead_rep[l].query)]++;
      end
    end
end

// ==========================================================================
// Root chunks out ahead of their finish notices
// ==========================================================================
// The bound of Microarchitecture, section 9.4, counts from the root chunks
// committed, and tg_out raises that count when a root head's finish leaves
// the window intake, some cycles before its finish notice reaches the
// dispatcher (and without limit while the ring is full). The testbench
// therefore cannot check the bound exactly from the notices, and the
// dispatcher's checker asserts it against the count itself. The testbench
// prints how far the root items of an ordered query ran ahead of the
// notices, beside ROOT_AHEAD as the Microarchitecture, section 3, derives it
// or the test line's TG_ROOT_AHEAD sets it, with the same clamp.
localparam int AHEAD_SHARE = WINDOW_WORDS * 3 / 4;
`ifdef TG_ROOT_AHEAD
localparam int AHEAD_ASKED = `TG_ROOT_AHEAD;
`else
localparam int AHEAD_ASKED = AHEAD_SHARE / 96;
`endif
localparam int AHEAD_BOUND = AHEAD_ASKED < 1 ? 1 :
    AHEAD_ASKED > CTX_TOTAL / 2 ? CTX_TOTAL / 2 : AHEAD_ASKED;

longint             ahead_noticed [QUERIES];
longint             ahead_lead    [QUERIES];
logic               ahead_finish_valid;
logic [  QID_W-1:0] ahead_finish_query;
logic [CHUNK_W-1:0] ahead_finish_chunk;

`ifndef TG_TB_NETLIST
assign ahead_finish_valid = dut.finish_bus.valid;
assign ahead_finish_query = dut.finish_bus.finish.query;
assign ahead_finish_chunk = dut.finish_bus.finish.chunk;
`else
assign ahead_finish_valid = 1'b0;
assign ahead_finish_query = '0;
assign ahead_finish_chunk = '0;
`endif

always @(posedge clk) begin
  if (rst_n) begin
    if (ahead_finish_valid && !ahead_finish_chunk[CHUNK_W-1])
      ahead_noticed[int'(ahead_finish_query)]++;
    for (int l = 0; l < LANES; l++)
      if (ahead_item_take[l] && !ahead_item[l].split) begin
        int q;
        q = int'(ahead_item[l].query);
        if (ahead_item[l].chunk == 0) begin
          ahead_noticed[q] = 0;
          ahead_lead[q]    = 0;
        end
        if (longint'(ahead_item[l].chunk) + 1 - ahead_noticed[q] > ahead_lead[q])
          ahead_lead[q] = longint'(ahead_item[l].chunk) + 1 - ahead_noticed[q];
      end
  end
end

function automatic void ahead_clear();
  for (int s = 0; s < QUERIES; s++) begin
    ahead_root_time[s].delete();
    ahead_root_hi[s].delete();
    ahead_split_time[s].delete();
    ahead_taken[s]   = 0;
    ahead_refused[s] = 0;
  end
endfunction

// Cycle of the slot's root item that ends at root_end, or -1 while the
// dispatcher still holds root work of the query.
function automatic longint ahead_last_root(int slot, longint root_end);
  for (int i = 0; i < ahead_root_hi[slot].size(); i++)
    if (ahead_root_hi[slot][i] >= root_end) return ahead_root_time[slot][i];
  return -1;
endfunction

function automatic int ahead_splits_before(int slot, longint when);
  int total = 0;
  for (int i = 0; i < ahead_split_time[slot].size(); i++)
    total += int'(ahead_split_time[slot][i] < when);
  return total;
endfunction

function automatic int ahead_open_requests(int slot);
  return int'(ahead_taken[slot] - ahead_refused[slot]) - ahead_split_time[slot].size();
endfunction

// Prints a finished query's root items and splits. held returns the splits
// accepted before its last root item was handed out.
function automatic int ahead_report(int index, longint root_end, string what, output int held);
  int     slot = queries[index].slot;
  longint last;
  if (slot < 0 || slot >= QUERIES) begin
    fail($sformatf("%s: no slot seen", what));
    held = 0;
    return 0;
  end
  last = ahead_last_root(slot, root_end);
  held = last < 0 ? ahead_split_time[slot].size() : ahead_splits_before(slot, last);
  $display("ordered splits: %s: %0d root items, the last at cycle %0d of %0d to %0d; %0d splits accepted, %0d of them before the last root item, %0d refused",
           what, ahead_root_time[slot].size(), last, queries[index].doorbell_cycle,
           queries[index].record_cycle, ahead_split_time[slot].size(), held,
           ahead_refused[slot]);
  $display("ordered splits: %s: at most %0d root items out past the finish notices, ROOT_AHEAD %0d",
           what, ahead_lead[slot], AHEAD_BOUND);
  return ahead_split_time[slot].size();
endfunction

// ==========================================================================
// Splits of an ordered query
// ==========================================================================
// The dense 4-cycle listing and the unsorted triangle listing of the case,
// ordered over the whole root range, each alone with the other slots held as
// in hand_storm. Both must be split, and where the query has more root items
// than ROOT_AHEAD, splits must also come while root items are still held
// back. On ctx4 a query alone holds one context, so there neither may be
// split. The tuples are checked exactly in order.
task automatic test_ordered_splits();
  tb_rel_t edges = load_graph(case_name);
  int      q, splits, held;
  string   what;
  setup_rings();
  hand_hold_slots();

  for (int shape = 0; shape < 2; shape++) begin
    ahead_clear();
    hand_clear();
    if (shape == 0) q = window_dense(edges, 1'b1, 6);
    else begin
      plan_triangle(edges, 1'b0);
      q = query_new(0, 3, 1, .ordered(1), .ring_log2(4));
    end
    hand_run(q, budget_base);
    what   = $sformatf("query %0d, ordered %s", q, shape == 0 ? "4-cycle listing" : "triangles");
    splits = ahead_report(q, edges.n, what, held);
    if (!queries[q].done) continue;
    if (LONE_CONTEXTS == 1) begin
      hand_check_alone(q, what);
      continue;
    end
    if (splits == 0) fail($sformatf("%s: the ordered query was never split", what));
    if (ahead_root_time[queries[q].slot].size() > AHEAD_BOUND && held == 0)
      fail($sformatf("%s: no split while %0d root items were held back", what,
                     ahead_root_time[queries[q].slot].size()));
  end

  hand_release_slots();
endtask

// ==========================================================================
// Count form with the ordered flag
// ==========================================================================
// The Interface Datasheet ignores the ordered flag in count form. Each count
// runs with and without the flag, alone, then beside three slots held in
// their flush, which keep their reserve as free slots do, then with the flag
// beside an ordered listing and an ordered group. Every count comes from the
// reference model, the whole-range ones also from the sparse matrix counts.
// On ctx4 no count that runs alone or beside the held slots may be split. The
// test line's watchdog ends a hang.
task automatic test_ordered_count();
  tb_rel_t edges = load_graph(case_name);
  string   kinds [3] = '{"closed_walks4", "triangles_sorted", "cliques4_sorted"};
  int      ids   [$];
  int      pair  [2];
  setup_rings();

  for (int hold = 0; hold < 2; hold++) begin
    if (hold) hand_hold_slots(.always_hold(1));
    foreach (kinds[k]) begin
      for (int flag = 0; flag < 2; flag++) begin
        if (k == 0) plan_cycle4(edges);
        else if (k == 1) plan_triangle(edges, 1'b1);
        else plan_clique4(edges);
        pair[flag] = query_new(1, k == 1 ? 3 : 4, 1, .ordered(flag));
        if (!hold) invalidate_cache();
        hand_clear();
        hand_run(pair[flag], 4 * budget_base);
        if (queries[pair[flag]].done) check_scipy(pair[flag], kinds[k]);
        hand_check_alone(pair[flag], $sformatf("%s count", kinds[k]));
      end
      $display("ordered count: %s%s, %0d cycles without the flag, %0d with it", kinds[k],
               hold ? " with three slots held" : "", queries[pair[0]].cycles,
               queries[pair[1]].cycles);
    end
    // one root key, so beyond ctx4 the count lives on splits
    plan_clique4(edges);
    pair[0] = query_new(1, 4, 1, .ordered(1), .root_lo(0), .root_hi(1));
    hand_clear();
    hand_run(pair[0], 4 * budget_base);
    hand_check_alone(pair[0], "4-clique count over root key 0");
    if (hold) hand_release_slots();
  end

  // beside ordered tuples and an ordered group
  plan_triangle(edges, 1'b0);
  ids.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(2)));
  plan_cycle4(edges);
  ids.push_back(query_new(1, 4, 1, .ordered(1)));
  plan_triangle(edges, 1'b1);
  ids.push_back(query_new(2, 3, 1, .ordered(1), .ring_log2(1)));
  plan_triangle(edges, 1'b1);
  ids.push_back(query_new(1, 3, 1, .ordered(1)));
  queries[ids[0]].consume = CONSUME_SLOW;
  run_queries(ids, 8 * budget_base);
  check_scipy(ids[1], "closed_walks4");
  check_scipy(ids[3], "triangles_sorted");
endtask

// ==========================================================================
// Unordered queries beside a held-back ordered query
// ==========================================================================
// Two runs on a cold cache. In each the dense 4-cycle listing starts first,
// unordered in the first run and ordered in the second, and 2,000 cycles
// later three unordered queries start together: the closed 4-walk count, the
// sorted triangle listing and the 4-clique listing. Each of the three must
// complete within 1.25 times the cycles from its doorbell to its record that
// it took in the first run. The ordered listing is then given three times
// the unordered listing's cycles to finish, and is aborted after that, so a
// prefix of the order is checked.
localparam real AHEAD_FAIR_GOAL = 1.25;

task automatic test_ordered_fair();
  tb_rel_t edges = load_graph(case_name);
  string   names [3] = '{"4-walk count", "sorted triangle listing", "4-clique listing"};
  int      dense [2];
  int      others[2][$];
  longint  spans [2][3];
  longint  dense_span;
  real     ratio;
  setup_rings();

  for (int run = 0; run < 2; run++) begin
    invalidate_cache();
    dense[run] = window_dense(edges, run == 1, 6);
    pending.push_back(dense[run]);
    wait_slot(dense[run]);
    repeat (2000) @(posedge clk);
    if (queries[dense[run]].done)
      fail($sformatf("the dense listing of run %0d ended within 2,000 cycles", run));

    plan_cycle4(edges);
    others[run].push_back(query_new(1, 4, 1));
    plan_triangle(edges, 1'b1);
    others[run].push_back(query_new(0, 3, 1, .ring_log2(4)));
    plan_clique4(edges);
    others[run].push_back(query_new(0, 4, 1, .ring_log2(4)));
    for (int i = 0; i < 3; i++) pending.push_back(others[run][i]);
    wait_done(others[run], 4 * budget_base,
              $sformatf("unordered queries beside the %s dense listing",
                        run == 1 ? "ordered" : "unordered"));

    if (run == 0) begin
      int waited[$];
      waited.push_back(dense[0]);
      wait_done(waited, 4 * budget_base, "unordered dense listing");
      dense_span = queries[dense[0]].record_cycle - queries[dense[0]].doorbell_cycle;
    end else begin
      longint start = queries[dense[1]].doorbell_cycle;
      while (!queries[dense[1]].done && cycle - start < 3 * dense_span) @(posedge clk);
      if (!queries[dense[1]].done) begin
        $display("ordered fair: the ordered dense listing is aborted after %0d cycles",
                 cycle - start);
        queries[dense[1]].expect_status = ST_ABORTED;
        queries[dense[1]].allow_ok      = 1;
        abort_query(dense[1]);
      end
      host_until_done(4 * budget_base);
    end
    for (int i = 0; i < 3; i++) begin
      if (!queries[others[run][i]].done || queries[others[run][i]].status != ST_OK) begin
        fail($sformatf("%s of run %0d did not complete with OK", names[i], run));
        return;
      end
      spans[run][i] = queries[others[run][i]].record_cycle -
          queries[others[run][i]].doorbell_cycle;
    end
  end

  foreach (names[i]) begin
    ratio = real'(spans[1][i]) / real'(spans[0][i]);
    $display("measure: %s, %0d cycles beside the unordered dense listing, %0d beside the ordered one, ratio %.2f, goal at most %.2f",
             names[i], spans[0][i], spans[1][i], ratio, AHEAD_FAIR_GOAL);
    if (ratio > AHEAD_FAIR_GOAL)
      fail($sformatf("%s takes %.2f times its cycles beside an ordered dense listing, goal %.2f",
                     names[i], ratio, AHEAD_FAIR_GOAL));
  end
endtask

// ==========================================================================
// Kills while root items are held back
// ==========================================================================
// The dense ordered listing is aborted in three rounds, each while the
// dispatcher still holds root items of it: after its first split once 100
// lines are written, within 20 cycles of a root item handed out after its
// first split, and while a split request of the query is open. A split
// request or an accepted split of the query while root items remain shows
// that its hand-out is held back. Each must complete with ABORTED and a
// prefix of the order with its count, and an ordered listing then runs in the
// freed slot. A round that never finds its moment while root items remain
// fails. The other slots are held as in window_kill. On ctx4 the query holds
// one context and is never split, so its rounds come once 100 lines are
// written, within 20 cycles of a root item after its first, and while it
// holds no context, its last chunk finished and the next held back.
task automatic test_ordered_held_kill();
  tb_rel_t edges = load_graph(case_name);
  int      q, slot, after;
  int      waited[$];
  longint  start, roots;
  bit      found;
  string   rounds[3] = '{"after a split", "after a later root item", "with a split request open"};
  setup_rings();
  hand_hold_slots();
  if (LONE_CONTEXTS == 1)
    rounds = '{"after 100 lines", "after a later root item", "with no context"};

  foreach (rounds[r]) begin
    ahead_clear();
    hand_clear();
    q = window_dense(edges, 1'b1, 6);
    window_expect_abort(q);
    pending.push_back(q);
    wait_slot(q);
    slot  = queries[q].slot;
    start = cycle;
    found = 0;
    if (slot >= 0)
      while (!found && !queries[q].done && cycle - start < 400_000) begin
        @(posedge clk);
        if (ahead_last_root(slot, edges.n) >= 0) break;
        if (LONE_CONTEXTS == 1)
          case (r)
            0: found = queries[q].ring_writes >= 100;
            1: found = ahead_root_time[slot].size() > 1 &&
                cycle - ahead_root_time[slot][$] <= longint'($urandom_range(20));
            default: found = ahead_root_time[slot].size() > 0 &&
                cycle - ahead_root_time[slot][$] > 50 &&
                tg_tb_hand_pkg::contexts_running(slot) == 0;
          endcase
        else
          case (r)
            0: found = ahead_split_time[slot].size() > 0 && queries[q].ring_writes >= 100;
            1: found = ahead_split_time[slot].size() > 0 &&
                ahead_root_time[slot][$] > ahead_split_time[slot][0] &&
                cycle - ahead_root_time[slot][$] <= longint'($urandom_range(20));
            default: found = ahead_open_requests(slot) > 0;
          endcase
      end
    roots = slot >= 0 ? ahead_root_time[slot].size() : 0;
    if (!found)
      fail($sformatf("held kill %s: no such moment while root items were held back (%0d handed out, last root item %s)",
                     rounds[r], roots,
                     slot >= 0 && ahead_last_root(slot, edges.n) >= 0 ? "handed out" : "held"));
    if (!queries[q].done) abort_query(q);
    waited = {q};
    wait_done(waited, 100_000, $sformatf("ordered listing killed %s", rounds[r]));
    hand_check_alone(q, $sformatf("ordered listing killed %s", rounds[r]));
    $display("held kill: %s, %0d root items handed out, %0d splits, %0d tuples in %0d lines",
             rounds[r], roots, slot >= 0 ? ahead_split_time[slot].size() : 0, queries[q].count,
             queries[q].ring_writes);
  end

  hand_release_slots();
  plan_triangle(edges, 1'b0);
  after = query_new(0, 3, 1, .ordered(1), .ring_log2(4));
  hand_clear();
  run_one(after, 4 * budget_base);
  hand_check_alone(after, "ordered listing in a freed slot");
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit ahead_test(string test);
  case (test)
    "ordered_splits", "ordered_count", "ordered_fair", "ordered_held_kill": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_ahead_test(string test);
  case (test)
    "ordered_splits":    test_ordered_splits();
    "ordered_count":     test_ordered_count();
    "ordered_fair":      test_ordered_fair();
    "ordered_held_kill": test_ordered_held_kill();
    default:             fail($sformatf("unknown ordered hand-out test %s", test));
  endcase
endtask
