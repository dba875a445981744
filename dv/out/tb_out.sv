// ============================================================================
// tb_out.sv : Output unit testbench
// ============================================================================

module tb_out;
  import tg_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int WIN_SHARE = WINDOW_WORDS * 3 / 4;
  localparam logic [ADDR_W-1:0] RING_BASE[QUERIES] = '{
      48'h1000_0000,
      48'h2000_0000,
      48'h3000_0000,
      48'h4000_0000
  };

  typedef logic [LEVELS*KEY_W-1:0] tuple_key_t;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tg_plan_if plan ();
  tg_ctl_if ctl ();
  tg_result_if result[LANES] ();
  tg_finish_if finish ();
  tg_flush_if flush ();
  tg_csr_if csr ();
  tg_err_if err ();

  logic [   QUERIES-1:0] stalled;
  logic [   QUERIES-1:0] quiet;
  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic                  wready;
  logic [    LINE_W-1:0] wdata;
  logic [LINE_BYTES-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  // The dispatcher's bound input is checked in the dispatcher's own tests
  // verilator lint_off UNUSEDSIGNAL
  logic [QUERIES-1:0][CHUNK_W-1:0] root_base;
  // verilator lint_on UNUSEDSIGNAL

  tg_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .plan         (plan.unit),
      .ctl          (ctl.unit),
      .result       (result),
      .finish       (finish.out),
      .flush        (flush.out),
      .csr          (csr.out),
      .err          (err.src),
      .stalled      (stalled),
      .quiet        (quiet),
      .root_base    (root_base),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  int                    errors;
  int                    cycle;
  int                    nvars_of      [QUERIES];
  int                    log2_of       [QUERIES];
  int                    expected      [QUERIES] [tuple_key_t];
  int                    sent_tuples   [QUERIES];
  logic    [COUNT_W-1:0] count_sum     [QUERIES];
  int                    chunks_sent   [QUERIES];
  int                    finishes      [QUERIES];
  int                    credits       [  LANES] [    QUERIES];
  result_t               lane_queue    [  LANES] [    QUERIES] [$];
  bit                    host_run      [QUERIES];
  bit                    host_ready    [QUERIES];
  int                    host_delay;
  int                    aw_pct;
  int                    w_pct;
  int                    b_pct;
  int                    send_pct;
  logic    [       31:0] cons          [QUERIES];
  byte                   stream        [QUERIES] [          $];
  int                    partial_lines [QUERIES];
  int                    err_events;
  logic    [ ADDR_W-1:0] err_line_addr;
  logic    [ ADDR_W-1:0] bad_addr;
  bit                    bad_armed;
  int                    splits_sent   [  LANES];
  int                    splits_queued [  LANES];
  int                    acks          [  LANES];
  int                    limit_events  [QUERIES];
  int                    groups_freed  [QUERIES];
  bit                    kill_on_limit;

  // ==========================================================================
  // Ordered lane contexts
  // ==========================================================================
  // Each chunk of an ordered query is a context of one lane with its list of
  // entries. A root chunk runs once the dispatcher model has appended it, a
  // split chunk once its donor's registration has been acknowledged. An
  // entry goes on a result credit when its chunk is the broadcast head, and
  // on a window grant otherwise. A context without either asks for a grant,
  // one request outstanding per lane and query, and after a refusal asks
  // again only once its chunk is broadcast as admitted or becomes the head.
  localparam int OCTX = 8192;

  bit                      oc_run      [OCTX];
  int                      oc_lane     [OCTX];
  int                      oc_query    [OCTX];
  logic    [CHUNK_W-1:0]   oc_chunk    [OCTX];
  int                      oc_ack_lane [OCTX];
  int                      oc_ack_need [OCTX];
  result_t                 oc_entries  [OCTX][$];
  int                      oc_children [OCTX][$];
  bit                      oc_grant    [OCTX];
  bit                      oc_refused  [OCTX];
  bit                      oc_asking   [OCTX];
  bit                      oc_hold     [OCTX];
  bit                      oc_hold_finish[OCTX];
  int                      root_ctx    [QUERIES][$];
  int                      append_gap;
  int                      append_next [QUERIES];
  int                      oc_count;
  int                      lane_ctx    [LANES][$];
  int                      root_pending[QUERIES][$];
  logic [QUERIES-1:0]      head_valid_seen [LANES];
  logic [QUERIES-1:0][CHUNK_W-1:0] head_chunk_seen[LANES];
  tuple_key_t              exp_order   [QUERIES][$];
  int                      window_sends;

  // Window requests of each lane
  int                      ask_ctx     [LANES][QUERIES];
  bit                      ask_race    [LANES][QUERIES];
  bit                      ask_cool    [LANES][QUERIES];
  int                      slot_ctx    [LANES][CTX_PER_LANE];
  logic [LANES-1:0]        req_valid;
  logic [LANES-1:0][QID_W-1:0]   req_query;
  logic [LANES-1:0][CHUNK_W-1:0] req_chunk;
  logic [LANES-1:0][CTX_W-1:0]   req_context;

  // Horizon model: the cycle at which each chunk was broadcast as admitted
  int                      admit_cycle [QUERIES][logic [CHUNK_W-1:0]];
  int                      requests;
  int                      grants;
  int                      refusals;
  int                      broadcasts;

  function automatic bit ctx_ready(int c);
    return oc_run[c] && acks[oc_ack_lane[c]] >= oc_ack_need[c] && oc_entries[c].size() != 0;
  endfunction

  function automatic bit ctx_head(int l, int c);
    int q;
    q = oc_query[c];
    return head_valid_seen[l][q] && head_chunk_seen[l][q] == oc_chunk[c];
  endfunction

  function automatic bit ctx_live(int l, int c);
    for (int i = 0; i < lane_ctx[l].size(); i++) begin
      if (lane_ctx[l][i] == c) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ordered_pick(int l, output result_t m);
    int n;
    int first;
    n = lane_ctx[l].size();
    if (n == 0) return 1'b0;
    first = $urandom_range(n - 1);
    for (int k = 0; k < n; k++) begin
      int c;
      int q;
      int i;
      i = (first + k) % n;
      c = lane_ctx[l][i];
      q = oc_query[c];
      if (!ctx_ready(c) || oc_asking[c] || oc_hold[c]) continue;
      m = oc_entries[c][0];
      if (oc_hold_finish[c] && m.kind == RES_FINISH) continue;
      if (m.kind == RES_SPLIT) begin
        int child;
        child = oc_children[c].pop_front();
        splits_sent[l]++;
        oc_run[child]      = 1'b1;
        oc_ack_lane[child] = l;
        oc_ack_need[child] = splits_sent[l];
      end else if (oc_grant[c]) begin
        oc_grant[c] = 1'b0;
        m.window    = 1'b1;
        window_sends++;
      end else if (ctx_head(l, c)) begin
        if (credits[l][q] == 0) continue;
        credits[l][q]--;
        m.window = 1'b0;
      end else begin
        continue;
      end
      void'(oc_entries[c].pop_front());
      if (oc_entries[c].size() == 0) begin
        lane_ctx[l].delete(i);
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A waiting context of lane l and query q that may ask for a grant
  function automatic int ask_pick(int l, int q);
    for (int i = 0; i < lane_ctx[l].size(); i++) begin
      int c;
      c = lane_ctx[l][i];
      if (oc_query[c] == q && ctx_ready(c) && oc_entries[c][0].kind != RES_SPLIT &&
          !ctx_head(l, c) && !oc_grant[c] && !oc_refused[c] && !oc_asking[c] && !oc_hold[c] &&
          !(oc_hold_finish[c] && oc_entries[c][0].kind == RES_FINISH)) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Dispatcher model: root chunks are appended in order, while the query's
  // output is not stalled
  always @(posedge clk) begin
    if (!rst_n) begin
      finish.append_valid <= 1'b0;
      finish.append       <= '0;
    end else begin
      int first;
      finish.append_valid <= 1'b0;
      first = $urandom_range(QUERIES - 1);
      for (int k = 0; k < QUERIES; k++) begin
        int q;
        q = (first + k) % QUERIES;
        if (root_pending[q].size() != 0 && !stalled[q] && $urandom_range(3) != 0 &&
            cycle >= append_next[q]) begin
          int c;
          c = root_pending[q].pop_front();
          append_next[q] = cycle + append_gap;
          finish.append_valid <= 1'b1;
          finish.append.query <= QID_W'(q);
          finish.append.chunk <= oc_chunk[c];
          oc_run[c] = 1'b1;
          break;
        end
      end
    end
  end

  // Every head of an ordered query is admitted, as the broadcast shows
  for (genvar q = 0; q < QUERIES; q++) begin : g_head_admitted
    logic head_last;

    always @(posedge clk) begin
      head_last <= rst_n && result[0].head_valid[q] && u_out.active[q] && !u_out.start[q];
      if (rst_n && head_last && result[0].head_valid[q] && u_out.active[q] &&
          !admit_cycle[q].exists(result[0].head_chunk[q])) begin
        $error("query %0d head chunk %0h never broadcast as admitted", q,
               result[0].head_chunk[q]);
        errors++;
      end
    end
  end

  // ==========================================================================
  // Lane models
  // ==========================================================================
  // Each lane keeps a queue per query and sends any query that holds a credit.
  // A registration goes without one.
  logic    [  LANES-1:0] lane_valid;
  result_t [  LANES-1:0] lane_msg;
  logic    [  LANES-1:0] lane_ready;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign result[l].valid          = lane_valid[l];
    assign result[l].result         = lane_msg[l];
    assign result[l].window_request = req_valid[l];
    assign result[l].window_query   = req_query[l];
    assign result[l].window_chunk   = req_chunk[l];
    assign result[l].window_context = req_context[l];
    assign lane_ready[l]            = result[l].ready;
    assign head_valid_seen[l]       = result[l].head_valid;
    assign head_chunk_seen[l]       = result[l].head_chunk;

    always @(posedge clk) begin
      if (!rst_n) begin
        lane_valid[l]  <= 1'b0;
        lane_msg[l]    <= '0;
        req_valid[l]   <= 1'b0;
        req_query[l]   <= '0;
        req_chunk[l]   <= '0;
        req_context[l] <= '0;
        for (int q = 0; q < QUERIES; q++) begin
          credits[l][q]  = RESULT_CREDITS;
          ask_ctx[l][q]  = -1;
          ask_race[l][q] = 1'b0;
          ask_cool[l][q] = 1'b0;
        end
        for (int s = 0; s < CTX_PER_LANE; s++) begin
          slot_ctx[l][s] = -1;
        end
      end else begin
        if (result[l].reg_ack) begin
          acks[l]++;
          if (acks[l] > splits_sent[l]) begin
            $error("lane %0d registration acknowledge %0d for %0d sent", l, acks[l],
                   splits_sent[l]);
            errors++;
          end
        end
        if (result[l].credit_valid) begin
          credits[l][result[l].credit_query]++;
          if (credits[l][result[l].credit_query] > RESULT_CREDITS) begin
            $error("lane %0d query %0d credit above %0d", l, result[l].credit_query,
                   RESULT_CREDITS);
            errors++;
          end
        end

        // Admissions: refused contexts of the chunk may ask again
        if (result[l].horizon_valid) begin
          int hq;
          hq = result[l].horizon_query;
          for (int i = 0; i < lane_ctx[l].size(); i++) begin
            int c;
            c = lane_ctx[l][i];
            if (oc_query[c] == hq && oc_chunk[c] == result[l].horizon_chunk) begin
              oc_refused[c] = 1'b0;
            end
          end
          if (ask_ctx[l][hq] >= 0 && oc_chunk[ask_ctx[l][hq]] == result[l].horizon_chunk) begin
            ask_race[l][hq] = 1'b1;
          end
        end

        // Answers
        for (int q = 0; q < QUERIES; q++) begin
          ask_cool[l][q] = 1'b0;
        end
        if (result[l].window_answer) begin
          int c;
          int q;
          c = slot_ctx[l][result[l].window_answer_context];
          if (c < 0) begin
            $error("lane %0d answer to context %0d, which did not ask", l,
                   result[l].window_answer_context);
            errors++;
          end else begin
            q = oc_query[c];
            slot_ctx[l][result[l].window_answer_context] = -1;
            if (ask_ctx[l][q] != c) begin
              $error("lane %0d query %0d answer for the wrong context", l, q);
              errors++;
            end
            ask_ctx[l][q]  = -1;
            ask_cool[l][q] = 1'b1;
            oc_asking[c]   = 1'b0;
            if (result[l].window_granted) begin
              grants++;
              if (!admit_cycle[q].exists(oc_chunk[c])) begin
                $error("lane %0d query %0d grant to chunk %0h, never admitted", l, q,
                       oc_chunk[c]);
                errors++;
              end
              if (ctx_live(l, c)) begin
                oc_grant[c] = 1'b1;
              end
            end else begin
              refusals++;
              if (ctl.active[q] && !u_out.killed[q] && !ctx_head(l, c) && !ask_race[l][q] &&
                  admit_cycle[q].exists(oc_chunk[c]) &&
                  (cycle - admit_cycle[q][oc_chunk[c]] > 6)) begin
                $error("lane %0d query %0d refusal of chunk %0h, admitted at cycle %0d", l, q,
                       oc_chunk[c], admit_cycle[q][oc_chunk[c]]);
                errors++;
              end
              if (!ask_race[l][q] && !ctx_head(l, c)) begin
                oc_refused[c] = 1'b1;
              end
            end
            ask_race[l][q] = 1'b0;
          end
        end

        // One request a cycle, for a query with none outstanding
        req_valid[l] <= 1'b0;
        begin
          int first;
          first = $urandom_range(QUERIES - 1);
          for (int k = 0; k < QUERIES; k++) begin
            int q;
            int c;
            q = (first + k) % QUERIES;
            if (ask_ctx[l][q] >= 0 || ask_cool[l][q]) continue;
            c = ask_pick(l, q);
            if (c < 0) continue;
            for (int s = 0; s < CTX_PER_LANE; s++) begin
              int slot;
              slot = (s + c) % CTX_PER_LANE;
              if (slot_ctx[l][slot] < 0) begin
                slot_ctx[l][slot] = c;
                ask_ctx[l][q]     = c;
                ask_race[l][q]    = 1'b0;
                oc_asking[c]      = 1'b1;
                req_valid[l]   <= 1'b1;
                req_query[l]   <= QID_W'(q);
                req_chunk[l]   <= oc_chunk[c];
                req_context[l] <= CTX_W'(slot);
                requests++;
                break;
              end
            end
            break;
          end
        end

        if (!lane_valid[l] || lane_ready[l]) begin
          int pick;
          int first;
          lane_valid[l] <= 1'b0;
          pick  = -1;
          first = $urandom_range(QUERIES - 1);
          for (int k = 0; k < QUERIES; k++) begin
            int q;
            q = (first + k) % QUERIES;
            if (pick < 0 && lane_queue[l][q].size() != 0 &&
                (credits[l][q] > 0 || lane_queue[l][q][0].kind == RES_SPLIT)) begin
              pick = q;
            end
          end
          if (pick >= 0 && $urandom_range(99) < send_pct) begin
            result_t m;
            m = lane_queue[l][pick].pop_front();
            lane_valid[l] <= 1'b1;
            lane_msg[l]   <= m;
            if (m.kind == RES_SPLIT) begin
              splits_sent[l]++;
            end else begin
              credits[l][pick]--;
            end
          end else if ($urandom_range(99) < send_pct) begin
            result_t m;
            if (ordered_pick(l, m)) begin
              lane_valid[l] <= 1'b1;
              lane_msg[l]   <= m;
            end
          end
        end
      end
    end
  end

  // Cycles from a head's finish leaving the intake to the next entry of its
  // query, when that entry comes from the window
  int finish_at  [QUERIES];
  int gap_least;
  int gap_sum;
  int gap_count;

  always @(posedge clk) begin
    if (rst_n && u_out.commit_valid) begin
      int q;
      q = u_out.commit_query;
      if (finish_at[q] >= 0 && u_out.u_intake.take_window) begin
        int gap;
        gap = cycle - finish_at[q];
        gap_sum += gap;
        gap_count++;
        if (gap < gap_least) gap_least = gap;
      end
      finish_at[q] = (u_out.commit_entry.kind == RES_FINISH && u_out.ordered[q]) ? cycle : -1;
    end
  end

  // Admission broadcasts, the same to every lane
  always @(posedge clk) begin
    if (rst_n && result[0].horizon_valid) begin
      broadcasts++;
      admit_cycle[result[0].horizon_query][result[0].horizon_chunk] = cycle;
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
  } aw_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    int                  due;
  } b_t;

  aw_t                   aw_queue      [$];
  logic [    LINE_W-1:0] w_queue       [$];
  logic [LINE_BYTES-1:0] s_queue       [$];
  b_t                    b_queue       [$];
  logic [    LINE_W-1:0] mem_data      [logic [ADDR_W-1:0]];
  logic [LINE_BYTES-1:0] mem_strb      [logic [ADDR_W-1:0]];
  int                    records_done;
  int                    record_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      s_queue.delete();
      b_queue.delete();
    end else begin
      if (awvalid && awready) begin
        if (awlen != 0 || awsize != 3'd6 || awburst != 2'd1 || awaddr[5:0] != 0) begin
          $error("write burst form: len %0d size %0d burst %0d addr %0h", awlen, awsize, awburst,
                 awaddr);
          errors++;
        end
        aw_queue.push_back('{id: awid, addr: awaddr});
      end
      if (wvalid && wready) begin
        if (!wlast) begin
          $error("WLAST low on a single-beat burst");
          errors++;
        end
        w_queue.push_back(wdata);
        s_queue.push_back(wstrb);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        aw_t a;
        logic [1:0] resp;
        a = aw_queue.pop_front();
        resp = 2'b00;
        if (bad_armed && a.addr == bad_addr && a.id < QUERIES) begin
          resp = 2'b10;
          bad_armed = 1'b0;
        end
        mem_data[a.addr] = w_queue.pop_front();
        mem_strb[a.addr] = s_queue.pop_front();
        b_queue.push_back('{id: a.id, resp: resp, due: cycle + $urandom_range(30, 2)});
        if (a.id < QUERIES) begin
          if (a.addr < RING_BASE[a.id] || a.addr >= RING_BASE[a.id] + (64 << log2_of[a.id])) begin
            $error("query %0d line written outside its ring at %0h", a.id, a.addr);
            errors++;
          end
        end
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && b_queue.size() != 0 && b_queue[0].due <= cycle && $urandom_range(
              99
          ) < b_pct) begin
        b_t b;
        b = b_queue.pop_front();
        bvalid <= 1'b1;
        bid    <= b.id;
        bresp  <= b.resp;
      end
      awready <= ($urandom_range(99) < aw_pct);
      wready  <= ($urandom_range(99) < w_pct);
    end
  end

  // ==========================================================================
  // Host model
  // ==========================================================================
  // The host reads each line as soon as it is counted in OUT_PROD, keeps
  // only the bytes under the strobes, and frees the ring slot.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        cons[q] = '0;
      end
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (host_run[q] && host_ready[q] && cons[q] != csr.out_prod[q] && $urandom_range(
                host_delay
            ) == 0) begin
          consume_line(q);
        end
      end
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_cons
    assign csr.out_cons[q] = cons[q];
  end

  function automatic void consume_line(int q);
    logic [    ADDR_W-1:0] addr;
    logic [    LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] strb;
    addr = RING_BASE[q] + 64 * (cons[q] & ((1 << log2_of[q]) - 1));
    if (!mem_data.exists(addr)) begin
      $error("query %0d line %0d missing at %0h", q, cons[q], addr);
      errors++;
      data = '0;
      strb = '0;
    end else begin
      data = mem_data[addr];
      strb = mem_strb[addr];
      mem_data.delete(addr);
    end
    if (strb != '1) begin
      partial_lines[q]++;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) begin
        stream[q].push_back(data[8*b+:8]);
      end
    end
    cons[q]++;
  endfunction

  // ==========================================================================
  // Finish notices and error events
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
    if (rst_n && finish.valid) begin
      finishes[finish.finish.query]++;
    end
    if (rst_n && err.valid && err.ev.code == ST_LIMIT) begin
      limit_events[err.ev.query]++;
      if (kill_on_limit) begin
        ctl.kill[err.ev.query] <= 1'b1;
      end
    end else if (rst_n && err.valid) begin
      err_events++;
      err_line_addr = err.ev.addr;
      if (err.ev.code != ST_WRITE_ERROR) begin
        $error("error event code %0d", err.ev.code);
        errors++;
      end
    end
    if (rst_n && finish.group_free_valid) begin
      groups_freed[finish.group_free.query]++;
    end
    if (rst_n && flush.rec_done_valid) begin
      records_done++;
      if (flush.rec_done_err) begin
        record_errors++;
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic start_query(int q, form_e form, int nvars, int log2,
                             logic [COUNT_W-1:0] limit = '0, bit ordered = 1'b0);
    plan_wr_t wr;
    wr               = '0;
    wr.kind          = PLAN_QUERY;
    wr.query         = QID_W'(q);
    wr.qrec.form     = form;
    wr.qrec.ordered  = ordered;
    wr.qrec.nvars    = 3'(nvars);
    wr.qrec.out_base = RING_BASE[q];
    wr.qrec.out_log2 = 5'(log2);
    wr.qrec.limit    = limit;
    @(posedge clk);
    plan.valid <= 1'b1;
    plan.wr    <= wr;
    @(posedge clk);
    plan.valid <= 1'b0;
    // An ordered group record is packed as a tuple of four words
    nvars_of[q] = (ordered && form == FORM_GROUPED) ? 4 : nvars;
    log2_of[q]  = log2;
    expected[q].delete();
    exp_order[q].delete();
    stream[q].delete();
    sent_tuples[q]   = 0;
    count_sum[q]     = '0;
    chunks_sent[q]   = 0;
    finishes[q]      = 0;
    partial_lines[q] = 0;
    limit_events[q]  = 0;
    groups_freed[q]  = 0;
    cons[q]          = '0;
    host_ready[q]    = 1'b0;
    admit_cycle[q].delete();
    @(posedge clk);
    ctl.epoch[q]  <= ctl.epoch[q] + 1'b1;
    ctl.active[q] <= 1'b1;
    repeat (4) @(posedge clk);
    host_ready[q] = 1'b1;
  endtask

  // One chunk of random leaf blocks, then its finish entry
  task automatic send_chunk(int q, int lane, int blocks, int density);
    int depth;
    depth = nvars_of[q] - 1;
    for (int b = 0; b < blocks; b++) begin
      result_t m;
      m       = '0;
      m.kind  = RES_BLOCK;
      m.query = QID_W'(q);
      m.epoch = ctl.epoch[q];
      m.chunk = CHUNK_W'(chunks_sent[q]);
      m.depth = LEVEL_W'(depth);
      for (int p = 0; p < LEVELS - 1; p++) begin
        m.prefix[p] = (p < depth) ? $urandom() : 32'hdead_0000 + p;
      end
      for (int k = 0; k < BLOCK_IDS; k++) begin
        m.keys[k] = $urandom();
        m.mask[k] = ($urandom_range(99) < density);
      end
      if (density == 100) begin
        m.keys[0] = 32'hffff_ffff;
      end
      for (int k = 0; k < BLOCK_IDS; k++) begin
        if (m.mask[k]) begin
          tuple_key_t key;
          key = '0;
          for (int p = 0; p < depth; p++) begin
            key[p*KEY_W+:KEY_W] = m.prefix[p];
          end
          key[depth*KEY_W+:KEY_W] = m.keys[k];
          expected[q][key]++;
          sent_tuples[q]++;
        end
      end
      lane_queue[lane][q].push_back(m);
    end
    send_finish(q, lane, 64'(0));
  endtask

  task automatic send_finish(int q, int lane, logic [COUNT_W-1:0] count);
    result_t m;
    m       = '0;
    m.kind  = RES_FINISH;
    m.query = QID_W'(q);
    m.epoch = ctl.epoch[q];
    m.chunk = CHUNK_W'(chunks_sent[q]);
    m.count = count;
    lane_queue[lane][q].push_back(m);
    count_sum[q] += count;
    chunks_sent[q]++;
  endtask

  function automatic bit lanes_empty(int q);
    for (int l = 0; l < LANES; l++) begin
      if (lane_queue[l][q].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_finishes(int q, int limit);
    int waited;
    waited = 0;
    while ((finishes[q] != chunks_sent[q] || !lanes_empty(
        q
    )) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (finishes[q] != chunks_sent[q]) begin
      $error("query %0d: %0d finish notices for %0d chunks", q, finishes[q], chunks_sent[q]);
      errors++;
    end
  endtask

  task automatic do_flush(int q, output flush_rsp_t rsp, input int limit);
    int waited;
    @(posedge clk);
    flush.flush_valid <= 1'b1;
    flush.flush_query <= QID_W'(q);
    do @(posedge clk); while (!flush.flush_ready);
    flush.flush_valid <= 1'b0;
    waited = 0;
    while (!(flush.done_valid && flush.done_query == QID_W'(q)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $error("query %0d flush not done after %0d cycles", q, limit);
      errors++;
    end
    rsp = flush.done;
  endtask

  // Registration of a split chunk, with or without a shared key
  task automatic send_split(int q, int lane, bit group_valid, int group, logic [EPOCH_W-1:0] ep);
    result_t m;
    m             = '0;
    m.kind        = RES_SPLIT;
    m.query       = QID_W'(q);
    m.epoch       = ep;
    m.chunk       = CHUNK_W'(chunks_sent[q]);
    m.new_chunk   = CHUNK_W'($urandom());
    m.group_valid = group_valid;
    m.group       = GROUP_W'(group);
    lane_queue[lane][q].push_back(m);
    splits_queued[lane]++;
  endtask

  // Count of one root key, shared through a group slot or not
  task automatic send_group(int q, int lane, logic [31:0] key, logic [COUNT_W-1:0] count,
                            bit group_valid, int group, bit first);
    result_t m;
    m             = '0;
    m.kind        = RES_GROUP;
    m.query       = QID_W'(q);
    m.epoch       = ctl.epoch[q];
    m.chunk       = CHUNK_W'(chunks_sent[q]);
    m.prefix[0]   = key;
    m.count       = count;
    m.group_valid = group_valid;
    m.group       = GROUP_W'(group);
    m.group_first = first;
    lane_queue[lane][q].push_back(m);
  endtask

  function automatic void expect_record(int q, logic [31:0] key, logic [COUNT_W-1:0] total);
    tuple_key_t record;
    if (total != '0) begin
      record = {{((LEVELS - 4) * KEY_W) {1'b0}}, total, 32'd0, key};
      expected[q][record]++;
      sent_tuples[q]++;
    end
  endfunction

  task automatic wait_acks(int limit);
    int waited;
    bit done;
    waited = 0;
    do begin
      done = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (acks[l] != splits_queued[l]) done = 1'b0;
      end
      if (!done) @(posedge clk);
      waited++;
    end while (!done && waited < limit);
    if (!done) begin
      $error("registrations not all acknowledged after %0d cycles", limit);
      errors++;
    end
  endtask

  function automatic logic [COUNT_W-1:0] random_count();
    case ($urandom_range(3))
      0:       return '0;
      1:       return {32'($urandom_range(2)), 32'($urandom())};
      default: return COUNT_W'($urandom_range(40, 1));
    endcase
  endfunction

  task automatic end_query(int q);
    @(posedge clk);
    ctl.active[q] <= 1'b0;
    ctl.kill[q]   <= 1'b0;
    @(posedge clk);
  endtask

  // Drain the ring into the stream, then compare the tuples as a multiset
  task automatic check_tuples(int q, flush_rsp_t rsp, bit complete);
    int         size;
    int         ntuples;
    int         limit;
    tuple_key_t key;
    host_run[q] = 1'b1;
    limit = 0;
    while (cons[q] != csr.out_prod[q] && limit < 100000) begin
      @(posedge clk);
      limit++;
    end
    size = 4 * nvars_of[q];
    if (stream[q].size() % size != 0) begin
      $error("query %0d stream of %0d bytes is not whole %0d-byte tuples", q, stream[q].size(),
             size);
      errors++;
    end
    ntuples = stream[q].size() / size;
    if (partial_lines[q] > 1) begin
      $error("query %0d has %0d partial lines", q, partial_lines[q]);
      errors++;
    end
    for (int t = 0; t < ntuples; t++) begin
      key = '0;
      for (int b = 0; b < size; b++) begin
        key[8*b+:8] = stream[q][t*size+b];
      end
      if (!expected[q].exists(key) || expected[q][key] == 0) begin
        $error("query %0d unexpected tuple %0h", q, key);
        errors++;
      end else begin
        expected[q][key]--;
      end
    end
    if (rsp.count != COUNT_W'(ntuples)) begin
      $error("query %0d completion count %0d, tuples written %0d", q, rsp.count, ntuples);
      errors++;
    end
    if (csr.q_count[q] != COUNT_W'(ntuples)) begin
      $error("query %0d COUNT %0d, tuples written %0d", q, csr.q_count[q], ntuples);
      errors++;
    end
    if (complete && ntuples != sent_tuples[q]) begin
      $error("query %0d wrote %0d tuples of %0d", q, ntuples, sent_tuples[q]);
      errors++;
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    ctl.active <= '0;
    ctl.kill <= '0;
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < QUERIES; q++) begin
        lane_queue[l][q].delete();
      end
      lane_ctx[l].delete();
    end
    for (int q = 0; q < QUERIES; q++) begin
      root_pending[q].delete();
    end
    for (int l = 0; l < LANES; l++) begin
      splits_queued[l] = splits_sent[l];
      acks[l]          = splits_sent[l];
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask


  // ==========================================================================
  // Ordered queries
  // ==========================================================================
  function automatic int new_ctx(int q, logic [CHUNK_W-1:0] chunk);
    int c;
    c = oc_count++;
    if (oc_count > OCTX) begin
      $fatal(1, "out of ordered contexts");
    end
    oc_run[c]      = 1'b0;
    oc_grant[c]    = 1'b0;
    oc_refused[c]  = 1'b0;
    oc_asking[c]   = 1'b0;
    oc_hold[c]     = 1'b0;
    oc_hold_finish[c] = 1'b0;
    oc_lane[c]     = $urandom_range(LANES - 1);
    oc_query[c]    = q;
    oc_chunk[c]    = chunk;
    oc_ack_lane[c] = 0;
    oc_ack_need[c] = 0;
    oc_entries[c].delete();
    oc_children[c].delete();
    return c;
  endfunction

  // A query plan: root chunks in order, then splits each inserted right after
  // a donor chosen at random. Every chunk's entries carry keys that rise with
  // its final place in the order, so the expected output is the entries in
  // that order. In grouped form each split shares the donor's last key
  // through its own group slot, and a chunk gives at most one split.
  task automatic plan_ordered(int q, int roots, int splits, int blocks_max, int density,
                              bit grouped);
    int          order   [$];
    int          donor_of[int];
    bit          donated [int];
    int          group_of[int];
    logic [31:0] shared_key[int];
    logic [63:0] shared_sum[int];
    int          shared_left[int];
    root_ctx[q].delete();
    for (int r = 0; r < roots; r++) begin
      int c;
      c = new_ctx(q, CHUNK_W'(r));
      root_ctx[q].push_back(c);
      order.push_back(c);
      root_pending[q].push_back(c);
    end
    for (int i = 0; i < splits; i++) begin
      int p;
      int d;
      int c;
      int tries;
      tries = 0;
      do begin
        p = $urandom_range(order.size() - 1);
        tries++;
      end while (grouped && donated.exists(order[p]) && tries < 100);
      if (grouped && donated.exists(order[p])) break;
      d = order[p];
      c = new_ctx(q, {1'b1, (CHUNK_W - 1)'(i)});
      order.insert(p + 1, c);
      donor_of[c] = d;
      donated[d]  = 1'b1;
      group_of[c] = i % GROUP_SLOTS;
      oc_children[d].push_back(c);
      splits_queued[oc_lane[d]]++;
    end
    chunks_sent[q] += order.size();
    exp_order[q].delete();

    // Entries in final order, registrations at random places before the finish
    for (int pos = 0; pos < order.size(); pos++) begin
      int      c;
      int      blocks;
      result_t stream_[$];
      int      regs;
      c = order[pos];
      stream_.delete();
      if (grouped && donor_of.exists(c)) begin
        result_t m;
        m             = '0;
        m.kind        = RES_GROUP;
        m.query       = QID_W'(q);
        m.epoch       = ctl.epoch[q];
        m.chunk       = oc_chunk[c];
        m.prefix[0]   = shared_key[c];
        m.count       = COUNT_W'($urandom_range(30));
        m.group_valid = 1'b1;
        m.group       = GROUP_W'(group_of[c]);
        stream_.push_back(m);
        shared_sum[c] += m.count;
        if (shared_sum[c] != 0) begin
          exp_order[q].push_back({{((LEVELS - 4) * KEY_W) {1'b0}}, shared_sum[c], 32'd0,
                                  shared_key[c]});
        end
      end
      blocks = (blocks_max < 0) ? -blocks_max : $urandom_range(blocks_max);
      for (int b = 0; b < blocks; b++) begin
        result_t m;
        m       = '0;
        m.query = QID_W'(q);
        m.epoch = ctl.epoch[q];
        m.chunk = oc_chunk[c];
        if (grouped) begin
          m.kind      = RES_GROUP;
          m.prefix[0] = (32'(pos) << 20) | (32'(b) << 4);
          m.count     = COUNT_W'($urandom_range(40, 1));
          exp_order[q].push_back({{((LEVELS - 4) * KEY_W) {1'b0}}, m.count, 32'd0, m.prefix[0]});
        end else begin
          int depth;
          depth   = nvars_of[q] - 1;
          m.kind  = RES_BLOCK;
          m.depth = LEVEL_W'(depth);
          for (int p = 0; p < LEVELS - 1; p++) begin
            m.prefix[p] = (p < depth) ? $urandom() : 32'hdead_0000 + p;
          end
          if (depth > 0) begin
            m.prefix[0] = (32'(pos) << 20) | (32'(b) << 8);
          end
          for (int k = 0; k < BLOCK_IDS; k++) begin
            m.keys[k] = (depth > 0) ? ((32'(k) << 24) | 32'($urandom_range(24'hff_ffff))) :
                ((32'(pos) << 20) | (32'(b) << 8) | 32'(k));
            m.mask[k] = ($urandom_range(99) < density);
            if (m.mask[k]) begin
              tuple_key_t key;
              key = '0;
              for (int p = 0; p < depth; p++) begin
                key[p*KEY_W+:KEY_W] = m.prefix[p];
              end
              key[depth*KEY_W+:KEY_W] = m.keys[k];
              exp_order[q].push_back(key);
            end
          end
        end
        stream_.push_back(m);
      end

      // Registrations, and in grouped form the shared last key of the donor
      regs = oc_children[c].size();
      for (int r = 0; r < regs; r++) begin
        result_t m;
        int      at;
        int      child;
        child       = oc_children[c][r];
        m           = '0;
        m.kind      = RES_SPLIT;
        m.query     = QID_W'(q);
        m.epoch     = ctl.epoch[q];
        m.chunk     = oc_chunk[c];
        m.new_chunk = oc_chunk[child];
        if (grouped) begin
          result_t g;
          m.group_valid = 1'b1;
          m.group       = GROUP_W'(group_of[child]);
          shared_key[child] = (32'(pos) << 20) | 32'hf_fff0;
          g             = '0;
          g.kind        = RES_GROUP;
          g.query       = QID_W'(q);
          g.epoch       = ctl.epoch[q];
          g.chunk       = oc_chunk[c];
          g.prefix[0]   = shared_key[child];
          g.count       = COUNT_W'($urandom_range(30));
          g.group_valid = 1'b1;
          g.group       = m.group;
          shared_sum[child] = g.count;
          stream_.push_back(m);
          stream_.push_back(g);
        end else begin
          at = $urandom_range(stream_.size());
          // children registered later sit closer to the donor, so they are
          // registered later in the donor's stream
          for (int k = 0; k < stream_.size(); k++) begin
            if (stream_[k].kind == RES_SPLIT && k >= at) at = k + 1;
          end
          stream_.insert(at, m);
        end
      end
      begin
        result_t m;
        m       = '0;
        m.kind  = RES_FINISH;
        m.query = QID_W'(q);
        m.epoch = ctl.epoch[q];
        m.chunk = oc_chunk[c];
        stream_.push_back(m);
      end
      foreach (stream_[k]) begin
        oc_entries[c].push_back(stream_[k]);
      end
      lane_ctx[oc_lane[c]].push_back(c);
    end
    sent_tuples[q] = exp_order[q].size();
  endtask

  // Drain the ring and compare the tuples in order with the plan. The
  // stream must be the first tuples of the order, all of them when complete.
  task automatic check_ordered(int q, flush_rsp_t rsp, int expect_count);
    int         size;
    int         ntuples;
    int         waited;
    tuple_key_t key;
    host_run[q] = 1'b1;
    waited = 0;
    while (cons[q] != csr.out_prod[q] && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    size = 4 * nvars_of[q];
    if (stream[q].size() % size != 0) begin
      $error("query %0d stream of %0d bytes is not whole %0d-byte tuples", q, stream[q].size(),
             size);
      errors++;
    end
    ntuples = stream[q].size() / size;
    for (int t = 0; t < ntuples; t++) begin
      key = '0;
      for (int b = 0; b < size; b++) begin
        key[8*b+:8] = stream[q][t*size+b];
      end
      if (t >= exp_order[q].size() || key != exp_order[q][t]) begin
        $error("query %0d tuple %0d is %0h, expected %0h", q, t, key,
               (t < exp_order[q].size()) ? exp_order[q][t] : '0);
        errors++;
        break;
      end
      if (t > 0) begin
        tuple_key_t a;
        tuple_key_t b;
        // compare in lexicographic order, first word most significant
        for (int w = 0; w < LEVELS; w++) begin
          a[(LEVELS-1-w)*KEY_W+:KEY_W] = exp_order[q][t-1][w*KEY_W+:KEY_W];
          b[(LEVELS-1-w)*KEY_W+:KEY_W] = key[w*KEY_W+:KEY_W];
        end
        if (a >= b) begin
          $error("query %0d tuple %0d not above the one before", q, t);
          errors++;
        end
      end
    end
    if (rsp.count != COUNT_W'(ntuples) || csr.q_count[q] != COUNT_W'(ntuples)) begin
      $error("query %0d completion count %0d, COUNT %0d, tuples written %0d", q, rsp.count,
             csr.q_count[q], ntuples);
      errors++;
    end
    if (expect_count >= 0 && ntuples != expect_count) begin
      $error("query %0d wrote %0d tuples, expected %0d", q, ntuples, expect_count);
      errors++;
    end
  endtask

  task automatic start_ordered(int q, form_e form, int nvars, int log2,
                               logic [COUNT_W-1:0] limit = '0);
    start_query(q, form, nvars, log2, limit, 1'b1);
  endtask

  function automatic bit ordered_idle(int q);
    if (root_pending[q].size() != 0) return 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < lane_ctx[l].size(); i++) begin
        if (oc_query[lane_ctx[l][i]] == q) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Stop an ordered query's lane contexts, as a kill does
  task automatic drop_ordered(int q);
    for (int l = 0; l < LANES; l++) begin
      for (int i = lane_ctx[l].size() - 1; i >= 0; i--) begin
        int c;
        c = lane_ctx[l][i];
        if (oc_query[c] == q) begin
          splits_queued[l] -= oc_children[c].size();
          lane_ctx[l].delete(i);
        end
      end
    end
    root_pending[q].delete();
  endtask

  task automatic wait_ordered(int q, int limit);
    int waited;
    waited = 0;
    while ((finishes[q] != chunks_sent[q] || !ordered_idle(q)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (finishes[q] != chunks_sent[q]) begin
      $error("query %0d: %0d finish notices for %0d chunks", q, finishes[q], chunks_sent[q]);
      errors++;
    end
  endtask

  task automatic wait_quiet(int q, int limit);
    int waited;
    waited = 0;
    while (!quiet[q] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic pulse_kill(int q);
    ctl.kill[q] <= 1'b1;
    @(posedge clk);
    ctl.kill[q] <= 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  flush_rsp_t rsp;
  int         stall_seen;

  always @(posedge clk) begin
    if (stalled[0]) stall_seen++;
  end

  initial begin
    errors            = 0;
    cycle             = 0;
    err_events        = 0;
    records_done      = 0;
    record_errors     = 0;
    bad_armed         = 1'b0;
    kill_on_limit     = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      splits_sent[l]   = 0;
      splits_queued[l] = 0;
      acks[l]          = 0;
    end
    rst_n             = 1'b0;
    plan.valid        = 1'b0;
    plan.wr           = '0;
    ctl.active        = '0;
    ctl.epoch         = '0;
    ctl.kill          = '0;
    ctl.err_code      = '{default: ST_OK};
    ctl.err_addr      = '0;
    flush.flush_valid = 1'b0;
    flush.flush_query = '0;
    flush.rec_valid   = 1'b0;
    flush.rec         = '0;
    csr.abort         = '0;
    aw_pct            = 70;
    w_pct             = 70;
    b_pct             = 70;
    send_pct          = 80;
    host_delay        = 2;
    append_gap        = 0;
    for (int q = 0; q < QUERIES; q++) begin
      append_next[q] = 0;
    end
    stall_seen        = 0;
    for (int q = 0; q < QUERIES; q++) begin
      host_run[q] = 1'b1;
      log2_of[q]  = 0;
      nvars_of[q] = 1;
    end
    do_reset();

    // ------------------------------------------------------------------------
    // Packer alignment for every tuple size, random masks, ring wrap
    // ------------------------------------------------------------------------
    for (int round = 0; round < 2; round++) begin
      $display("phase: alignment round %0d", round);
      for (int q = 0; q < QUERIES; q++) begin
        int nv;
        nv = (round == 0) ? q + 1 : ((q < 2) ? q + 5 : q - 1);
        start_query(q, FORM_TUPLES, nv, (q == 3) ? 0 : q + 1);
      end
      for (int c = 0; c < 12; c++) begin
        for (int q = 0; q < QUERIES; q++) begin
          send_chunk(q, $urandom_range(LANES - 1), $urandom_range(6),
                     (c % 3 == 0) ? 100 : $urandom_range(90));
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        wait_finishes(q, 50000);
      end
      for (int q = 0; q < QUERIES; q++) begin
        do_flush(q, rsp, 50000);
        check_tuples(q, rsp, 1'b1);
        if (rsp.write_err || rsp.limit_hit) begin
          $error("query %0d flush reports an error", q);
          errors++;
        end
        end_query(q);
      end
    end

    // ------------------------------------------------------------------------
    // One query with a full ring while another streams
    // ------------------------------------------------------------------------
    $display("phase: full ring");
    aw_pct = 100;
    w_pct  = 100;
    b_pct  = 100;
    start_query(0, FORM_TUPLES, 3, 2);
    start_query(1, FORM_TUPLES, 2, 4);
    host_run[0] = 1'b0;
    for (int c = 0; c < 10; c++) begin
      send_chunk(0, c % LANES, 4, 100);
    end
    for (int c = 0; c < 40; c++) begin
      send_chunk(1, c % LANES, 4, 70);
    end
    wait_finishes(1, 50000);
    do_flush(1, rsp, 50000);
    check_tuples(1, rsp, 1'b1);
    end_query(1);
    if (stall_seen == 0 || !stalled[0]) begin
      $error("query 0 never reported a stall with its ring full");
      errors++;
    end
    host_run[0] = 1'b1;
    wait_finishes(0, 50000);
    do_flush(0, rsp, 50000);
    check_tuples(0, rsp, 1'b1);
    end_query(0);

    // ------------------------------------------------------------------------
    // Count form with carries between the halves
    // ------------------------------------------------------------------------
    $display("phase: count form");
    aw_pct = 60;
    w_pct  = 60;
    b_pct  = 60;
    start_query(2, FORM_COUNT, 3, 0);
    for (int c = 0; c < 30; c++) begin
      send_finish(2, c % LANES, {32'($urandom_range(3)), 32'hffff_fff0 + 32'($urandom_range(15))});
    end
    lane_queue[0][2].push_front('{kind: RES_BLOCK, query: 2'd2, epoch: ctl.epoch[2], mask: '1,
                                default: '0});
    wait_finishes(2, 50000);
    do_flush(2, rsp, 50000);
    if (rsp.count != count_sum[2] || csr.q_count[2] != count_sum[2]) begin
      $error("count form: completion %0h, COUNT %0h, expected %0h", rsp.count, csr.q_count[2],
             count_sum[2]);
      errors++;
    end
    if (csr.out_prod[2] != 0) begin
      $error("count form wrote %0d lines", csr.out_prod[2]);
      errors++;
    end
    end_query(2);

    // ------------------------------------------------------------------------
    // Kill with a full ring
    // ------------------------------------------------------------------------
    $display("phase: kill");
    start_query(0, FORM_TUPLES, 5, 1);
    start_query(3, FORM_TUPLES, 1, 3);
    host_run[0] = 1'b0;
    for (int c = 0; c < 16; c++) begin
      send_chunk(0, c % LANES, 3, 80);
      send_chunk(3, (c + 1) % LANES, 2, 50);
    end
    repeat (2000) @(posedge clk);
    ctl.kill[0] <= 1'b1;
    @(posedge clk);
    ctl.kill[0] <= 1'b0;
    repeat (20) @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      lane_queue[l][0].delete();
    end
    repeat (50) @(posedge clk);
    if (!quiet[0]) begin
      $error("killed query 0 not quiet");
      errors++;
    end
    do_flush(0, rsp, 5000);
    check_tuples(0, rsp, 1'b0);
    end_query(0);
    wait_finishes(3, 50000);
    do_flush(3, rsp, 50000);
    check_tuples(3, rsp, 1'b1);
    end_query(3);

    // ------------------------------------------------------------------------
    // Kill inside a tuple, with the ring full or draining
    // ------------------------------------------------------------------------
    // Tuples of 3, 5 and 6 words straddle lines. Whatever the kill cuts, the
    // written stream must hold whole tuples only, and the count must match.
    $display("phase: kill inside tuples");
    for (int k = 0; k < 18; k++) begin
      int nv;
      int q;
      q  = k % QUERIES;
      nv = (k % 3 == 0) ? 3 : ((k % 3 == 1) ? 5 : 6);
      start_query(q, FORM_TUPLES, nv, 1 + (k / 3) % 3);
      host_run[q] = (k % 2 == 1);
      host_delay  = (k % 4 == 1) ? 6 : 2;
      for (int c = 0; c < 6; c++) begin
        send_chunk(q, c % LANES, 2 + $urandom_range(3), (c % 2 == 0) ? 100 : 70);
      end
      repeat ($urandom_range(400, 20)) @(posedge clk);
      ctl.kill[q] <= 1'b1;
      @(posedge clk);
      ctl.kill[q] <= 1'b0;
      repeat (20) @(posedge clk);
      for (int l = 0; l < LANES; l++) begin
        lane_queue[l][q].delete();
      end
      repeat (50) @(posedge clk);
      do_flush(q, rsp, 5000);
      check_tuples(q, rsp, 1'b0);
      end_query(q);
    end
    host_delay = 2;

    // ------------------------------------------------------------------------
    // Write error on an output line, and completion records
    // ------------------------------------------------------------------------
    $display("phase: write error");
    start_query(1, FORM_TUPLES, 2, 3);
    bad_addr  = RING_BASE[1] + 64 * 5;
    bad_armed = 1'b1;
    for (int c = 0; c < 8; c++) begin
      send_chunk(1, c % LANES, 4, 100);
    end
    while (err_events == 0 && cycle < WATCHDOG) begin
      @(posedge clk);
    end
    ctl.kill[1] <= 1'b1;
    @(posedge clk);
    ctl.kill[1] <= 1'b0;
    repeat (20) @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      lane_queue[l][1].delete();
    end
    repeat (50) @(posedge clk);
    do_flush(1, rsp, 50000);
    if (!rsp.write_err || err_events != 1 || err_line_addr != bad_addr ||
        rsp.err_addr != bad_addr) begin
      $error("write error: flag %0d, %0d events, address %0h, done address %0h", rsp.write_err,
             err_events, err_line_addr, rsp.err_addr);
      errors++;
    end
    if (csr.out_prod[1] != 5 || rsp.count != COUNT_W'((5 * 16) / 2)) begin
      $error("write error: OUT_PROD %0d, count %0d", csr.out_prod[1], rsp.count);
      errors++;
    end
    end_query(1);

    for (int r = 0; r < 3; r++) begin
      @(posedge clk);
      flush.rec_valid <= 1'b1;
      flush.rec.line  <= LINE_ADDR_W'(42'h77_0000 + r);
      flush.rec.data  <= {16{32'hc0de_0000 + r}};
      do @(posedge clk); while (!flush.rec_ready);
      flush.rec_valid <= 1'b0;
    end
    repeat (300) @(posedge clk);
    if (records_done != 3 || record_errors != 0) begin
      $error("records: %0d done, %0d errors", records_done, record_errors);
      errors++;
    end
    for (int r = 0; r < 3; r++) begin
      logic [ADDR_W-1:0] a;
      a = {LINE_ADDR_W'(42'h77_0000 + r), 6'd0};
      if (!mem_data.exists(a) || mem_data[a] != {16{32'hc0de_0000 + r}} || mem_strb[a] != '1) begin
        $error("record %0d not written at %0h", r, a);
        errors++;
      end
    end

    // ------------------------------------------------------------------------
    // Reset under traffic, then a clean query
    // ------------------------------------------------------------------------
    $display("phase: reset");
    start_query(2, FORM_TUPLES, 4, 2);
    for (int c = 0; c < 10; c++) begin
      send_chunk(2, c % LANES, 3, 60);
    end
    repeat (100) @(posedge clk);
    do_reset();
    start_query(2, FORM_TUPLES, 4, 2);
    for (int c = 0; c < 10; c++) begin
      send_chunk(2, c % LANES, 3, 60);
    end
    wait_finishes(2, 50000);
    do_flush(2, rsp, 50000);
    check_tuples(2, rsp, 1'b1);
    end_query(2);

    // ------------------------------------------------------------------------
    // Registrations: no credit, acknowledged in order, also killed or stale
    // ------------------------------------------------------------------------
    $display("phase: registration");
    start_query(1, FORM_TUPLES, 2, 3);
    start_query(3, FORM_TUPLES, 4, 2);
    for (int c = 0; c < 24; c++) begin
      int lane;
      lane = $urandom_range(LANES - 1);
      for (int k = 0; k < $urandom_range(3); k++) begin
        send_split(1, lane, 1'b0, 0, (k == 2) ? ctl.epoch[1] - 1'b1 : ctl.epoch[1]);
      end
      send_chunk(1, lane, $urandom_range(3), 60);
      send_chunk(3, $urandom_range(LANES - 1), 1, 50);
    end
    wait_finishes(1, 50000);
    wait_finishes(3, 50000);
    wait_acks(2000);
    do_flush(1, rsp, 50000);
    check_tuples(1, rsp, 1'b1);
    end_query(1);
    do_flush(3, rsp, 50000);
    check_tuples(3, rsp, 1'b1);
    ctl.kill[3] <= 1'b1;
    for (int c = 0; c < 8; c++) begin
      send_split(3, c % LANES, 1'b1, c % GROUP_SLOTS, ctl.epoch[3]);
    end
    wait_acks(2000);
    end_query(3);

    // ------------------------------------------------------------------------
    // Grouped counts: own keys and keys shared through group slots
    // ------------------------------------------------------------------------
    // A shared key has a donor, recipients registered by the donor, and at
    // most one recipient registered by a recipient. Every sharer's report
    // follows the acknowledge of its registration.
    $display("phase: grouped counts");
    for (int round = 0; round < 2; round++) begin
      int q;
      int freed_expected;
      q = round * 2;
      start_query(q, FORM_GROUPED, 3, round + 1);
      nvars_of[q]    = 4;
      freed_expected = 0;
      for (int batch = 0; batch < 5; batch++) begin
        int          wave_lane [2][$];
        logic [31:0] wave_key  [2][$];
        logic [63:0] wave_count[2][$];
        int          wave_group[2][$];
        int          chain     [$];
        int          slots;
        slots = 0;
        for (int w = 0; w < 2; w++) begin
          wave_lane[w].delete();
          wave_key[w].delete();
          wave_count[w].delete();
          wave_group[w].delete();
        end
        chain.delete();
        for (int k = 0; k < 14; k++) begin
          logic [31:0]        key;
          logic [COUNT_W-1:0] count;
          logic [COUNT_W-1:0] total;
          int                 donor;
          int                 direct;
          key = $urandom();
          if (slots == GROUP_SLOTS || $urandom_range(2) == 0) begin
            count = random_count();
            send_group(q, $urandom_range(LANES - 1), key, count, 1'b0, 0, 1'b1);
            expect_record(q, key, count);
          end else begin
            donor  = $urandom_range(LANES - 1);
            direct = $urandom_range(3, 1);
            for (int r = 0; r < direct; r++) begin
              send_split(q, donor, 1'b1, slots, ctl.epoch[q]);
            end
            count = random_count();
            total = count;
            send_group(q, donor, key, count, 1'b1, slots, 1'b1);
            for (int r = 0; r < direct; r++) begin
              count = random_count();
              total += count;
              wave_lane[0].push_back($urandom_range(LANES - 1));
              wave_key[0].push_back(key);
              wave_count[0].push_back(count);
              wave_group[0].push_back(slots);
            end
            if ($urandom_range(1) == 0) begin
              chain.push_back(wave_lane[0].size() - 1);
              count = random_count();
              total += count;
              wave_lane[1].push_back($urandom_range(LANES - 1));
              wave_key[1].push_back(key);
              wave_count[1].push_back(count);
              wave_group[1].push_back(slots);
            end
            expect_record(q, key, total);
            slots++;
            freed_expected++;
          end
        end
        wait_acks(4000);
        foreach (wave_lane[0][i]) begin
          if (i inside {chain}) begin
            send_split(q, wave_lane[0][i], 1'b1, wave_group[0][i], ctl.epoch[q]);
          end
          send_group(q, wave_lane[0][i], wave_key[0][i], wave_count[0][i], 1'b1,
                     wave_group[0][i], 1'b0);
        end
        wait_acks(4000);
        foreach (wave_lane[1][i]) begin
          send_group(q, wave_lane[1][i], wave_key[1][i], wave_count[1][i], 1'b1,
                     wave_group[1][i], 1'b0);
        end
        send_finish(q, $urandom_range(LANES - 1), '0);
        wait_finishes(q, 50000);
        for (int w = 0; w < 5000 && groups_freed[q] != freed_expected; w++) begin
          @(posedge clk);
        end
        if (groups_freed[q] != freed_expected) begin
          $error("query %0d: %0d group slots freed, expected %0d", q, groups_freed[q],
                 freed_expected);
          errors++;
        end
      end
      do_flush(q, rsp, 50000);
      check_tuples(q, rsp, 1'b1);
      end_query(q);
    end

    // ------------------------------------------------------------------------
    // Grouped query killed with group slots held, then the slot reused
    // ------------------------------------------------------------------------
    // Every slot holds a registered key whose donor has reported and whose
    // other sharers never will. The kill must return each slot once, before
    // the query ends, and a grouped query started right after in the same
    // query slot must find every group slot free and clean.
    $display("phase: grouped kill");
    begin
      int q;
      int held;
      q    = 1;
      held = GROUP_SLOTS - 2;
      start_query(q, FORM_GROUPED, 3, 2);
      nvars_of[q] = 4;
      for (int g = 0; g < held; g++) begin
        send_split(q, g % LANES, 1'b1, g, ctl.epoch[q]);
        if (g % 2 == 0) begin
          send_split(q, (g + 1) % LANES, 1'b1, g, ctl.epoch[q]);
        end
      end
      wait_acks(4000);
      for (int g = 0; g < held; g++) begin
        send_group(q, g % LANES, 32'h5000 + 32'(g), COUNT_W'(g + 1), 1'b1, g, 1'b1);
      end
      send_group(q, 0, 32'h4fff, COUNT_W'(7), 1'b0, 0, 1'b1);
      expect_record(q, 32'h4fff, COUNT_W'(7));
      repeat (300) @(posedge clk);
      if (groups_freed[q] != 0) begin
        $error("grouped kill: %0d group slots freed before the kill", groups_freed[q]);
        errors++;
      end
      pulse_kill(q);
      repeat (4 * GROUP_SLOTS + 20) @(posedge clk);
      if (groups_freed[q] != held) begin
        $error("grouped kill: %0d group slots freed at the kill, expected %0d",
               groups_freed[q], held);
        errors++;
      end
      for (int l = 0; l < LANES; l++) begin
        lane_queue[l][q].delete();
      end
      repeat (50) @(posedge clk);
      if (!quiet[q]) begin
        $error("grouped kill: query %0d not quiet", q);
        errors++;
      end
      do_flush(q, rsp, 5000);
      check_tuples(q, rsp, 1'b0);
      if (groups_freed[q] != held) begin
        $error("grouped kill: %0d group slots freed by the end, expected %0d",
               groups_freed[q], held);
        errors++;
      end
      end_query(q);

      start_query(q, FORM_GROUPED, 3, 2);
      nvars_of[q] = 4;
      for (int g = 0; g < GROUP_SLOTS; g++) begin
        send_split(q, g % LANES, 1'b1, g, ctl.epoch[q]);
      end
      wait_acks(4000);
      for (int g = 0; g < GROUP_SLOTS; g++) begin
        logic [31:0] key;
        key = 32'h6000 + 32'(g);
        send_group(q, g % LANES, key, COUNT_W'(3), 1'b1, g, 1'b1);
        send_group(q, (g + 1) % LANES, key, COUNT_W'(2 * g + 1), 1'b1, g, 1'b0);
        expect_record(q, key, COUNT_W'(2 * g + 4));
      end
      send_finish(q, 0, '0);
      wait_finishes(q, 50000);
      for (int w = 0; w < 5000 && groups_freed[q] != GROUP_SLOTS; w++) begin
        @(posedge clk);
      end
      if (groups_freed[q] != GROUP_SLOTS) begin
        $error("grouped query after a kill: %0d group slots freed, expected %0d",
               groups_freed[q], GROUP_SLOTS);
        errors++;
      end
      do_flush(q, rsp, 50000);
      check_tuples(q, rsp, 1'b1);
      end_query(q);
    end

    // ------------------------------------------------------------------------
    // LIMIT: one tuple, a cut inside a line, exactly the total and above it
    // ------------------------------------------------------------------------
    $display("phase: limit");
    kill_on_limit = 1'b1;
    for (int c = 0; c < 8; c++) begin
      int                 q;
      int                 nv;
      int                 lg;
      int                 blocks;
      int                 total;
      logic [COUNT_W-1:0] limit;
      bit                 hit;
      int                 waited;
      q      = c % QUERIES;
      nv     = 1 + (c % LEVELS);
      lg     = (c % 3) + 1;
      blocks = 6;
      total  = blocks * BLOCK_IDS;
      case (c)
        0:       limit = 1;
        1:       limit = 6;
        2:       limit = COUNT_W'(total);
        3:       limit = COUNT_W'(total + 1);
        4:       limit = COUNT_W'(BLOCK_IDS);
        5:       limit = COUNT_W'(total - 1);
        6:       limit = 64'h1_0000_0000;
        default: limit = COUNT_W'($urandom_range(total - 1, 1));
      endcase
      hit = (limit <= COUNT_W'(total));
      start_query(q, FORM_TUPLES, nv, lg, limit);
      host_delay = (c % 2 == 0) ? 6 : 1;
      if (c == 4) begin
        start_query((q + 1) % QUERIES, FORM_TUPLES, 2, 3);
      end
      for (int b = 0; b < blocks; b++) begin
        send_chunk(q, b % LANES, 1, 100);
        if (c == 4) begin
          send_chunk((q + 1) % QUERIES, (b + 1) % LANES, 3, 60);
        end
      end
      waited = 0;
      while (limit_events[q] == 0 && !(finishes[q] == chunks_sent[q] && lanes_empty(q)) &&
             waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      if (limit_events[q] != 0) begin
        repeat (20) @(posedge clk);
        for (int l = 0; l < LANES; l++) begin
          lane_queue[l][q].delete();
        end
        repeat (20) @(posedge clk);
      end
      do_flush(q, rsp, 50000);
      check_tuples(q, rsp, !hit);
      if (rsp.count != (hit ? limit : COUNT_W'(total)) || rsp.limit_hit != hit ||
          limit_events[q] != int'(hit)) begin
        $error("limit %0d of %0d tuples: count %0d, limit_hit %0d, %0d events", limit, total,
               rsp.count, rsp.limit_hit, limit_events[q]);
        errors++;
      end
      end_query(q);
      if (c == 4) begin
        wait_finishes((q + 1) % QUERIES, 50000);
        do_flush((q + 1) % QUERIES, rsp, 50000);
        check_tuples((q + 1) % QUERIES, rsp, 1'b1);
        end_query((q + 1) % QUERIES);
      end
    end
    kill_on_limit = 1'b0;
    host_delay    = 2;

    // ------------------------------------------------------------------------
    // Write error on a line that holds the limited tuples
    // ------------------------------------------------------------------------
    // The cut comes ahead of the packer, so the failing response returns after
    // the limit is reached. The last line is the one written at the flush.
    $display("phase: write error after limit");
    kill_on_limit = 1'b1;
    for (int c = 0; c < 4; c++) begin
      int                 q;
      int                 bad_line;
      int                 blocks;
      int                 waited;
      logic [COUNT_W-1:0] limit;
      logic [COUNT_W-1:0] count;
      q        = c % QUERIES;
      limit    = (c < 2) ? COUNT_W'(27) : COUNT_W'(40);
      bad_line = (c == 0) ? 5 : ((c == 1) ? 2 : ((c == 2) ? 7 : 0));
      blocks   = int'(limit) / BLOCK_IDS + 2;
      count    = COUNT_W'((16 * bad_line) / 3);
      start_query(q, FORM_TUPLES, 3, 4, limit);
      err_events = 0;
      bad_addr   = RING_BASE[q] + 64 * bad_line;
      bad_armed  = 1'b1;
      for (int b = 0; b < blocks; b++) begin
        send_chunk(q, b % LANES, 1, 100);
      end
      waited = 0;
      while (limit_events[q] == 0 && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      repeat (20) @(posedge clk);
      for (int l = 0; l < LANES; l++) begin
        lane_queue[l][q].delete();
      end
      repeat (20) @(posedge clk);
      do_flush(q, rsp, 50000);
      if (!rsp.write_err || !rsp.limit_hit || rsp.aborted || rsp.err_addr != bad_addr ||
          err_events != 1 || err_line_addr != bad_addr) begin
        $error("write error on line %0d after limit %0d: flag %0d, limit_hit %0d, address %0h, %0d events",
               bad_line, limit, rsp.write_err, rsp.limit_hit, rsp.err_addr, err_events);
        errors++;
      end
      if (csr.out_prod[q] != 32'(bad_line) || rsp.count != count) begin
        $error("write error on line %0d after limit %0d: OUT_PROD %0d, count %0d of %0d", bad_line,
               limit, csr.out_prod[q], rsp.count, count);
        errors++;
      end
      bad_armed = 1'b0;
      end_query(q);
    end
    kill_on_limit = 1'b0;


    // ------------------------------------------------------------------------
    // Ordered tuples: random chunk orders with splits, next to an unordered
    // query
    // ------------------------------------------------------------------------
    for (int round = 0; round < 3; round++) begin
      int nv;
      $display("phase: ordered tuples round %0d", round);
      aw_pct = 70 + 10 * round;
      w_pct  = 70 + 10 * round;
      b_pct  = 70 + 10 * round;
      for (int q = 0; q < 2; q++) begin
        nv = 1 + ((round * 2 + q) % LEVELS);
        start_ordered(q, FORM_TUPLES, nv, 2 + q + round);
        plan_ordered(q, $urandom_range(20, 6), $urandom_range(CTX_TOTAL < 16 ? CTX_TOTAL : 16),
                     3, (round == 1) ? 100 : 50, 1'b0);
      end
      start_query(2, FORM_TUPLES, 3, 3);
      for (int c = 0; c < 12; c++) begin
        send_chunk(2, c % LANES, 2, 60);
      end
      for (int q = 0; q < 2; q++) begin
        wait_ordered(q, 100000);
        do_flush(q, rsp, 50000);
        check_ordered(q, rsp, exp_order[q].size());
        end_query(q);
      end
      wait_finishes(2, 50000);
      do_flush(2, rsp, 50000);
      check_tuples(2, rsp, 1'b1);
      end_query(2);
    end
    wait_acks(4000);
    if (window_sends == 0) begin
      $error("no entry went through the reorder window");
      errors++;
    end

    // ------------------------------------------------------------------------
    // Ordered groups: records in key order, shared keys met in commit order
    // ------------------------------------------------------------------------
    $display("phase: ordered groups");
    for (int round = 0; round < 2; round++) begin
      start_ordered(1 + round, FORM_GROUPED, 3, 2);
      plan_ordered(1 + round, $urandom_range(10, 4), GROUP_SLOTS - 1, 3, 0, 1'b1);
      wait_ordered(1 + round, 100000);
      do_flush(1 + round, rsp, 50000);
      check_ordered(1 + round, rsp, exp_order[1+round].size());
      end_query(1 + round);
    end
    wait_acks(4000);

    // ------------------------------------------------------------------------
    // Ordered count form: the finish entries carry the counts
    // ------------------------------------------------------------------------
    $display("phase: ordered count");
    start_ordered(3, FORM_COUNT, 3, 0);
    plan_ordered(3, 12, 6, 0, 0, 1'b0);
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < lane_ctx[l].size(); i++) begin
        int c;
        int last;
        c    = lane_ctx[l][i];
        last = oc_entries[c].size() - 1;
        if (oc_query[c] == 3 && oc_entries[c][last].kind == RES_FINISH) begin
          oc_entries[c][last].count = {32'($urandom_range(3)), 32'($urandom())};
          count_sum[3] += oc_entries[c][last].count;
        end
      end
    end
    wait_ordered(3, 100000);
    do_flush(3, rsp, 50000);
    if (rsp.count != count_sum[3] || csr.out_prod[3] != 0) begin
      $error("ordered count form: completion %0h, expected %0h, %0d lines", rsp.count,
             count_sum[3], csr.out_prod[3]);
      errors++;
    end
    end_query(3);
    wait_acks(4000);

    // ------------------------------------------------------------------------
    // Ordered LIMIT: one tuple, a tuple across a line end, the total, above it
    // ------------------------------------------------------------------------
    $display("phase: ordered limit");
    kill_on_limit = 1'b1;
    for (int c = 0; c < 5; c++) begin
      int                 q;
      int                 nv;
      int                 total;
      logic [COUNT_W-1:0] limit;
      q     = c % QUERIES;
      nv    = (c == 1) ? 3 : 2;
      total = 12 * 2 * BLOCK_IDS;
      case (c)
        0:       limit = 1;
        1:       limit = 6;
        2:       limit = COUNT_W'(total);
        3:       limit = COUNT_W'(total + 1);
        default: limit = COUNT_W'(total / 2 + 3);
      endcase
      start_ordered(q, FORM_TUPLES, nv, 2 + c % 2, limit);
      host_delay = (c % 2 == 0) ? 6 : 1;
      plan_ordered(q, 8, 4, -2, 100, 1'b0);
      if (exp_order[q].size() != total) begin
        $error("ordered limit plan of %0d tuples, not %0d", exp_order[q].size(), total);
        errors++;
      end
      begin
        int waited;
        waited = 0;
        while (limit_events[q] == 0 && !(finishes[q] == chunks_sent[q] && ordered_idle(q)) &&
               waited < 100000) begin
          @(posedge clk);
          waited++;
        end
      end
      repeat (40) @(posedge clk);
      drop_ordered(q);
      repeat (40) @(posedge clk);
      do_flush(q, rsp, 50000);
      check_ordered(q, rsp, (limit <= COUNT_W'(total)) ? int'(limit) : total);
      if (rsp.limit_hit != (limit <= COUNT_W'(total)) || limit_events[q] != int'(rsp.limit_hit)) begin
        $error("ordered limit %0d of %0d tuples: count %0d, limit_hit %0d, %0d events", limit,
               total, rsp.count, rsp.limit_hit, limit_events[q]);
        errors++;
      end
      end_query(q);
    end
    host_delay = 2;
    kill_on_limit = 1'b0;
    wait_acks(4000);

    // ------------------------------------------------------------------------
    // Root run bound: many short root chunks appended ahead of a slow head
    // ------------------------------------------------------------------------
    $display("phase: ordered root run");
    begin
      int stall_cycles;
      host_delay = 12;
      start_ordered(3, FORM_TUPLES, 2, 3);
      plan_ordered(3, 3 * tg_out_pkg::ROOT_NODES, 0, 1, 40, 1'b0);
      stall_cycles = 0;
      while (!(finishes[3] == chunks_sent[3] && ordered_idle(3)) && cycle < WATCHDOG) begin
        @(posedge clk);
        if (stalled[3] && !u_out.ring_stall[3]) stall_cycles++;
      end
      do_flush(3, rsp, 50000);
      check_ordered(3, rsp, exp_order[3].size());
      end_query(3);
      host_delay = 2;
      if (stall_cycles == 0) begin
        $error("the root run never held the dispatcher off");
        errors++;
      end
    end

    // ------------------------------------------------------------------------
    // Full ring while the window holds entries, then the host drains it
    // ------------------------------------------------------------------------
    $display("phase: ordered full ring");
    start_ordered(0, FORM_TUPLES, 3, 2);
    host_run[0] = 1'b0;
    plan_ordered(0, 16, 8, 3, 100, 1'b0);
    repeat (3000) @(posedge clk);
    if (!stalled[0] || u_out.window_held[0] == 0) begin
      $error("ordered full ring: stalled %0d with %0d window entries", stalled[0],
             u_out.window_held[0]);
      errors++;
    end
    host_run[0] = 1'b1;
    wait_ordered(0, 100000);
    do_flush(0, rsp, 50000);
    check_ordered(0, rsp, exp_order[0].size());
    end_query(0);

    // ------------------------------------------------------------------------
    // Abort with the ring full and the window holding entries
    // ------------------------------------------------------------------------
    $display("phase: ordered abort with a full ring");
    for (int round = 0; round < 2; round++) begin
      start_ordered(1, round ? FORM_GROUPED : FORM_TUPLES, 5, 1);
      host_run[1] = 1'b0;
      plan_ordered(1, 16, round ? GROUP_SLOTS - 1 : 8, 3, 100, round);
      repeat (3000) @(posedge clk);
      if (u_out.window_held[1] == 0) begin
        $error("ordered abort: no window entries with the ring full");
        errors++;
      end
      pulse_kill(1);
      repeat (20) @(posedge clk);
      drop_ordered(1);
      // The kill walk passes every window word before the slot is quiet
      wait_quiet(1, WINDOW_WORDS + 100);
      if (!quiet[1]) begin
        $error("aborted ordered query not quiet with its ring full");
        errors++;
      end
      do_flush(1, rsp, 2000);
      check_ordered(1, rsp, -1);
      end_query(1);
    end
    wait_acks(4000);

    // ------------------------------------------------------------------------
    // Abort after LIMIT with a full ring: the abort wins
    // ------------------------------------------------------------------------
    $display("phase: abort after limit");
    kill_on_limit = 1'b1;
    // A ring of two lines holds 16 two-word tuples, and the limit lies two
    // blocks beyond, within reach of the packer slots while the ring is full.
    for (int round = 0; round < 2; round++) begin
      int q;
      int limit;
      q     = 2;
      limit = 16 + 2 * BLOCK_IDS;
      if (round == 0) begin
        start_ordered(q, FORM_TUPLES, 2, 1, limit);
        host_run[q] = 1'b0;
        plan_ordered(q, 12, 4, -2, 100, 1'b0);
      end else begin
        start_query(q, FORM_TUPLES, 2, 1, limit);
        host_run[q] = 1'b0;
        for (int c = 0; c < 8; c++) begin
          send_chunk(q, c % LANES, 2, 100);
        end
      end
      while (limit_events[q] == 0 && cycle < WATCHDOG) begin
        @(posedge clk);
      end
      repeat (200) @(posedge clk);
      @(posedge clk);
      csr.abort[q] <= 1'b1;
      @(posedge clk);
      csr.abort[q] <= 1'b0;
      drop_ordered(q);
      for (int l = 0; l < LANES; l++) begin
        lane_queue[l][q].delete();
      end
      wait_quiet(q, WINDOW_WORDS + 100);
      if (!quiet[q]) begin
        $error("query aborted after its limit not quiet with its ring full");
        errors++;
      end
      do_flush(q, rsp, 2000);
      if (!rsp.aborted || !rsp.limit_hit || rsp.count >= limit) begin
        $error("abort after limit: aborted %0d, limit_hit %0d, count %0d", rsp.aborted,
               rsp.limit_hit, rsp.count);
        errors++;
      end
      if (round == 0) begin
        check_ordered(q, rsp, -1);
      end else begin
        check_tuples(q, rsp, 1'b0);
      end
      end_query(q);
    end
    kill_on_limit = 1'b0;

    // ------------------------------------------------------------------------
    // Window share: two ordered queries with their rings full
    // ------------------------------------------------------------------------
    $display("phase: window share");
    begin
      int most[2];
      start_ordered(0, FORM_TUPLES, 2, 1);
      start_ordered(1, FORM_TUPLES, 4, 1);
      host_run[0] = 1'b0;
      host_run[1] = 1'b0;
      plan_ordered(0, 30, 10, -4, 100, 1'b0);
      plan_ordered(1, 30, 10, -4, 100, 1'b0);
      most = '{0, 0};
      for (int t = 0; t < 4000; t++) begin
        @(posedge clk);
        for (int q = 0; q < 2; q++) begin
          if (u_out.window_reserved[q] > most[q]) most[q] = u_out.window_reserved[q];
        end
      end
      // The checker holds each share to three quarters of the window. Both
      // queries must have had a fair part of it. Only chunks appended before
      // the rings filled are admitted, which keeps each share between a
      // tenth and a quarter of the default window.
      if (most[0] < WINDOW_WORDS / 16 || most[1] < WINDOW_WORDS / 16) begin
        $error("window share: queries reserved at most %0d and %0d words", most[0], most[1]);
        errors++;
      end
      host_run[0] = 1'b1;
      host_run[1] = 1'b1;
      for (int q = 0; q < 2; q++) begin
        wait_ordered(q, 100000);
        do_flush(q, rsp, 50000);
        check_ordered(q, rsp, exp_order[q].size());
        end_query(q);
      end
    end

    // ------------------------------------------------------------------------
    // Horizon: grants only inside it, refusals outside, heads admitted
    // ------------------------------------------------------------------------
    // The lane models check every answer against the broadcasts. Query 0
    // has many splits, query 1 gets its roots so slowly that its list runs
    // empty between them, and query 2 streams unordered.
    $display("phase: horizon");
    begin
      int asked;
      int refused;
      asked   = requests;
      refused = refusals;
      start_ordered(0, FORM_TUPLES, 2, 4);
      start_ordered(1, FORM_TUPLES, 3, 4);
      start_query(2, FORM_TUPLES, 2, 3);
      plan_ordered(0, 12, CTX_TOTAL < 24 ? CTX_TOTAL : 24, 3, 60, 1'b0);
      append_gap = 300;
      plan_ordered(1, 5, 2, 2, 60, 1'b0);
      for (int c = 0; c < 10; c++) begin
        send_chunk(2, c % LANES, 2, 60);
      end
      for (int q = 0; q < 2; q++) begin
        wait_ordered(q, 100000);
        do_flush(q, rsp, 50000);
        check_ordered(q, rsp, exp_order[q].size());
        end_query(q);
      end
      append_gap = 0;
      wait_finishes(2, 50000);
      do_flush(2, rsp, 50000);
      check_tuples(2, rsp, 1'b1);
      end_query(2);
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < QUERIES; q++) begin
          if (ask_ctx[l][q] >= 0) begin
            $error("horizon: lane %0d query %0d request never answered", l, q);
            errors++;
          end
        end
      end
      if (requests == asked || refusals == refused) begin
        $error("horizon: %0d requests and %0d refusals", requests - asked, refusals - refused);
        errors++;
      end
    end

    // ------------------------------------------------------------------------
    // Window kill: a query killed with its share full, and its slot reused
    // ------------------------------------------------------------------------
    // The ring of query 1 is full, so its head's entry waits in the drain
    // register when the kill lands. Query 0 streams ordered meanwhile.
    $display("phase: window kill");
    begin
      int killed_at;
      int waited;
      start_ordered(1, FORM_TUPLES, 4, 1);
      plan_ordered(1, 16, 8, -3, 100, 1'b0);
      start_ordered(0, FORM_TUPLES, 2, 4);
      plan_ordered(0, 10, 6, 3, 70, 1'b0);

      // Stop the host while a head with stored entries drains, and try
      // again until the drain is caught holding an entry with the ring full
      for (int tries = 0; tries < 50; tries++) begin
        host_run[1] = 1'b1;
        waited = 0;
        while ((u_out.window_held[1] < 4 || !u_out.u_window.drain_ready[1]) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        host_run[1] = 1'b0;
        repeat (200) @(posedge clk);
        if (u_out.u_window.drain_ready[1] && stalled[1]) break;
      end
      if (!u_out.u_window.drain_ready[1]) begin
        $error("window kill: the drain of query 1 presents no entry at the kill");
        errors++;
      end
      pulse_kill(1);
      killed_at = cycle;
      repeat (20) @(posedge clk);
      drop_ordered(1);
      wait_quiet(1, 2 * WINDOW_WORDS + 100);
      if (!quiet[1] || cycle - killed_at < WINDOW_WORDS) begin
        $error("window kill: slot quiet %0d after %0d cycles, walk of %0d words", quiet[1],
               cycle - killed_at, WINDOW_WORDS);
        errors++;
      end
      if (u_out.window_held[1] != 0) begin
        $error("window kill: %0d words of the killed query held", u_out.window_held[1]);
        errors++;
      end
      do_flush(1, rsp, 2000);
      check_ordered(1, rsp, -1);
      end_query(1);
      host_run[1] = 1'b1;
      start_ordered(1, FORM_TUPLES, 3, 3);
      plan_ordered(1, 8, 4, 3, 70, 1'b0);
      for (int q = 0; q < 2; q++) begin
        wait_ordered(q, 100000);
        do_flush(q, rsp, 50000);
        check_ordered(q, rsp, exp_order[q].size());
        end_query(q);
      end
    end

    // ------------------------------------------------------------------------
    // Drain rate: the next head holds a full share of window entries
    // ------------------------------------------------------------------------
    // Root chunk 0 keeps its finish back until chunk 1, one tuple line a
    // block, has filled the share. Query 2 changes heads meanwhile.
    $display("phase: drain rate");
    begin
      int c0;
      int c1;
      int waited;
      int pops;
      int first_pop;
      int last_pop;
      int blocked;
      int target;
      aw_pct = 100;
      w_pct  = 100;
      b_pct  = 100;
      target = WIN_SHARE - 4;
      start_ordered(0, FORM_TUPLES, 1, 10);
      plan_ordered(0, 2, 0, -(target - 1), 100, 1'b0);
      c0 = root_ctx[0][0];
      c1 = root_ctx[0][1];
      oc_hold_finish[c0] = 1'b1;
      start_ordered(2, FORM_TUPLES, 2, 6);
      waited = 0;
      while (u_out.window_held[0] < target && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      if (u_out.window_held[0] < target) begin
        $error("drain rate: %0d of %0d entries stored", u_out.window_held[0], target);
        errors++;
      end
      plan_ordered(2, 24, 4, 1, 50, 1'b0);
      repeat (40) @(posedge clk);
      oc_hold_finish[c0] = 1'b0;
      pops      = 0;
      first_pop = -1;
      last_pop  = 0;
      blocked   = 0;
      waited    = 0;
      while (pops < target && waited < 20000) begin
        @(posedge clk);
        waited++;
        if (u_out.drain_pop && u_out.drain_query == 0) begin
          pops++;
          if (first_pop < 0) first_pop = cycle;
          last_pop = cycle;
        end
        // A cycle is lost when the arbiter takes nothing while the drain
        // has packer room and presents no entry
        if (first_pop >= 0 && pops < target && u_out.u_intake.slot_free[0] &&
            !u_out.drain_ready[0] && !u_out.u_intake.grant_valid_any) begin
          blocked++;
        end
      end
      $display("measure: drain of %0d entries in %0d cycles, %0d lost with packer room",
               pops, last_pop - first_pop + 1, blocked);
      if (pops < target || blocked > 1) begin
        $error("drain rate: %0d entries in %0d cycles, %0d blocked", pops,
               last_pop - first_pop + 1, blocked);
        errors++;
      end
      for (int q = 0; q < 3; q += 2) begin
        wait_ordered(q, 100000);
        do_flush(q, rsp, 50000);
        check_ordered(q, rsp, exp_order[q].size());
        end_query(q);
      end
      aw_pct = 70;
      w_pct  = 70;
      b_pct  = 70;
    end

    // ------------------------------------------------------------------------
    // Head load: window entries of the next head around its head change
    // ------------------------------------------------------------------------
    // Chunks of one or two blocks on fast lanes, so that window entries of
    // the next head arrive in the cycles around each head load, with its
    // node empty and with words held.
    $display("phase: head load");
    send_pct  = 100;
    gap_least = 1 << 30;
    gap_sum   = 0;
    gap_count = 0;
    for (int q = 0; q < QUERIES; q++) begin
      finish_at[q] = -1;
    end
    for (int round = 0; round < 2; round++) begin
      start_ordered(3, FORM_TUPLES, 2, 5);
      plan_ordered(3, 40, CTX_TOTAL < 24 ? CTX_TOTAL : 24, round + 1, 100, 1'b0);
      wait_ordered(3, 100000);
      do_flush(3, rsp, 50000);
      check_ordered(3, rsp, exp_order[3].size());
      end_query(3);
    end
    send_pct = 80;
    if (gap_count != 0) begin
      $display("measure: %0d head changes into stored entries, least gap %0d cycles, mean %0d",
               gap_count, gap_least, gap_sum / gap_count);
    end

    // ------------------------------------------------------------------------
    // Head request: a request held for room whose chunk becomes the head
    // ------------------------------------------------------------------------
    $display("phase: head request");
    begin
      int c0;
      int c1;
      int waited;
      int head_at;
      start_ordered(0, FORM_TUPLES, 1, 10);
      plan_ordered(0, 12, 0, -48, 100, 1'b0);
      c0 = root_ctx[0][0];
      c1 = root_ctx[0][1];
      oc_hold_finish[c0] = 1'b1;
      oc_hold[c1]        = 1'b1;
      waited = 0;
      while (u_out.window_reserved[0] < WIN_SHARE - 2 && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      if (u_out.window_reserved[0] < WIN_SHARE - 2) begin
        $error("head request: share of %0d words not full", u_out.window_reserved[0]);
        errors++;
      end
      oc_hold[c1] = 1'b0;
      waited = 0;
      while (!u_out.u_grant.hold_valid[oc_lane[c1]*QUERIES] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!u_out.u_grant.hold_valid[oc_lane[c1]*QUERIES]) begin
        $error("head request: the request of chunk 1 is not held for room");
        errors++;
      end
      repeat (50) @(posedge clk);
      oc_hold_finish[c0] = 1'b0;
      waited = 0;
      while (!(u_out.head_valid[0] && u_out.head_chunk[0] == oc_chunk[c1]) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      head_at = cycle;
      waited = 0;
      while (oc_asking[c1] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      if (oc_asking[c1] || cycle - head_at > LANES * QUERIES + 2 + 2) begin
        $error("head request: answered %0d cycles after the head change", cycle - head_at);
        errors++;
      end
      wait_ordered(0, 100000);
      do_flush(0, rsp, 50000);
      check_ordered(0, rsp, exp_order[0].size());
      end_query(0);
    end

    // ------------------------------------------------------------------------
    // Flushes of every query at once, under slow write responses
    // ------------------------------------------------------------------------
    // Each flush step writes a partial line, so every query waits for its
    // write response while the others finish and answer their flushes.
    $display("phase: flush overlap");
    b_pct = 10;
    for (int q = 0; q < QUERIES; q++) begin
      start_query(q, FORM_TUPLES, q + 2, 3);
    end
    for (int c = 0; c < 3; c++) begin
      for (int q = 0; q < QUERIES; q++) begin
        send_chunk(q, (c + q) % LANES, 2, 70);
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      wait_finishes(q, 50000);
    end
    begin
      flush_rsp_t           answer [QUERIES];
      logic     [QUERIES-1:0] answered;
      int                   waited;
      answered = '0;
      waited   = 0;
      fork
        begin
          for (int q = 0; q < QUERIES; q++) begin
            flush.flush_valid <= 1'b1;
            flush.flush_query <= QID_W'(q);
            do @(posedge clk); while (!flush.flush_ready);
          end
          flush.flush_valid <= 1'b0;
        end
        begin
          while (answered != '1 && waited < 50000) begin
            @(posedge clk);
            waited++;
            if (flush.done_valid) begin
              if (answered[flush.done_query]) begin
                $error("query %0d flush answered twice", flush.done_query);
                errors++;
              end
              answer[flush.done_query]   = flush.done;
              answered[flush.done_query] = 1'b1;
            end
          end
        end
      join
      if (answered != '1) begin
        $error("flushes answered for queries %b only", answered);
        errors++;
      end
      b_pct = 70;
      for (int q = 0; q < QUERIES; q++) begin
        check_tuples(q, answer[q], 1'b1);
        end_query(q);
      end
    end

    // ------------------------------------------------------------------------
    // Reset under ordered traffic, then a clean ordered query
    // ------------------------------------------------------------------------
    $display("phase: ordered reset");
    start_ordered(2, FORM_TUPLES, 3, 2);
    plan_ordered(2, 12, 8, 3, 70, 1'b0);
    repeat (300) @(posedge clk);
    do_reset();
    start_ordered(2, FORM_TUPLES, 3, 2);
    plan_ordered(2, 12, 8, 3, 70, 1'b0);
    wait_ordered(2, 100000);
    do_flush(2, rsp, 50000);
    check_ordered(2, rsp, exp_order[2].size());
    end_query(2);
    wait_acks(4000);
    if (errors == 0) begin
      $display("cycles: %0d", cycle);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
