// ============================================================================
// tg_tb_pair_tests.svh : list order faults across a gallop pair
// ============================================================================

// ==========================================================================
// Read port watch of the paired lines
// ==========================================================================
// The first AR handshake that covers each watched line, or -1
localparam int PAIR_GAP = 8;

longint pair_line    [$];
longint pair_first_ar[$];

always @(posedge clk)
  if (rst_n)
    for (int p = 0; p < READ_PORTS; p++)
      if (m_axi_arvalid[p] && m_axi_arready[p])
        foreach (pair_line[i]) begin
          automatic longint low = longint'(m_axi_araddr[p]);
          automatic longint high = low + 64 * (int'(m_axi_arlen[p]) + 1);
          if (pair_first_ar[i] < 0 && pair_line[i] >= low && pair_line[i] < high)
            pair_first_ar[i] = cycle;
        end

function automatic int pair_watch(longint line);
  pair_line.push_back(line);
  pair_first_ar.push_back(-1);
  return pair_line.size() - 1;
endfunction

// Both lines must be read, their bursts issued within PAIR_GAP cycles, or
// the case never reached the paired probe.
function automatic void pair_check_reads(int index, int first, int second);
  longint gap = pair_first_ar[second] - pair_first_ar[first];
  $display("query %0d: pair lines 0x%012x and 0x%012x first requested in cycles %0d and %0d",
           index, pair_line[first], pair_line[second], pair_first_ar[first],
           pair_first_ar[second]);
  if (pair_first_ar[first] < 0 || pair_first_ar[second] < 0)
    fail($sformatf("query %0d: the two lines of the pair were not both read", index));
  else if (gap > PAIR_GAP || gap < -PAIR_GAP)
    fail($sformatf("query %0d: the two lines of the pair were requested %0d cycles apart", index,
                   gap));
endfunction

// A packed line of four 16-ID blocks of consecutive IDs from first
function automatic void pair_full_line(longint addr, longint first);
  packed_line(addr, 4, '{16, 16, 16, 16}, '{0, 0, 0, 0},
              '{first, first + 16, first + 32, first + 48}, '{0, 0, 0, 0});
endfunction

// ==========================================================================
// Duplicate across the two lines of one pair
// ==========================================================================
// Driver D holds {key, target} under key 0, and list L under key 0 starts on
// a line. L is searched in seek mode, and the seek to the target gallops over
// a pair whose second half begins with the last key of the first, so the
// query must end with LIST_ORDER and err_addr naming line 2 of L. A plain L
// holds 0 to 127 with 31 at position 32. With 16-ID blocks D is {0, 37}, so
// lines 1 and 2 are the first pair. With 4-ID blocks D is {24, 34}: the seek
// to 24 reads lines 1 and 2 in the pair of blocks 4 and 8, and the seek to
// 34 pairs blocks 7 and 8 across the line boundary. A packed L holds 64
// lines of four 16-ID blocks of consecutive IDs from 64l, with line 2
// running from 127, and D is {0, 150}, so the seek gallops from line 0 over
// lines 1 and 2. Each form has lists of its own, so that every query reads
// them from memory, and a slowly consumed triangle listing runs beside them.
task automatic test_pair_dup(bit as_packed);
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t driver, list;
  int      ids[$];
  int      bad[$];
  int      first[$];
  int      second[$];
  longint  fault_line[$];
  int      streaming;
  int      key = !as_packed && BLOCK_IDS == 4 ? 24 : 0;
  int      target = as_packed ? 150 : BLOCK_IDS == 4 ? 34 : 37;
  setup_rings();

  plan_triangle(edges, 1'b1);
  streaming = query_new(0, 3, 1, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  for (int form = 0; form < 3; form++) begin
    stage_list(0, '{key, target});
    driver = store_relation(1, 1'b1, FORMAT_PLAIN);
    if (as_packed) begin
      list = packed_lines_relation(64);
      for (int l = 0; l < 64; l++) pair_full_line(list.nbr_base + 64 * l, l == 2 ? 127 : 64 * l);
    end else begin
      for (int p = 0; p < 128; p++) tg_rel_edge(0, p == 32 ? 31 : p);
      list = store_relation(1, 1'b0, FORMAT_PLAIN);
    end
    if (list.nbr_base % 64 != 0) fail("list of key 0 does not start on a line");
    plan_clear();
    plan_rel[0] = driver;
    plan_rel[1] = list;
    plan_atom(1, 0, 0);
    plan_atom(1, 1, 0);
    bad.push_back(query_new(form, 2, 2, .ring_log2(4)));
    first.push_back(pair_watch(list.nbr_base + 64));
    second.push_back(pair_watch(list.nbr_base + 128));
    fault_line.push_back(list.nbr_base + 128);
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);

  if (tg_ref_status(queries[streaming].handle) != ST_OK)
    fail("the streaming query does not end OK in the model");
  foreach (bad[i]) begin
    int q = bad[i];
    if (tg_ref_status(queries[q].handle) != ST_LIST_ORDER ||
        tg_ref_err_addr(queries[q].handle) != fault_line[i])
      fail($sformatf("query %0d: the model gives status %0d at 0x%012x, the case needs LIST_ORDER",
                     q, tg_ref_status(queries[q].handle), tg_ref_err_addr(queries[q].handle)));
    pair_check_reads(q, first[i], second[i]);
    if (queries[q].done && queries[q].status == ST_LIST_ORDER &&
        record_field(q, 'h20) != fault_line[i])
      fail($sformatf("query %0d: LIST_ORDER at 0x%012x, the faulting line is 0x%012x", q,
                     record_field(q, 'h20), fault_line[i]));
  end
endtask

// ==========================================================================
// Test selection
// ==========================================================================
function automatic bit pair_test(string test);
  return test == "pair_dup" || test == "pair_dup_packed";
endfunction

task automatic run_pair_test(string test);
  case (test)
    "pair_dup":        test_pair_dup(1'b0);
    "pair_dup_packed": test_pair_dup(1'b1);
    default:           fail($sformatf("unknown pair test %s", test));
  endcase
endtask
