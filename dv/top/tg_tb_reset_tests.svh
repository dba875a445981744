// ============================================================================
// tg_tb_reset_tests.svh : resets of one rising edge
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
// Hold rst_n low for exactly one rising edge. With access set, a read of ID
// is issued in that edge, so that it is seen in the first cycle after reset.
// The host process must be paused.
task automatic reset_one_edge(bit access);
  host.abandon();
  @(posedge clk);
  $display("[%0d] rst_n low for one rising edge", cycle);
  rst_n <= 1'b0;
  host.release_pending <= access;
  @(negedge clk);
  host_forget();
  reg_flush();
  first_done = 0;
  if (access)
    fork
      begin
        host.read(REG_ID, first_value, first_resp);
        first_done = 1;
      end
    join_none
  @(posedge clk);
  rst_n <= 1'b1;
  host.release_pending <= 0;
  @(posedge clk);
  if (!access) return;
  while (!first_done) @(posedge clk);
  if (!first_cycle_access) fail("the register access did not start in the first cycle after reset");
  if (first_resp != RESP_OKAY || first_value != 32'h5447_5743)
    fail($sformatf("first read after reset gave 0x%08x, response %0d", first_value, first_resp));
endtask

// Wait until every listed query holds a slot, then the given cycles. Every
// one must still be running when the reset comes.
task automatic reset_wait_running(int ids[$], int cycles);
  foreach (ids[i]) wait_slot(ids[i]);
  repeat (cycles) @(posedge clk);
  host_pause();
  foreach (ids[i])
    if (queries[ids[i]].done || queries[ids[i]].slot < 0)
      fail($sformatf("query %0d was not running when the reset came", ids[i]));
endtask

// Registers at their reset values, then the rings set up again and a new
// query checked against the model.
task automatic reset_check_after(tb_rel_t edges, bit ordered);
  int q;
  host_run = 1;
  check_reset_values();
  setup_rings();
  plan_triangle(edges, 1'b1);
  q = query_new(0, 3, 1, .ordered(ordered), .ring_log2(4));
  run_one(q);
  if (!queries[q].done || queries[q].status != ST_OK)
    fail($sformatf("query %0d after the reset did not end OK", q));
endtask

// ==========================================================================
// One query completed, then the reset
// ==========================================================================
task automatic test_reset_one_idle();
  tb_rel_t     edges = load_graph(case_name);
  logic [31:0] produced;
  int          q;
  setup_rings();

  plan_triangle(edges, 1'b1);
  q = query_new(1, 3, 1);
  run_one(q);
  reg_read(REG_CMPL_PROD, produced);
  if (produced != 1) fail($sformatf("CMPL_PROD reads %0d before the reset", produced));
  host_pause();
  reset_one_edge(1'b0);
  reset_check_after(edges, 1'b0);
endtask

// ==========================================================================
// Four triangle queries in flight, then the reset
// ==========================================================================
task automatic test_reset_one_busy();
  tb_rel_t edges = load_graph(case_name);
  int      ids[$];
  setup_rings();

  for (int i = 0; i < QUERIES; i++) begin
    plan_triangle(edges, i[0]);
    ids.push_back(query_new(i < 2 ? 1 : 0, 3, 1, .ring_log2(3)));
    pending.push_back(ids[i]);
  end
  reset_wait_running(ids, 2000);
  reset_one_edge(1'b1);
  reset_check_after(edges, 1'b0);
endtask

// ==========================================================================
// Ordered queries holding window grants, then the reset
// ==========================================================================
// An ordered triangle listing is left on its full two-line ring, so that its
// later chunks hold grants in the window, beside an ordered grouped query
// that the host drains slowly.
task automatic test_reset_one_ordered();
  tb_rel_t edges = load_graph(case_name);
  int      ids[$];
  setup_rings();

  plan_triangle(edges, 1'b0);
  ids.push_back(query_new(0, 3, 1, .ordered(1), .ring_log2(1)));
  queries[ids[0]].consume = CONSUME_NONE;
  plan_cycle4(edges);
  ids.push_back(query_new(2, 4, 1, .ordered(1), .ring_log2(1)));
  queries[ids[1]].consume = CONSUME_SLOW;
  foreach (ids[i]) pending.push_back(ids[i]);
  reset_wait_running(ids, 20000);
  check_held(ids[0]);
  reset_one_edge(1'b1);
  reset_check_after(edges, 1'b1);
endtask

// ==========================================================================
// Test selection
// ==========================================================================
function automatic bit reset_test(string test);
  return test == "reset_one_idle" || test == "reset_one_busy" ||
      test == "reset_one_ordered";
endfunction

task automatic run_reset_test(string test);
  case (test)
    "reset_one_idle":    test_reset_one_idle();
    "reset_one_busy":    test_reset_one_busy();
    "reset_one_ordered": test_reset_one_ordered();
    default:               fail($sformatf("unknown reset test %s", test));
  endcase
endtask
