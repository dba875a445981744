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
// Faults shown by one gallop pair
// ==========================================================================
// Driver D holds {key, target} under key 0, and list L under key 0 starts on
// a line. L is searched in seek mode, and a gallop pair of the seek to the
// target shows a fault, so the query must end with LIST_ORDER at the line
// that the model gives, which must be the line that the shape is built for.
// Each form has lists of its own, so that every query reads them from
// memory, and a slowly consumed triangle listing runs beside them.
//
// dup         L holds 0 to 127 with 31 at position 32. With 16-ID blocks D is
//             {0, 37}, so lines 1 and 2 are the first pair. With 4-ID blocks
//             D is {24, 34}: the seek to 24 reads lines 1 and 2 in the pair
//             of blocks 4 and 8, and the seek to 34 pairs blocks 7 and 8
//             across the line boundary. The fault is given at line 2.
// dup_packed  64 packed lines of four 16-ID blocks of consecutive IDs from
//             64l, with line 2 running from 127, and D {0, 150}, so the seek
//             gallops from line 0 over lines 1 and 2.
// far         L holds 0 to 95 and then 36 to 195, and D is {0, 100}. The
//             pair of lines 4 and 8 (blocks 4 and 8, or 16 and 32 with 4-ID
//             blocks) has line 8 start below the end of line 4. The first key
//             out of order lies in line 6, which no probe reads, and the
//             fault is given at line 8.
// far_packed  As dup_packed with line l running from 64l - 200 from line 6
//             on, and D {0, 600}, so lines 4 and 8 meet out of order.
// first       L holds 0 to 127 with 23 again at position 24 and 1000 at
//             position 31, and D is {0, 37}, so lines 1 and 2 are read as a
//             pair. With 16-ID blocks line 1 fails its own check and is
//             given. With 4-ID blocks only block 4 of line 1 is checked, the
//             pair compare fails, and line 2 is given.
function automatic int pair_key(string shape, int position);
  if (shape == "dup" && position == 32) return 31;
  if (shape == "far" && position >= 96) return position - 60;
  if (shape == "first" && position == 24) return 23;
  if (shape == "first" && position == 31) return 1000;
  return position;
endfunction

task automatic test_pair(string shape);
  tb_rel_t edges = load_graph(case_name);
  tb_rel_t driver, list;
  int      ids[$];
  int      bad[$];
  int      first[$];
  int      second[$];
  longint  fault_line[$];
  int      streaming;
  bit      as_packed = shape == "dup_packed" || shape == "far_packed";
  bit      far = shape == "far" || shape == "far_packed";
  int      key = shape == "dup" && BLOCK_IDS == 4 ? 24 : 0;
  int      target;
  int      line_a = far ? 4 : 1;
  int      line_b = far ? 8 : 2;
  int      line_fault = shape == "first" && BLOCK_IDS == 16 ? line_a : line_b;
  case (shape)
    "dup":        target = BLOCK_IDS == 4 ? 34 : 37;
    "dup_packed": target = 150;
    "far":        target = 100;
    "far_packed": target = 600;
    default:      target = 37;
  endcase
  setup_rings();

  plan_triangle(edges, 1'b1);
  streaming = query_new(0, 3, 1, .ring_log2(4));
  queries[streaming].consume = CONSUME_SLOW;

  for (int form = 0; form < 3; form++) begin
    stage_list(0, '{key, target});
    driver = store_relation(1, 1'b1, FORMAT_PLAIN);
    if (as_packed) begin
      list = packed_lines_relation(64);
      for (int l = 0; l < 64; l++)
        pair_full_line(list.nbr_base + 64 * l,
                       shape == "dup_packed" && l == 2 ? 127 : far && l >= 6 ? 64 * l - 200 : 64 * l);
    end else begin
      for (int p = 0; p < (far ? 256 : 128); p++) tg_rel_edge(0, pair_key(shape, p));
      list = store_relation(1, 1'b0, FORMAT_PLAIN);
    end
    if (list.nbr_base % 64 != 0) fail("list of key 0 does not start on a line");
    plan_clear();
    plan_rel[0] = driver;
    plan_rel[1] = list;
    plan_atom(1, 0, 0);
    plan_atom(1, 1, 0);
    bad.push_back(query_new(form, 2, 2, .ring_log2(4)));
    first.push_back(pair_watch(list.nbr_base + 64 * line_a));
    second.push_back(pair_watch(list.nbr_base + 64 * line_b));
    fault_line.push_back(list.nbr_base + 64 * line_fault);
  end

  void'(ids_of(0, query_count - 1, ids));
  run_queries(ids, 2 * budget_base);

  if (tg_ref_status(queries[streaming].handle) != ST_OK)
    fail("the streaming query does not end OK in the model");
  foreach (bad[i]) begin
    int     q = bad[i];
    longint wanted = tg_ref_err_addr(queries[q].handle);
    if (tg_ref_status(queries[q].handle) != ST_LIST_ORDER || wanted != fault_line[i])
      fail($sformatf("query %0d: the model gives status %0d at 0x%012x, the case needs LIST_ORDER at 0x%012x",
                     q, tg_ref_status(queries[q].handle), wanted, fault_line[i]));
    pair_check_reads(q, first[i], second[i]);
    $display("query %0d: err_addr 0x%012x, model 0x%012x", q, record_field(q, 'h20), wanted);
    if (queries[q].done && queries[q].status == ST_LIST_ORDER && record_field(q, 'h20) != wanted)
      fail($sformatf("query %0d: LIST_ORDER at 0x%012x, the model gives line 0x%012x", q,
                     record_field(q, 'h20), wanted));
  end
endtask

// ==========================================================================
// Test selection
// ==========================================================================
function automatic bit pair_test(string test);
  return test == "pair_dup" || test == "pair_dup_packed" || test == "pair_far" ||
         test == "pair_far_packed" || test == "pair_first";
endfunction

task automatic run_pair_test(string test);
  if (pair_test(test)) test_pair(test.substr(5, test.len() - 1));
  else fail($sformatf("unknown pair test %s", test));
endtask
