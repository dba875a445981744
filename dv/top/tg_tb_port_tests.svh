// ============================================================================
// tg_tb_port_tests.svh : read port corners, merge errors, seek phase
// ============================================================================

// ==========================================================================
// Unit interface probes
// ==========================================================================
logic [LANES-1:0]            probe_line_take;
logic [LANES-1:0][CTX_W-1:0] probe_line_context;
logic [LANES-1:0]            probe_item_take;
logic [LANES-1:0]            probe_item_root;
logic [LANES-1:0][BOUND_W-1:0] probe_item_hi;
logic [LANES-1:0]            probe_stream_open;
logic [LANES-1:0]            probe_stream_error;

// The netlist of the gate-level run has no unit interfaces, so there the
// probes read zero and the tests that need them are not run.
`ifndef TG_TB_NETLIST
for (genvar l = 0; l < LANES; l++) begin : g_probe
  assign probe_line_take[l]    = dut.line[l].req_valid && dut.line[l].req_ready;
  assign probe_line_context[l] = dut.line[l].req.tag[LANE_TAG_W-1:1];
  assign probe_item_take[l]    = dut.work[l].item_valid && dut.work[l].item_ready;
  assign probe_item_root[l]    = !dut.work[l].item.split;
  assign probe_item_hi[l]      = dut.work[l].item.hi;
  assign probe_stream_open[l]  = dut.stream[l].open_valid && dut.stream[l].open_ready;
  assign probe_stream_error[l] = |(dut.stream[l].data_valid & dut.stream[l].data_ready &
                                   dut.stream[l].data_err);
end
`else
assign probe_line_take    = '0;
assign probe_line_context = '0;
assign probe_item_take    = '0;
assign probe_item_root    = '0;
assign probe_item_hi      = '0;
assign probe_stream_open  = '0;
assign probe_stream_error = '0;
`endif

// Stream opens and stream lines delivered with an error flag
longint stream_opens = 0;
longint stream_error_lines = 0;

// Cycles in which a port held RVALID high with RREADY low
longint read_held[READ_PORTS];

always @(posedge clk)
  if (rst_n) begin
    stream_opens += $countones(probe_stream_open);
    stream_error_lines += $countones(probe_stream_error);
    for (int p = 0; p < READ_PORTS; p++)
      if (m_axi_rvalid[p] && !m_axi_rready[p]) read_held[p]++;
  end

// ==========================================================================
// Sustained phase of a query alone in the block
// ==========================================================================
// The phase starts in the cycle of the first line request of the last
// context to take work, counted as the phase_contexts-th distinct context
// that requests a line. It ends in the cycle in which a lane takes the root
// item whose range ends at phase_root_hi. Both ends count their R beats.
bit     phase_armed = 1'b0;
longint phase_root_hi;
int     phase_contexts;
bit     phase_seen     [LANES][CTX_PER_LANE];
int     phase_seen_count;
longint phase_start;
longint phase_end;
longint phase_beats;

function automatic void phase_arm(longint root_hi, int contexts);
  foreach (phase_seen[l, c]) phase_seen[l][c] = 1'b0;
  phase_seen_count = 0;
  phase_root_hi    = root_hi;
  phase_contexts   = contexts;
  phase_start      = -1;
  phase_end        = -1;
  phase_beats      = 0;
  phase_armed      = 1'b1;
endfunction

always @(posedge clk)
  if (rst_n && phase_armed) begin
    for (int l = 0; l < LANES; l++)
      if (probe_line_take[l] && !phase_seen[l][probe_line_context[l]]) begin
        phase_seen[l][probe_line_context[l]] = 1'b1;
        phase_seen_count++;
        if (phase_seen_count == phase_contexts && phase_end < 0) phase_start = cycle;
      end
    if (phase_start >= 0 && phase_end < 0) phase_beats += $countones(m_axi_rvalid & m_axi_rready);
    for (int l = 0; l < LANES; l++)
      if (probe_item_take[l] && probe_item_root[l] && longint'(probe_item_hi[l]) == phase_root_hi &&
          phase_end < 0)
        phase_end = cycle;
  end

// ==========================================================================
// Stored lists
// ==========================================================================
// Every root key joins eight keys spread over a list of 1,024, so that each
// candidate costs a galloping seek on a cold line.
function automatic void seek_lists(int keys, output tb_rel_t shorts, output tb_rel_t longs);
  for (int k = 0; k < keys; k++)
    for (int i = 0; i < 8; i++) tg_rel_edge(k, 3 * (i * 128 + $urandom_range(127)));
  shorts = store_relation(keys, 1'b1);
  for (int k = 0; k < keys; k++) for (int i = 0; i < 1024; i++) tg_rel_edge(k, 3 * i);
  longs = store_relation(keys, 1'b1);
endfunction

function automatic void plan_pair(tb_rel_t left, tb_rel_t right);
  plan_clear();
  plan_rel[0] = left;
  plan_rel[1] = right;
  plan_atom(1, 0, 0);
  plan_atom(1, 1, 0);
endfunction

// ==========================================================================
// Errors in streamed lines beside a streaming query
// ==========================================================================
// Root key 0 alone joins every second ID (1,024) with every third (700), so
// its one context takes the lane's merge stream engine, which must read the
// bad line. The triangle listing beside it has no list long enough to merge.
task automatic test_merge_error();
  tb_rel_t edges = load_graph(case_name);
  setup_rings();

  for (int kind = 0; kind < 4; kind++) begin
    tb_rel_t lists  [2];
    int      keys   [2][$];
    int      ids    [$];
    int      streaming, bad, held;
    longint  bad_line, err_addr, opens, error_lines;
    keys[0].delete();
    keys[1].delete();

    plan_triangle(edges, 1'b1);
    streaming = query_new(0, 3, 1, .ring_log2(4));
    queries[streaming].consume = CONSUME_SLOW;

    for (int i = 0; i < 1024; i++) keys[0].push_back(2 * i);
    for (int i = 0; i < 700; i++) keys[1].push_back(3 * i);
    case (kind)
      0: begin
        held         = keys[0][100];
        keys[0][100] = keys[0][101];
        keys[0][101] = held;
      end
      1: keys[1][48] = keys[1][47];
      default: ;
    endcase
    for (int list = 0; list < 2; list++) begin
      stage_list(0, keys[list]);
      lists[list] = store_relation(1, 1'b0);
    end

    // The bad line: within line 6 of list 0, line 3 of list 1 against the
    // last key of line 2, SLVERR on line 10 of list 0, DECERR on line 5 of list 1
    case (kind)
      0: bad_line = lists[0].nbr_base + 64 * 6;
      1: bad_line = lists[1].nbr_base + 64 * 3;
      2: bad_line = lists[0].nbr_base + 64 * 10;
      default: bad_line = lists[1].nbr_base + 64 * 5;
    endcase
    if (kind == 2) mem.add_error_range(bad_line, bad_line + 64, RESP_SLVERR, 0);
    if (kind == 3) mem.add_error_range(bad_line, bad_line + 64, RESP_DECERR, 0);

    plan_pair(lists[0], lists[1]);
    bad = query_new(0, 2, 2);
    if (kind >= 2) queries[bad].expect_status = ST_MEM_ERROR;

    opens       = stream_opens;
    error_lines = stream_error_lines;
    ids.push_back(streaming);
    ids.push_back(bad);
    run_queries(ids, 2 * budget_base);

    err_addr = record_field(bad, 'h20);
    $display("merge error: kind %0d, status %0d, err_addr 0x%012x, bad line 0x%012x, %0d stream opens, %0d error lines on streams, ended at %0d while the listing ended at %0d",
             kind, queries[bad].status, err_addr, bad_line, stream_opens - opens,
             stream_error_lines - error_lines, queries[bad].record_cycle,
             queries[streaming].record_cycle);
    if (kind < 2 && tg_ref_status(queries[bad].handle) != ST_LIST_ORDER)
      fail($sformatf("kind %0d: the reference model does not report LIST_ORDER", kind));
    if (err_addr < bad_line || err_addr >= bad_line + 64)
      fail($sformatf("query %0d: err_addr 0x%012x outside the bad line 0x%012x", bad, err_addr,
                     bad_line));
    if (stream_opens == opens)
      fail($sformatf("query %0d: no stream was opened, so the merge stream engine never ran", bad));
    if (kind >= 2 && stream_error_lines == error_lines)
      fail($sformatf("query %0d: no streamed line carried the read error", bad));
    if (queries[bad].record_cycle >= queries[streaming].record_cycle)
      fail($sformatf("query %0d ended after the listing beside it, which did not stream on", bad));
  end
endtask

// ==========================================================================
// Read data held back by the block
// ==========================================================================
// The memory answers without backpressure but starts R beats only in every
// second run of 256 cycles, longer than its latency, so the misses of each
// quiet run return back to back on all four ports, and fills that meet on one
// cache bank fill the landing buffers. +R_BATCH sets another run length.
task automatic test_read_hold();
  tb_rel_t shorts, longs;
  int      keys = 8 * LANES * CTX_PER_LANE;
  int      ids  [$];
  longint  held_total = 0;
  if (keys > 1024) keys = 1024;
  seek_lists(keys, shorts, longs);
  setup_rings();

  plan_pair(shorts, longs);
  void'(query_new(1, 2, 2));
  void'(query_new(0, 2, 2, .ring_log2(8)));
  foreach (read_held[p]) read_held[p] = 0;
  mem.backpressure = 1'b0;
  if (mem.r_batch == 0) mem.r_batch = 256;
  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 8 * budget_base);
  mem.r_batch = 0;

  foreach (read_held[p]) held_total += read_held[p];
  $display("read hold: RVALID high with RREADY low for %0d %0d %0d %0d cycles on ports 0 to 3",
           read_held[0], read_held[1], read_held[2], read_held[3]);
  if (held_total == 0) fail("no read port held back read data, so no landing buffer filled");
endtask

// ==========================================================================
// Split right after a merge return
// ==========================================================================
// Root key 0 joins 480 IDs, 400 of them dense below 2,000, with 2,048 IDs of
// which 48 fall in that range. The merge runs through the dense part while
// the long list moves a few lines, so it hands the leaf back with both
// positions beyond their begins and no last key. The idle contexts ask for
// splits all the time, and the first split after the hand-back passes such a
// position on. The lane checker's start record shows it.
int returned_starts = 0;

`ifndef TG_TB_NETLIST
for (genvar l = 0; l < LANES; l++) begin : g_returned
  always @(posedge clk)
    if (rst_n && dut.g_lane[l].u_lane.u_chk.start_valid &&
        dut.g_lane[l].u_lane.u_chk.start_passed != '0)
      returned_starts++;
end
`endif

task automatic test_merge_return();
  int      long_ids[$];
  int      dense   [$];
  tb_rel_t lists   [2];
  int      ids     [$];
  for (int i = 0; i < 2048; i++) long_ids.push_back(i < 48 ? 40 * i + 1 : 2001 + 200 * (i - 48));
  for (int i = 0; i < 400; i++) dense.push_back(i % 40 == 0 ? long_ids[i / 10] : 5 * i);
  for (int i = 0; i < 80; i++) dense.push_back(long_ids[48 + 25 * i] + (i % 2 == 0));
  dense.sort();
  stage_list(0, dense);
  lists[0] = store_relation(1, 1'b0);
  stage_list(0, long_ids);
  lists[1] = store_relation(1, 1'b0);
  setup_rings();

  for (int run = 0; run < 8; run++) begin
    plan_pair(lists[0], lists[1]);
    void'(query_new(0, 2, 2, .ring_log2(5)));
  end
  void'(ids_of(0, query_count - 1, ids));
  foreach (ids[i]) run_one(ids[i]);
  $display("merge return: %0d recipients started with a position left by a merge return",
           returned_starts);
  if (returned_starts == 0)
    fail("no recipient started with a position left by a merge return");
endtask

// ==========================================================================
// Dispatch
// ==========================================================================
function automatic bit port_test(string test);
  return test inside {"merge_error", "read_hold", "merge_return"};
endfunction

task automatic run_port_test(string test);
  case (test)
    "merge_error": test_merge_error();
    "read_hold":   test_read_hold();
    "merge_return": test_merge_return();
    default:       fail($sformatf("unknown port test %s", test));
  endcase
endtask
