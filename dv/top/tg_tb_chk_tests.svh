// ============================================================================
// tg_tb_chk_tests.svh : Test sequences aimed at the list checks
// ============================================================================

// ==========================================================================
// Disorder across a line of an intersected list
// ==========================================================================
// The short list {5, 60} drives, so the long list is intersected block by
// block. Its first line rises to 50 and its second line starts at 20, so only
// the carry of the last key from one line to the next sees the disorder.
// Candidate 60 lies above 50, which keeps the intersection going into the
// second line. The control shape ends the first line at 19 and must pass.
task automatic test_line_carry();
  tb_rel_t short_list;
  tb_rel_t long_list;
  int      ids        [$];
  int      expected   [$];

  setup_rings();

  for (int shape = 0; shape < 2; shape++) begin
    for (int lead = 0; lead < 2; lead++) begin
      tg_rel_edge(lead, 5);
      tg_rel_edge(lead, 60);
      short_list = store_relation(1 + lead, 1'b1);

      // lead shifts the long list by one line, so the boundary it
      // crosses is not the first line of the array
      for (int k = 0; k < 16 * lead; k++) tg_rel_edge(0, 100 + k);
      for (int k = 0; k < 15; k++) tg_rel_edge(lead, k);
      tg_rel_edge(lead, shape == 0 ? 50 : 19);
      for (int k = 20; k < 35; k++) tg_rel_edge(lead, k);
      tg_rel_edge(lead, 60);
      long_list = store_relation(1 + lead, 1'b0);

      plan_clear();
      plan_rel[0] = short_list;
      plan_rel[1] = long_list;
      plan_atom(1, 0, 0);
      plan_atom(1, 1, 0);
      for (int form = 0; form < 2; form++) begin
        void'(query_new(form, 2, 2, .root_lo(lead), .root_hi(lead + 1)));
        expected.push_back(shape == 0 ? ST_LIST_ORDER : ST_OK);
      end
    end
  end

  for (int i = 0; i < query_count; i++) ids.push_back(i);
  run_queries(ids, budget_base);

  // The cases must read as intended to the model as well
  foreach (expected[i])
  if (tg_ref_status(queries[i].handle) != expected[i])
    fail($sformatf(
         "query %0d: reference model status %0d, the case expects %0d",
         i,
         tg_ref_status(queries[i].handle),
         expected[i]
         ));
endtask
