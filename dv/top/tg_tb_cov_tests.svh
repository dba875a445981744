// ============================================================================
// tg_tb_cov_tests.svh : Test sequences aimed at cover points
// ============================================================================

// ==========================================================================
// Every slot stopped by LIMIT
// ==========================================================================
// Four tuple queries on two-line rings, each with a limit of 40 triangles
// (eight lines), are read by a slow host. None can finish before the fourth
// is accepted, so the four hold every slot at once and each ends on LIMIT.
// A second round does the same with sorted triangles.
task automatic test_slot_ends();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  for (int round = 0; round < 2; round++) begin
    ids.delete();
    for (int slot = 0; slot < QUERIES; slot++) begin
      plan_triangle(edges, round == 1);
      q = query_new(0, 3, 1, .limit(40), .ring_log2(1));
      queries[q].consume = CONSUME_SLOW;
      ids.push_back(q);
    end
    run_queries(ids, 4 * budget_base);
    foreach (ids[i])
    if (queries[ids[i]].status != ST_LIMIT)
      fail($sformatf("query %0d ended with status %0d, not LIMIT", ids[i], queries[ids[i]].status));
  end
endtask
