// ============================================================================
// tb_cache.sv : Adjacency cache testbench
// ============================================================================

module tb_cache;
  import tg_pkg::*;

  localparam int SET_W = $clog2(CACHE_SETS);
  localparam int TAGS = 1 << LANE_TAG_W;
  localparam int LAT = 140;
  localparam int HIT_LATENCY = 6;
  localparam longint LIMIT = 3_000_000;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  typedef struct {
    bit         busy;
    bit         sent;
    bit         errseen;
    line_addr_t line;
    longint     sent_at;
  } slot_t;

  typedef struct {
    line_addr_t line;
    longint     due;
  } delayed_t;

  typedef struct {
    logic [BANK_W-1:0] bank;
    logic [MSHR_W-1:0] mshr;
    line_addr_t        line;
    longint            due;
    bit                err;
  } pending_t;

  // ==========================================================================
  // Clock, reset and the cache
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   rst_next = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    rst_n <= rst_next;
    cycle <= cycle + 1;
    if (cycle > LIMIT) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  tg_line_if line[LANES] ();
  tg_fill_if fill ();
  tg_csr_if csr ();

  tg_cache dut (
      .clk  (clk),
      .rst_n(rst_n),
      .line (line),
      .fill (fill.cache),
      .csr  (csr.cache)
  );

  // ==========================================================================
  // Memory image and settings
  // ==========================================================================
  int epoch = 0;

  function automatic logic [LINE_W-1:0] line_data(line_addr_t addr, int image);
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LINE_IDS; i++) begin
      data[i*KEY_W+:KEY_W] = addr[31:0] * 32'h9E37_79B1 ^ 32'(i) * 32'h85EB_CA77
          ^ 32'(image) * 32'hC2B2_AE3D ^ 32'(addr[LINE_ADDR_W-1:32]);
    end
    return data;
  endfunction

  // The bank is every nibble of the line address folded by XOR, so the low
  // nibble is chosen to land the line in the wanted bank
  function automatic int bank_of(line_addr_t addr);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int i = 0; i < LINE_ADDR_W; i++) bank[i%BANK_W] ^= addr[i];
    return int'(bank);
  endfunction

  function automatic line_addr_t make_line(int bank, int set, int tag);
    line_addr_t addr;
    addr = line_addr_t'((longint'(tag) << (BANK_W + SET_W)) | (longint'(set % CACHE_SETS) << BANK_W));
    return addr | line_addr_t'(bank_of(addr) ^ bank);
  endfunction

  int         issue_rate = 100;
  int         retry_min = 8;
  int         retry_max = 40;
  int         lat_min = LAT;
  int         lat_max = LAT;
  int         miss_ready_rate = 100;
  int         fill_rate = 100;
  int         err_rate = 0;
  int         fills_per_cycle = READ_PORTS;
  bit         err_lines                    [line_addr_t];

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  slot_t      slots                        [      LANES] [TAGS];
  line_addr_t lane_q                       [      LANES] [   $];
  delayed_t   retry_q                      [      LANES] [   $];

  int         miss_count                   [line_addr_t];
  int         ok_count                     [line_addr_t];
  int         retry_count                  [line_addr_t];
  int         memerr_count                 [line_addr_t];
  longint     error_fill_at                [line_addr_t];
  int         bank_fills                   [CACHE_BANKS];
  int         bank_early_retries           [CACHE_BANKS];
  int         responses = 0;
  int         ok_total = 0;
  int         last_latency = 0;
  int         retry_total = 0;
  int         memerr_total = 0;

  // Measurement
  typedef struct {
    longint cycle;
    int     bank;
  } event_t;

  event_t miss_log        [          $];
  event_t fill_log        [          $];
  bit     timed_lines     [line_addr_t];
  longint timed_sum = 0;
  int     timed_count = 0;
  int     timed_max = 0;

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  function automatic int busy_slots();
    int n = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < TAGS; t++) begin
        n += int'(slots[l][t].busy);
      end
      n += lane_q[l].size() + retry_q[l].size();
    end
    return n;
  endfunction

  task automatic clear_lanes();
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < TAGS; t++) begin
        slots[l][t] = '{busy: 0, sent: 0, errseen: 0, line: '0, sent_at: 0};
      end
      lane_q[l].delete();
      retry_q[l].delete();
    end
  endtask

  task automatic check_response(int l, line_rsp_t rsp);
    slot_t s;
    s = slots[l][rsp.tag];
    responses++;
    if (!s.busy || !s.sent) begin
      fail($sformatf("lane %0d: response for tag %0d with no request", l, rsp.tag));
      return;
    end
    case (rsp.status)
      RSP_OK: begin
        if (rsp.data !== line_data(s.line, epoch)) begin
          fail($sformatf("lane %0d tag %0d: wrong data for line %h", l, rsp.tag, s.line));
        end
        ok_total++;
        last_latency = int'(cycle - s.sent_at);
        if (timed_lines.exists(s.line)) begin
          timed_sum += last_latency;
          timed_count++;
          if (last_latency > timed_max) timed_max = last_latency;
        end
        ok_count[s.line] = ok_count.exists(s.line) ? ok_count[s.line] + 1 : 1;
      end
      RSP_RETRY: begin
        retry_total++;
        retry_count[s.line] = retry_count.exists(s.line) ? retry_count[s.line] + 1 : 1;
        if (bank_fills[bank_of(s.line)] == 0) begin
          bank_early_retries[bank_of(s.line)]++;
        end
        retry_q[l].push_back('{line: s.line, due: cycle + $urandom_range(retry_max, retry_min)});
      end
      RSP_MEMERR: begin
        // A request taken at the edge that also takes the error fill still
        // joins the fill's MSHR, and the two agents see that edge in either
        // order, so it counts as waiting on the fill.
        if (!s.errseen && !(error_fill_at.exists(s.line) && error_fill_at[s.line] == s.sent_at))
        begin
          fail(
              $sformatf(
              "lane %0d tag %0d: memory error for line %h without an error fill", l, rsp.tag, s.line
              ));
        end
        memerr_total++;
        memerr_count[s.line] = memerr_count.exists(s.line) ? memerr_count[s.line] + 1 : 1;
      end
      default: fail($sformatf("lane %0d: unknown status", l));
    endcase
    slots[l][rsp.tag] = '{busy: 0, sent: 0, errseen: 0, line: '0, sent_at: 0};
  endtask

  // ==========================================================================
  // Lane agents
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic      valid_q = 1'b0;
    line_req_t req_q;
    assign line[l].req_valid = valid_q;
    assign line[l].req       = req_q;

    always @(posedge clk) begin
      if (rst_n && line[l].rsp_valid) begin
        check_response(l, line[l].rsp);
      end
    end

    always @(posedge clk) begin
      if (!rst_next) begin
        valid_q <= 1'b0;
      end else begin
        if (valid_q && line[l].req_ready) begin
          slots[l][req_q.tag].sent = 1'b1;
          slots[l][req_q.tag].sent_at = cycle;
        end
        while (retry_q[l].size() > 0 && retry_q[l][0].due <= cycle) begin
          lane_q[l].push_back(retry_q[l].pop_front().line);
        end
        if (!valid_q || line[l].req_ready) begin
          int tag;
          tag = -1;
          if (lane_q[l].size() > 0 && $urandom_range(99) < issue_rate) begin
            int start;
            start = $urandom_range(TAGS - 1);
            for (int k = 0; k < TAGS; k++) begin
              if (tag < 0 && !slots[l][(start+k)%TAGS].busy) begin
                tag = (start + k) % TAGS;
              end
            end
          end
          if (tag >= 0) begin
            line_addr_t next;
            next = lane_q[l].pop_front();
            slots[l][tag] = '{busy: 1, sent: 0, errseen: 0, line: next, sent_at: 0};
            req_q.line  <= next;
            req_q.query <= QID_W'($urandom);
            req_q.tag   <= LANE_TAG_W'(tag);
            valid_q     <= 1'b1;
          end else begin
            valid_q <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory agent
  // ==========================================================================
  pending_t                    pending           [         $];
  logic       [READ_PORTS-1:0] miss_ready_q = '0;
  logic       [READ_PORTS-1:0] fill_valid_q = '0;
  fill_t      [READ_PORTS-1:0] fill_q;
  line_addr_t                  fill_line         [READ_PORTS];

  assign fill.miss_ready = miss_ready_q;
  assign fill.fill_valid = fill_valid_q;
  assign fill.fill       = fill_q;

  always @(posedge clk) begin
    if (!rst_next) begin
      miss_ready_q <= '0;
      fill_valid_q <= '0;
      pending.delete();
    end else begin
      logic [READ_PORTS-1:0] busy;
      int                    started;
      busy = fill_valid_q;

      // Misses in
      for (int c = 0; c < READ_PORTS; c++) begin
        if (fill.miss_valid[c] && miss_ready_q[c]) begin
          miss_t m;
          m = fill.miss[c];
          miss_count[m.line] = miss_count.exists(m.line) ? miss_count[m.line] + 1 : 1;
          miss_log.push_back('{cycle: cycle, bank: int'(m.bank)});
          pending.push_back('{bank: m.bank, mshr: m.mshr, line: m.line,
                            due: cycle + $urandom_range(lat_max, lat_min),
                            err: err_lines.exists(m.line) || $urandom_range(99) < err_rate});
        end
        miss_ready_q[c] <= $urandom_range(99) < miss_ready_rate;
      end

      // Fills out, held until taken
      for (int c = 0; c < READ_PORTS; c++) begin
        if (fill_valid_q[c] && fill.fill_ready[c]) begin
          busy[c] = 1'b0;
          bank_fills[fill_q[c].bank]++;
          fill_log.push_back('{cycle: cycle, bank: int'(fill_q[c].bank)});
          if (fill_q[c].err) begin
            error_fill_at[fill_line[c]] = cycle;
            for (int l = 0; l < LANES; l++) begin
              for (int t = 0; t < TAGS; t++) begin
                if (slots[l][t].busy && slots[l][t].sent && slots[l][t].line == fill_line[c]) begin
                  slots[l][t].errseen = 1'b1;
                end
              end
            end
          end
        end
      end
      started = 0;
      for (int c = 0; c < READ_PORTS; c++) begin
        if (!busy[c] && started < fills_per_cycle && $urandom_range(99) < fill_rate) begin
          int pick;
          int seen;
          pick = -1;
          seen = 0;
          foreach (pending[i]) begin
            if (pending[i].due <= cycle) begin
              seen++;
              if ($urandom_range(seen - 1) == 0) pick = i;
            end
          end
          if (pick >= 0) begin
            fill_q[c].bank <= pending[pick].bank;
            fill_q[c].mshr <= pending[pick].mshr;
            fill_q[c].err  <= pending[pick].err;
            fill_q[c].data <= pending[pick].err ? '0 : line_data(pending[pick].line, epoch);
            fill_line[c] = pending[pick].line;
            busy[c] = 1'b1;
            started++;
            pending.delete(pick);
          end
        end
      end
      fill_valid_q <= busy;
    end
  end

  // ==========================================================================
  // Sequencing tasks
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet(string phase);
    longint start;
    start = cycle;
    while (busy_slots() != 0 || pending.size() != 0 || fill_valid_q != '0 || fill.miss_valid != '0) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: traffic did not drain, %0d requests open", phase, busy_slots()));
        return;
      end
    end
    wait_cycles(4);
  endtask

  task automatic wait_miss(line_addr_t addr, int count);
    longint start;
    start = cycle;
    while (!miss_count.exists(
        addr
    ) || miss_count[addr] < count) begin
      @(posedge clk);
      if (cycle - start > 10_000) begin
        fail($sformatf("no miss for line %h", addr));
        return;
      end
    end
  endtask

  function automatic int get(ref int counts[line_addr_t], input line_addr_t addr);
    return counts.exists(addr) ? counts[addr] : 0;
  endfunction

  task automatic expect_count(string what, int actual, int expected);
    if (actual != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
    end
  endtask

  // Reset is changed between edges. The lanes are cleared once the last
  // response earlier reset has been checked.
  task automatic reset_for(int n);
    @(negedge clk);
    rst_next = 1'b0;
    wait_cycles(2);
    clear_lanes();
    wait_cycles(n);
    @(negedge clk);
    rst_next = 1'b1;
  endtask

  task automatic directed_settings();
    issue_rate      = 100;
    lat_min         = LAT;
    lat_max         = LAT;
    miss_ready_rate = 100;
    fill_rate       = 100;
    err_rate        = 0;
    retry_min       = 8;
    retry_max       = 40;
    fills_per_cycle = READ_PORTS;
  endtask

  // ==========================================================================
  // Reference replacement for one set
  // ==========================================================================
  line_addr_t ref_tag  [  CACHE_WAYS];
  bit         ref_valid[  CACHE_WAYS];
  bit         ref_tree [CACHE_WAYS-1];

  function automatic bit ref_access(line_addr_t addr);
    int way;
    int node;
    bit hit;
    way = -1;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (ref_valid[w] && ref_tag[w] == addr) way = w;
    end
    hit = way >= 0;
    if (!hit) begin
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (!ref_valid[w]) way = w;
      end
      if (way < 0) begin
        node = 0;
        way  = 0;
        for (int level = 0; level < WAY_W; level++) begin
          way  = 2 * way + int'(ref_tree[node]);
          node = 2 * node + 1 + int'(ref_tree[node]);
        end
      end
      ref_valid[way] = 1'b1;
      ref_tag[way]   = addr;
    end
    node = 0;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      ref_tree[node] = !way[level];
      node = 2 * node + 1 + way[level];
    end
    return hit;
  endfunction

  // ==========================================================================
  // Directed phases
  // ==========================================================================
  task automatic phase_merge();
    line_addr_t a;
    line_addr_t b;
    a = make_line(1, 6, 400);
    b = make_line(1, 7, 401);
    retry_min = 400;
    retry_max = 400;
    for (int i = 0; i < MSHR_WAITERS; i++) lane_q[i%LANES].push_back(a);
    wait_quiet("merge");
    expect_count("merge: misses for one line", get(miss_count, a), 1);
    expect_count("merge: answers", get(ok_count, a), MSHR_WAITERS);

    bank_fills[1] = 0;
    bank_early_retries[1] = 0;
    for (int i = 0; i <= MSHR_WAITERS; i++) lane_q[i%LANES].push_back(b);
    wait_quiet("merge full");
    expect_count("merge full: retries while pending", bank_early_retries[1], 1);
    expect_count("merge full: misses", get(miss_count, b), 1);
    expect_count("merge full: answers", get(ok_count, b), MSHR_WAITERS + 1);
    directed_settings();
  endtask

  task automatic phase_mshr_full();
    retry_min = 400;
    retry_max = 400;
    bank_fills[2] = 0;
    bank_early_retries[2] = 0;
    for (int i = 0; i <= CACHE_MSHRS; i++) lane_q[i%LANES].push_back(make_line(2, i, 500 + i));
    wait_quiet("mshr full");
    expect_count("mshr full: retries while every MSHR is pending", bank_early_retries[2], 1);
    for (int i = 0; i <= CACHE_MSHRS; i++) begin
      expect_count($sformatf("mshr full: answers for line %0d", i), get(
                   ok_count, make_line(2, i, 500 + i)), 1);
    end
    directed_settings();
  endtask

  task automatic phase_eviction();
    line_addr_t lines[CACHE_WAYS+1];
    int order[$];
    for (int w = 0; w < CACHE_WAYS; w++) ref_valid[w] = 1'b0;
    for (int n = 0; n < CACHE_WAYS - 1; n++) ref_tree[n] = 1'b0;
    for (int i = 0; i <= CACHE_WAYS; i++) lines[i] = make_line(3, 1, 600 + i);
    for (int i = 0; i <= CACHE_WAYS; i++) order.push_back(i);
    for (int i = 0; i <= CACHE_WAYS; i++) order.push_back(i);
    order = {order, 4, 0, 8, 2, 2, 7, 1, 5, 3, 6, 0, 8};
    foreach (order[k]) begin
      line_addr_t addr;
      int earlier;
      bit hit;
      addr   = lines[order[k]];
      earlier = get(miss_count, addr);
      hit    = ref_access(addr);
      lane_q[k%LANES].push_back(addr);
      wait_quiet("eviction");
      expect_count($sformatf("eviction: misses at access %0d", k), get(miss_count, addr) - earlier,
                   hit ? 0 : 1);
    end
  endtask

  // Two lookups of one missing line in consecutive bank slots
  task automatic phase_same_slot();
    line_addr_t c;
    c = make_line(7, 2, 700);
    if (LANES > 1) begin
      lane_q[0].push_back(c);
      lane_q[1].push_back(c);
    end else begin
      lane_q[0].push_back(c);
      lane_q[0].push_back(c);
    end
    wait_quiet("same slot");
    expect_count("same slot: misses", get(miss_count, c), 1);
    expect_count("same slot: answers", get(ok_count, c), 2);
  endtask

  // A lookup of a line in the slots around its own fill
  task automatic phase_lookup_meets_fill();
    for (int k = 0; k < 14; k++) begin
      line_addr_t d;
      d = make_line(4, 2, 800 + k);
      lane_q[0].push_back(d);
      wait_miss(d, 1);
      wait_cycles(LAT - 8 + k);
      lane_q[LANES-1].push_back(d);
      wait_quiet("lookup meets fill");
      expect_count($sformatf("lookup meets fill %0d: misses", k), get(miss_count, d), 1);
      expect_count($sformatf("lookup meets fill %0d: answers", k), get(ok_count, d), 2);
    end
  endtask

  // Hits on every way of a set in the slots around a fill that evicts one
  task automatic phase_hit_meets_eviction();
    line_addr_t resident[$];
    for (int i = 0; i < CACHE_WAYS; i++) begin
      resident.push_back(make_line(5, 3, 900 + i));
      lane_q[i%LANES].push_back(resident[i]);
    end
    wait_quiet("hit meets eviction fill");
    for (int k = 0; k < 12; k++) begin
      line_addr_t n;
      n = make_line(5, 3, 950 + k);
      lane_q[0].push_back(n);
      wait_miss(n, 1);
      wait_cycles(LAT - 8 + k);
      for (int i = 0; i < CACHE_WAYS; i++) lane_q[i%LANES].push_back(resident[resident.size()-1-i]);
      wait_quiet("hit meets eviction");
      resident.push_back(n);
    end
  endtask

  // Many waiters answered at once toward one lane
  task automatic phase_response_burst();
    int total;
    int sent;
    bit used  [CACHE_BANKS];
    total = CACHE_BANKS * MSHR_WAITERS;
    if (total > LANES * TAGS) total = LANES * TAGS;
    sent = 0;
    for (int w = 0; w < MSHR_WAITERS; w++) begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (sent < total) begin
          lane_q[sent/TAGS].push_back(make_line(b, 5, 1000 + b));
          used[b] = 1'b1;
          sent++;
        end
      end
    end
    wait_quiet("response burst");
    for (int b = 0; b < CACHE_BANKS; b++) begin
      if (used[b]) begin
        expect_count($sformatf("response burst: misses in bank %0d", b), get(
                     miss_count, make_line(b, 5, 1000 + b)), 1);
      end
    end
  endtask

  // An error fill frees an MSHR that the next lookup of another line takes,
  // while a lookup of the failed line follows one slot behind
  task automatic phase_error_then_reuse();
    line_addr_t f0;
    line_addr_t f1;
    f0 = make_line(6, 4, 1100);
    f1 = make_line(6, 5, 1101);
    err_lines[f0] = 1'b1;
    lane_q[0].push_back(f0);
    wait_quiet("error fill");
    expect_count("error fill: memory error answers", get(memerr_count, f0), 1);
    err_lines.delete(f0);
    if (LANES > 1) begin
      lane_q[0].push_back(f1);
      lane_q[1].push_back(f0);
    end else begin
      lane_q[0].push_back(f1);
      lane_q[0].push_back(f0);
    end
    wait_quiet("reuse after error");
    expect_count("reuse after error: misses for the failed line", get(miss_count, f0), 2);
    expect_count("reuse after error: misses for the other line", get(miss_count, f1), 1);
    expect_count("reuse after error: answers for the failed line", get(ok_count, f0), 1);
    expect_count("reuse after error: answers for the other line", get(ok_count, f1), 1);
  endtask

  task automatic phase_invalidate();
    line_addr_t kept[$];
    int earlier[$];
    kept = {make_line(1, 6, 400), make_line(7, 2, 700), make_line(3, 1, 608)};
    foreach (kept[i]) begin
      lane_q[0].push_back(kept[i]);
    end
    wait_quiet("earlier invalidate");
    foreach (kept[i]) earlier.push_back(get(miss_count, kept[i]));

    @(posedge clk);
    csr.invalidate <= 1'b1;
    epoch++;
    lane_q[0].push_back(kept[0]);
    @(posedge clk);
    csr.invalidate <= 1'b0;
    @(posedge clk);
    if (!csr.invalidate_busy) fail("invalidate: busy not raised");
    while (csr.invalidate_busy) @(posedge clk);
    wait_quiet("after invalidate");
    foreach (kept[i]) begin
      lane_q[0].push_back(kept[i]);
    end
    wait_quiet("reread after invalidate");
    expect_count("invalidate: misses for the waiting line", get(miss_count, kept[0]) - earlier[0],
                 1);
    for (int i = 1; i < kept.size(); i++) begin
      expect_count($sformatf("invalidate: misses for line %0d", i), get(miss_count, kept[i]
                   ) - earlier[i], 1);
    end
  endtask

  // ==========================================================================
  // Fill timing and measurements
  // ==========================================================================
  // Waits until n misses are held by the memory agent and all are due
  task automatic wait_due(string phase, int n);
    longint start;
    bit     due;
    start = cycle;
    forever begin
      due = pending.size() == n;
      foreach (pending[i]) due &= pending[i].due <= cycle;
      if (due) break;
      @(posedge clk);
      if (cycle - start > 20_000) begin
        fail($sformatf("%s: %0d of %0d misses held", phase, pending.size(), n));
        return;
      end
    end
  endtask

  // Events after the first held cycles over the cycles after them, so that a
  // burst held back in the channel registers does not count. A fill channel
  // holds one fill at its port and a miss channel two, in its skid buffer.
  function automatic real per_cycle(ref event_t log[$], input int held);
    int first;
    first = 0;
    foreach (log[i]) first += int'(log[i].cycle < log[0].cycle + held);
    if (log.size() <= first) return 0.0;
    return real'(log.size() - first) / real'(log[$].cycle - log[0].cycle - held + 1);
  endfunction

  // Two fills of one set taken by the bank back to back, first from two
  // channels in one cycle, then from consecutive cycles. Six ways are valid,
  // so both fills read a word that holds other tags.
  task automatic phase_fill_pair();
    for (int round = 0; round < 2; round++) begin
      line_addr_t resident[$];
      line_addr_t pair    [2];
      int         earlier [$];
      for (int i = 0; i < CACHE_WAYS - 2; i++) begin
        resident.push_back(make_line(9, 6 + round, 1200 + 20 * round + i));
        lane_q[i%LANES].push_back(resident[i]);
      end
      wait_quiet("fill pair residents");
      pair[0]   = make_line(9, 6 + round, 1210 + 20 * round);
      pair[1]   = make_line(9, 6 + round, 1211 + 20 * round);
      fill_rate = 0;
      lane_q[0].push_back(pair[0]);
      lane_q[LANES-1].push_back(pair[1]);
      wait_due("fill pair", 2);
      fills_per_cycle = (round == 0) ? READ_PORTS : 1;
      fill_log.delete();
      fill_rate = 100;
      wait_quiet("fill pair");
      if (fill_log.size() == 2 && round == 1 && fill_log[1].cycle - fill_log[0].cycle != 1) begin
        fail($sformatf(
             "fill pair: fills taken %0d cycles apart", fill_log[1].cycle - fill_log[0].cycle));
      end
      resident = {resident, pair[0], pair[1]};
      foreach (resident[i]) begin
        earlier.push_back(get(miss_count, resident[i]));
        lane_q[i%LANES].push_back(resident[i]);
      end
      wait_quiet("fill pair reread");
      foreach (resident[i]) begin
        expect_count($sformatf("fill pair %0d: misses on reread of way line %0d", round, i), get(
                     miss_count, resident[i]) - earlier[i], 0);
      end
      directed_settings();
    end
  endtask

  // Misses held back, then released at once: spread over every bank, then
  // from the four banks of one channel group. The group must be served in
  // turn, one bank after another. The channel skid buffers can hold all of
  // one bank's misses during the hold, so the turns are checked while at
  // least three banks of the group still wait.
  task automatic phase_miss_rate();
    int  per_bank;
    int  sent        [CACHE_BANKS];
    int  active;
    int  group_banks;
    real rate;
    per_bank    = 8;
    group_banks = CACHE_BANKS / READ_PORTS;
    for (int part = 0; part < 2; part++) begin
      int banks;
      int total;
      banks = (part == 0) ? CACHE_BANKS : group_banks;
      total = banks * per_bank;
      if (total > LANES * TAGS) total = LANES * TAGS;
      miss_ready_rate = 0;
      for (int k = 0; k < total; k++) begin
        int b;
        b = (part == 0) ? k % CACHE_BANKS : READ_PORTS * (k % group_banks) + 1;
        lane_q[k%LANES].push_back(make_line(b, 8 + k / banks, 1300 + 100 * part + k / banks));
      end
      wait_cycles(40 + 2 * total / LANES);
      miss_log.delete();
      miss_ready_rate = 100;
      wait_quiet("miss rate");
      rate = per_cycle(miss_log, 2);
      $display("measure: misses per cycle, %0s: %.2f (%0d misses in %0d cycles)",
               part == 0 ? "every bank" : "one channel group", rate, miss_log.size(),
               miss_log.size() > 0 ? miss_log[$].cycle - miss_log[0].cycle + 1 : 0);
      if (part == 1) begin
        if (rate > 1.0) fail($sformatf("miss rate: one group sent %.2f misses per cycle", rate));
        for (int b = 0; b < CACHE_BANKS; b++) sent[b] = 0;
        active = group_banks;
        // The first two cycles drain the held channel buffers several misses
        // at a time, in no set order, so neither side of a pair may lie there.
        foreach (miss_log[i]) begin
          if (i > 0 && active >= group_banks - 1 && miss_log[i-1].cycle > miss_log[0].cycle + 1
              && miss_log[i].bank == miss_log[i-1].bank) begin
            fail($sformatf(
                 "channel fairness: bank %0d sent twice in a row while %0d banks waited",
                 miss_log[i].bank,
                 active
                 ));
          end
          sent[miss_log[i].bank]++;
          if (sent[miss_log[i].bank] == per_bank) active--;
        end
      end
      directed_settings();
    end
  endtask

  // Every bank holds misses that come back together, while the lanes keep
  // reading lines that hit in the same banks
  task automatic phase_fill_rate();
    line_addr_t warm  [$];
    int         total;
    real        rate;
    total = CACHE_BANKS * 8;
    if (total > LANES * TAGS / 2) total = LANES * TAGS / 2;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      warm.push_back(make_line(b, 12, 1500));
      lane_q[b%LANES].push_back(warm[b]);
    end
    wait_quiet("fill rate warm");
    fill_rate = 0;
    for (int k = 0; k < total; k++) begin
      lane_q[k%LANES].push_back(make_line(k % CACHE_BANKS, 13 + k / CACHE_BANKS, 1501));
    end
    wait_due("fill rate", total);
    fill_log.delete();
    foreach (warm[i]) timed_lines[warm[i]] = 1'b1;
    timed_sum   = 0;
    timed_count = 0;
    timed_max   = 0;
    fill_rate   = 100;
    while (pending.size() != 0 || fill_valid_q != '0) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_q[l].size() < 2) lane_q[l].push_back(warm[$urandom_range(CACHE_BANKS-1)]);
      end
      @(posedge clk);
    end
    timed_lines.delete();
    wait_quiet("fill rate");
    rate = per_cycle(fill_log, 1);
    $display("measure: fills per cycle, every bank: %.2f (%0d fills in %0d cycles)", rate,
             fill_log.size(), fill_log.size() > 0 ? fill_log[$].cycle - fill_log[0].cycle + 1 : 0);
    $display("measure: hit latency under fills: mean %.1f, max %0d cycles over %0d hits",
             timed_count > 0 ? real'(timed_sum) / timed_count : 0.0, timed_max, timed_count);
    directed_settings();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic random_traffic(int per_lane, bit with_reset);
    int reset_at;
    issue_rate      = 70;
    lat_min         = 120;
    lat_max         = 200;
    miss_ready_rate = 80;
    fill_rate       = 70;
    err_rate        = 3;
    retry_min       = 8;
    retry_max       = 60;
    reset_at        = with_reset ? $urandom_range(per_lane * 3 / 4, per_lane / 4) : -1;
    for (int n = 0; n < per_lane; n++) begin
      if (n == reset_at) begin
        wait_cycles($urandom_range(40, 1));
        reset_for($urandom_range(8, 2));
        lane_q[0].push_back(make_line(0, 0, 1));
      end
      for (int l = 0; l < LANES; l++) begin
        lane_q[l].push_back(
            make_line($urandom_range(CACHE_BANKS - 1), $urandom_range(3), $urandom_range(11)));
      end
      while (lane_q[0].size() > 8) @(posedge clk);
    end
    wait_quiet("random");
    directed_settings();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int per_lane;
    if (!$value$plusargs("PER_LANE=%d", per_lane)) per_lane = 1500;
    csr.invalidate = 1'b0;
    clear_lanes();
    directed_settings();

    // First request in the first cycle after reset
    lane_q[0].push_back(make_line(0, 0, 0));
    wait_cycles(5);
    @(negedge clk);
    rst_next = 1'b1;
    wait_quiet("first after reset");
    expect_count("first after reset: answers", get(ok_count, make_line(0, 0, 0)), 1);

    // Hit latency from the request handshake to the response
    lane_q[0].push_back(make_line(0, 0, 0));
    wait_quiet("hit latency");
    $display("hit latency %0d cycles", last_latency);
    expect_count("hit latency", last_latency, HIT_LATENCY);

    phase_merge();
    phase_mshr_full();
    phase_eviction();
    phase_same_slot();
    phase_lookup_meets_fill();
    phase_hit_meets_eviction();
    phase_response_burst();
    phase_error_then_reuse();
    phase_invalidate();
    phase_fill_pair();
    phase_miss_rate();
    phase_fill_rate();
    random_traffic(per_lane, 1'b1);

    $display("responses %0d (ok %0d, retry %0d, memory error %0d), misses %0d, cycles %0d",
             responses, ok_total, retry_total, memerr_total, miss_count.sum(), cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
