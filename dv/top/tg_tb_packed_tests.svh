// ============================================================================
// tg_tb_packed_tests.svh : packed relations at the top level
// ============================================================================

// ==========================================================================
// Raw packed lines
// ==========================================================================
// One line of the given blocks, each with one delta repeated. Header fields
// are written as given, so that a test can break any rule.
function automatic void packed_line(longint addr, int blocks, int count[4], int width[4],
                                    longint first[4], longint delta[4]);
  int offset = 43;
  tg_mem_fill(addr, 64, 0);
  tg_line_field(addr, 0, 3, blocks);
  for (int j = 0; j < 4; j++) begin
    if (j >= blocks) continue;
    tg_line_field(addr, 3 + 10 * j, 4, count[j] - 1);
    tg_line_field(addr, 7 + 10 * j, 6, width[j]);
    if (offset + 32 > 512) continue;
    tg_line_field(addr, offset, 32, first[j]);
    for (int i = 1; i < count[j]; i++)
    if (offset + 32 + i * width[j] <= 512)
      tg_line_field(addr, offset + 32 + (i - 1) * width[j], width[j], delta[j]);
    offset += 32 + (count[j] - 1) * width[j];
  end
endfunction

// A line of one block of sixteen consecutive IDs from first.
function automatic void packed_run_line(longint addr, longint first);
  packed_line(addr, 1, '{16, 1, 1, 1}, '{0, 0, 0, 0}, '{first, 0, 0, 0}, '{0, 0, 0, 0});
endfunction

// A packed relation of one source whose list is lines lines long, all runs
// of sixteen IDs from 0, 16, 32 and on. The caller rewrites the lines it
// breaks.
function automatic tb_rel_t packed_lines_relation(int lines);
  tb_rel_t rel;
  rel.n        = 1;
  rel.e        = lines;
  rel.format   = FORMAT_PACKED;
  rel.off_base = alloc(16);
  rel.nbr_base = alloc(64 * lines);
  tg_mem_write64(rel.off_base, 0);
  tg_mem_write64(rel.off_base + 8, lines);
  for (int l = 0; l < lines; l++) packed_run_line(rel.nbr_base + 64 * l, 16 * l);
  return rel;
endfunction

// ==========================================================================
// Corners
// ==========================================================================
// Lists of source k of the packed relation and the probe lists that seek
// into them: an empty list, {5, 0xFFFFFFFF} at w = 32, runs of consecutive
// IDs at w = 0 in lines of four 16-ID blocks, the even IDs in one line of
// four blocks, and a list of several lines. The probes land mid-line, in a
// later block of the current line, and past it.
task automatic test_packed_corner();
  tb_rel_t packed_lists, probes, empty_n, empty_e;
  int ids[$];
  int q;
  setup_rings();

  stage_list(1, '{5, 32'hFFFF_FFFF});
  for (int k = 0; k < 200; k++) tg_rel_edge(2, 5000 + k);
  for (int k = 0; k < 64; k++) tg_rel_edge(3, 2 * k);
  for (int k = 0; k < 300; k++) tg_rel_edge(4, 3 * k + (k % 7 == 0 ? 100000 * k : 0));
  stage_list(5, '{0, 32'hFFFF_FFFE, 32'hFFFF_FFFF});
  packed_lists = store_relation(6, 1'b1, FORMAT_PACKED);

  stage_list(0, '{1, 2, 3});
  stage_list(1, '{0, 5, 32'hFFFF_FFFF});
  stage_list(2, '{5000, 5003, 5017, 5063, 5064, 5100, 5199});
  stage_list(3, '{2, 3, 34, 64, 94, 96, 126, 127});
  for (int k = 0; k < 300; k += 11) tg_rel_edge(4, 3 * k + (k % 7 == 0 ? 100000 * k : 0));
  stage_list(5, '{32'hFFFF_FFFF});
  probes  = store_relation(6, 1'b1, FORMAT_PLAIN);

  // a packed relation with no lines, and one with no sources
  empty_e = store_relation(4, 1'b1, FORMAT_PACKED);
  empty_n = store_relation(0, 1'b1, FORMAT_PACKED);

  for (int ordered = 0; ordered < 2; ordered++) begin
    // packed list alone, stepped through
    plan_clear();
    plan_rel[0] = packed_lists;
    plan_atom(1, 0, 0);
    void'(query_new(0, 2, 1, .ordered(ordered)));

    // packed against plain probes, and against the probes packed
    plan_clear();
    plan_rel[0] = packed_lists;
    plan_rel[1] = probes;
    plan_atom(1, 0, 0);
    plan_atom(1, 1, 0);
    void'(query_new(0, 2, 2, .ordered(ordered)));
  end
  stage_list(0, '{1, 2, 3});
  stage_list(1, '{0, 5, 32'hFFFF_FFFF});
  stage_list(2, '{5000, 5003, 5017, 5063, 5064, 5100, 5199});
  stage_list(3, '{2, 3, 34, 64, 94, 96, 126, 127});
  stage_list(5, '{32'hFFFF_FFFF});
  plan_clear();
  plan_rel[0] = packed_lists;
  plan_rel[1] = store_relation(6, 1'b1, FORMAT_PACKED);
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
  void'(query_new(0, 2, 2));

  for (int i = 0; i < 2; i++) begin
    plan_clear();
    plan_rel[0] = i == 0 ? empty_e : empty_n;
    plan_atom(1, 0, 0);
    void'(query_new(1, 2, 1));
    plan_rel[1] = packed_lists;
    plan_atom(2, 1, 0);
    void'(query_new(0, 3, 2));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  for (int i = 0; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != ST_OK)
      fail($sformatf(
           "corner query %0d: reference model status %0d", i, tg_ref_status(queries[i].handle)));
endtask

// ==========================================================================
// Packed list errors beside a streaming query
// ==========================================================================
// A LIST_ORDER record must name the faulting line, which the model gives.
function automatic void check_line_address(int index);
  longint seen, wanted;
  if (queries[index].status != ST_LIST_ORDER) return;
  seen   = record_field(index, 'h20);
  wanted = tg_ref_err_addr(queries[index].handle);
  if (seen != wanted)
    fail($sformatf(
         "query %0d: LIST_ORDER at 0x%012x, the faulting line is 0x%012x", index, seen, wanted));
endfunction

// A duplicate across two blocks of one line, {100, 110, 120} and {120, 130},
// in line 2 of a three-line list. With +STEP the list is listed alone, so the
// line is reached by steps, and otherwise a one-ID plain list {120} drives a
// seek into it.
task automatic test_packed_dup();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t dup, driver;
  int ids                              [$];
  int streaming;
  bit by_step = $test$plusargs("STEP");
  setup_rings();

  plan_triangle(edges, 1'b1);
  streaming = query_new(0, 3, 1, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  for (int form = 0; form < 2; form++) begin
    dup = packed_lines_relation(3);
    packed_line(dup.nbr_base + 128, 2, '{3, 2, 1, 1}, '{4, 4, 0, 0}, '{100, 120, 0, 0},
                '{9, 9, 0, 0});
    plan_clear();
    plan_rel[0] = dup;
    plan_atom(1, 0, 0);
    if (!by_step) begin
      stage_list(0, '{120});
      driver      = store_relation(1, 1'b1, FORMAT_PLAIN);
      plan_rel[1] = driver;
      plan_atom(1, 1, 0);
    end
    void'(query_new(form, 2, by_step ? 1 : 2));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  for (int i = 1; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != ST_LIST_ORDER)
      fail($sformatf(
           "query %0d: reference model status %0d, the case needs LIST_ORDER",
           i,
           tg_ref_status(
               queries[i].handle
           )
           ));
  if (tg_ref_status(queries[streaming].handle) != ST_OK)
    fail("the streaming query does not end OK in the model");
  for (int i = 1; i < query_count; i++) check_line_address(i);
endtask

// A malformed header, a key above 0xFFFFFFFF, a block order fault, a line
// whose first key repeats the last key of the line before, and offsets
// above E in lines, decreasing or with upper bits set, each in its own query.
task automatic test_packed_errors();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t bad;
  int      ids                           [$];
  int      streaming;
  int      wanted                        [$];
  setup_rings();

  plan_triangle(edges, 1'b1);
  streaming = query_new(0, 3, 1, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  for (int c = 0; c < 10; c++) begin
    bad = packed_lines_relation(3);
    case (c)
      0:
      packed_line(bad.nbr_base + 64, 0, '{16, 1, 1, 1}, '{0, 0, 0, 0}, '{16, 0, 0, 0},
                  '{0, 0, 0, 0});
      1:
      packed_line(bad.nbr_base + 64, 2, '{16, 1, 1, 1}, '{33, 0, 0, 0}, '{16, 40, 0, 0},
                  '{0, 0, 0, 0});
      // 16 IDs at w = 27, one ID, and 16 IDs at w = 32 end at bit 1024
      2:
      packed_line(bad.nbr_base + 64, 3, '{16, 1, 16, 1}, '{27, 0, 32, 0}, '{16, 5000, 6000, 0},
                  '{0, 0, 0, 0});
      3:
      packed_line(bad.nbr_base + 128, 1, '{2, 1, 1, 1}, '{32, 0, 0, 0}, '{32'hFFFF_FFF0, 0, 0, 0},
                  '{32'hFFFF_FFF0, 0, 0, 0});
      4:
      packed_line(bad.nbr_base + 64, 2, '{3, 3, 1, 1}, '{4, 4, 0, 0}, '{16, 30, 0, 0},
                  '{9, 9, 0, 0});
      5: packed_run_line(bad.nbr_base + 64, 15);
      6: tg_mem_write64(bad.off_base + 8, bad.e + 5);
      7:
      packed_line(bad.nbr_base + 64, 5, '{16, 1, 1, 1}, '{0, 0, 0, 0}, '{16, 40, 50, 60},
                  '{0, 0, 0, 0});
      8: begin
        tg_mem_write64(bad.off_base, 2);
        tg_mem_write64(bad.off_base + 8, 1);
      end
      default: tg_mem_write64(bad.off_base + 8, bad.e | longint'(1) << 40);
    endcase
    wanted.push_back(c == 6 || c >= 8 ? ST_BOUNDS : ST_LIST_ORDER);
    plan_clear();
    plan_rel[0] = bad;
    plan_atom(1, 0, 0);
    void'(query_new(c % 2, 2, 1));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);
  for (int i = 1; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != wanted[i-1])
      fail($sformatf(
           "query %0d: reference model status %0d, the case needs %0d",
           i,
           tg_ref_status(
               queries[i].handle
           ),
           wanted[i-1]
           ));
  for (int i = 1; i < query_count; i++) check_line_address(i);
endtask

// A reserved format value and a packed E of 2^34 are refused with FORMAT.
task automatic test_packed_format();
  tb_rel_t rel;
  int      ids [$];
  setup_rings();
  for (int c = 0; c < 3; c++) begin
    rel = packed_lines_relation(2);
    if (c == 0) rel.format = 2;
    if (c == 1) rel.format = 255;
    if (c == 2) rel.e = longint'(1) << 34;
    plan_clear();
    plan_rel[0] = rel;
    plan_atom(1, 0, 0);
    void'(query_new(1, 2, 1));
  end
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, budget_base);
  for (int i = 0; i < query_count; i++)
    if (tg_ref_status(queries[i].handle) != ST_DESC_FAULT || tg_ref_fault(queries[i].handle) != 16)
      fail($sformatf(
           "query %0d: reference model status %0d fault %0d, the case needs FORMAT",
           i,
           tg_ref_status(
               queries[i].handle
           ),
           tg_ref_fault(
               queries[i].handle
           )
           ));
endtask

// ==========================================================================
// Seek cost over packed lists
// ==========================================================================
// As target_seek_cost, with the searched list packed. Its lines hold four
// blocks of sixteen consecutive IDs, so a gap of g IDs spans g / 64 lines,
// and the cost is held to the plain bound of the gap.
task automatic test_packed_seek_cost();
  longint gaps [$] = '{1, 2, 16, 17, 40, 63, 64, 65, 100, 256, 1000, 4096, 20000, 1048576};
  longint reads[2];
  longint cost;
  setup_rings();

  foreach (gaps[i]) begin
    for (int with_seek = 0; with_seek < 2; with_seek++) begin
      tb_rel_t a, b;
      int q;
      tg_rel_edge(0, 1);
      if (with_seek) tg_rel_edge(0, 32'(1 + gaps[i]));
      a = store_relation(1, 1'b1, FORMAT_PLAIN);
      for (longint k = 0; k <= 1 + gaps[i] + 63; k++) tg_rel_edge(0, 32'(k));
      b = store_relation(1, 1'b1, FORMAT_PACKED);
      plan_clear();
      plan_rel[0] = a;
      plan_rel[1] = b;
      plan_atom(1, 0, 0);
      plan_atom(1, 1, 0);
      q = query_new(1, 2, 2);
      watch_clear();
      watch_range(b.nbr_base, b.nbr_base + 64 * b.e);
      run_one(q, 4_000_000);
      reads[with_seek] = watch_beats;
      if (queries[q].count != 1 + with_seek)
        fail($sformatf("packed seek case gap %0d: count %0d", gaps[i], queries[q].count));
    end
    cost = reads[1] - reads[0];
    $display("measure: packed seek across %0d IDs, %0d line reads, plain bound %0d", gaps[i], cost,
             seek_bound(gaps[i]));
    if (cost > seek_bound(gaps[i]))
      fail($sformatf(
           "packed seek across %0d IDs took %0d line reads, plain bound %0d",
           gaps[i],
           cost,
           seek_bound(
               gaps[i]
           )
           ));
  end
endtask

// ==========================================================================
// Goal: packed reads fewer lines in at most 1.25 times the cycles
// ==========================================================================
// One graph, staged once and stored in both forms, is run plain and then
// packed, each run on a cache invalidated before it. Lines are the R beats
// at the four read ports, and cycles run from the doorbell to the write of
// the completion record, both taken at the ports.
task automatic packed_goal_pair(string what, int nvars, int nrel, tb_rel_t plain[2],
                                tb_rel_t dense[2], bit triangle);
  longint lines[2], cycles[2];
  for (int p = 0; p < 2; p++) begin
    int q;
    plan_clear();
    if (triangle) plan_triangle(p ? dense[0] : plain[0], 1'b1);
    else begin
      plan_rel[0] = p ? dense[0] : plain[0];
      plan_rel[1] = p ? dense[1] : plain[1];
      plan_atom(1, 0, 0);
      plan_atom(1, 1, 0);
    end
    q = query_new(1, nvars, nrel);
    invalidate_cache();
    mem.clear_stats();
    run_one(q, 40_000_000);
    lines[p]  = mem.beats_total;
    cycles[p] = queries[q].record_cycle - queries[q].doorbell_cycle;
    if (!queries[q].done || queries[q].status != ST_OK || queries[q].record_cycle == 0)
      fail($sformatf("%s: the %s run did not complete OK", what, p ? "packed" : "plain"));
  end
  $display("measure: %s plain %0d line reads in %0d cycles", what, lines[0], cycles[0]);
  $display("measure: %s packed %0d line reads in %0d cycles", what, lines[1], cycles[1]);
  $display(
      "measure: %s packed over plain, lines %.3f, cycles %.3f, target fewer lines and cycles at most 1.25",
      what, real'(lines[1]) / real'(lines[0]), real'(cycles[1]) / real'(cycles[0]));
  if (lines[1] >= lines[0])
    fail($sformatf("%s: packed reads %0d lines, plain %0d", what, lines[1], lines[0]));
  if (real'(cycles[1]) > 1.25 * real'(cycles[0]))
    fail($sformatf(
         "%s: packed takes %0d cycles, above 1.25 times the plain %0d", what, cycles[1], cycles[0]
         ));
endtask

// +GOAL=seek runs the seek-bound query's graph, +GOAL=hub the sorted
// triangles of rmat_hub in count form, so that the ring does not pace the
// runs, and without +GOAL both run.
task automatic test_packed_goal();
  tb_rel_t plain[2], dense[2];
  string goal = "both";
  int    vertices;
  int    keys = 8 * LANES * CTX_PER_LANE;
  if (keys > 1024) keys = 1024;
  void'($value$plusargs("GOAL=%s", goal));
  if (goal != "both" && goal != "seek" && goal != "hub")
    fail($sformatf("+GOAL=%s is none of seek and hub", goal));
  setup_rings();

  // the graph of seek_rate
  if (goal != "hub") begin
    for (int k = 0; k < keys; k++)
    for (int i = 0; i < 8; i++) tg_rel_edge(k, 3 * (i * 128 + $urandom_range(127)));
    plain[0] = store_plain(keys, 1'b1);
    dense[0] = store_packed(keys, 1'b1);
    tg_rel_clear();
    for (int k = 0; k < keys; k++) for (int i = 0; i < 1024; i++) tg_rel_edge(k, 3 * i);
    plain[1] = store_plain(keys, 1'b1);
    dense[1] = store_packed(keys, 1'b1);
    tg_rel_clear();
    packed_goal_pair("seek-bound query", 2, 2, plain, dense, 1'b0);
  end

  if (goal != "seek") begin
    vertices = tg_graph_load({cases_dir, "/rmat_hub.txt"});
    if (vertices < 0) fail("cannot load graph rmat_hub");
    plain[0] = store_plain(vertices, 1'b1);
    dense[0] = store_packed(vertices, 1'b1);
    tg_rel_clear();
    packed_goal_pair("rmat_hub triangle listing", 3, 1, plain, dense, 1'b1);
  end
endtask

// ==========================================================================
// Splits of a packed driver
// ==========================================================================
// Vertex 0 reaches 1 to 768, twelve lines of four 16-ID blocks, and every v
// reaches v + 1 to v + 16. Over root key 0 alone, the contexts left idle
// split the depth-1 driver wherever its position lies, in a block inside a
// line or at a line boundary, and at the last line, where they must be
// refused. The relation follows +PACKED, and is packed under none.
task automatic test_packed_split();
  tb_rel_t edges;
  int      ids   [$];
  int first, lanes_used = 0;
  longint busy_start[LANES];
  longint busy;
  for (int v = 1; v <= 768; v++) stage_undirected(0, v);
  for (int v = 1; v <= 768; v++)
    for (int j = 1; j <= 16 && v + j <= 768; j++) stage_undirected(v, v + j);
  edges = store_relation(769, 1'b1, pack_mode == "none" ? FORMAT_PACKED : -1);
  setup_rings();

  for (int l = 0; l < LANES; l++) reg_read64(REG_LANE_BUSY + 12'(8 * l), busy_start[l]);
  first = split_query(edges, 1, 3, 0, 1);
  run_one(first, 4 * budget_base);
  for (int l = 0; l < LANES; l++) begin
    reg_read64(REG_LANE_BUSY + 12'(8 * l), busy);
    if (busy > busy_start[l]) lanes_used++;
  end
  $display("packed split: root key 0 kept %0d of %0d lanes busy", lanes_used, LANES);
  if (LANES > 1 && lanes_used < 2)
    fail($sformatf("root key 0 ran on %0d lane, so no split reached another lane", lanes_used));
  if (tg_ref_count(queries[first].handle) != 768 * 16 - 136)
    fail($sformatf(
         "packed split: the model counts %0d triangles, not 12,152",
         tg_ref_count(
             queries[first].handle
         )
         ));

  void'(split_query(edges, 0, 3, 0, 1, .ring_log2(12)));
  void'(split_query(edges, 0, 3, 0, 1, .ordered(1), .ring_log2(12)));
  void'(split_query(edges, 1, 4, 0, 1));
  void'(split_query(edges, 2, 3, 0, 2, .ordered(1), .ring_log2(2)));
  void'(ids_of(first + 1, query_count - 1, ids));
  run_queries(ids, 8 * budget_base);
endtask

// ==========================================================================
// Kill with a packed line in the decode pipeline
// ==========================================================================
// Round d lists eight fresh packed lists of four lines, one per root key,
// and aborts the query d cycles after the first R beat of those lines, with
// the host held so that the abort write starts at once. A line takes some
// cycles from its beat through the cache into the lane and nine in the
// decode pipeline, so the delays from 0 to 31 place the kill before, in and
// after the decode of the first lines. Each round then lists fresh packed
// lists in tuple form, which must match the model, so no line of the killed
// query may reach it. The 32 rounds of two queries fill the query table.
// Whether a line was in the pipeline at the kill is not seen at the ports.
task automatic test_packed_kill();
  int timed = 0, rounds = MAX_QUERIES / 2;
  setup_rings();

  for (int d = 0; d < rounds; d++) begin
    tb_rel_t killed, after;
    int q, next;
    longint start;
    for (int k = 0; k < 8; k++) for (int i = 0; i < 256; i++) tg_rel_edge(k, 100 * d + 3 * i + k);
    killed = store_relation(8, 1'b1, FORMAT_PACKED);
    for (int k = 0; k < 8; k++) for (int i = 0; i < 40; i++) tg_rel_edge(k, 7 * i + d);
    after = store_relation(8, 1'b1, FORMAT_PACKED);

    plan_clear();
    plan_rel[0] = killed;
    plan_atom(1, 0, 0);
    q                        = query_new(d % 2, 2, 1, .ring_log2(8));
    queries[q].expect_status = ST_ABORTED;
    queries[q].allow_ok      = 1;
    watch_clear();
    watch_range(killed.nbr_base, killed.nbr_base + 64 * killed.e);
    pending.push_back(q);
    wait_slot(q);
    host_pause();
    start = cycle;
    if (watch_beats == 0 && !queries[q].done) timed++;
    while (watch_beats == 0 && cycle - start < 5_000) @(posedge clk);
    repeat (d) @(posedge clk);
    if (queries[q].slot >= 0 && !queries[q].done)
      reg_write(slot_reg(queries[q].slot, SLOT_ABORT), 32'h1);
    host_run = 1;
    host_until_done();

    plan_clear();
    plan_rel[0] = after;
    plan_atom(1, 0, 0);
    next = query_new(0, 2, 1, .ring_log2(6));
    run_one(next);
    if (queries[q].slot != queries[next].slot)
      $display(
          "note: round %0d, the query after the kill took slot %0d, the killed one %0d",
          d,
          queries[next].slot,
          queries[q].slot
      );
  end
  $display("packed kill: %0d of %0d aborts timed from the first beat of a list line", timed,
           rounds);
  if (2 * timed < rounds) fail("most aborts could not be timed from a list line's beat");
endtask

// ==========================================================================
// Selection
// ==========================================================================
function automatic bit packed_test(string test);
  case (test)
    "packed_corner", "packed_dup", "packed_errors", "packed_format", "packed_seek_cost", "packed_goal",
        "packed_split", "packed_kill":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_packed_test(string test);
  case (test)
    "packed_corner":    test_packed_corner();
    "packed_dup":       test_packed_dup();
    "packed_errors":    test_packed_errors();
    "packed_format":    test_packed_format();
    "packed_seek_cost": test_packed_seek_cost();
    "packed_goal":      test_packed_goal();
    "packed_split":     test_packed_split();
    "packed_kill":      test_packed_kill();
    default:            fail($sformatf("unknown packed test %s", test));
  endcase
endtask
