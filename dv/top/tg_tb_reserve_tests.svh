// ============================================================================
// tg_tb_reserve_tests.svh : reserved context of a drained ordered query
// ============================================================================

// ==========================================================================
// Settings
// ==========================================================================
localparam int     RESERVE_ROUNDS = 12;
localparam int     RESERVE_B_QUIET = 4_000;
localparam int     RESERVE_A_QUIET = 6_000;
// The whole ordered listing alone on the pnr build takes about 25,000 cycles
// from its doorbell, so six times that after the drain is a hang.
localparam longint RESERVE_DRAIN_BUDGET = 150_000;

// ==========================================================================
// Relations
// ==========================================================================
// Root keys a with a triangle a < b < c of the graph drawn last
function automatic int reserve_groups(int vertices);
  int groups = 0;
  for (int x = 0; x < vertices; x++) begin
    bit found;
    found = 0;
    for (int y = x + 1; y < vertices && !found; y++)
      if (status_adjacent[x][y])
        for (int z = y + 1; z < vertices && !found; z++)
          found = status_adjacent[x][z] && status_adjacent[y][z];
    groups += found;
  end
  return groups;
endfunction

// N sources, edges distinct pairs of IDs below N, each stored one way
function automatic tb_rel_t reserve_random_relation(int n, int edges);
  bit seen[longint];
  int placed = 0;
  while (placed < edges) begin
    int     src, dst;
    longint key;
    src = $urandom_range(n - 1);
    dst = $urandom_range(n - 1);
    key = longint'(src) * n + dst;
    if (seen.exists(key)) continue;
    seen[key] = 1;
    tg_rel_edge(src, dst);
    placed++;
  end
  return store_relation(n, 1'b1);
endfunction

// Lines of B's result in its form, 12-byte tuples or 16-byte group records
function automatic longint reserve_lines(int form, longint triangles, int groups);
  longint bytes = form == 2 ? 16 * groups : 12 * triangles;
  return (bytes + 63) / 64;
endfunction

// ==========================================================================
// An ordered query drained beside a stalled listing
// ==========================================================================
// Query B, the ordered sorted triangle listing of a random 50-vertex graph R
// (tuple or grouped form), fills its ring of 4 lines and stays there 4,000
// cycles. Query A, the pairs of a random relation E of 3,000 sources and
// 30,000 edges in tuple form, is then rung on a ring of 4 lines that the host
// never drains, and 6,000 cycles after A's third line the host drains B. B
// must complete OK against the model within RESERVE_DRAIN_BUDGET cycles of
// the drain. A is then aborted and must end ABORTED with the tuples it wrote
// completely, each a result of A. Each round draws R, E and the memory
// latency range afresh, and the slots are reused.
task automatic reserve_round(int round, int form, ref int stalls, ref bit lost);
  tb_rel_t     graph, pairs;
  longint      triangles, lines, start, quiet_from, drained, written, last_line;
  int          groups, b, a, full_lines;
  logic [31:0] state;

  // relations and memory timing
  do begin
    triangles = status_graph(50, 280);
    groups    = reserve_groups(50);
    lines     = reserve_lines(form, triangles, groups);
  end while (lines < 8);
  graph = status_store_graph(50);
  pairs = reserve_random_relation(3000, 30000);
  mem.latency_min = $urandom_range(160, 120);
  mem.latency_max = $urandom_range(200, mem.latency_min + 40);

  // queries
  plan_triangle(graph, 1'b1);
  b = query_new(form, 3, 1, .ordered(1), .ring_log2(2));
  queries[b].consume = CONSUME_NONE;
  plan_clear();
  plan_rel[0] = pairs;
  plan_atom(1, 0, 0);
  a = query_new(0, 2, 1, .ring_log2(2));
  queries[a].consume       = CONSUME_NONE;
  queries[a].expect_status = ST_ABORTED;
  $display("[%0d] reserve round %0d: %0d triangles, %0d groups, B needs %0d lines, latency %0d to %0d",
           cycle, round, triangles, groups, lines, mem.latency_min, mem.latency_max);

  // B until its ring is full and quiet. A line that ends inside a 12-byte
  // tuple waits for room for the next line too, so tuple form stops at 3.
  full_lines = form == 2 ? 4 : 3;
  pending.push_back(b);
  start      = cycle;
  quiet_from = cycle;
  written    = 0;
  while (!queries[b].done && cycle - start < budget_base &&
         (queries[b].ring_writes < full_lines || cycle - quiet_from < RESERVE_B_QUIET)) begin
    @(posedge clk);
    if (queries[b].ring_writes != written) begin
      written    = queries[b].ring_writes;
      quiet_from = cycle;
    end
  end
  if (queries[b].done || queries[b].ring_writes < full_lines) begin
    fail($sformatf("round %0d: B wrote %0d lines, the case needs a full ring of %0d", round,
                   queries[b].ring_writes, full_lines));
    lost = 1;
    return;
  end

  // A until its third line and 6,000 cycles more
  pending.push_back(a);
  start = cycle;
  while (!queries[a].done && queries[a].ring_writes < 3 && cycle - start < budget_base)
    @(posedge clk);
  if (queries[a].ring_writes < 3) begin
    fail($sformatf("round %0d: A wrote %0d lines, the case needs 3", round,
                   queries[a].ring_writes));
    lost = 1;
    return;
  end
  repeat (RESERVE_A_QUIET) @(posedge clk);
  check_held(b);
  check_held(a);

  // drain B
  written = queries[b].ring_writes;
  $display("[%0d] reserve round %0d: B drained after %0d lines, A has written %0d", cycle, round,
           written, queries[a].ring_writes);
  queries[b].consume = CONSUME_EVERY;
  drained   = cycle;
  last_line = cycle;
  while (!queries[b].done && cycle - drained < RESERVE_DRAIN_BUDGET) begin
    @(posedge clk);
    if (queries[b].ring_writes != written) begin
      written   = queries[b].ring_writes;
      last_line = cycle;
    end
  end
  if (queries[b].done) begin
    $display("[%0d] reserve round %0d: B completed %0d cycles after the drain", cycle, round,
             queries[b].record_cycle - drained);
  end else begin
    if (queries[b].slot >= 0) reg_read(slot_reg(queries[b].slot, SLOT_STATE), state);
    else state = '0;
    fail({$sformatf("round %0d: B not complete %0d cycles after the drain in cycle %0d, ", round,
                    RESERVE_DRAIN_BUDGET, drained),
          $sformatf("slot %0d Q_STATE 0x%08x, %0d lines written of %0d, the last %0d cycles ago",
                    queries[b].slot, state, queries[b].ring_writes, lines, cycle - last_line)});
    stalls++;
  end

  // abort A
  check_held(a);
  wait_slot(a);
  if (queries[a].slot < 0) fail($sformatf("round %0d: A shows no slot", round));
  else reg_write(slot_reg(queries[a].slot, SLOT_ABORT), 32'h1);
  start = cycle;
  host_until_done(budget_base);
  if (queries[b].done && queries[b].status != ST_OK)
    fail($sformatf("round %0d: B ended with status %0d, expected OK", round, queries[b].status));
  if (queries[a].status != ST_ABORTED)
    fail($sformatf("round %0d: A ended with status %0d, expected ABORTED", round,
                   queries[a].status));
  if (queries[b].done && queries[b].record_cycle > drained + RESERVE_DRAIN_BUDGET)
    $display("[%0d] reserve round %0d: B completed %0d cycles after A's abort", cycle, round,
             queries[b].record_cycle - start);
  lost = !queries[a].done || !queries[b].done;
endtask

task automatic test_reserve_drain(int form);
  int rounds = RESERVE_ROUNDS;
  int stalls = 0;
  int played = 0;
  bit lost   = 0;
  void'($value$plusargs("ROUNDS=%d", rounds));
  setup_rings();
  for (int round = 0; round < rounds && !lost; round++) begin
    reserve_round(round, form, stalls, lost);
    played++;
  end
  $display("reserve_drain: B missed its budget in %0d of %0d rounds", stalls, played);
endtask

// ==========================================================================
// Test selection
// ==========================================================================
function automatic bit reserve_test(string test);
  return test == "reserve_drain_grouped" || test == "reserve_drain_tuple";
endfunction

task automatic run_reserve_test(string test);
  case (test)
    "reserve_drain_grouped": test_reserve_drain(2);
    "reserve_drain_tuple":   test_reserve_drain(0);
    default:                 fail($sformatf("unknown reserve test %s", test));
  endcase
endtask
