// ============================================================================
// tg_tb_free_slot_tests.svh : freed slot beside a query stalled on its ring
// ============================================================================

// ==========================================================================
// Contexts held per slot
// ==========================================================================
bit free_slot_watch = 0;
int free_slot_peak [QUERIES];

always @(posedge clk)
  if (rst_n && free_slot_watch)
    for (int s = 0; s < QUERIES; s++)
      if (tg_tb_hand_pkg::contexts_running(s) > free_slot_peak[s])
        free_slot_peak[s] = tg_tb_hand_pkg::contexts_running(s);

// ==========================================================================
// Freed slot beside a stalled query
// ==========================================================================
// Three slots are held in their flush, then a dense listing of 4,096 pairs
// runs on a four-line ring that the host leaves, takes every context it may
// and stalls. One held slot is then drained, or aborted with +ABORT_HELD, and
// the sorted triangle listing of the case, rung after that slot's record,
// must start in the freed slot and complete against the model and the sparse
// matrix count within the query budget while the dense listing still waits.
// No slot may ever hold more than CTX_TOTAL - 3 contexts. The dense listing
// and the other held slots are then drained and checked as well.
task automatic test_reserve_free_slot();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t dense;
  bit      abort_held = $test$plusargs("ABORT_HELD");
  int      stalled, freed, later, slot, stalled_slot;
  int      ids[$];
  int      stall_peak;
  setup_rings();
  free_slot_peak  = '{default: 0};
  free_slot_watch = 1;
  hand_hold_slots(.always_hold(1));

  // dense listing on a ring the host leaves
  for (int v = 0; v < 64; v++) for (int w = 0; w < 64; w++) tg_rel_edge(v, w);
  dense = store_relation(64, 1'b1);
  plan_clear();
  plan_rel[0] = dense;
  plan_atom(1, 0, 0);
  stalled = query_new(0, 2, 1, .ring_log2(2));
  queries[stalled].consume = CONSUME_NONE;
  pending.push_back(stalled);
  wait_slot(stalled);
  repeat (20000) @(posedge clk);
  check_held(stalled);
  if (queries[stalled].ring_writes != 4)
    fail($sformatf("dense listing wrote %0d lines of its four-line ring in 20,000 cycles",
                   queries[stalled].ring_writes));
  stalled_slot = queries[stalled].slot < 0 ? 0 : queries[stalled].slot;
  stall_peak   = free_slot_peak[stalled_slot];
  $display("free slot: dense listing in slot %0d took %0d contexts, holds %0d of %0d",
           queries[stalled].slot, stall_peak, tg_tb_hand_pkg::contexts_running(stalled_slot),
           CTX_TOTAL);
  if (stall_peak < LONE_CONTEXTS)
    fail($sformatf("dense listing took %0d contexts, short of the %0d the case needs", stall_peak,
                   LONE_CONTEXTS));

  // free one held slot
  freed = hand_held.pop_front();
  slot  = queries[freed].slot;
  if (abort_held) begin
    queries[freed].expect_status = ST_ABORTED;
    abort_query(freed);
  end else queries[freed].consume = CONSUME_NORMAL;
  ids = {freed};
  wait_done(ids, budget_base, abort_held ? "aborted held query" : "drained held query");
  if (!abort_held && queries[freed].count != 17)
    fail($sformatf("drained held query %0d wrote %0d pairs, not 17", freed, queries[freed].count));

  // later query in the freed slot
  plan_triangle(edges, 1'b1);
  later = query_new(0, 3, 1, .ring_log2(8));
  pending.push_back(later);
  ids = {later};
  wait_done(ids, budget_base, "sorted triangle listing beside the stalled listing");
  $display("free slot: triangle listing %s at cycle %0d, %0d cycles, dense listing holds %0d",
           queries[later].done ? "done" : "still running", cycle, queries[later].cycles,
           tg_tb_hand_pkg::contexts_running(stalled_slot));
  if (queries[later].done) begin
    if (queries[later].slot != slot)
      fail($sformatf("triangle listing took slot %0d, not the freed slot %0d",
                     queries[later].slot, slot));
    check_scipy(later, "triangles_sorted");
  end
  check_held(stalled);
  if (queries[stalled].ring_writes != 4)
    fail($sformatf("dense listing wrote %0d lines into its full four-line ring",
                   queries[stalled].ring_writes));

  // drain the rest
  queries[stalled].consume = CONSUME_NORMAL;
  hand_release_slots();
  hand_check_quiet("after the free slot case");
  free_slot_watch = 0;
  for (int s = 0; s < QUERIES; s++) begin
    $display("free slot: slot %0d held at most %0d contexts", s, free_slot_peak[s]);
    if (free_slot_peak[s] > LONE_CONTEXTS)
      fail($sformatf("slot %0d held %0d contexts, above CTX_TOTAL - 3 = %0d", s,
                     free_slot_peak[s], LONE_CONTEXTS));
  end
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit free_slot_test(string test);
  return test == "reserve_free_slot";
endfunction

task automatic run_free_slot_test(string test);
  case (test)
    "reserve_free_slot": test_reserve_free_slot();
    default:             fail($sformatf("unknown free slot test %s", test));
  endcase
endtask
