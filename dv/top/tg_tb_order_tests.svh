// ============================================================================
// tg_tb_order_tests.svh : ordered mode, held rings and in-block splits
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
task automatic abort_query(int index);
  if (queries[index].slot >= 0 && !queries[index].done)
    reg_write(slot_reg(queries[index].slot, SLOT_ABORT), 32'h1);
  else fail($sformatf("query %0d ended before it could be aborted", index));
endtask

// Clear the cache between cases, so that every seek reads memory again. The
// block acts on INVALIDATE only while no slot is busy.
task automatic invalidate_cache();
  logic [31:0] value;
  for (int i = 0; i < 400; i++) begin
    reg_read(REG_STATUS, value);
    if (value[7:4] == 0) break;
  end
  if (value[7:4] != 0) fail($sformatf("slots 0x%0h stay busy with no query running", value[7:4]));
  reg_write(REG_CTRL, 32'h3);
  for (int i = 0; i < 400; i++) begin
    reg_read(REG_STATUS, value);
    if (!value[2]) break;
  end
  if (value[2]) fail("STATUS.INVALIDATING stays set");
endtask

// Wait until every listed query is done, or fail after the budget.
task automatic wait_done(int ids[$], longint budget, string what);
  longint start = cycle;
  bit     all_done = 0;
  while (!all_done && cycle - start < budget) begin
    @(posedge clk);
    all_done = 1;
    foreach (ids[i]) all_done &= queries[ids[i]].done;
  end
  if (!all_done) fail($sformatf("%s did not complete within %0d cycles", what, budget));
endtask

// A query left on its full ring must still be running with at most the
// ring's lines written.
function automatic void check_held(int index);
  longint size = 64'(1) << queries[index].ring_log2;
  if (queries[index].done) fail($sformatf("query %0d completed on a full, unconsumed ring", index));
  if (queries[index].ring_writes > size)
    fail($sformatf("query %0d: %0d lines written into a ring of %0d", index,
                   queries[index].ring_writes, size));
endfunction

// ==========================================================================
// Head credits
// ==========================================================================
// Ordered tuples and groups on two-line rings with a slow host, each alone so
// that it holds every context it may, then together beside an unordered
// listing. Non-head chunks fill the window share, and the head must still
// get credits. The watchdog of the test line ends a hang.
task automatic test_ordered_credit();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  plan_triangle(edges, 1'b0);
  q = query_new(0, 3, 1, .ordered(1), .ring_log2(1));
  queries[q].consume = CONSUME_SLOW;
  run_one(q, 8 * budget_base);

  plan_cycle4(edges);
  q = query_new(2, 4, 1, .ordered(1), .ring_log2(1));
  queries[q].consume = CONSUME_SLOW;
  run_one(q, 8 * budget_base);

  plan_triangle(edges, 1'b0);
  ids.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(1)));
  plan_cycle4(edges);
  ids.push_back(query_new(2, 4, 1, .ordered(1), .ring_log2(1)));
  plan_clique4(edges);
  ids.push_back(query_new(0, 4, 1, .ring_log2(1)));
  foreach (ids[i]) queries[ids[i]].consume = CONSUME_SLOW;
  run_queries(ids, 12 * budget_base);
endtask

// ==========================================================================
// Ordered rings that fill while chunks are held
// ==========================================================================
// An ordered listing is left on its full two-line ring, so its head stalls
// while later chunks are held in the window. A slowly consumed listing and a
// count must complete beside it, and the held query must finish in order once
// the host drains its ring. Then an ordered listing and an ordered grouped
// query are held the same way and aborted, which must complete them without
// any ring space, while a third query keeps streaming.
task automatic test_ordered_hold();
  tb_rel_t edges = load_graph(case_name);
  int      others[$];
  int      held  [$];
  int      stalled, streaming, after;
  longint  writes;
  setup_rings();

  plan_triangle(edges, 1'b0);
  stalled = query_new(0, 3, 1, .ordered(1), .ring_log2(1));
  queries[stalled].consume = CONSUME_NONE;
  pending.push_back(stalled);
  wait_slot(stalled);
  repeat (20000) @(posedge clk);
  check_held(stalled);
  writes = queries[stalled].ring_writes;

  plan_triangle(edges, 1'b1);
  others.push_back(query_new(0, 3, 1, .ring_log2(2)));
  queries[others[0]].consume = CONSUME_SLOW;
  plan_triangle(edges, 1'b0);
  others.push_back(query_new(1, 3, 1));
  plan_triangle(edges, 1'b1);
  others.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(3)));
  foreach (others[i]) pending.push_back(others[i]);
  wait_done(others, 4 * budget_base, "queries beside a held ordered ring");
  check_held(stalled);
  if (queries[stalled].ring_writes != writes)
    fail($sformatf("held query wrote %0d lines with its ring full",
                   queries[stalled].ring_writes - writes));

  queries[stalled].consume = CONSUME_NORMAL;
  host_until_done(4 * budget_base);

  // held on full rings, then aborted with the host still away
  plan_triangle(edges, 1'b0);
  held.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(1)));
  plan_cycle4(edges);
  held.push_back(query_new(2, 4, 1, .ordered(1), .ring_log2(1)));
  foreach (held[i]) begin
    queries[held[i]].consume       = CONSUME_NONE;
    queries[held[i]].expect_status = ST_ABORTED;
    pending.push_back(held[i]);
  end
  plan_clique4(edges);
  streaming = query_new(0, 4, 1, .ring_log2(2));
  queries[streaming].consume = CONSUME_SLOW;
  pending.push_back(streaming);
  foreach (held[i]) wait_slot(held[i]);
  repeat (30000) @(posedge clk);
  foreach (held[i]) begin
    check_held(held[i]);
    abort_query(held[i]);
  end
  wait_done(held, 100_000, "aborted ordered queries on full rings");
  host_until_done(4 * budget_base);

  plan_triangle(edges, 1'b0);
  after = query_new(0, 3, 1, .ordered(1), .ring_log2(4));
  run_one(after, 2 * budget_base);
endtask

// ==========================================================================
// Abort after LIMIT on a full ring
// ==========================================================================
// Every root key has a list of 16 IDs, one block of 16 tuples. A two-line ring
// holds 16 two-key tuples, so a limit of 24 is reached while the ring is full
// and the host away. The abort must then win: the query completes with
// ABORTED and the 16 tuples written, and nothing waits for OUT_CONS.
// +ORDERED runs the limited query in ordered mode.
task automatic test_limit_abort();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t blocks;
  bit      ordered = $test$plusargs("ORDERED");
  int      held, streaming, after;
  int      waited[$];
  for (int k = 0; k < 64; k++) for (int i = 0; i < 16; i++) tg_rel_edge(k, 32 * i + k % 32);
  blocks = store_relation(64, 1'b1);
  setup_rings();

  plan_triangle(edges, 1'b0);
  streaming = query_new(0, 3, 1, .ring_log2(2));
  queries[streaming].consume = CONSUME_SLOW;
  pending.push_back(streaming);

  plan_clear();
  plan_rel[0] = blocks;
  plan_atom(1, 0, 0);
  held = query_new(0, 2, 1, .limit(24), .ordered(ordered), .ring_log2(1));
  queries[held].consume       = CONSUME_NONE;
  queries[held].expect_status = ST_ABORTED;
  pending.push_back(held);
  wait_slot(held);
  repeat (20000) @(posedge clk);
  check_held(held);
  abort_query(held);
  waited.push_back(held);
  wait_done(waited, 100_000, "aborted LIMIT query on its full ring");
  if (!queries[held].done) begin
    host_until_done(1);
    return;
  end
  if (queries[held].count != 16)
    fail($sformatf("aborted LIMIT query counted %0d tuples, its ring held 16",
                   queries[held].count));
  host_until_done(4 * budget_base);

  // the slot is free for a new limited query, which the host consumes
  plan_clear();
  plan_rel[0] = blocks;
  plan_atom(1, 0, 0);
  after = query_new(0, 2, 1, .limit(24), .ordered(ordered), .ring_log2(1));
  run_one(after, 2 * budget_base);
endtask

// ==========================================================================
// Grouped counts of a single variable
// ==========================================================================
// With one variable every root key in the range that passes the root's label
// bitmap is a tuple of its own, so it is a group with count 1. The relation
// is only there because a plan needs one. +UNORDERED leaves out the ordered
// queries.
task automatic test_grouped_single();
  tb_rel_t edges = load_graph(case_name);
  bit      ordered = !$test$plusargs("UNORDERED");
  longint  bitmap = label_bitmap(64'd512, 50);
  longint  wide = alloc(KEY_SPACE / 8);
  int      ids   [$];
  int      q;
  for (longint k = 64'hFFFF_FFF0; k < KEY_SPACE; k++) label_bit(wide, k, k % 3 != 1);
  setup_rings();

  for (int in_order = 0; in_order <= int'(ordered); in_order++) begin
    plan_clear();
    plan_rel[0] = edges;
    plan_label(0, bitmap, 512);
    ids.push_back(query_new(2, 1, 1, .ordered(in_order), .ring_log2(3), .root_lo(0),
                            .root_hi(512)));
    q = query_new(2, 1, 1, .ordered(in_order), .ring_log2(1), .root_lo(100), .root_hi(300));
    queries[q].consume = CONSUME_SLOW;
    ids.push_back(q);

    // the top keys, without and with a bitmap
    plan_clear();
    plan_rel[0] = edges;
    ids.push_back(query_new(2, 1, 1, .ordered(in_order), .ring_log2(2),
                            .root_lo(64'hFFFF_FFF8), .root_hi(KEY_SPACE)));
    plan_label(0, wide, KEY_SPACE);
    ids.push_back(query_new(2, 1, 1, .ordered(in_order), .ring_log2(2),
                            .root_lo(64'hFFFF_FFF0), .root_hi(KEY_SPACE)));
  end

  // the same keys as tuples and as a count
  plan_clear();
  plan_rel[0] = edges;
  plan_label(0, bitmap, 512);
  ids.push_back(query_new(0, 1, 1, .ring_log2(3), .root_lo(0), .root_hi(512)));
  ids.push_back(query_new(1, 1, 1, .root_lo(0), .root_hi(512)));
  run_queries(ids, 4 * budget_base);

  foreach (ids[i])
    if (queries[ids[i]].form == 2 && tg_ref_groups(queries[ids[i]].handle) !=
        tg_ref_count(queries[ids[i]].handle))
      fail($sformatf("query %0d: the model's groups do not each hold one tuple", ids[i]));
  if (tg_ref_groups(queries[ids[0]].handle) < 100)
    fail("the single-variable case selects fewer than 100 root keys");
endtask

// ==========================================================================
// Splits inside the block being resolved
// ==========================================================================
// Variable 1 joins a short list S(x) of candidates in one block with two long
// lists, every third ID (L3) and every second ID (L2), so every candidate
// costs two long galloping seeks. Candidates at 6m match both, the others
// neither. With few root keys the range runs out early, and idle contexts ask
// for a split while the only work left is the rest of one block.
localparam int INBLOCK_SPAN = 21000;

tb_rel_t inblock_long3;
tb_rel_t inblock_long2;
tb_rel_t inblock_leaf;

// Long lists and the leaf relation T(y) of the third variable, shared by the
// cases.
function automatic void inblock_lists(int keys);
  for (int k = 0; k < keys; k++) for (int i = 0; 3 * i < INBLOCK_SPAN; i++) tg_rel_edge(k, 3 * i);
  inblock_long3 = store_relation(keys, 1'b1);
  for (int k = 0; k < keys; k++) for (int i = 0; 2 * i < INBLOCK_SPAN; i++) tg_rel_edge(k, 2 * i);
  inblock_long2 = store_relation(keys, 1'b1);
  for (int y = 0; y < INBLOCK_SPAN; y += 6) stage_list(y, '{y + 1, y + 2, y + 5});
  inblock_leaf = store_relation(INBLOCK_SPAN, 1'b1);
endfunction

// Candidates of S for each key. positions 8 spreads eight candidates evenly,
// positions 2 puts the last one far away. defect 1 repeats candidate at on
// the next position and defect 2 swaps the two, so the list is no longer
// strictly increasing there.
function automatic tb_rel_t inblock_drivers(int keys, int positions, int defect = 0,
                                            int at = 0);
  for (int k = 0; k < keys; k++) begin
    int values[$];
    for (int i = 0; i < positions; i++) begin
      int step = positions == 2 ? 3000 * i : 450 * i;
      values.push_back(6 * (step + $urandom_range(79)) + ((i + k) % 3 == 2 ? 1 : 0));
    end
    if (defect == 1) values[at+1] = values[at];
    if (defect == 2) begin
      int swap = values[at];
      values[at]   = values[at+1];
      values[at+1] = swap;
    end
    stage_list(k, values);
  end
  return store_relation(keys, defect == 0);
endfunction

// Two variables (x, y), or three with z from T(y).
function automatic int inblock_query(tb_rel_t drivers, int form, int nvars, longint root_hi,
                                     bit ordered = 0, int ring_log2 = 4);
  plan_clear();
  plan_rel[0] = drivers;
  plan_rel[1] = inblock_long3;
  plan_rel[2] = inblock_long2;
  plan_rel[3] = inblock_leaf;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  plan_atom(1, 2, 0);
  if (nvars == 3) plan_atom(2, 3, 1);
  return query_new(form, nvars, 4, .ordered(ordered), .ring_log2(ring_log2), .root_lo(0),
                   .root_hi(root_hi));
endfunction

// +ORDERED runs the tuple queries in ordered mode and adds ordered groups.
task automatic test_split_block();
  tb_rel_t drivers, pairs;
  bit      ordered = $test$plusargs("ORDERED");
  int      ids   [$];
  int      single, storm, after, lanes_used = 0;
  longint  busy_start[LANES];
  longint  busy, most = 0, second = 0;
  inblock_lists(4);
  drivers = inblock_drivers(4, 8);
  pairs   = inblock_drivers(4, 2);
  setup_rings();

  // One root key whose only work is one block, so a second lane can only
  // get work by a split inside it. A split cut early hands on at least one of
  // the eight candidates, each about an eighth of the work, so the second
  // busiest lane must be busy for an eighth of the run.
  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  single = inblock_query(drivers, 1, 2, 1);
  run_one(single, 4 * budget_base);
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    busy -= busy_start[l];
    if (busy > 0) lanes_used++;
    if (busy > most) begin
      second = most;
      most   = busy;
    end else if (busy > second) second = busy;
    $display("split block: lane %0d busy %0d of %0d cycles", l, busy, queries[single].cycles);
  end
  $display("split block: root key 0 kept %0d of %0d lanes busy", lanes_used, LANES);
  if (LANES > 1 && 8 * second < queries[single].cycles)
    fail($sformatf("second busiest lane worked %0d of %0d cycles, no split inside the block",
                   second, queries[single].cycles));
  if (tg_ref_count(queries[single].handle) == 0) fail("the in-block case finds no tuple");

  // tuples and counts of both shapes over a few root keys
  invalidate_cache();
  ids.push_back(inblock_query(drivers, 0, 2, 1, ordered));
  ids.push_back(inblock_query(drivers, 0, 3, 4, ordered, 5));
  ids.push_back(inblock_query(drivers, 1, 3, 4));
  ids.push_back(inblock_query(drivers, 0, 2, 4, ordered, 1));
  queries[ids[3]].consume = CONSUME_SLOW;
  run_queries(ids, 8 * budget_base);

  // the last candidate of each block is the far one
  invalidate_cache();
  ids.delete();
  ids.push_back(inblock_query(pairs, 0, 3, 4, ordered));
  ids.push_back(inblock_query(pairs, 1, 2, 4));
  ids.push_back(inblock_query(pairs, 0, 2, 1, ordered));
  if (ordered) ids.push_back(inblock_query(drivers, 2, 3, 4, 1'b1, 1));
  run_queries(ids, 8 * budget_base);

  // aborted while its block is split, then a listing in the freed slot
  invalidate_cache();
  storm                        = inblock_query(drivers, 1, 3, 4);
  queries[storm].expect_status = ST_ABORTED;
  queries[storm].allow_ok      = 1;
  pending.push_back(storm);
  wait_slot(storm);
  // The query runs some 8,000 cycles on one lane of 32 contexts, and less
  // where more contexts share its block, so the abort comes early.
  repeat ($urandom_range(3000, 800)) @(posedge clk);
  abort_query(storm);
  host_until_done();
  after = inblock_query(drivers, 0, 3, 4, ordered);
  run_one(after, 8 * budget_base);
endtask

// A duplicate or a disorder at each position of the candidate block, one
// query each, so that one of them lies where a split cuts the block. Each
// must end with LIST_ORDER while a slowly consumed listing keeps streaming.
task automatic test_split_block_error();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      streaming, first;
  inblock_lists(2);
  setup_rings();

  plan_triangle(edges, 1'b0);
  streaming = query_new(0, 3, 1, .ring_log2(2));
  queries[streaming].consume = CONSUME_SLOW;
  ids.push_back(streaming);
  first = query_count;
  for (int defect = 1; defect <= 2; defect++)
    for (int at = 0; at < 7; at++)
      ids.push_back(inblock_query(inblock_drivers(2, 8, defect, at), at % 2, 2, 2));
  run_queries(ids, 12 * budget_base);

  for (int i = first; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != ST_LIST_ORDER)
      fail($sformatf("query %0d: the model gives status %0d, not LIST_ORDER", i,
                     tg_ref_status(queries[i].handle)));
  if (queries[streaming].status != ST_OK)
    fail($sformatf("the streaming query ended with status %0d", queries[streaming].status));
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit order_test(string test);
  case (test)
    "ordered_credit", "ordered_hold", "limit_abort", "grouped_single", "split_block",
        "split_block_error":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_order_test(string test);
  case (test)
    "ordered_credit":    test_ordered_credit();
    "ordered_hold":      test_ordered_hold();
    "limit_abort":       test_limit_abort();
    "grouped_single":    test_grouped_single();
    "split_block":       test_split_block();
    "split_block_error": test_split_block_error();
    default:             fail($sformatf("unknown test %s", test));
  endcase
endtask
