// ============================================================================
// tg_tb_status_tests.svh : completion status beside stalls and port errors
// ============================================================================

// ==========================================================================
// Random graphs
// ==========================================================================
// The triangle count a < b < c is counted here, apart from the reference
// model, only to choose a graph whose output has the wanted number of lines.
bit status_adjacent[64][64];

function automatic longint status_graph(int vertices, int edges);
  longint triangles = 0;
  int     placed = 0;
  int     a, b;
  foreach (status_adjacent[x, y]) status_adjacent[x][y] = 0;
  while (placed < edges) begin
    a = $urandom_range(vertices - 1);
    b = $urandom_range(vertices - 1);
    if (a == b || status_adjacent[a][b]) continue;
    status_adjacent[a][b] = 1;
    status_adjacent[b][a] = 1;
    placed++;
  end
  for (int x = 0; x < vertices; x++)
    for (int y = x + 1; y < vertices; y++)
      if (status_adjacent[x][y])
        for (int z = y + 1; z < vertices; z++)
          if (status_adjacent[x][z] && status_adjacent[y][z]) triangles++;
  return triangles;
endfunction

// Store the graph drawn last, each edge both ways
function automatic tb_rel_t status_store_graph(int vertices);
  for (int x = 0; x < vertices; x++)
    for (int y = 0; y < vertices; y++) if (status_adjacent[x][y]) tg_rel_edge(x, y);
  return store_relation(vertices, 1'b1);
endfunction

// ==========================================================================
// An undrained grouped ring beside an ordered query
// ==========================================================================
// Query A lists the triangles of a 50-vertex graph in grouped form,
// unordered, into a ring of 4 lines that the host never drains. After A's
// third line the host rings B, the same listing ordered, with a ring of 256
// lines that it drains. B must complete while A waits on its ring. B keeps
// at least one context of the CTX_TOTAL it may use alone, so its bound is
// CTX_TOTAL times its run alone. A is then aborted and must end ABORTED, and
// its slot must take the next descriptor.
task automatic test_ring_starve(int form);
  tb_rel_t     edges;
  int          alone, stalled, ordered, after;
  longint      alone_cycles, budget, start;
  logic [31:0] state;
  void'(status_graph(50, 280));
  edges = status_store_graph(50);
  setup_rings();

  // B alone
  plan_triangle(edges, 1'b1);
  alone = query_new(form, 3, 1, .ordered(1), .ring_log2(8));
  run_one(alone);
  alone_cycles = queries[alone].record_cycle - queries[alone].doorbell_cycle;
  budget = CTX_TOTAL * alone_cycles;
  $display("ring_starve: B alone took %0d cycles, bound beside A %0d cycles", alone_cycles, budget);

  // A, then B after A's third line
  plan_triangle(edges, 1'b1);
  stalled = query_new(2, 3, 1, .ring_log2(2));
  queries[stalled].consume = CONSUME_NONE;
  plan_triangle(edges, 1'b1);
  ordered = query_new(form, 3, 1, .ordered(1), .ring_log2(8));
  pending.push_back(stalled);
  start = cycle;
  while (queries[stalled].ring_writes < 3 && !queries[stalled].done && cycle - start < budget_base)
    @(posedge clk);
  if (queries[stalled].ring_writes < 3)
    fail($sformatf("grouped query wrote %0d lines, the case needs 3", queries[stalled].ring_writes));
  pending.push_back(ordered);
  start = cycle;
  while (!queries[ordered].done && cycle - start < budget) @(posedge clk);
  if (!queries[ordered].done) begin
    wait_slot(ordered, 1000);
    if (queries[ordered].slot >= 0) reg_read(slot_reg(queries[ordered].slot, SLOT_STATE), state);
    else state = '0;
    fail($sformatf(
         "ordered query still running %0d cycles beside the full grouped ring, %0d lines written, Q_STATE 0x%08x",
         budget, queries[ordered].ring_writes, state));
  end
  if (queries[stalled].done) fail("grouped query completed with its ring of 4 never drained");
  else if (queries[stalled].ring_writes > 4)
    fail($sformatf("%0d lines written into a ring of 4", queries[stalled].ring_writes));

  // abort A
  if (!queries[stalled].done) begin
    wait_slot(stalled);
    queries[stalled].expect_status = ST_ABORTED;
    if (queries[stalled].slot < 0) fail("the grouped query shows no slot");
    else reg_write(slot_reg(queries[stalled].slot, SLOT_ABORT), 32'h1);
  end
  host_until_done(budget_base);
  if (queries[stalled].status != ST_ABORTED)
    fail($sformatf("grouped query ended with status %0d, expected ABORTED", queries[stalled].status));

  // the lowest free slot is A's again
  plan_triangle(edges, 1'b1);
  after = query_new(form, 3, 1, .ordered(1), .ring_log2(8));
  run_one(after);
  if (queries[after].slot != queries[stalled].slot)
    fail($sformatf("next query took slot %0d, the aborted query's slot %0d is free and lowest",
                   queries[after].slot, queries[stalled].slot));
endtask

// ==========================================================================
// Write errors on the lines of a triangle listing
// ==========================================================================
// Each query answers SLVERR on one line j of its ring and must end with
// WRITE_ERROR, err_addr on line j, out_lines j and the count of the 12-byte
// tuples that end in lines 0 to j-1. A limit changes nothing of this.
function automatic void status_check_write_errors(int ids[$], int lines[$], longint total);
  foreach (ids[i]) begin
    int     q        = ids[i];
    int     j        = lines[i];
    longint line     = queries[q].ring_base + 64 * j;
    longint want     = 64 * j / 12;
    longint out      = record_field(q, 'h2C, 4);
    longint err_addr = record_field(q, 'h20);
    if (tg_ref_count(queries[q].handle) != total)
      fail($sformatf("query %0d: reference model lists %0d triangles, the case was drawn with %0d",
                     q, tg_ref_count(queries[q].handle), total));
    if (queries[q].status != ST_WRITE_ERROR)
      fail($sformatf("query %0d, limit %0d: status %0d with SLVERR on line %0d, expected WRITE_ERROR",
                     q, queries[q].limit, queries[q].status, j));
    if (err_addr != line)
      fail($sformatf("query %0d, limit %0d: err_addr 0x%012x, the failing line %0d is 0x%012x", q,
                     queries[q].limit, err_addr, j, line));
    if (out != j)
      fail($sformatf("query %0d, limit %0d: out_lines %0d after SLVERR on line %0d", q,
                     queries[q].limit, out, j));
    if (queries[q].count != want)
      fail($sformatf("query %0d, limit %0d: count %0d after SLVERR on line %0d, expected %0d", q,
                     queries[q].limit, queries[q].count, j, want));
  end
endfunction

// The last line, written at the flush, and a middle line of a listing of
// five to eight lines that ends on a partial line
task automatic test_write_error_flush();
  tb_rel_t edges;
  longint  triangles;
  int      ids   [$];
  int      lines [$];
  int      total_lines, q;
  do triangles = status_graph(30, 85);
  while (triangles < 22 || triangles > 40 || 12 * triangles % 64 == 0);
  edges = status_store_graph(30);
  total_lines = (12 * triangles + 63) / 64;
  setup_rings();

  lines = '{total_lines - 1, 2};
  foreach (lines[i]) begin
    plan_triangle(edges, 1'b1);
    q = query_new(0, 3, 1, .ring_log2(8));
    queries[q].expect_status = ST_WRITE_ERROR;
    mem.add_error_range(queries[q].ring_base + 64 * lines[i],
                        queries[q].ring_base + 64 * (lines[i] + 1), RESP_SLVERR, 1);
    ids.push_back(q);
  end
  $display("write_error_flush: %0d triangles in %0d lines", triangles, total_lines);
  run_queries(ids);
  status_check_write_errors(ids, lines, triangles);
endtask

// A limit L below the result, with SLVERR on one of the lines that hold the
// L tuples, among them the line of the L-th tuple
task automatic test_write_error_limit();
  tb_rel_t edges;
  longint  triangles;
  int      limits [$] = '{12, 12, 25, 25, 33, 44, 44, 60, 60};
  int      lines  [$];
  int      ids    [$];
  int      q, last;
  do triangles = status_graph(30, 130); while (triangles < 70 || triangles > 160);
  edges = status_store_graph(30);
  setup_rings();

  foreach (limits[i]) begin
    last = (12 * limits[i] + 63) / 64 - 1;
    lines.push_back(i % 2 == 0 ? last : i % 4 == 1 ? last - 1 : $urandom_range(last - 1));
    plan_triangle(edges, 1'b1);
    q = query_new(0, 3, 1, .limit(limits[i]), .ring_log2(8));
    queries[q].expect_status = ST_WRITE_ERROR;
    mem.add_error_range(queries[q].ring_base + 64 * lines[i],
                        queries[q].ring_base + 64 * (lines[i] + 1), RESP_SLVERR, 1);
    ids.push_back(q);
    $display("write_error_limit: query %0d limit %0d, SLVERR on line %0d of %0d", q, limits[i],
             lines[i], last + 1);
  end
  $display("write_error_limit: %0d triangles", triangles);
  run_queries(ids);
  status_check_write_errors(ids, lines, triangles);
endtask

// ==========================================================================
// Completion record after the query's stream reads
// ==========================================================================
// Read bursts that touch the watched ranges stay open from their AR to
// their last R beat. At each AW of a completion record the open bursts are
// noted, and the note is matched to its record's tag when the write is done.
longint status_watch_low       [$];
longint status_watch_high      [$];
longint status_open            [READ_PORTS][int];
int     status_open_at_record  [$];
longint status_first_at_record [$];
int     status_open_by_tag     [int];
longint status_first_by_tag    [int];
longint status_slow_low;
longint status_slow_high;
int     status_slow_bursts;

function automatic bit status_watched(longint addr, int beats);
  foreach (status_watch_low[r])
    if (addr < status_watch_high[r] && addr + 64 * beats > status_watch_low[r]) return 1;
  return 0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (status_open[p]) status_open[p].delete();
    status_open_at_record.delete();
    status_first_at_record.delete();
  end else begin
    for (int p = 0; p < READ_PORTS; p++) begin
      if (m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p] &&
          status_open[p].exists(int'(m_axi_rid[p])))
        status_open[p].delete(int'(m_axi_rid[p]));
      if (m_axi_arvalid[p] && m_axi_arready[p] &&
          status_watched(longint'(m_axi_araddr[p]), int'(m_axi_arlen[p]) + 1)) begin
        automatic longint addr = longint'(m_axi_araddr[p]);
        status_open[p][int'(m_axi_arid[p])] = addr;
        if (addr < status_slow_high && addr + 64 * (int'(m_axi_arlen[p]) + 1) > status_slow_low)
          status_slow_bursts++;
      end
    end

    if (m_axi_awvalid && m_axi_awready && m_axi_awid == 4) begin
      automatic int     open = 0;
      automatic longint first = -1;
      for (int p = 0; p < READ_PORTS; p++) begin
        int id;
        open += status_open[p].num();
        if (first < 0 && status_open[p].first(id)) first = status_open[p][id];
      end
      status_open_at_record.push_back(open);
      status_first_at_record.push_back(first);
    end

    if (wr_done && wr_id == 4 && status_open_at_record.size() > 0) begin
      status_open_by_tag[int'(wr_data[15:0])]  = status_open_at_record.pop_front();
      status_first_by_tag[int'(wr_data[15:0])] = status_first_at_record.pop_front();
    end
  end
end

// Two relations of two keys, each list 1,500 distinct IDs below 4,000
function automatic tb_rel_t status_pair_relation();
  int ids[4000];
  int pick, swap;
  for (int k = 0; k < 2; k++) begin
    foreach (ids[i]) ids[i] = i;
    for (int i = 0; i < 1500; i++) begin
      pick      = $urandom_range(3999, i);
      swap      = ids[i];
      ids[i]    = ids[pick];
      ids[pick] = swap;
      tg_rel_edge(k, ids[i]);
    end
  end
  return store_relation(2, 1'b1, FORMAT_PLAIN);
endfunction

function automatic int status_pair_query(tb_rel_t first, tb_rel_t second, int form);
  plan_clear();
  plan_rel[0] = first;
  plan_rel[1] = second;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  return query_new(form, 2, 2, .ring_log2(8));
endfunction

// The count query over A and B answers SLVERR on the line of A's key 0 list
// that holds position 200, and every line of B's key 0 list from position
// 100 on comes 600 cycles after its AR. Its record must be written after the
// last beat of every burst it read. A tuple query over C and D runs beside
// it, and another takes the slot right after the record.
task automatic test_record_late_reads();
  tb_rel_t a, b, c, d;
  int      failing, beside, next;
  longint  bad_line, start;
  a = status_pair_relation();
  b = status_pair_relation();
  c = status_pair_relation();
  d = status_pair_relation();
  setup_rings();

  failing = status_pair_query(a, b, 1);
  queries[failing].expect_status = ST_MEM_ERROR;
  bad_line = (a.nbr_base + 4 * 200) & ~longint'(63);
  mem.add_error_range(bad_line, bad_line + 64, RESP_SLVERR, 0);
  status_slow_low  = (b.nbr_base + 4 * 100) & ~longint'(63);
  status_slow_high = b.nbr_base + 4 * 1500;
  mem.add_slow_range(status_slow_low, status_slow_high, 600);
  status_slow_bursts = 0;
  status_watch_low  = '{a.off_base, a.nbr_base, b.off_base, b.nbr_base, plan_of(failing)};
  status_watch_high = '{a.off_base + 24, a.nbr_base + 4 * a.e, b.off_base + 24,
                        b.nbr_base + 4 * b.e, plan_of(failing) + 64 * 5};
  beside = status_pair_query(c, d, 0);
  next   = status_pair_query(c, d, 0);

  pending.push_back(failing);
  pending.push_back(beside);
  start = cycle;
  while (!queries[failing].done && cycle - start < budget_base) @(posedge clk);
  pending.push_back(next);
  host_until_done();

  if (status_slow_bursts == 0)
    fail("no read of B's delayed lines was seen, so the case did not arise");
  if (!status_open_by_tag.exists(int'(queries[failing].tag)))
    fail($sformatf("query %0d: no completion record write was seen", failing));
  else if (status_open_by_tag[int'(queries[failing].tag)] != 0)
    fail($sformatf(
         "query %0d: completion record written with %0d of its read bursts outstanding, one at 0x%012x",
         failing, status_open_by_tag[int'(queries[failing].tag)],
         status_first_by_tag[int'(queries[failing].tag)]));
  $display("record_late_reads: %0d bursts touched the delayed lines, next query in slot %0d",
           status_slow_bursts, queries[next].slot);
  if (queries[next].slot != queries[failing].slot)
    $display("record_late_reads: next query took slot %0d, not the failing query's slot %0d",
             queries[next].slot, queries[failing].slot);
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit status_test(string test);
  case (test)
    "ring_starve", "ring_starve_grouped", "write_error_flush", "write_error_limit",
        "record_late_reads":
      return 1;
    default: return 0;
  endcase
endfunction

task automatic run_status_test(string test);
  case (test)
    "ring_starve":         test_ring_starve(0);
    "ring_starve_grouped": test_ring_starve(2);
    "write_error_flush":   test_write_error_flush();
    "write_error_limit":   test_write_error_limit();
    "record_late_reads":  test_record_late_reads();
    default:               fail($sformatf("unknown status test %s", test));
  endcase
endtask
