// ============================================================================
// tg_tb_iface_tests.svh : datasheet promises on fields, registers and aborts
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
// Field of a query's completion record, found in the ring by its tag
function automatic longint record_field(int index, int offset, int bytes = 8);
  for (int p = 0; p < (1 << cmpl_log2); p++) begin
    longint rec = cmpl_base + 64 * p;
    if (16'(tg_mem_read32(rec)) == queries[index].tag)
      return bytes == 4 ? longint'(unsigned'(tg_mem_read32(rec + offset))) :
          tg_mem_read64(rec + offset);
  end
  fail($sformatf("query %0d: no completion record with tag 0x%04x", index, queries[index].tag));
  return -1;
endfunction

// A relation whose root key 0 holds the given number of IDs
function automatic tb_rel_t iface_list(int length);
  for (int i = 0; i < length; i++) tg_rel_edge(0, 5 * i + 1);
  return store_relation(1, 1'b1);
endfunction

function automatic int iface_pairs(tb_rel_t list, longint limit = 0, int ring_log2 = 4,
                                   bit ordered = 0);
  plan_clear();
  plan_rel[0] = list;
  plan_atom(1, 0, 0);
  return query_new(0, 2, 1, .limit(limit), .ordered(ordered), .ring_log2(ring_log2));
endfunction

// ==========================================================================
// Fields that count form and label-free variables ignore
// ==========================================================================
// The ordered flag in count form, and label_base and label_n of variables
// without a bitmap (unaligned, and label_n past the key space), must change
// nothing. Every query is checked against the model.
task automatic test_iface_fields();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  plan_triangle(edges, 1'b1);
  void'(query_new(1, 3, 1, .ordered(1)));
  plan_cycle4(edges);
  void'(query_new(1, 4, 1, .ordered(1), .root_lo(0), .root_hi(8)));

  for (int form = 0; form < 3; form++) begin
    plan_triangle(edges, 1'b0);
    plan_var[0].label_base = alloc(64) + 12;
    plan_var[1].label_base = 64'h3;
    plan_var[1].label_n    = 64'h7;
    plan_var[2].label_base = alloc(64) + 33;
    plan_var[2].label_n    = 64'hFFFF_FFFF_FFFF;
    q = query_new(form, 3, 1, .ring_log2(form == 0 ? 10 : 6), .root_lo(0), .root_hi(16));
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);
  foreach (ids[i])
    if (queries[ids[i]].status != ST_OK)
      fail($sformatf("query %0d ended with status %0d, not OK", ids[i], queries[ids[i]].status));
endtask

// out_base and out_log2 of a count-form query are not checked, so an
// unaligned base, out_log2 of 0 and out_log2 of 31 must run to the count.
task automatic test_iface_count_base();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  for (int shape = 0; shape < 3; shape++) begin
    plan_triangle(edges, 1'b1);
    q = query_new(1, 3, 1);
    tg_mem_write64(queries[q].desc + 'h28, shape == 1 ? 64'h0 : alloc(64) + 8 * shape + 4);
    tg_mem_write8(queries[q].desc + 'h30, shape == 0 ? 0 : shape == 1 ? 31 : 25);
    queries[q].expect_status = ST_OK;
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 4 * budget_base);
  foreach (ids[i])
    if (tg_ref_status(queries[ids[i]].handle) != ST_OK)
      fail($sformatf("query %0d: the reference model gives status %0d and fault %0d, not OK",
                     ids[i], tg_ref_status(queries[ids[i]].handle),
                     tg_ref_fault(queries[ids[i]].handle)));
endtask

// ==========================================================================
// Slot registers
// ==========================================================================
// READS counts the plan lines and every line the query reads on the ports,
// and CYCLES equals the record's cycles once the record is written. A
// descriptor refused for a plan fault clears CYCLES, READS and OUT_CONS
// only. An OUT_CONS write to a free slot never reaches the next query, whose
// pairs end on line boundaries, so a ring of two lines takes two.
task automatic test_iface_regs();
  tb_rel_t     edges = load_graph(case_name);
  int          q, previous, refused, held;
  longint      value, beats, produced, counted;
  logic [31:0] state, word;
  setup_rings();

  // an empty root range reads its plan only
  for (int form = 0; form < 2; form++) begin
    plan_triangle(edges, 1'b1);
    q = query_new(form, 3, 1, .root_lo(5), .root_hi(5));
    run_one(q);
    if (queries[q].reads != 6)
      fail($sformatf("empty range, form %0d: %0d lines read, the plan has 6", form,
                     queries[q].reads));
  end

  // with a cold cache every line the query reads crosses a port
  for (int form = 0; form < 3; form += 2) begin
    invalidate_cache();
    mem.clear_stats();
    plan_triangle(edges, 1'b0);
    q = query_new(form, 3, 1, .ring_log2(8), .root_lo(0), .root_hi(8));
    run_one(q);
    beats = mem.beats_total;
    if (queries[q].reads != beats - 1)
      fail($sformatf("query %0d: READS %0d, but %0d lines crossed the ports beside the descriptor",
                     q, queries[q].reads, beats - 1));
  end

  // CYCLES stops where the record's cycles field does
  for (int i = 0; i < query_count; i++) begin
    reg_read(slot_reg(queries[i].slot, SLOT_STATE), state);
    reg_read64(slot_reg(queries[i].slot, SLOT_CYCLES), value);
    if (state[31:16] == queries[i].tag && value != queries[i].cycles)
      fail($sformatf("query %0d: CYCLES %0d, record %0d", i, value, queries[i].cycles));
  end

  // a plan fault keeps the previous query's tag, status, OUT_PROD and COUNT
  plan_triangle(edges, 1'b0);
  previous = query_new(0, 3, 1, .ring_log2(6), .root_lo(0), .root_hi(4));
  run_one(previous);
  plan_triangle(edges, 1'b0);
  refused = query_new(1, 3, 1);
  tg_mem_write8(plan_of(refused) + 256 + 64 + 'h05, 8'h15);
  queries[refused].expect_status = ST_DESC_FAULT;
  run_one(refused);
  reg_read(slot_reg(queries[previous].slot, SLOT_STATE), state);
  reg_read(slot_reg(queries[previous].slot, SLOT_OUT_PROD), word);
  produced = word;
  reg_read64(slot_reg(queries[previous].slot, SLOT_COUNT), counted);
  reg_read64(slot_reg(queries[previous].slot, SLOT_READS), value);
  if (state[31:16] != queries[previous].tag || state[7:4] != 4'(queries[previous].status))
    fail($sformatf("after a plan fault Q_STATE reads 0x%08x, the last query had tag 0x%04x",
                   state, queries[previous].tag));
  if (produced != queries[previous].ring_writes || counted != queries[previous].count)
    fail($sformatf("after a plan fault OUT_PROD %0d and COUNT %0d, the last query wrote %0d and %0d",
                   produced, counted, queries[previous].ring_writes, queries[previous].count));
  if (value != 6) fail($sformatf("after a plan fault READS %0d, the plan has 6 lines", value));
  reg_read(slot_reg(queries[previous].slot, SLOT_OUT_CONS), word);
  if (word != 0) fail($sformatf("after a plan fault OUT_CONS reads %0d", word));
  reg_read64(slot_reg(queries[previous].slot, SLOT_CYCLES), value);
  if (value == 0 || value > 10_000)
    fail($sformatf("after a plan fault CYCLES reads %0d", value));

  // a late OUT_CONS write is kept while the slot is free, never used after
  reg_write(slot_reg(queries[previous].slot, SLOT_OUT_CONS), 32'h40);
  reg_read(slot_reg(queries[previous].slot, SLOT_OUT_CONS), word);
  if (word != 32'h40) fail($sformatf("OUT_CONS of a free slot reads %0d after a write of 64", word));
  held = iface_pairs(iface_list(40), .ring_log2(1));
  queries[held].consume = CONSUME_NONE;
  pending.push_back(held);
  wait_slot(held);
  if (queries[held].slot != queries[previous].slot)
    fail($sformatf("the held query took slot %0d, not the free slot %0d", queries[held].slot,
                   queries[previous].slot));
  reg_read(slot_reg(queries[held].slot, SLOT_OUT_CONS), word);
  if (word != 0) fail($sformatf("OUT_CONS of a new query reads %0d", word));
  repeat (20000) @(posedge clk);
  check_held(held);
  reg_read(slot_reg(queries[held].slot, SLOT_OUT_PROD), word);
  if (word != 2 || queries[held].ring_writes != 2)
    fail($sformatf("held query on a ring of 2 lines shows OUT_PROD %0d and wrote %0d lines", word,
                   queries[held].ring_writes));
  queries[held].consume = CONSUME_NORMAL;
  host_until_done();
endtask

// ==========================================================================
// Line order per slot
// ==========================================================================
// The ring writes of four queries interleave, and the write monitor checks
// that each query's lines come in stream order at their ring addresses.
int ring_switches = 0;
int ring_last_id = -1;

always @(posedge clk)
  if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awid < QUERIES) begin
    if (ring_last_id >= 0 && int'(m_axi_awid) != ring_last_id) ring_switches++;
    ring_last_id = int'(m_axi_awid);
  end

task automatic test_iface_order();
  tb_rel_t edges = load_graph(case_name);
  int      ids   [$];
  int      q;
  setup_rings();

  plan_triangle(edges, 1'b0);
  void'(query_new(0, 3, 1, .ring_log2(3)));
  plan_triangle(edges, 1'b0);
  q = query_new(2, 3, 1, .ring_log2(2));
  queries[q].consume = CONSUME_SLOW;
  plan_clique4(edges);
  void'(query_new(0, 4, 1, .ordered(1), .ring_log2(2)));
  plan_cycle4(edges);
  void'(query_new(2, 4, 1, .ordered(1), .ring_log2(3)));
  void'(ids_of(0, query_count - 1, ids));
  ring_switches = 0;
  run_queries(ids, 8 * budget_base);
  $display("line order: %0d changes of AWID between ring writes", ring_switches);
  if (ring_switches < 8) fail("the ring writes of the four queries hardly interleave");
endtask

// ==========================================================================
// Write errors
// ==========================================================================
// A write error on line j keeps out_lines and OUT_PROD at j and the count at
// the tuples or records that end before it, and err_addr names the line.
// Ordered output cut this way, or by a read error, is still a prefix of the
// order.
task automatic test_iface_write_error();
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t copy;
  int      ids   [$];
  int      lines [$];
  int      q, j, cut;
  longint  want;
  setup_rings();

  for (int shape = 0; shape < 6; shape++) begin
    bit ordered = shape >= 3;
    j = shape == 0 ? 0 : shape == 3 ? 4 : shape % 3 == 1 ? 5 : 3;
    if (shape % 3 == 2) plan_triangle(edges, 1'b0);
    else if (shape % 3 == 1) plan_clique4(edges);
    else plan_triangle(edges, 1'b0);
    q = query_new(shape % 3 == 2 ? 2 : 0, shape % 3 == 1 ? 4 : 3, 1, .ordered(ordered),
                  .ring_log2(10));
    queries[q].expect_status = ST_WRITE_ERROR;
    mem.add_error_range(queries[q].ring_base + 64 * j, queries[q].ring_base + 64 * (j + 1),
                        shape % 2 ? RESP_DECERR : RESP_SLVERR, 1);
    ids.push_back(q);
    lines.push_back(j);
  end

  // ordered groups cut by a read error on the upper half of the neighbors
  void'(tg_graph_load({cases_dir, "/", case_name, ".txt"}));
  copy = store_relation(edges.n, 1'b1);
  mem.add_error_range(copy.nbr_base + 4 * (copy.e / 2), copy.nbr_base + 4 * copy.e, RESP_SLVERR, 0);
  plan_triangle(copy, 1'b0);
  cut = query_new(2, 3, 1, .ordered(1), .ring_log2(4));
  queries[cut].expect_status = ST_MEM_ERROR;

  ids.push_back(cut);
  run_queries(ids, 8 * budget_base);
  if (tg_sb_check_groups(queries[cut].handle, queries[cut].count, 1, 1) != 0)
    fail($sformatf("query %0d: ordered groups before the read error are not a prefix", cut));
  void'(ids.pop_back());
  foreach (ids[i]) begin
    q    = ids[i];
    j    = lines[i];
    want = queries[q].form == 2 ? 4 * j : 16 * j / queries[q].nvars;
    if (queries[q].status != ST_WRITE_ERROR) continue;
    if (record_field(q, 'h2C, 4) != j)
      fail($sformatf("query %0d: out_lines %0d after a write error on line %0d", q,
                     record_field(q, 'h2C, 4), j));
    if (queries[q].count != want)
      fail($sformatf("query %0d: count %0d after a write error on line %0d, expected %0d", q,
                     queries[q].count, j, want));
    if (record_field(q, 'h20) != queries[q].ring_base + 64 * j)
      fail($sformatf("query %0d: err_addr 0x%012x, the failing line is 0x%012x", q,
                     record_field(q, 'h20), queries[q].ring_base + 64 * j));
    if (queries[q].ordered && queries[q].form == 0 &&
        tg_sb_check(queries[q].handle, queries[q].count, 1, 1) != 0)
      fail($sformatf("query %0d: ordered tuples before the write error are not a prefix", q));
    if (queries[q].ordered && queries[q].form == 2 &&
        tg_sb_check_groups(queries[q].handle, queries[q].count, 1, 1) != 0)
      fail($sformatf("query %0d: ordered groups before the write error are not a prefix", q));
  end
endtask

// ==========================================================================
// Descriptor and plan read errors
// ==========================================================================
// A descriptor whose read fails is answered with tag 0, slot 0xFF and fault
// READ, whatever its fields would have held. The host model matches records
// by tag, so these two are submitted and collected by hand.
task automatic test_iface_desc_read();
  tb_rel_t     edges = load_graph(case_name);
  logic [31:0] produced;
  int          q;
  setup_rings();

  plan_triangle(edges, 1'b1);
  q = query_new(1, 3, 1);
  host_pause();
  for (int shape = 0; shape < 2; shape++) begin
    longint slot_addr = desc_base + 64 * (desc_prod % (1 << desc_log2));
    longint rec = cmpl_base + 64 * (cmpl_cons % (1 << cmpl_log2));
    longint start = cycle;
    for (int b = 0; b < 64; b += 8) tg_mem_write64(slot_addr + b, tg_mem_read64(queries[q].desc + b));
    if (shape == 1) tg_mem_write8(slot_addr, 8'h55);
    mem.add_error_range(slot_addr, slot_addr + 64, shape == 0 ? RESP_SLVERR : RESP_DECERR, 1'b0);
    desc_prod++;
    reg_write(REG_DESC_PROD, desc_prod);
    do reg_read(REG_CMPL_PROD, produced); while (produced == cmpl_cons && cycle - start < 20_000);
    mem.clear_error_ranges();
    if (produced == cmpl_cons) begin
      fail("no completion record for a descriptor whose read failed");
      break;
    end
    if (tg_mem_read32(rec) != 32'h07FF_0000 || tg_mem_read32(rec + 4) != 13 ||
        tg_mem_read64(rec + 8) != 0 || tg_mem_read32(rec + 'h28) != desc_prod - 1)
      fail($sformatf("descriptor read error: record words 0x%08x 0x%08x, count %0d, desc_index %0d",
                     tg_mem_read32(rec), tg_mem_read32(rec + 4), tg_mem_read64(rec + 8),
                     tg_mem_read32(rec + 'h28)));
    cmpl_cons++;
    reg_write(REG_CMPL_CONS, cmpl_cons);
    reg_write(REG_IRQ_STATUS, 32'h1);
  end
  irq_seen <= 0;
  host_run = 1;

  // the ring goes on with the next descriptor
  run_one(q);
endtask

// A plan whose read fails leaves the checks that need the plan unmade, so
// READ is reported unless a descriptor check below it failed. A plan at an
// unaligned address is not read, so ALIGN wins over the plan checks.
task automatic test_iface_fault_order();
  tb_rel_t edges = small_graph();
  int      ids   [$];
  int      want  [$];
  int      q;
  longint  plan;
  setup_rings();

  for (int shape = 0; shape < 4; shape++) begin
    plan_triangle(edges, 1'b0);
    q = query_new(shape == 1 ? 0 : 1, 3, 1, .ring_log2(shape == 1 ? 0 : 6),
                  .limit(shape == 2 ? 5 : 0));
    tg_mem_write8(plan_of(q) + 256 + 64 + 'h05, 8'h15);
    queries[q].read_error = 1;
    plan = plan_of(q);
    mem.add_error_range(plan, plan + 64 * 7, RESP_SLVERR, 1'b0);
    want.push_back(shape == 1 ? 9 : shape == 2 ? 10 : 13);
  end
  plan_triangle(edges, 1'b0);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 64 + 'h05, 8'h15);
  tg_mem_write64(queries[q].desc + 'h20, plan_of(q) + 32);
  want.push_back(11);
  plan_triangle(edges, 1'b0);
  q = query_new(1, 3, 1);
  tg_mem_write8(plan_of(q) + 256 + 64 + 'h01, 8'h04);
  queries[q].read_error = 1;
  mem.add_error_range(plan_of(q), plan_of(q) + 64 * 7, RESP_DECERR, 1'b0);
  want.push_back(13);

  void'(ids_of(0, query_count - 1, ids));
  foreach (ids[i]) queries[ids[i]].expect_status = ST_DESC_FAULT;
  run_queries(ids, budget_base);
  foreach (ids[i])
    if (tg_ref_fault(queries[ids[i]].handle) != want[i])
      fail($sformatf("descriptor %0d: the model reports fault %0d, the datasheet gives %0d", i,
                     tg_ref_fault(queries[ids[i]].handle), want[i]));
endtask

// ==========================================================================
// Aborts of a query that has reached its limit
// ==========================================================================
// Pairs fill lines of 8. A limit of 20 on a ring of two lines that the host
// leaves stops with 16 pairs written, and an abort there, in state 2 or 3,
// must end the query with those 16. A limit of 24 ends on a line boundary,
// and an abort just after the AW of that last full line still counts it.
// From state 4 on the abort is ignored.
bit     iface_last_aw;
longint iface_last_addr = -1;

always @(posedge clk)
  if (rst_n && m_axi_awvalid && m_axi_awready && longint'(m_axi_awaddr) == iface_last_addr)
    iface_last_aw <= 1;

task automatic test_iface_limit_abort();
  tb_rel_t     list;
  int          q, aborted = 0, late = 0;
  int          ids[$];
  bit          seen;
  logic [31:0] state;
  setup_rings();
  list = iface_list(40);

  // held for ring room
  q = iface_pairs(list, .limit(20), .ring_log2(1));
  queries[q].consume       = CONSUME_NONE;
  queries[q].expect_status = ST_ABORTED;
  pending.push_back(q);
  wait_slot(q);
  repeat (20000) @(posedge clk);
  check_held(q);
  reg_read(slot_reg(queries[q].slot, SLOT_STATE), state);
  if (state[2:0] != 2 && state[2:0] != 3)
    fail($sformatf("limited query held for ring room shows Q_STATE 0x%08x", state));
  abort_query(q);
  ids.push_back(q);
  wait_done(ids, 50_000, "a limited query aborted while held for ring room");
  if (queries[q].done && (queries[q].count != 16 || queries[q].ring_writes != 2))
    fail($sformatf("aborted while held: count %0d and %0d lines, expected 16 and 2",
                   queries[q].count, queries[q].ring_writes));
  queries[q].consume = CONSUME_NORMAL;
  host_until_done();

  // aborted right after the AW of the last full line
  for (int round = 0; round < 8 && aborted == 0; round++) begin
    q = iface_pairs(list, .limit(24), .ring_log2(4));
    queries[q].consume       = CONSUME_NONE;
    queries[q].expect_status = ST_ABORTED;
    queries[q].allow_ok      = 1;
    iface_last_aw            = 0;
    iface_last_addr          = queries[q].ring_base + 128;
    pending.push_back(q);
    wait_slot(q);
    host_pause();
    while (!iface_last_aw && !queries[q].done) @(posedge clk);
    repeat (round % 4) @(posedge clk);
    if (!queries[q].done) abort_query(q);
    host_run = 1;
    host_until_done();
    if (queries[q].count != 24 || queries[q].ring_writes != 3)
      fail($sformatf("aborted after its last AW: status %0d, count %0d, %0d lines",
                     queries[q].status, queries[q].count, queries[q].ring_writes));
    if (queries[q].status == ST_ABORTED) aborted++;
  end
  iface_last_addr = -1;
  if (aborted == 0) fail("no abort after the last line's AW met the query before state 4");

  // ignored from state 4 on
  for (int round = 0; round < 8 && late == 0; round++) begin
    q = iface_pairs(list, .limit(20), .ring_log2(4));
    queries[q].consume = CONSUME_NONE;
    pending.push_back(q);
    wait_slot(q);
    host_pause();
    seen = 0;
    while (!seen && !queries[q].done) begin
      reg_read(slot_reg(queries[q].slot, SLOT_STATE), state);
      seen = state[31:16] == queries[q].tag && state[2:0] >= 4;
    end
    if (seen) begin
      reg_write(slot_reg(queries[q].slot, SLOT_ABORT), 32'h1);
      late++;
    end
    host_run = 1;
    host_until_done();
    if (queries[q].status != ST_LIMIT || queries[q].count != 20)
      fail($sformatf("abort from state 4 on: status %0d, count %0d, expected LIMIT and 20",
                     queries[q].status, queries[q].count));
  end
  if (late == 0) fail("Q_STATE never read 4 or 5 while the limited query ended");
endtask

// ==========================================================================
// Group slots at a kill
// ==========================================================================
// Three slots are held, so the next descriptor can only take the slot of a
// grouped query killed while its splits share group slots. It is written
// before the kill and starts as soon as the slot is freed, and its groups,
// again shared by splits, must match the model.
task automatic test_group_kill();
  tb_rel_t edges = load_graph(case_name);
  int      killed, next, slot;
  int      ids   [$];
  longint  start;
  setup_rings();
  hand_hold_slots(.always_hold(1));

  for (int round = 0; round < 4; round++) begin
    bit ordered = round % 2 == 1;
    plan_triangle(edges, 1'b1);
    killed = query_new(2, 3, 1, .ordered(ordered), .ring_log2(4), .root_lo(0), .root_hi(2));
    queries[killed].expect_status = ST_ABORTED;
    queries[killed].allow_ok      = 1;
    hand_clear();
    pending.push_back(killed);
    wait_slot(killed);
    slot  = queries[killed].slot;
    start = cycle;
    while (!queries[killed].done && tg_tb_hand_pkg::same_lane[slot] +
           tg_tb_hand_pkg::other_lane[slot] < 4 && cycle - start < 200_000)
      @(posedge clk);
    if (queries[killed].done)
      fail($sformatf("round %0d: grouped query ended before its kill", round));

    // the next descriptor waits in the ring for the killed query's slot
    plan_triangle(edges, round < 2);
    next = query_new(2, 3, 1, .ordered(!ordered), .ring_log2(3), .root_lo(0), .root_hi(3));
    host_pause();
    if (!queries[killed].done) reg_write(slot_reg(slot, SLOT_ABORT), 32'h1);
    submit(next);
    active.push_back(next);
    reg_write(REG_DESC_PROD, desc_prod);
    queries[next].doorbell_cycle = cycle;
    host_run = 1;
    ids.delete();
    ids.push_back(killed);
    wait_done(ids, budget_base, "grouped query killed while split");
    hand_clear();
    ids.delete();
    ids.push_back(next);
    wait_done(ids, 8 * budget_base, "grouped query after a kill");
    if (queries[next].slot != slot)
      fail($sformatf("round %0d: the next query took slot %0d, not the freed slot %0d", round,
                     queries[next].slot, slot));
    if (tg_tb_hand_pkg::same_lane[slot] + tg_tb_hand_pkg::other_lane[slot] == 0)
      fail($sformatf("round %0d: the grouped query after the kill was never split", round));
  end
  hand_release_slots();
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
task automatic run_iface_test(string test);
  case (test)
    "iface_fields":      test_iface_fields();
    "iface_count_base":  test_iface_count_base();
    "iface_regs":        test_iface_regs();
    "iface_order":       test_iface_order();
    "iface_write_error": test_iface_write_error();
    "iface_desc_read":   test_iface_desc_read();
    "iface_fault_order": test_iface_fault_order();
    "iface_limit_abort": test_iface_limit_abort();
    "group_kill":        test_group_kill();
    default:             fail($sformatf("unknown datasheet test %s", test));
  endcase
endtask
