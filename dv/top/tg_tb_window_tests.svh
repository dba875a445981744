// ============================================================================
// tg_tb_window_tests.svh : ordered mode speed, held windows and kills
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
// The 4-cycle listing of the case, the densest result of rmat_s6 (55,996
// tuples of 16 bytes). With distinct set it lists 4-cycles only.
function automatic int window_dense(tb_rel_t edges, bit ordered, int ring_log2,
                                    longint limit = 0, bit distinct = 0);
  plan_cycle4(edges, distinct);
  return query_new(0, 4, 1, .limit(limit), .ordered(ordered), .ring_log2(ring_log2));
endfunction

// Poll Q_STATE until the query's tag shows one of the states low to high,
// or state 0 once the query has ended.
task automatic window_wait_state(int index, int low, int high, longint budget,
                                 output bit reached);
  logic [31:0] state;
  longint      start = cycle;
  bit          ended = 0;
  reached = 0;
  while (!reached && !ended && !queries[index].done && cycle - start < budget) begin
    reg_read(slot_reg(queries[index].slot, SLOT_STATE), state);
    reached = state[31:16] == queries[index].tag && state[2:0] >= low && state[2:0] <= high;
    ended   = state[31:16] == queries[index].tag && state[2:0] == 0;
  end
endtask

task automatic window_wait_lines(int index, longint lines, longint budget);
  longint start = cycle;
  while (queries[index].ring_writes < lines && !queries[index].done && cycle - start < budget)
    @(posedge clk);
endtask

function automatic void window_expect_abort(int index);
  queries[index].expect_status = ST_ABORTED;
endfunction

// ==========================================================================
// Ordered against unordered speed
// ==========================================================================
// The dense listing runs unordered, then ordered, each alone on a cold cache
// with the same ring and host. Each run is timed from its doorbell to its
// completion record. The goal is an ordered run within twice the unordered
// one. The test line's +BUDGET must let the ordered run finish, so that a
// slow run fails here on its ratio and not on the budget. +DISTINCT lists
// 4-cycles only, and +OUT_LOG2 sets the ring of both runs (6 unless given).
localparam real WINDOW_RATIO_GOAL = 2.0;

task automatic test_ordered_dense();
  tb_rel_t edges     = load_graph(case_name);
  bit      distinct  = $test$plusargs("DISTINCT");
  int      ring_log2 = 6;
  int      runs  [2];
  longint  spans [2];
  real     ratio;

  // options
  void'($value$plusargs("OUT_LOG2=%d", ring_log2));
  if (ring_log2 < 1 || ring_log2 > 24) begin
    fail($sformatf("+OUT_LOG2=%0d is outside 1 to 24", ring_log2));
    return;
  end
  if (distinct || ring_log2 != 6)
    $display("dense listing: %s, ring of 2^%0d lines",
             distinct ? "4-cycles with v2 != v0 and v3 != v1" : "closed 4-walks", ring_log2);
  setup_rings();

  runs[0] = window_dense(edges, 1'b0, ring_log2, .distinct(distinct));
  runs[1] = window_dense(edges, 1'b1, ring_log2, .distinct(distinct));
  foreach (runs[i]) begin
    invalidate_cache();
    run_one(runs[i]);
  end

  foreach (runs[i]) begin
    if (!queries[runs[i]].done || queries[runs[i]].status != ST_OK ||
        queries[runs[i]].record_cycle <= queries[runs[i]].doorbell_cycle) begin
      fail($sformatf("dense listing %0d did not complete with OK, no ratio measured", i));
      return;
    end
    spans[i] = queries[runs[i]].record_cycle - queries[runs[i]].doorbell_cycle;
    $display("measure: dense listing %s: %0d tuples, %0d cycles from doorbell to record, CYCLES %0d",
             i == 0 ? "unordered" : "ordered", queries[runs[i]].count, spans[i],
             queries[runs[i]].cycles);
  end

  ratio = real'(spans[1]) / real'(spans[0]);
  $display("measure: ordered over unordered %.2f, goal at most %.1f", ratio, WINDOW_RATIO_GOAL);
  if (ratio > WINDOW_RATIO_GOAL)
    fail($sformatf("ordered dense listing takes %.2f times the unordered cycles, goal %.1f",
                   ratio, WINDOW_RATIO_GOAL));
endtask

// ==========================================================================
// Rings that fill while the window holds chunks
// ==========================================================================
// Each ordered query is left on a two-line ring until the ring is full, and
// then 20,000 cycles more, so that its other contexts finish results of later
// chunks. It is then drained and must complete exactly in order. A line whose
// last triangle runs into the next line may wait for that line's room, so the
// 12-byte listing counts as full after one line. On ctx4 the other slots are
// held in their flush first. They keep their reserve, so each query runs on
// one context, must never be split and holds results of its head chunk only.
task automatic test_window_hold();
  tb_rel_t edges = load_graph(case_name);
  int      held[$];
  int      full[$];
  int      q;
  longint  writes;
  setup_rings();
  hand_hold_slots();

  plan_triangle(edges, 1'b0);
  held.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(1)));
  full.push_back(1);
  plan_triangle(edges, 1'b1);
  held.push_back(query_new(2, 3, 1, .ordered(1), .ring_log2(1)));
  full.push_back(2);
  plan_clique4(edges);
  held.push_back(query_new(0, 4, 1, .ordered(1), .ring_log2(1)));
  full.push_back(2);

  foreach (held[i]) begin
    q = held[i];
    hand_clear();
    queries[q].consume = CONSUME_NONE;
    pending.push_back(q);
    wait_slot(q);
    window_wait_lines(q, full[i], 200_000);
    if (queries[q].ring_writes < full[i])
      fail($sformatf("query %0d wrote %0d lines in 200,000 cycles on a ring of 2", q,
                     queries[q].ring_writes));
    writes = queries[q].ring_writes;
    repeat (20000) @(posedge clk);
    check_held(q);
    if (full[i] == 2 && queries[q].ring_writes != writes)
      fail($sformatf("query %0d wrote %0d lines with its ring full", q,
                     queries[q].ring_writes - writes));
    $display("window hold: query %0d held with %0d lines written", q, queries[q].ring_writes);
    queries[q].consume = i == 1 ? CONSUME_SLOW : CONSUME_NORMAL;
    hand_run(q, 8 * budget_base);
    hand_check_alone(q, $sformatf("window hold: query %0d", q));
  end

  hand_release_slots();
endtask

// ==========================================================================
// Kills in each phase of an ordered query
// ==========================================================================
// The dense ordered listing is aborted before its first line, after 200 lines
// while later chunks wait in the window, and while its head drains after a
// full ring. Then a limited listing is aborted once its limit is held behind
// a full ring (ABORTED, two lines), and another once its search has ended
// (ignored, LIMIT). Each must leave a prefix of the order with the count of
// the tuples written, and a new ordered listing must then run in a freed slot.
// The other slots are held as in test_window_hold, and on ctx4 no query may be
// split.
task automatic test_window_kill();
  tb_rel_t edges = load_graph(case_name);
  int      waited[$];
  int      q, after, late = 0;
  bit      reached;
  logic [31:0] produced;
  setup_rings();
  hand_hold_slots();

  // before the first result
  hand_clear();
  q = window_dense(edges, 1'b1, 6);
  window_expect_abort(q);
  pending.push_back(q);
  wait_slot(q);
  window_wait_state(q, 2, 2, 20000, reached);
  reg_read(slot_reg(queries[q].slot, SLOT_OUT_PROD), produced);
  if (!reached || produced != 0)
    fail($sformatf("first kill: Q_STATE never read 2 with no line written (OUT_PROD %0d)",
                   produced));
  abort_query(q);
  waited.push_back(q);
  wait_done(waited, 100_000, "ordered listing aborted before its first line");
  hand_check_alone(q, "ordered listing aborted before its first line");
  $display("window kill: before the first line, %0d tuples in %0d lines", queries[q].count,
           queries[q].ring_writes);

  // in mid-run, the host taking every line
  hand_clear();
  q = window_dense(edges, 1'b1, 6);
  window_expect_abort(q);
  pending.push_back(q);
  wait_slot(q);
  window_wait_lines(q, 200, 400_000);
  repeat ($urandom_range(5000)) @(posedge clk);
  if (queries[q].done || queries[q].ring_writes < 200)
    fail($sformatf("mid-run kill: query wrote %0d lines and is %s", queries[q].ring_writes,
                   queries[q].done ? "done" : "running"));
  abort_query(q);
  waited = {q};
  wait_done(waited, 100_000, "ordered listing aborted in mid-run");
  hand_check_alone(q, "ordered listing aborted in mid-run");
  $display("window kill: in mid-run, %0d tuples in %0d lines", queries[q].count,
           queries[q].ring_writes);

  // while the head drains what was held behind a full ring
  hand_clear();
  q = window_dense(edges, 1'b1, 2);
  window_expect_abort(q);
  queries[q].consume = CONSUME_NONE;
  pending.push_back(q);
  wait_slot(q);
  repeat (30000) @(posedge clk);
  check_held(q);
  if (queries[q].ring_writes != 4)
    fail($sformatf("drain kill: %0d lines written before the host came back, ring of 4",
                   queries[q].ring_writes));
  queries[q].consume = CONSUME_NORMAL;
  window_wait_lines(q, 8, 100_000);
  repeat ($urandom_range(200)) @(posedge clk);
  if (queries[q].done || queries[q].ring_writes < 8)
    fail($sformatf("drain kill: query wrote %0d lines and is %s", queries[q].ring_writes,
                   queries[q].done ? "done" : "running"));
  abort_query(q);
  waited = {q};
  wait_done(waited, 100_000, "ordered listing aborted while its head drains");
  hand_check_alone(q, "ordered listing aborted while its head drains");
  $display("window kill: while draining, %0d tuples in %0d lines", queries[q].count,
           queries[q].ring_writes);

  // Limit of 12 behind a ring of 8 tuples, so the abort finds the limit's
  // last line without ring space and drops it.
  hand_clear();
  q = window_dense(edges, 1'b1, 1, 12);
  window_expect_abort(q);
  queries[q].consume = CONSUME_NONE;
  pending.push_back(q);
  wait_slot(q);
  repeat (20000) @(posedge clk);
  check_held(q);
  if (queries[q].ring_writes != 2)
    fail($sformatf("limit kill: %0d lines written, ring of 2", queries[q].ring_writes));
  abort_query(q);
  waited = {q};
  wait_done(waited, 100_000, "ordered limited listing aborted on its full ring");
  hand_check_alone(q, "ordered limited listing aborted on its full ring");
  if (queries[q].done && queries[q].count != 8)
    fail($sformatf("limit kill: %0d tuples counted, its ring held 8", queries[q].count));

  // ignored once the search has ended
  for (int round = 0; round < 8 && late == 0; round++) begin
    hand_clear();
    q = window_dense(edges, 1'b1, 4, 20);
    queries[q].consume = CONSUME_NONE;
    pending.push_back(q);
    wait_slot(q);
    host_pause();
    window_wait_state(q, 4, 5, 200_000, reached);
    if (reached) begin
      reg_write(slot_reg(queries[q].slot, SLOT_ABORT), 32'h1);
      late++;
    end
    host_run = 1;
    waited = {q};
    wait_done(waited, 100_000, "ordered limited listing aborted after its search");
    hand_check_alone(q, "ordered limited listing aborted after its search");
    if (queries[q].status != ST_LIMIT || queries[q].count != 20)
      fail($sformatf("abort after the search: status %0d, count %0d, expected LIMIT and 20",
                     queries[q].status, queries[q].count));
  end
  if (late == 0) fail("Q_STATE never read 4 or 5 while the ordered limited listing ended");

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
function automatic bit window_test(string test);
  case (test)
    "ordered_dense", "window_hold", "window_kill": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_window_test(string test);
  case (test)
    "ordered_dense": test_ordered_dense();
    "window_hold":   test_window_hold();
    "window_kill":   test_window_kill();
    default:         fail($sformatf("unknown window test %s", test));
  endcase
endtask
