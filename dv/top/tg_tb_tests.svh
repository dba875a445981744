// ============================================================================
// tg_tb_tests.svh : top-level test sequences
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
import "DPI-C" function longint tg_ref_groups(input int h);
import "DPI-C" function int tg_sb_check_groups(
  input int h,
  input longint seen,
  input int ordered,
  input int subset
);

function automatic void stage_undirected(int u, int v);
  tg_rel_edge(u, v);
  tg_rel_edge(v, u);
endfunction

// Stage one list per source, keys taken as given.
function automatic void stage_list(int src, int keys[$]);
  foreach (keys[i]) tg_rel_edge(src, keys[i]);
endfunction

function automatic int ids_of(int first, int last, ref int ids[$]);
  for (int i = first; i <= last; i++) ids.push_back(i);
  return ids.size();
endfunction

// Release reset with a register access in the first cycle after it.
logic [31:0] first_value;
logic [ 1:0] first_resp;
bit          first_done;
logic        reset_seen;
bit          first_cycle_access;

always @(posedge clk) begin
  reset_seen <= rst_n;
  if (rst_n && !reset_seen) first_cycle_access <= s_axil_arvalid || s_axil_awvalid || s_axil_wvalid;
end

task automatic reset_with_access(bit as_write);
  logic [31:0] value;
  host.abandon();
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  host_forget();
  repeat ($urandom_range(24, 8)) @(posedge clk);
  reg_flush();
  first_done = 0;
  host.release_pending <= 1;
  fork
    begin
      if (as_write) host.write(REG_IRQ_ENABLE, 32'h2, 4'hF, first_resp);
      else host.read(REG_ID, first_value, first_resp);
      first_done = 1;
    end
  join_none
  @(posedge clk);
  rst_n <= 1'b1;
  host.release_pending <= 0;
  while (!first_done) @(posedge clk);
  if (!first_cycle_access) fail("the register access did not start in the first cycle after reset");

  if (as_write) begin
    if (first_resp != RESP_OKAY)
      fail($sformatf("first write after reset answered %0d", first_resp));
    reg_read(REG_IRQ_ENABLE, value);
    if (value[1:0] != 2'h2) fail($sformatf("IRQ_ENABLE reads 0x%08x after the first write", value));
    reg_write(REG_IRQ_ENABLE, 32'h0);
  end else if (first_resp != RESP_OKAY || first_value != 32'h5447_5743)
    fail($sformatf("first read after reset gave 0x%08x, response %0d", first_value, first_resp));
endtask

task automatic check_reset_values();
  logic [31:0] value;
  logic [11:0] zero_regs[$] = '{
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_DESC_BASE_LO,
      REG_DESC_BASE_HI,
      REG_DESC_SIZE,
      REG_DESC_PROD,
      REG_DESC_CONS,
      REG_CMPL_BASE_LO,
      REG_CMPL_BASE_HI,
      REG_CMPL_SIZE,
      REG_CMPL_PROD,
      REG_CMPL_CONS
  };
  foreach (zero_regs[i]) begin
    reg_read(zero_regs[i], value);
    if (value != 0)
      fail($sformatf("register 0x%03x reads 0x%08x after reset", zero_regs[i], value));
  end
  for (int s = 0; s < QUERIES; s++)
    for (int offset = 0; offset <= SLOT_COUNT + 4; offset += 4) begin
      if (offset == SLOT_ABORT) continue;
      reg_read(slot_reg(s, 12'(offset)), value);
      if (value != 0)
        fail($sformatf("slot %0d register 0x%02x reads 0x%08x after reset", s, offset, value));
    end
  if (irq) fail("irq high after reset");
endtask

// Small graph: a complete graph on four vertices plus a pendant path.
function automatic tb_rel_t small_graph();
  for (int u = 0; u < 4; u++) for (int v = u + 1; v < 4; v++) stage_undirected(u, v);
  stage_undirected(3, 4);
  stage_undirected(4, 5);
  return store_relation(6, 1'b1);
endfunction

// ==========================================================================
// Registers
// ==========================================================================
task automatic test_regs();
  logic [31:0] value;
  logic [ 1:0] resp;

  reset_with_access(1'b0);
  check_reset_values();

  reg_read(REG_ID, value);
  if (value != 32'h5447_5743) fail($sformatf("ID 0x%08x", value));
  reg_read(REG_VERSION, value);
  if (value != 32'h0001_0000) fail($sformatf("VERSION 0x%08x", value));
  reg_read(REG_BUILD0, value);
  if (value != {8'(LEVELS), 8'(BLOCK_IDS), 8'(CTX_PER_LANE), 8'(LANES)})
    fail($sformatf("BUILD0 0x%08x", value));
  reg_read(REG_BUILD1, value);
  if (value != {8'(RELATIONS), 4'(ATOMS), 4'(QUERIES), 16'(CACHE_KIB)})
    fail($sformatf("BUILD1 0x%08x", value));

  // read-only registers ignore writes
  reg_write(REG_ID, 32'h0);
  reg_write(REG_DESC_CONS, 32'h5);
  reg_write(REG_CMPL_PROD, 32'h5);
  reg_read(REG_ID, value);
  if (value != 32'h5447_5743) fail("ID changed by a write");
  reg_read(REG_DESC_CONS, value);
  if (value != 0) fail("DESC_CONS changed by a write");

  // base registers and byte strobes
  reg_write(REG_DESC_BASE_LO, 32'hFFFF_FFFF);
  reg_read(REG_DESC_BASE_LO, value);
  if (value != 32'hFFFF_FFC0)
    fail($sformatf("DESC_BASE_LO reads 0x%08x after writing ones", value));
  reg_write(REG_DESC_BASE_HI, 32'h0000_ABCD);
  reg_read(REG_DESC_BASE_HI, value);
  if (value[15:0] != 16'hABCD) fail($sformatf("DESC_BASE_HI reads 0x%08x", value));
  reg_access(1'b1, REG_DESC_BASE_LO, 32'h1234_5678, 4'b0100, value, resp);
  reg_read(REG_DESC_BASE_LO, value);
  if (value != 32'hFF34_FFC0) fail($sformatf("byte strobe 2 gave DESC_BASE_LO 0x%08x", value));
  reg_write(REG_DESC_BASE_LO, 32'h0);
  reg_write(REG_DESC_BASE_HI, 32'h0);
  reg_write(REG_CMPL_SIZE, 32'h7);
  reg_read(REG_CMPL_SIZE, value);
  if (value != 7) fail($sformatf("CMPL_SIZE reads %0d", value));
  reg_write(REG_CMPL_SIZE, 32'h0);

  // unmapped addresses
  reg_read(12'h034, value, RESP_SLVERR);
  reg_write(12'h034, 32'h1, RESP_SLVERR);
  reg_read(12'h0FC, value, RESP_SLVERR);
  reg_read(slot_reg(0, 12'h28), value, RESP_SLVERR);
  reg_read(slot_reg(QUERIES - 1, 12'h3C), value, RESP_SLVERR);
  reg_read(12'hFFC, value, RESP_SLVERR);
  if (LANES < 32) reg_read(REG_LANE_BUSY + 12'(8 * LANES), value, RESP_SLVERR);

  // abort of a free slot, invalidate while idle
  reg_write(slot_reg(1, SLOT_ABORT), 32'h1);
  reg_read(slot_reg(1, SLOT_STATE), value);
  if (value != 0) fail($sformatf("abort of a free slot changed Q_STATE to 0x%08x", value));
  reg_write(REG_CTRL, 32'h2);
  reg_read(REG_CTRL, value);
  if (value[1]) fail("CTRL.INVALIDATE reads back as 1");
  for (int i = 0; i < 200; i++) begin
    reg_read(REG_STATUS, value);
    if (!value[2]) break;
  end
  if (value[2]) fail("STATUS.INVALIDATING stays set");

  // lane busy counters stay at zero without work
  for (int l = 0; l < LANES; l++) begin
    longint busy;
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    if (busy != 0) fail($sformatf("LANE_BUSY[%0d] is %0d without work", l, busy));
  end

  // a write in the first cycle after reset, then a small query
  reset_with_access(1'b1);
  setup_rings();
  begin
    tb_rel_t edges = small_graph();
    int      q;
    plan_triangle(edges, 1'b0);
    q = query_new(1, 3, 1);
    run_one(q, 100_000);
  end
endtask

// ==========================================================================
// Triangles and 4-cycles against the model and the sparse matrix products
// ==========================================================================
task automatic test_triangle();
  tb_rel_t edges = load_graph(case_name);
  int ordered, sorted, listing;
  setup_rings();

  // recompute the committed sparse matrix counts
  if ($test$plusargs("RECHECK_COUNTS")) begin
    int status;
    status = $system({"python3 ", cases_dir, "/../../scripts/ref_counts.py --check --cases ",
                      cases_dir});
    if (status != 0) fail($sformatf("ref_counts.py --check exited with %0d", status));
  end

  plan_triangle(edges, 1'b0);
  ordered = query_new(1, 3, 1);
  run_one(ordered);
  check_scipy(ordered, "triangles_ordered");

  plan_triangle(edges, 1'b1);
  sorted = query_new(1, 3, 1);
  run_one(sorted);
  check_scipy(sorted, "triangles_sorted");

  if ($test$plusargs("TUPLES")) begin
    plan_triangle(edges, 1'b1);
    listing = query_new(0, 3, 1);
    run_one(listing);
    plan_triangle(edges, 1'b0);
    listing = query_new(0, 3, 1, .ring_log2(5));
    run_one(listing);
  end
endtask

task automatic test_cycle4();
  tb_rel_t edges = load_graph(case_name);
  int count, listing;
  setup_rings();

  plan_cycle4(edges);
  count = query_new(1, 4, 1);
  run_one(count, 4 * budget_base);
  check_scipy(count, "closed_walks4");

  if ($test$plusargs("TUPLES")) begin
    plan_cycle4(edges);
    listing = query_new(0, 4, 1, .ring_log2(8));
    run_one(listing, 4 * budget_base);
  end
endtask

// ==========================================================================
// Lists reused by sibling bindings, several survivors per block
// ==========================================================================
// Vertex 0 reaches 1 to 8 and 40 to 300, so its list spans many lines and
// an iterator on it gallops far for one b and must restart for the next.
task automatic test_lane_reuse();
  tb_rel_t edges;
  int      ids   [$];
  int      far   [$] = '{250, 260, 270, 299};
  int      near  [$] = '{3, 41, 42};
  for (int v = 1; v <= 8; v++) stage_undirected(0, v);
  for (int v = 40; v <= 300; v++) stage_undirected(0, v);
  foreach (far[i]) stage_undirected(1, far[i]);
  foreach (near[i]) stage_undirected(2, near[i]);
  for (int v = 45; v <= 60; v++) stage_undirected(3, v);
  stage_undirected(3, 7);
  for (int v = 4; v <= 8; v++) for (int w = v + 1; w <= 8; w++) stage_undirected(v, w);
  for (int i = 0; i < 300; i++) stage_undirected($urandom_range(300, 1), $urandom_range(300, 1));
  edges = store_relation(301, 1'b1);
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(0, 3, 1));
  plan_triangle(edges, 1'b0);
  void'(query_new(0, 3, 1));
  plan_clique4(edges);
  void'(query_new(0, 4, 1));
  plan_clique4(edges);
  void'(query_new(1, 4, 1));
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids);
endtask

// ==========================================================================
// Empty lists and relations, the top key, relations of different N
// ==========================================================================
task automatic test_corner();
  tb_rel_t r, s, t, z, e0;
  int ids[$];

  // R over 8 sources with empty lists and the top key at list ends
  stage_list(0, '{1, 2, 3});
  stage_list(2, '{32'hFFFF_FFFE, 32'hFFFF_FFFF});
  stage_list(3, '{5, 32'hFFFF_FFFF});
  stage_list(5, '{2, 3, 7});
  stage_list(6, '{6});
  stage_list(7, '{32'hFFFF_FFFF});
  r = store_relation(8, 1'b1);

  // S over 4 sources, fewer than R
  stage_list(0, '{10, 11});
  stage_list(2, '{12});
  stage_list(3, '{0, 32'hFFFF_FFFF});
  s = store_relation(4, 1'b1);

  // T over the whole key space, lists only at the top keys
  stage_list(32'hFFFF_FFFD, '{3, 32'hFFFF_FFFF});
  stage_list(32'hFFFF_FFFE, '{32'hFFFF_FFFF});
  stage_list(32'hFFFF_FFFF, '{3, 32'hFFFF_FFFE, 32'hFFFF_FFFF});
  t  = store_relation(KEY_SPACE, 1'b1);

  // empty relations, N = 0 and E = 0
  z  = store_relation(0, 1'b1);
  e0 = store_relation(8, 1'b1);
  setup_rings();

  for (int form = 0; form < 2; form++) begin
    // path R(x,y), S(y,z)
    plan_clear();
    plan_rel[0] = r;
    plan_rel[1] = s;
    plan_atom(1, 0, 0);
    plan_atom(2, 1, 1);
    void'(query_new(form, 3, 2));

    // edges of R, with the top key as a value
    plan_clear();
    plan_rel[0] = r;
    plan_atom(1, 0, 0);
    void'(query_new(form, 2, 1));

    // T over the top root keys, and a triangle through them
    plan_clear();
    plan_rel[0] = t;
    plan_atom(1, 0, 0);
    void'(query_new(form, 2, 1, .root_lo(64'hFFFF_FFF0), .root_hi(KEY_SPACE)));
    plan_triangle(t, 1'b0);
    void'(query_new(form, 3, 1, .root_lo(64'hFFFF_FFF0), .root_hi(KEY_SPACE)));

    // R joined with an empty relation of either kind
    plan_clear();
    plan_rel[0] = r;
    plan_rel[1] = z;
    plan_atom(1, 0, 0);
    plan_atom(1, 1, 0);
    void'(query_new(form, 2, 2));
    plan_rel[1] = e0;
    void'(query_new(form, 2, 2));
  end
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids);

  foreach (ids[i])
    if (queries[ids[i]].status == ST_OK && i % 6 < 4 && queries[ids[i]].count == 0)
      fail($sformatf("query %0d found no tuples", ids[i]));

  // An exhausted list must not match a real 0xFFFFFFFF in the other list.
  stage_list(0, '{5, 32'hFFFF_FFFF});
  stage_list(1, '{32'hFFFF_FFFF});
  stage_list(2, '{3});
  stage_list(3, '{32'hFFFF_FFFE, 32'hFFFF_FFFF});
  stage_list(5, '{1, 2, 32'hFFFF_FFFF});
  r = store_relation(6, 1'b1);
  stage_list(0, '{5, 7});
  stage_list(2, '{32'hFFFF_FFFF});
  stage_list(3, '{32'hFFFF_FFFF});
  stage_list(4, '{32'hFFFF_FFFF});
  stage_list(5, '{2, 32'hFFFF_FFFE});
  s = store_relation(6, 1'b1);
  ids.delete();
  for (int form = 0; form < 2; form++)
    for (int swap = 0; swap < 2; swap++) begin
      plan_clear();
      plan_rel[swap] = r;
      plan_rel[1 - swap] = s;
      plan_atom(1, 0, 0);
      plan_atom(1, 1, 0);
      ids.push_back(query_new(form, 2, 2));
    end
  run_queries(ids);
  foreach (ids[i])
    if (tg_ref_count(queries[ids[i]].handle) != 3)
      fail($sformatf("query %0d: the model finds %0d tuples, the case has 3", ids[i],
                     tg_ref_count(queries[ids[i]].handle)));
endtask

// ==========================================================================
// Descriptor faults
// ==========================================================================
task automatic test_desc_fault();
  tb_rel_t edges = small_graph();
  int      ids                   [$];
  int      q;
  longint  plan;
  setup_rings();

  // one descriptor per fault code, in code order
  plan_triangle(edges, 1'b0);
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h00, 8'h02);
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h01, 8'h03);
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h03, 8'h07);
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h04, 8'h00);
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h05, 8'h07);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 64 + 'h05, 8'h15);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 64 + 'h05, 8'h20);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 32 + 'h00, 8'h00);
  q = query_new(0, 3, 1, .ring_log2(25));
  q = query_new(1, 3, 1, .limit(5));
  q = query_new(1, 3, 1);
  tg_mem_write64(plan_of(q) + 'h08, edges.nbr_base + 4);
  q = query_new(1, 3, 1, .root_lo(10), .root_hi(5));
  q = query_new(1, 3, 1);
  queries[q].read_error = 1;
  plan = plan_of(q);
  mem.add_error_range(plan, plan + 64 * 7, RESP_SLVERR, 1'b0);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 32 + 'h01, 8'h02);
  plan_clear();
  plan_rel[0] = edges;
  for (int i = 0; i < 4; i++) plan_atom(1, 0, 0);
  plan_atom(2, 0, 0);
  q = query_new(1, 3, 1);

  // several faults at once, the lowest code wins
  plan_triangle(edges, 1'b0);
  q = query_new(1, 3, 1, .limit(3));
  tg_mem_write8(queries[q].desc + 'h01, 8'h03);
  q = query_new(1, 3, 1, .root_lo(0), .root_hi(KEY_SPACE + 1));
  tg_mem_write8(plan_of(q) + 256 + 64 + 'h03, 8'h04);

  // a form beyond grouped counts
  q = query_new(1, 3, 1);
  tg_mem_write8(queries[q].desc + 'h01, 8'h03);

  // a limit outside tuple form
  q = query_new(1, 3, 1, .limit(10));

  // and a valid query behind them
  q = query_new(1, 3, 1);

  void'(ids_of(0, query_count - 1, ids));
  for (int i = 0; i < query_count - 1; i++) queries[i].expect_status = ST_DESC_FAULT;
  run_queries(ids, budget_base);
  for (int i = 0; i < 15; i++)
    if (tg_ref_fault(queries[i].handle) != i + 1)
      fail($sformatf(
           "descriptor %0d was meant to fail check %0d, the model reports %0d",
           i,
           i + 1,
           tg_ref_fault(
               queries[i].handle
           )
           ));
endtask

// ==========================================================================
// Abort
// ==========================================================================
task automatic test_abort();
  tb_rel_t edges = load_graph(case_name);
  int long_query, stalled, after;
  logic [31:0] value;
  setup_rings();

  // a long count query, aborted while it runs
  plan_cycle4(edges);
  long_query                        = query_new(1, 4, 1);
  queries[long_query].expect_status = ST_ABORTED;
  queries[long_query].allow_ok      = 1;
  pending.push_back(long_query);
  wait_slot(long_query);
  repeat ($urandom_range(3000, 500)) @(posedge clk);
  if (queries[long_query].slot >= 0 && !queries[long_query].done)
    reg_write(slot_reg(queries[long_query].slot, SLOT_ABORT), 32'h1);
  else fail("long query ended before it could be aborted");
  host_until_done();

  // a tuple query stalled on its full ring, aborted there
  plan_triangle(edges, 1'b0);
  stalled                        = query_new(0, 3, 1, .ring_log2(2));
  queries[stalled].consume       = CONSUME_NONE;
  queries[stalled].expect_status = ST_ABORTED;
  pending.push_back(stalled);
  wait_slot(stalled);
  repeat (30000) @(posedge clk);
  if (queries[stalled].done) fail("query with a full ring completed");
  else if (queries[stalled].slot >= 0)
    reg_write(slot_reg(queries[stalled].slot, SLOT_ABORT), 32'h1);
  host_until_done();

  // abort of a free slot, then a new query in the freed slot
  reg_write(slot_reg(3, SLOT_ABORT), 32'h1);
  reg_read(slot_reg(3, SLOT_STATE), value);
  if (value[2:0] != 0) fail("abort of a free slot started something");
  plan_triangle(edges, 1'b1);
  after = query_new(0, 3, 1);
  run_one(after);
  if (queries[after].slot != queries[stalled].slot && queries[stalled].slot >= 0)
    $display(
        "note: new query took slot %0d, aborted one had %0d",
        queries[after].slot,
        queries[stalled].slot
    );
endtask

// ==========================================================================
// List order and bounds errors beside a streaming query
// ==========================================================================
task automatic test_list_order();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t bad;
  int      ids                           [$];
  int      streaming;
  setup_rings();

  plan_triangle(edges, 1'b1);
  streaming = query_new(0, 3, 1, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  // unsorted list at source 2
  stage_list(0, '{1, 4, 9});
  stage_list(2, '{1, 5, 3, 7});
  stage_list(3, '{2});
  plan_clear();
  plan_rel[0] = store_relation(4, 1'b0);
  plan_atom(1, 0, 0);
  void'(query_new(0, 2, 1));

  // duplicated key, in its own line and across a line boundary
  stage_list(1, '{4, 8, 8, 9});
  plan_clear();
  plan_rel[0] = store_relation(2, 1'b0);
  plan_atom(1, 0, 0);
  void'(query_new(1, 2, 1));
  for (int k = 0; k < 20; k++) tg_rel_edge(0, k == 16 ? 15 : k);
  plan_clear();
  plan_rel[0] = store_relation(1, 1'b0);
  plan_atom(1, 0, 0);
  void'(query_new(1, 2, 1));

  // offsets decreasing, above E, and with upper bits set
  for (int b = 0; b < 3; b++) begin
    for (int k = 0; k < 6; k++) stage_list(k, '{k, k + 10});
    bad = store_relation(6, 1'b1);
    case (b)
      0: tg_mem_write64(bad.off_base + 8 * 3, 64'd1);
      1: tg_mem_write64(bad.off_base + 8 * 6, bad.e + 5);
      default: tg_mem_write64(bad.off_base + 8 * 4, 64'h0100_0000_0000 + 8);
    endcase
    plan_clear();
    plan_rel[0] = bad;
    plan_atom(1, 0, 0);
    void'(query_new(1, 2, 1));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  for (int i = 1; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != (i < 4 ? ST_LIST_ORDER : ST_BOUNDS))
      fail($sformatf(
           "query %0d: reference model status %0d does not match the case",
           i,
           tg_ref_status(
               queries[i].handle
           )
           ));
endtask

// ==========================================================================
// Read and write errors
// ==========================================================================
task automatic test_mem_error();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t copy;
  int      ids                           [$];
  int      q;
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(1, 3, 1));

  // SLVERR on the neighbors, DECERR on the offsets of private copies
  for (int kind = 0; kind < 2; kind++) begin
    void'(tg_graph_load({cases_dir, "/", case_name, ".txt"}));
    copy = store_relation(edges.n, 1'b1);
    if (kind == 0)
      mem.add_error_range(copy.nbr_base + 4 * (copy.e / 2), copy.nbr_base + 4 * copy.e, RESP_SLVERR,
                          0);
    else
      mem.add_error_range(copy.off_base + 8 * (copy.n / 3), copy.off_base + 8 * copy.n, RESP_DECERR,
                          0);
    plan_triangle(copy, 1'b0);
    q = query_new(1, 3, 1);
    queries[q].expect_status = ST_MEM_ERROR;
  end

  // output ring that answers write errors
  plan_triangle(edges, 1'b0);
  q = query_new(0, 3, 1, .ring_log2(4));
  queries[q].expect_status = ST_WRITE_ERROR;
  mem.add_error_range(queries[q].ring_base + 64 * 3, queries[q].ring_base + 64 * 4, RESP_SLVERR, 1);

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
endtask

// ==========================================================================
// A full output ring stalls only its own query
// ==========================================================================
task automatic test_ring_full();
  tb_rel_t edges = load_graph(case_name);
  int stalled, other, slow;
  longint start;
  setup_rings();

  plan_triangle(edges, 1'b0);
  stalled = query_new(0, 3, 1, .ring_log2(2));
  queries[stalled].consume = CONSUME_NONE;
  plan_triangle(edges, 1'b0);
  other = query_new(1, 3, 1);
  pending.push_back(stalled);
  pending.push_back(other);

  start = cycle;
  while (!queries[other].done && cycle - start < 2 * budget_base) @(posedge clk);
  if (!queries[other].done) fail("query beside a full ring did not complete");
  if (queries[stalled].done) fail("query with a full, unconsumed ring completed");
  if (queries[stalled].ring_writes > 4)
    fail($sformatf("%0d lines written into a ring of 4", queries[stalled].ring_writes));

  // the stalled query resumes once the host consumes its ring
  queries[stalled].consume = CONSUME_NORMAL;
  host_until_done(2 * budget_base);

  plan_triangle(edges, 1'b1);
  slow = query_new(0, 3, 1, .ring_log2(1));
  queries[slow].consume = CONSUME_SLOW;
  run_one(slow, 2 * budget_base);
endtask

// ==========================================================================
// Ring line addresses across carries of the address add
// ==========================================================================
// Each ring is moved so that its line address carries from bit 0 into bit 38
// (output rings at lines 2^38 and 3 * 2^38, the descriptor ring at 5 * 2^38
// and the completion ring at 7 * 2^38) or into bit 41 (an output ring at byte
// address 0x8000_0000_0000). The rings must not overlap, because the write
// monitor maps a write to a query by its address. The small output ring
// crosses again at every wrap.
function automatic void place_ring(int index, longint base_line);
  queries[index].ring_base = base_line << 6;
  tg_mem_write64(queries[index].desc + 'h28, queries[index].ring_base);
endfunction

task automatic test_ring_carry();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      below [$];
  int      q;
  setup_rings(.desc_size_log2(2), .cmpl_size_log2(2), .desc_at(((longint'(5) << 38) - 1) << 6),
              .cmpl_at(((longint'(7) << 38) - 2) << 6));

  plan_triangle(edges, 1'b0);
  q = query_new(0, 3, 1, .ring_log2(3));
  place_ring(q, (longint'(1) << 38) - 3);
  below.push_back(3);

  plan_triangle(edges, 1'b1);
  q = query_new(0, 3, 1, .ordered(1), .ring_log2(7));
  below.push_back($urandom_range(80, 1));
  place_ring(q, (longint'(3) << 38) - below[q]);

  plan_triangle(edges, 1'b1);
  q = query_new(2, 3, 1, .ring_log2(4));
  place_ring(q, (longint'(1) << 41) - 2);
  below.push_back(2);

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);

  foreach (ids[i]) begin
    $display("query %0d: ring base 0x%012x, %0d lines written, %0d below the boundary", i,
             queries[i].ring_base, queries[i].ring_writes, below[i]);
    if (queries[i].ring_writes <= below[i])
      fail($sformatf("query %0d: %0d lines written, the ring never crossed its boundary", i,
                     queries[i].ring_writes));
  end
endtask

// ==========================================================================
// Concurrent queries
// ==========================================================================
task automatic test_multi();
  tb_rel_t edges = load_graph(case_name);
  int      ids                           [$];
  int      count = 4;
  void'($value$plusargs("QUERIES=%d", count));
  setup_rings(.cmpl_size_log2(1));

  for (int i = 0; i < count; i++) begin
    case (i % 4)
      0: begin
        plan_triangle(edges, 1'b0);
        void'(query_new(1, 3, 1));
      end
      1: begin
        plan_triangle(edges, 1'b1);
        void'(query_new(0, 3, 1, .ring_log2(3)));
      end
      2: begin
        plan_cycle4(edges);
        void'(query_new(1, 4, 1));
      end
      default: begin
        plan_clear();
        plan_rel[0] = edges;
        plan_atom(1, 0, 0);
        plan_atom(2, 0, 1);
        plan_var[2].ne_mask = 1;
        void'(query_new(0, 3, 1, .ring_log2(5)));
      end
    endcase
  end
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 3 * budget_base);
endtask

// ==========================================================================
// Reset in mid-traffic
// ==========================================================================
task automatic test_reset();
  tb_rel_t edges = load_graph(case_name);
  int      after;
  int      first;
  int      second;
  int      wait_cycles;
  setup_rings();

  // The reset comes after a random wait, or once either query is done, so
  // that the other one is still running when it comes.
  for (int round = 0; round < 2; round++) begin
    plan_triangle(edges, 1'b0);
    first = query_new(1, 3, 1);
    pending.push_back(first);
    plan_triangle(edges, 1'b1);
    second = query_new(0, 3, 1, .ring_log2(3));
    pending.push_back(second);
    wait_cycles = $urandom_range(6000, 1500);
    for (int c = 0; c < wait_cycles && !queries[first].done && !queries[second].done; c++)
      @(posedge clk);
    host_pause();
    if (active.size() == 0) fail("traffic ended before the reset");
    reset_with_access(round == 1);
    host_run = 1;
    check_reset_values();
    setup_rings();
  end

  plan_triangle(edges, 1'b1);
  after = query_new(1, 3, 1);
  run_one(after);
endtask

// ==========================================================================
// Grouped records
// ==========================================================================
task automatic check_groups(int index, int status, longint count, longint out_lines);
  longint bytes = 16 * count;
  bit     cut_short = status == ST_WRITE_ERROR || status == ST_ABORTED;
  int     handle = queries[index].handle;
  int     bad;

  // An aborted query counts only the records its lines hold completely.
  if (status == ST_ABORTED && out_lines > 0) begin
    longint written = 64 * (out_lines - 1) + queries[index].last_strobe_bytes;
    if (count != written / 16)
      fail($sformatf(
           "query %0d: aborted with %0d records counted, %0d bytes written", index, count, written));
  end
  if (!cut_short && out_lines != (bytes + 63) / 64)
    fail($sformatf("query %0d: %0d lines for %0d group records", index, out_lines, count));
  if (status == ST_WRITE_ERROR ? queries[index].ring_writes < out_lines : queries[index].ring_writes != out_lines)
    fail($sformatf(
         "query %0d: record says %0d lines, %0d were written",
         index,
         out_lines,
         queries[index].ring_writes
         ));
  if (!cut_short && bytes % 64 != 0 && queries[index].last_strobe_bytes != bytes % 64)
    fail($sformatf(
         "query %0d: last line strobes %0d bytes, expected %0d",
         index,
         queries[index].last_strobe_bytes,
         bytes % 64
         ));
  if (status == ST_OK && count != tg_ref_groups(handle))
    fail($sformatf(
         "query %0d: %0d group records, reference model %0d", index, count, tg_ref_groups(handle)));

  take_lines(index, out_lines);
  if (status == ST_OK || status == ST_ABORTED) begin
    bad = tg_sb_check_groups(handle, count, int'(queries[index].ordered), int'(status != ST_OK));
    if (bad != 0)
      fail($sformatf("query %0d: %0d group record mismatches against the reference model", index,
                     bad));
  end
endtask

function automatic longint case_total(string kind);
  longint total = tg_case_count({cases_dir, "/ref_counts.txt"}, case_name, kind);
  if (total < 0) fail($sformatf("no %s count for %s in ref_counts.txt", kind, case_name));
  return total;
endfunction

// ==========================================================================
// 4-cliques against the model and the sparse matrix products
// ==========================================================================
task automatic test_clique4();
  tb_rel_t edges = load_graph(case_name);
  int count, listing;
  setup_rings();

  plan_clique4(edges);
  count = query_new(1, 4, 1);
  run_one(count, 4 * budget_base);
  check_scipy(count, "cliques4_sorted");

  if ($test$plusargs("TUPLES")) begin
    plan_clique4(edges);
    listing = query_new(0, 4, 1, .ring_log2(5));
    run_one(listing, 4 * budget_base);
    check_scipy(listing, "cliques4_sorted");
  end
endtask

// ==========================================================================
// Label bitmaps at several depths, with inequality filters
// ==========================================================================
// The bitmap is filled at random up to the next line boundary, so bits at
// and above label_n are set too and only label_n may reject those keys.
function automatic longint label_bitmap(longint label_n, int percent);
  longint bytes = ((label_n + 7) / 8 + 63) & ~longint'(63);
  longint base = alloc(bytes);
  for (longint b = 0; b < bytes; b++) begin
    int value = 0;
    for (int i = 0; i < 8; i++) if ($urandom_range(99) < percent) value |= 1 << i;
    tg_mem_write8(base + b, value);
  end
  return base;
endfunction

function automatic void label_bit(longint base, longint key, bit value);
  longint word = (base + key / 8) & ~longint'(3);
  int     bit_index = int'(8 * (base + key / 8 - word) + key % 8);
  int     data = tg_mem_read32(word);
  data[bit_index] = value;
  tg_mem_write32(word, data);
endfunction

function automatic void plan_label(int v, longint base, longint label_n);
  plan_var[v].label      = 1;
  plan_var[v].label_base = base;
  plan_var[v].label_n    = label_n;
endfunction

task automatic test_labels();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t top;
  longint  n = edges.n;
  longint  wide;
  int      ids   [$];
  int      first;

  // lists only at the top keys, over the whole key space
  stage_list(32'hFFFF_FFFD, '{3, 32'hFFFF_FFFE, 32'hFFFF_FFFF});
  stage_list(32'hFFFF_FFFE, '{32'hFFFF_FFFD, 32'hFFFF_FFFF});
  stage_list(32'hFFFF_FFFF, '{3, 32'hFFFF_FFFD, 32'hFFFF_FFFE, 32'hFFFF_FFFF});
  top = store_relation(KEY_SPACE, 1'b1);
  setup_rings();

  // Triangle labelled at every depth. The root's bitmap covers N, b's ends
  // below N and c's runs past it.
  for (int form = 0; form < 2; form++) begin
    plan_triangle(edges, 1'b0);
    plan_label(0, label_bitmap(n, 60), n);
    plan_label(1, label_bitmap(n * 5 / 8, 70), n * 5 / 8);
    plan_label(2, label_bitmap(16 * n, 60), 16 * n);
    plan_var[1].gt_mask = 1;
    plan_var[2].ne_mask = 1;
    plan_var[2].lt_mask = 2;
    void'(query_new(form, 3, 1));
  end

  // 4-clique, labels at depths 1 and 3 only
  plan_clique4(edges);
  plan_label(1, label_bitmap(n, 75), n);
  plan_label(3, label_bitmap(n, 50), n);
  void'(query_new(0, 4, 1));

  // path a, b, c with c != a, label at the leaf only, over a given root range
  plan_clear();
  plan_rel[0] = edges;
  plan_atom(1, 0, 0);
  plan_atom(2, 0, 1);
  plan_var[2].ne_mask = 1;
  plan_label(2, label_bitmap(n, 40), n);
  void'(query_new(1, 3, 1, .root_lo(n / 8), .root_hi(n * 3 / 4)));

  // a bitmap with no bit set empties the result
  plan_triangle(edges, 1'b1);
  plan_label(1, label_bitmap(n, 0), n);
  void'(query_new(0, 3, 1));
  first = query_count;

  // the top keys through bitmaps over the whole key space
  for (int form = 0; form < 2; form++) begin
    plan_clear();
    plan_rel[0] = top;
    plan_atom(1, 0, 0);
    plan_atom(2, 0, 0);
    plan_atom(2, 0, 1);
    wide = alloc(KEY_SPACE / 8);
    plan_label(0, wide, KEY_SPACE);
    plan_label(1, wide, KEY_SPACE);
    plan_var[2].ne_mask = 2;
    label_bit(wide, 32'hFFFF_FFFD, 1);
    label_bit(wide, 32'hFFFF_FFFE, 0);
    label_bit(wide, 32'hFFFF_FFFF, 1);
    label_bit(wide, 3, 1);
    void'(query_new(form, 3, 1, .root_lo(64'hFFFF_FFF0), .root_hi(KEY_SPACE)));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  foreach (ids[i])
    if (ids[i] != first - 1 && tg_ref_count(queries[ids[i]].handle) == 0)
      fail($sformatf("query %0d: the case selects no tuples", ids[i]));
endtask

// ==========================================================================
// Grouped counts
// ==========================================================================
task automatic test_grouped();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  // +UNORDERED runs the ordered cases unordered
  bit      ordered = !$test$plusargs("UNORDERED");
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(2, 3, 1, .ring_log2(3)));
  plan_triangle(edges, 1'b0);
  q = query_new(2, 3, 1, .ring_log2(1));
  queries[q].consume = CONSUME_SLOW;
  plan_clique4(edges);
  void'(query_new(2, 4, 1, .ring_log2(2)));
  plan_cycle4(edges);
  void'(query_new(2, 4, 1, .ordered(ordered), .ring_log2(4)));

  // a given root range, and a range whose keys all count zero
  plan_triangle(edges, 1'b1);
  void'(query_new(2, 3, 1, .root_lo(3), .root_hi(edges.n / 2)));
  plan_triangle(edges, 1'b1);
  void'(query_new(2, 3, 1, .ordered(ordered), .root_lo(edges.n - 2), .root_hi(edges.n)));

  // LIMIT applies to tuple form only
  plan_triangle(edges, 1'b1);
  q = query_new(2, 3, 1, .limit(10));
  queries[q].expect_status = ST_DESC_FAULT;

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);
  if (tg_ref_fault(queries[q].handle) != 10)
    fail($sformatf("grouped query with a limit: the model gives fault %0d, not LIMIT",
                   tg_ref_fault(queries[q].handle)));
  for (int i = 0; i < 5; i++)
    if (tg_ref_groups(queries[i].handle) < 2)
      fail($sformatf("query %0d: the case gives fewer than two groups", i));
  if (tg_ref_groups(queries[5].handle) != 0) fail("query 5: the case was meant to give no group");
endtask

// Hub vertex 0 has 2,170 neighbors in rmat_hub and 52,751 sorted triangles,
// so its group needs the work of several lanes and is reported once after
// every sharer. The range stops at key 2 to keep the run short.
task automatic test_grouped_hub();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  // +UNORDERED runs the ordered case unordered
  bit      ordered = !$test$plusargs("UNORDERED");
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(2, 3, 1, .ring_log2(2), .root_lo(0), .root_hi(2)));
  plan_triangle(edges, 1'b1);
  void'(query_new(2, 3, 1, .ordered(ordered), .ring_log2(2), .root_lo(0), .root_hi(2)));
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 40 * budget_base);
endtask

// ==========================================================================
// LIMIT
// ==========================================================================
// Triangle tuples are 12 bytes, so the sixth ends 8 bytes into line 1.
// +ORDERED runs every case in ordered mode.
task automatic test_limit();
  tb_rel_t edges = load_graph(case_name);
  longint  sorted_total = case_total("triangles_sorted");
  bit      ordered = $test$plusargs("ORDERED");
  int      ids   [$];
  int      q, held;
  setup_rings();

  plan_triangle(edges, 1'b0);
  void'(query_new(0, 3, 1, .limit(1), .ordered(ordered)));
  plan_triangle(edges, 1'b0);
  void'(query_new(0, 3, 1, .limit(6), .ordered(ordered)));
  plan_triangle(edges, 1'b1);
  void'(query_new(0, 3, 1, .limit(sorted_total), .ordered(ordered)));
  plan_triangle(edges, 1'b1);
  void'(query_new(0, 3, 1, .limit(sorted_total + 1), .ordered(ordered)));

  // reached while the ring is full and the host is slow
  plan_triangle(edges, 1'b0);
  q = query_new(0, 3, 1, .limit(100), .ordered(ordered), .ring_log2(1));
  queries[q].consume = CONSUME_SLOW;

  // Far above the total. Ordered, this is the unsorted triangle listing,
  // because the ordered 4-cycle listing takes over half a million cycles on
  // one lane and ordered_splits lists it in full on the same builds.
  if (ordered) begin
    plan_triangle(edges, 1'b0);
    void'(query_new(0, 3, 1, .limit(64'h7FFF_FFFF_FFFF_FFFF), .ordered(1)));
  end else begin
    plan_cycle4(edges);
    void'(query_new(0, 4, 1, .limit(64'h7FFF_FFFF_FFFF_FFFF)));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);

  // Abort once the ring is full. Whether the limit was reached first is not
  // visible to the host, so ABORTED and LIMIT are both taken, and the host
  // consumes the ring after the abort. limit_abort holds the case where the
  // limit must have been reached.
  plan_triangle(edges, 1'b0);
  held = query_new(0, 3, 1, .limit(20), .ordered(ordered), .ring_log2(1));
  queries[held].consume       = CONSUME_NONE;
  queries[held].expect_status = ST_ABORTED;
  queries[held].allow_ok      = 1;
  pending.push_back(held);
  wait_slot(held);
  repeat (20000) @(posedge clk);
  if (queries[held].done) fail("LIMIT query with a full ring completed");
  else if (queries[held].slot >= 0) reg_write(slot_reg(queries[held].slot, SLOT_ABORT), 32'h1);
  queries[held].consume = CONSUME_NORMAL;
  host_until_done();
  $display("note: LIMIT query aborted on its full ring ended with status %0d after %0d tuples",
           queries[held].status, queries[held].count);
endtask

// The ordered 4-cycle listing alone, with no limit. Its donors are cut at
// their leaf depth and then wait for window credits, so split requests meet
// donors whose work hint is stale, which the split hint check of the step
// probe watches. The query runs about a million cycles, so it is aborted
// after hint_cycles, and a prefix of the order is checked.
task automatic test_split_hint();
  tb_rel_t edges = load_graph(case_name);
  longint  hint_cycles = 150_000;
  longint  start;
  int      q;
  setup_rings();

  plan_cycle4(edges);
  q = query_new(0, 4, 1, .limit(64'h7FFF_FFFF_FFFF_FFFF), .ordered(1));
  queries[q].expect_status = ST_ABORTED;
  queries[q].allow_ok      = 1;
  pending.push_back(q);
  wait_slot(q);

  start = cycle;
  while (!queries[q].done && cycle - start < hint_cycles) @(posedge clk);
  if (!queries[q].done && queries[q].slot >= 0)
    reg_write(slot_reg(queries[q].slot, SLOT_ABORT), 32'h1);
  host_until_done();
  $display("note: split hint check saw %0d refusals for no work, %0d repeated without a frame write",
           tg_tb_split_pkg::hint_refusals, tg_tb_split_pkg::hint_repeats);
  if (tg_tb_split_pkg::hint_refusals == 0) fail("no split was refused for no work, the check saw no case");
  if (tg_tb_split_pkg::hint_repeats != 0)
    fail($sformatf("%0d refusals for no work came from a stale hint", tg_tb_split_pkg::hint_repeats));
  $display("note: ordered 4-cycle listing ended with status %0d after %0d tuples",
           queries[q].status, queries[q].count);
endtask

// ==========================================================================
// Ordered mode
// ==========================================================================
// Run on ctx4 with a slow host and the watchdog, non-head chunks hold every
// window credit unless head credits are kept apart.
task automatic test_ordered();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(0, 3, 1, .ordered(1)));
  plan_triangle(edges, 1'b0);
  q = query_new(0, 3, 1, .ordered(1), .ring_log2(2));
  queries[q].consume = CONSUME_SLOW;
  plan_clique4(edges);
  void'(query_new(0, 4, 1, .ordered(1), .ring_log2(4)));
  plan_triangle(edges, 1'b0);
  q = query_new(2, 3, 1, .ordered(1), .ring_log2(1));
  queries[q].consume = CONSUME_SLOW;
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 8 * budget_base);
endtask

// An ordered query that holds its contexts while its ring is full, a later
// query that must finish beside it, then an abort of a held ordered query.
task automatic test_ordered_ring_full();
  tb_rel_t edges = load_graph(case_name);
  int stalled, other, listing, held, after;
  longint start;
  setup_rings();

  plan_triangle(edges, 1'b0);
  stalled = query_new(0, 3, 1, .ordered(1), .ring_log2(1));
  queries[stalled].consume = CONSUME_NONE;
  plan_triangle(edges, 1'b1);
  other = query_new(1, 3, 1);
  plan_triangle(edges, 1'b1);
  listing = query_new(0, 3, 1, .ordered(1), .ring_log2(3));
  pending.push_back(stalled);
  wait_slot(stalled);
  repeat (20000) @(posedge clk);
  pending.push_back(other);
  pending.push_back(listing);

  start = cycle;
  while (!(queries[other].done && queries[listing].done) && cycle - start < 4 * budget_base)
    @(posedge clk);
  if (!queries[other].done || !queries[listing].done)
    fail("queries beside a full ordered ring did not complete");
  if (queries[stalled].done) fail("ordered query with a full, unconsumed ring completed");
  if (queries[stalled].ring_writes > 2)
    fail($sformatf("%0d lines written into a ring of 2", queries[stalled].ring_writes));
  queries[stalled].consume = CONSUME_NORMAL;
  host_until_done(4 * budget_base);

  // abort while the ring is full and later chunks are held
  plan_triangle(edges, 1'b0);
  held = query_new(0, 3, 1, .ordered(1), .ring_log2(2));
  queries[held].consume       = CONSUME_NONE;
  queries[held].expect_status = ST_ABORTED;
  pending.push_back(held);
  wait_slot(held);
  repeat (30000) @(posedge clk);
  if (queries[held].done) fail("ordered query with a full ring completed");
  else if (queries[held].slot >= 0) reg_write(slot_reg(queries[held].slot, SLOT_ABORT), 32'h1);
  host_until_done();

  plan_triangle(edges, 1'b0);
  after = query_new(0, 3, 1, .ordered(1), .ring_log2(4));
  run_one(after, 2 * budget_base);
endtask

// ==========================================================================
// Every result form at once
// ==========================================================================
task automatic test_forms4();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings(.cmpl_size_log2(1));

  plan_triangle(edges, 1'b1);
  void'(query_new(0, 3, 1, .ring_log2(4)));
  plan_cycle4(edges);
  void'(query_new(1, 4, 1));
  plan_triangle(edges, 1'b0);
  void'(query_new(2, 3, 1, .ring_log2(2)));
  plan_clique4(edges);
  q = query_new(0, 4, 1, .ordered(1), .ring_log2(3));
  queries[q].consume = CONSUME_SLOW;
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 8 * budget_base);
endtask

// ==========================================================================
// Sequences outside the testbench's own list
// ==========================================================================
task automatic run_sequence(string test);
  case (test)
    "clique4":           test_clique4();
    "labels":            test_labels();
    "grouped":           test_grouped();
    "grouped_hub":       test_grouped_hub();
    "ordered_ring_full": test_ordered_ring_full();
    "forms4":            test_forms4();
    "ring_carry":        test_ring_carry();
    default:             fail($sformatf("unknown test %s", test));
  endcase
endtask

// ==========================================================================
// Measured targets
// ==========================================================================
task automatic test_balance();
  tb_rel_t edges = load_graph(case_name);
  longint busy_start[LANES];
  longint after_busy;
  longint run_cycles;
  real fraction, lowest = 1.0, total = 0.0;
  int q;
  setup_rings();

  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  plan_triangle(edges, 1'b1);
  q = query_new(1, 3, 1);
  run_one(q, 50_000_000);
  check_scipy(q, "triangles_sorted");

  run_cycles = queries[q].record_cycle - queries[q].doorbell_cycle;
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), after_busy);
    fraction = real'(after_busy - busy_start[l]) / real'(run_cycles);
    total += fraction;
    if (fraction < lowest) lowest = fraction;
    $display("measure: lane %0d busy %0d of %0d cycles, %.3f", l, after_busy - busy_start[l],
             run_cycles, fraction);
    if (fraction < 0.85) fail($sformatf("lane %0d busy %.3f of the run, below 0.85", l, fraction));
  end
  $display("measure: lane busy fraction mean %.3f, lowest %.3f, target at least 0.85 on every lane",
           total / LANES, lowest);
endtask

// Every root key opens a short list and a list over sixteen times longer,
// so each candidate costs a galloping seek on a cold line. The target holds
// for the sustained phase, from the first line request of the last context to
// take work to the hand-out of the root item that ends the range.
task automatic test_seek_rate();
  tb_rel_t shorts, longs;
  int     keys = 8 * LANES * CTX_PER_LANE;
  int     q;
  longint window, phase;
  real    run_rate, phase_rate;
  if (keys > 1024) keys = 1024;
  for (int k = 0; k < keys; k++)
    for (int i = 0; i < 8; i++) tg_rel_edge(k, 3 * (i * 128 + $urandom_range(127)));
  shorts = store_relation(keys, 1'b1);
  for (int k = 0; k < keys; k++) for (int i = 0; i < 1024; i++) tg_rel_edge(k, 3 * i);
  longs = store_relation(keys, 1'b1);
  setup_rings();

  plan_clear();
  plan_rel[0] = shorts;
  plan_rel[1] = longs;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  q = query_new(1, 2, 2);
  mem.clear_stats();
  phase_arm(keys, CTX_TOTAL - (QUERIES - 1));
  run_one(q, 20_000_000);
  phase_armed = 1'b0;

  window   = mem.last_beat_cycle - mem.first_ar_cycle;
  run_rate = real'(mem.beats_total) / real'(window);
  $display("measure: whole run %0d line reads in %0d cycles, %.3f per cycle",
           mem.beats_total, window, run_rate);
  $display("measure: the read count includes descriptor, plan and offset lines");
  if (phase_start < 0 || phase_end < phase_start) begin
    fail($sformatf("no sustained phase: %0d of %0d contexts read a line, the last root item went at cycle %0d",
                   phase_seen_count, phase_contexts, phase_end));
    return;
  end
  phase      = phase_end - phase_start + 1;
  phase_rate = real'(phase_beats) / real'(phase);
  $display("measure: sustained phase cycles %0d to %0d, %0d line reads in %0d cycles, %.3f per cycle, %.1f%% of the run, target at least 1.2",
           phase_start, phase_end, phase_beats, phase, phase_rate,
           100.0 * real'(phase) / real'(window));
  if (real'(phase_beats) < 1.2 * real'(phase))
    fail($sformatf("sustained seek rate %.3f line reads per cycle, below the target of 1.2 (whole run %.3f)",
                   phase_rate, run_rate));
endtask

// Every root key opens two lists of 1,000 to 4,000 IDs that share about a
// third of their keys, so each leaf is a two-atom merge for the stream
// engines. Only stream prefetch issues bursts of more than one line.
task automatic test_merge();
  tb_rel_t evens, thirds;
  int      keys = 2 * LANES;
  int      ids  [$];
  if (keys > 16) keys = 16;
  for (int k = 0; k < keys; k++) begin
    int start = $urandom_range(0, 500);
    for (int i = 0; i < $urandom_range(1000, 4000); i++) tg_rel_edge(k, 2 * (start + i));
  end
  evens = store_relation(keys, 1'b1);
  for (int k = 0; k < keys; k++) begin
    int start = $urandom_range(0, 500);
    for (int i = 0; i < $urandom_range(1000, 3000); i++) tg_rel_edge(k, 3 * (start + i));
  end
  thirds = store_relation(keys, 1'b1);
  setup_rings();

  plan_clear();
  plan_rel[0] = evens;
  plan_rel[1] = thirds;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  void'(query_new(1, 2, 2));
  void'(query_new(0, 2, 2));
  void'(ids_of(0, query_count - 1, ids));
  mem.clear_stats();
  run_queries(ids);
  $display("merge: %0d bursts of more than one line", mem.burst_total);
  if (mem.burst_total == 0) fail("no stream burst was read, so no leaf went to a merge engine");
endtask
