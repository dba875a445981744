// ============================================================================
// tg_tb_split_tests.svh : range split sequences and measured targets
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
// Sorted triangles or 4-cliques over a root range. A short range leaves the
// other contexts idle once it is handed out, so they ask for splits.
function automatic int split_query(tb_rel_t edges, int form, int nvars, longint root_lo,
                                   longint root_hi, bit ordered = 0, int ring_log2 = 8);
  if (nvars == 4) plan_clique4(edges);
  else plan_triangle(edges, 1'b1);
  return query_new(form, nvars, 1, .ordered(ordered), .ring_log2(ring_log2), .root_lo(root_lo),
                   .root_hi(root_hi));
endfunction

// Print where a split query's list error was reported, from its completion
// record, as an index into the relation's neighbor array.
function automatic void show_error_address(int index, tb_rel_t rel);
  for (int p = 0; p < (1 << cmpl_log2); p++) begin
    longint rec = cmpl_base + 64 * p;
    if (16'(tg_mem_read32(rec)) == queries[index].tag && queries[index].status == ST_LIST_ORDER)
      $display("query %0d: LIST_ORDER at 0x%0h, neighbor index %0d", index,
               tg_mem_read64(rec + 'h20), (tg_mem_read64(rec + 'h20) - rel.nbr_base) / 4);
  end
endfunction

function automatic longint seek_bound(longint gap);
  int steps = 0;
  while ((longint'(16) << steps) < gap) steps++;
  return 2 * steps + 2;
endfunction

// ==========================================================================
// Read port monitor
// ==========================================================================
// Lines read from the watched address ranges, taken from the AR and R
// handshakes at the read ports. An ARID is not reused while its burst is
// outstanding, so each R beat finds its burst by port and ID.
longint watch_low     [$];
longint watch_high    [$];
longint watch_first_ar = -1;
longint watch_last_r = -1;
longint watch_beats = 0;
bit     watch_lines   [longint];
longint burst_addr    [READ_PORTS][int];
int     burst_sent    [READ_PORTS][int];

function automatic bit watched(longint addr);
  foreach (watch_low[i]) if (addr >= watch_low[i] && addr < watch_high[i]) return 1;
  return 0;
endfunction

function automatic void watch_range(longint low, longint high);
  watch_low.push_back(low);
  watch_high.push_back(high);
endfunction

function automatic void watch_clear();
  watch_low.delete();
  watch_high.delete();
  watch_first_ar = -1;
  watch_last_r   = -1;
  watch_beats    = 0;
  watch_lines.delete();
endfunction

always @(posedge clk) begin
  for (int p = 0; p < READ_PORTS; p++) begin
    if (m_axi_rvalid[p] && m_axi_rready[p] && burst_addr[p].exists(int'(m_axi_rid[p]))) begin
      automatic int     id = int'(m_axi_rid[p]);
      automatic longint line = burst_addr[p][id] + 64 * burst_sent[p][id];
      burst_sent[p][id]++;
      if (watched(line)) begin
        watch_beats++;
        watch_last_r      = cycle;
        watch_lines[line] = 1;
      end
    end
    if (m_axi_arvalid[p] && m_axi_arready[p]) begin
      automatic int     id = int'(m_axi_arid[p]);
      automatic longint addr = longint'(m_axi_araddr[p]);
      burst_addr[p][id] = addr;
      burst_sent[p][id] = 0;
      if (watch_first_ar < 0)
        for (int b = 0; b <= int'(m_axi_arlen[p]); b++)
          if (watched(addr + 64 * b)) watch_first_ar = cycle;
    end
  end
end

// ==========================================================================
// Split storms
// ==========================================================================
// Tuples and counts of one root key, of four root keys and of the whole
// range, every query against the reference model. The tuple queries also go
// through the exactly-once check, and their count must equal the tuples
// written. +ORDERED runs the tuple queries in ordered mode and adds ordered
// groups of the same ranges.
task automatic test_split_storm();
  tb_rel_t edges = load_graph(case_name);
  bit      ordered = $test$plusargs("ORDERED");
  int      ids   [$];
  int      whole [2];
  int      single, lanes_used = 0;
  longint  busy_start[LANES];
  longint  busy;
  setup_rings();

  // root key 0 alone reaches a second lane only through a split
  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  single = split_query(edges, 1, 4, 0, 1);
  run_one(single, 8 * budget_base);
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    if (busy > busy_start[l]) lanes_used++;
  end
  $display("split storm: root key 0 kept %0d of %0d lanes busy", lanes_used, LANES);
  if (LANES > 1 && lanes_used < 2)
    fail($sformatf("root key 0 ran on %0d lane, so no split reached another lane", lanes_used));

  for (int form = 0; form < 2; form++) begin
    bit in_order = ordered && form == 0;
    ids.delete();
    ids.push_back(split_query(edges, form, 3, 0, 1, in_order));
    ids.push_back(split_query(edges, form, 4, 0, 1, in_order));
    ids.push_back(split_query(edges, form, 3, 0, 4, in_order));
    whole[form] = split_query(edges, form, 3, 0, edges.n, in_order);
    ids.push_back(whole[form]);
    run_queries(ids, 8 * budget_base);
    foreach (ids[i]) show_error_address(ids[i], edges);
    check_scipy(whole[form], "triangles_sorted");
  end

  if (ordered) begin
    ids.delete();
    ids.push_back(split_query(edges, 2, 3, 0, 1, 1'b1, 1));
    ids.push_back(split_query(edges, 2, 4, 0, 4, 1'b1, 2));
    ids.push_back(split_query(edges, 2, 3, 0, edges.n, 1'b1, 3));
    run_queries(ids, 8 * budget_base);
  end
endtask

// A count storm aborted while its contexts split, then a tuple storm in the
// freed slot, which must see none of the old query.
task automatic test_split_abort();
  tb_rel_t edges = load_graph(case_name);
  int      storm, after;
  setup_rings();

  storm                        = split_query(edges, 1, 4, 0, 2);
  queries[storm].expect_status = ST_ABORTED;
  queries[storm].allow_ok      = 1;
  pending.push_back(storm);
  wait_slot(storm);
  repeat ($urandom_range(4000, 1500)) @(posedge clk);
  if (queries[storm].slot >= 0 && !queries[storm].done)
    reg_write(slot_reg(queries[storm].slot, SLOT_ABORT), 32'h1);
  else fail("storm query ended before it could be aborted");
  host_until_done();

  after = split_query(edges, 0, 3, 0, 2);
  run_one(after, 8 * budget_base);
  if (queries[after].slot != queries[storm].slot)
    $display("note: new query took slot %0d, aborted one had %0d", queries[after].slot,
             queries[storm].slot);
endtask

// ==========================================================================
// Directed split cases
// ==========================================================================
// Vertex 0 reaches 1 to 40 and every v to v + 1, so one root key holds a
// chain of 39 triangles. Idle contexts keep asking while the only busy
// context walks its last keys at each depth, where it must refuse. +ORDERED
// runs the listings in ordered mode and adds an ordered group of the key.
task automatic test_split_last_key();
  tb_rel_t edges;
  bit      ordered = $test$plusargs("ORDERED");
  int      ids   [$];
  for (int v = 1; v <= 40; v++) stage_undirected(0, v);
  for (int v = 1; v < 40; v++) stage_undirected(v, v + 1);
  edges = store_relation(41, 1'b1);
  setup_rings();

  void'(split_query(edges, 0, 3, 0, 1, ordered));
  void'(split_query(edges, 1, 3, 0, 1));
  void'(split_query(edges, 0, 3, 39, 41, ordered));
  if (ordered) void'(split_query(edges, 2, 3, 0, 2, 1'b1, 1));
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  if (tg_ref_count(queries[1].handle) != 39)
    fail($sformatf("last key case: the model counts %0d triangles, not 39",
                   tg_ref_count(queries[1].handle)));
endtask

// An 8-clique on vertices 0 to 7, so every list of the 4-clique query lies in
// one line and a split at depth 2 or 3 falls inside a resolved block.
task automatic test_split_clique_line();
  tb_rel_t edges;
  int      ids   [$];
  for (int u = 0; u < 8; u++) for (int v = u + 1; v < 8; v++) stage_undirected(u, v);
  edges = store_relation(8, 1'b1);
  setup_rings();

  void'(split_query(edges, 0, 4, 0, 1));
  void'(split_query(edges, 1, 4, 0, 1));
  void'(split_query(edges, 0, 4, 0, 8));
  void'(ids_of(0, 2, ids));
  run_queries(ids, 2 * budget_base);
  if (tg_ref_count(queries[1].handle) != 35)
    fail($sformatf("clique line case: the model counts %0d 4-cliques, not 35",
                   tg_ref_count(queries[1].handle)));
endtask

// Two sorted triangle counts over root keys 0 and 1 of rmat_hub at once.
// Nearly all the work comes from splits below the root, and the hub lists are
// long enough for the merge engine, so donors are often found with a merge
// return still to be written back.
task automatic test_split_hub();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  setup_rings();

  ids.push_back(split_query(edges, 1, 3, 0, 2));
  ids.push_back(split_query(edges, 1, 3, 0, 2));
  run_queries(ids, 40 * budget_base);
  foreach (ids[i]) show_error_address(ids[i], edges);
endtask

// Every list holds 32 IDs, two lines, with its duplicate at positions 15 and
// 16. A donor in the first block hands over the whole second line, so the
// split boundary falls between the two copies. The query must end with
// LIST_ORDER while a tuple query keeps streaming.
task automatic test_split_boundary_dup();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t dup;
  int      ids   [$];
  int      streaming, bad;
  int      sources = LANES * CTX_PER_LANE;
  if (sources > 64) sources = 64;
  setup_rings();

  streaming = split_query(edges, 0, 3, 0, edges.n, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  for (int s = 0; s < sources; s++) begin
    for (int i = 1; i <= 15; i++) tg_rel_edge(s, i);
    tg_rel_edge(s, 20);
    tg_rel_edge(s, 20);
    for (int i = 21; i <= 35; i++) tg_rel_edge(s, i);
  end
  dup = store_relation(sources, 1'b0);
  plan_clear();
  plan_rel[0] = dup;
  plan_atom(1, 0, 0);
  bad = query_new(1, 2, 1);
  plan_clear();
  plan_rel[0] = dup;
  plan_atom(1, 0, 0);
  void'(query_new(0, 2, 1, .root_lo(0), .root_hi(1)));

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);
  for (int i = bad; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != ST_LIST_ORDER)
      fail($sformatf("query %0d: the model gives status %0d, not LIST_ORDER", i,
                     tg_ref_status(queries[i].handle)));
endtask

// A hub joined to 300 vertices with a chain among them, over root key 0
// only. Grouped queries share the hub key between every split, and each
// donor leaves the key soon after its split, so its group report follows
// the registration closely. The ordered listing needs the split chunk in
// the order list before the recipient's first block.
task automatic test_split_register();
  tb_rel_t edges;
  int      ids   [$];
  for (int v = 1; v <= 300; v++) stage_undirected(0, v);
  for (int v = 1; v < 300; v++) stage_undirected(v, v + 1);
  for (int v = 1; v < 298; v += 3) stage_undirected(v, v + 2);
  edges = store_relation(301, 1'b1);
  setup_rings();

  void'(split_query(edges, 2, 3, 0, 1, .ring_log2(2)));
  void'(split_query(edges, 2, 3, 0, 1, .ordered(1), .ring_log2(2)));
  void'(split_query(edges, 0, 3, 0, 1, .ordered(1), .ring_log2(3)));
  void'(split_query(edges, 2, 4, 0, 2, .ordered(1), .ring_log2(2)));
  void'(ids_of(0, 3, ids));
  run_queries(ids, 4 * budget_base);
endtask

// ==========================================================================
// Measured targets
// ==========================================================================
// Triangle listing on rmat_hub: every lane busy at least 85% of the run,
// from the doorbell to the completion record.
task automatic test_target_balance();
  tb_rel_t edges = load_graph(case_name);
  longint  busy_start[LANES];
  longint  after_busy;
  longint  run_cycles;
  real     fraction;
  int      q;
  setup_rings();

  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  plan_triangle(edges, 1'b1);
  q = query_new(0, 3, 1, .ring_log2(12));
  run_one(q, 200_000_000);
  check_scipy(q, "triangles_sorted");

  run_cycles = queries[q].record_cycle - queries[q].doorbell_cycle;
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), after_busy);
    fraction = real'(after_busy - busy_start[l]) / real'(run_cycles);
    $display("measure: lane %0d busy %0d of %0d cycles, %.3f, target at least 0.85", l,
             after_busy - busy_start[l], run_cycles, fraction);
    if (fraction < 0.85) fail($sformatf("lane %0d busy %.3f of the run, below 0.85", l, fraction));
  end
endtask

// One root key joins A = {1, 1 + g} with B = {0, 1, ..., 1 + g + 15}, each
// on fresh lines. The seek of B from 1 to 1 + g crosses a gap of g IDs. Its
// cost is the number of B's lines read, less those read by the same query
// with A = {1}.
task automatic test_target_seek_cost();
  longint gaps[$] = '{16, 40, 100, 256, 1000, 4096, 20000};
  longint reads[2];
  longint cost;
  setup_rings();

  foreach (gaps[i]) begin
    for (int with_seek = 0; with_seek < 2; with_seek++) begin
      tb_rel_t a, b;
      int      q;
      tg_rel_edge(0, 1);
      if (with_seek) tg_rel_edge(0, 32'(1 + gaps[i]));
      a = store_relation(1, 1'b1);
      for (longint k = 0; k <= 1 + gaps[i] + 15; k++) tg_rel_edge(0, 32'(k));
      b = store_relation(1, 1'b1);
      plan_clear();
      plan_rel[0] = a;
      plan_rel[1] = b;
      plan_atom(1, 0, 0);
      plan_atom(1, 1, 0);
      q = query_new(1, 2, 2);
      watch_clear();
      watch_range(b.nbr_base, b.nbr_base + 4 * b.e);
      run_one(q, 2_000_000);
      reads[with_seek] = watch_beats;
      if (queries[q].count != 1 + with_seek)
        fail($sformatf("seek case gap %0d: count %0d", gaps[i], queries[q].count));
    end
    cost = reads[1] - reads[0];
    $display("measure: seek across %0d IDs, %0d line reads, bound %0d", gaps[i], cost,
             seek_bound(gaps[i]));
    if (cost > seek_bound(gaps[i]))
      fail($sformatf("seek across %0d IDs took %0d line reads, bound %0d", gaps[i], cost,
                     seek_bound(gaps[i])));
  end
endtask

// Four root keys, each joining two 16,384-ID lists (every second and every
// fourth ID), at 160 cycles of latency without backpressure. The window runs
// from the first AR of a list line to the last R beat of one, and the
// distinct list lines over four times the window must reach 0.70.
task automatic test_target_stream();
  tb_rel_t a, b;
  int      q;
  int      lanes_busy = 0;
  longint  window;
  longint  busy_start[LANES];
  longint  busy;
  real     used;
  for (int k = 0; k < 4; k++) for (int i = 0; i < 16384; i++) tg_rel_edge(k, 2 * i);
  a = store_relation(4, 1'b1);
  // Both lists of a key span the same IDs, so that a merge reads both to the end
  for (int k = 0; k < 4; k++)
    for (int i = 0; i < 8192; i++) begin
      tg_rel_edge(k, 4 * i);
      tg_rel_edge(k, 4 * i + 1);
    end
  b = store_relation(4, 1'b1);
  setup_rings();

  plan_clear();
  plan_rel[0] = a;
  plan_rel[1] = b;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  q = query_new(1, 2, 2);
  watch_clear();
  watch_range(a.nbr_base, a.nbr_base + 4 * a.e);
  watch_range(b.nbr_base, b.nbr_base + 4 * b.e);
  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  run_one(q, 5_000_000);
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    if (busy > busy_start[l]) lanes_busy++;
  end

  if (queries[q].count != 4 * 8192) fail($sformatf("stream case: count %0d", queries[q].count));
  if (lanes_busy < 4) fail($sformatf("stream case: only %0d lanes were busy", lanes_busy));
  if (watch_lines.size() != 8192)
    fail($sformatf("stream case: %0d distinct list lines read, expected 8192", watch_lines.size()));
  window = watch_last_r - watch_first_ar + 1;
  used   = real'(watch_lines.size()) / real'(4 * window);
  $display("measure: %0d list lines (%0d reads) in %0d cycles on 4 ports, %.3f used, target 0.70",
           watch_lines.size(), watch_beats, window, used);
  if (used < 0.70) fail($sformatf("streaming uses %.3f of the read bandwidth, below 0.70", used));
endtask

`include "tg_tb_hand_tests.svh"
`include "tg_tb_iface_tests.svh"

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit split_test(string test);
  case (test)
    "split_storm", "split_abort", "split_last_key", "split_clique_line", "split_boundary_dup",
        "split_register", "split_hub", "target_balance", "target_seek_cost", "target_stream",
        "hand_storm", "hand_mixed", "hand_kill", "stream_ports", "iface_fields", "iface_count_base",
        "iface_regs", "iface_order", "iface_write_error", "iface_desc_read", "iface_fault_order",
        "iface_limit_abort", "group_kill":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_split_test(string test);
  case (test)
    "split_storm":        test_split_storm();
    "split_abort":        test_split_abort();
    "split_last_key":     test_split_last_key();
    "split_clique_line":  test_split_clique_line();
    "split_boundary_dup": test_split_boundary_dup();
    "split_register":     test_split_register();
    "split_hub":          test_split_hub();
    "target_balance":     test_target_balance();
    "target_seek_cost":   test_target_seek_cost();
    "target_stream":      test_target_stream();
    "hand_storm", "hand_mixed", "hand_kill", "stream_ports": run_hand_test(test);
    "iface_fields", "iface_count_base", "iface_regs", "iface_order", "iface_write_error",
        "iface_desc_read", "iface_fault_order", "iface_limit_abort", "group_kill":
    run_iface_test(test);
    default:              fail($sformatf("unknown split test %s", test));
  endcase
endtask
