// ============================================================================
// tb_lane_split.sv : Two lanes that split work between them
// ============================================================================

`timescale 1ns / 1ps

module tb_lane_split #(
    parameter int NV       = 40,
    parameter int WATCHDOG = 400000
);
  import tg_pkg::*;
  import tg_lane_pkg::*;
  import tb_lane_order_pkg::*;

  import "DPI-C" function void tg_mem_clear();
  import "DPI-C" function void tg_mem_write32(
    input longint addr,
    input int value
  );
  import "DPI-C" function void tg_mem_write64(
    input longint addr,
    input longint value
  );
  import "DPI-C" function int tg_ref_run(
    input longint desc,
    input int read_error
  );
  import "DPI-C" function void tg_ref_reset();
  import "DPI-C" function int tg_ref_status(input int h);
  import "DPI-C" function longint tg_ref_count(input int h);
  import "DPI-C" function longint tg_ref_err_addr(input int h);
  import "DPI-C" function int tg_ref_key(
    input int h,
    input longint t,
    input int v
  );

  localparam int NL = 2;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tg_plan_if plan ();
  tg_ctl_if ctl ();
  tg_work_if work[NL] ();
  tg_split_if split[NL] ();
  tg_line_if line[NL] ();
  tg_stream_if stream[NL] ();
  tg_result_if result[NL] ();
  tg_err_if err[NL] ();
  logic [NL-1:0][QUERIES-1:0] quiet;

  for (genvar l = 0; l < NL; l++) begin : g_lane
    tg_lane #(
        .LANE_ID(l)
    ) dut (
        .clk   (clk),
        .rst_n (rst_n),
        .plan  (plan.unit),
        .ctl   (ctl.unit),
        .work  (work[l].lane),
        .split (split[l].lane),
        .line  (line[l].lane),
        .stream(stream[l].lane),
        .result(result[l].lane),
        .err   (err[l].src),
        .quiet (quiet[l])
    );

  end

  // ==========================================================================
  // Stream server: lines in list order after a random delay
  // ==========================================================================
  int stream_opens;

  for (genvar l = 0; l < NL; l++) begin : g_stream
    bit     on  [STREAMS];
    longint next[STREAMS];
    longint left[STREAMS];
    longint due [STREAMS];

    assign stream[l].data_err = '0;

    always @(posedge clk) begin
      if (!rst_n) begin
        foreach (on[k]) on[k] = 1'b0;
        stream[l].open_ready <= 1'b0;
        stream[l].data_valid <= '0;
      end else begin
        if (stream[l].open_valid && stream[l].open_ready) begin
          int k;
          k       = stream[l].open.stream;
          on[k]   = 1'b1;
          next[k] = stream[l].open.line;
          left[k] = stream[l].open.lines;
          due[k]  = cycle + $urandom_range(10, 60);
          stream_opens++;
        end
        stream[l].open_ready <= ($urandom_range(0, 99) < 70);
        for (int k = 0; k < STREAMS; k++) begin
          if (stream[l].close[k]) begin
            on[k] = 1'b0;
            stream[l].data_valid[k] <= 1'b0;
          end else begin
            if (stream[l].data_valid[k] && stream[l].data_ready[k]) begin
              next[k]++;
              left[k]--;
              stream[l].data_valid[k] <= 1'b0;
            end
            if ((!stream[l].data_valid[k] || stream[l].data_ready[k]) && on[k] && (left[k] > 0)
                && (cycle >= due[k]) && ($urandom_range(0, 99) < 85)) begin
              stream[l].data_valid[k] <= 1'b1;
              stream[l].data[k]       <= mem.exists(next[k]) ? mem[next[k]] : {16{32'hDEAD_BEEF}};
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory image
  // ==========================================================================
  localparam longint OFF_BASE = 64'h1_0000;
  localparam longint NBR_BASE = 64'h2_0000;

  bit                           adj   [  NV]    [NV];
  int                           off   [NV+1];
  int unsigned                  nbr   [   $];
  logic            [LINE_W-1:0] mem   [longint];
  longint unsigned              cycle;

  function automatic void poke32(longint addr, logic [31:0] value);
    longint l;
    l = addr >> 6;
    if (!mem.exists(l)) mem[l] = '0;
    mem[l][(addr[5:0]>>2)*32+:32] = value;
    tg_mem_write32(addr, value);
  endfunction

  function automatic void clear_image();
    mem.delete();
    nbr.delete();
    tg_mem_clear();
  endfunction

  function automatic logic [31:0] peek32(longint addr);
    longint l;
    l = addr >> 6;
    return mem.exists(l) ? mem[l][(addr[5:0]>>2)*32+:32] : 32'hDEAD_BEEF;
  endfunction

  task automatic write_graph();
    clear_image();
    for (int i = 0; i < NV; i++) begin
      off[i] = nbr.size();
      for (int j = 0; j < NV; j++) if (adj[i][j]) nbr.push_back(j);
    end
    off[NV] = nbr.size();
    for (int i = 0; i <= NV; i++) begin
      poke32(OFF_BASE + 8 * i, off[i]);
      poke32(OFF_BASE + 8 * i + 4, 0);
    end
    foreach (nbr[p]) poke32(NBR_BASE + 4 * p, nbr[p]);
  endtask

  task automatic random_graph(int seed, int density);
    int unused;
    unused = $urandom(seed);
    foreach (adj[i, j]) adj[i][j] = 0;
    for (int i = 0; i < NV; i++) begin
      for (int j = i + 1; j < NV; j++) begin
        if ($urandom_range(0, 99) < density || (i == 3 && j > NV / 2)) begin
          adj[i][j] = 1;
          adj[j][i] = 1;
        end
      end
    end
    write_graph();
  endtask

  // ==========================================================================
  // Cache model per lane
  // ==========================================================================
  typedef struct {
    longint unsigned due;
    line_req_t       req;
  } pending_t;

  // Lane 0 gets this line 400 cycles late, so that the other lane reads it first.
  longint slow_line = -1;

  for (genvar l = 0; l < NL; l++) begin : g_cache
    pending_t pending[$];

    always @(posedge clk) begin
      if (!rst_n) pending.delete();
      line[l].req_ready <= ($urandom_range(0, 99) < 85);
      if (line[l].req_valid && line[l].req_ready) begin
        pending_t p;
        p.req = line[l].req;
        p.due = cycle + $urandom_range(3, 30);
        if ((l == 0) && (longint'(p.req.line) == slow_line)) p.due += 400;
        pending.push_back(p);
      end
      line[l].rsp_valid <= 1'b0;
      if (pending.size() > 0 && $urandom_range(0, 3) != 0) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        if (pending[pick].due <= cycle) begin
          line_rsp_t r;
          r.tag = pending[pick].req.tag;
          r.status = ($urandom_range(0, 99) < 3) ? RSP_RETRY : RSP_OK;
          r.data = mem.exists(pending[pick].req.line) ?
              mem[pending[pick].req.line] : {16{32'hDEAD_BEEF}};
          line[l].rsp_valid <= 1'b1;
          line[l].rsp       <= r;
          pending.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Output model: results, credits and registration
  // ==========================================================================
  int              tuples        [string];
  longint unsigned groups        [int];
  longint unsigned got_count;
  int              finishes;
  int              registered;
  int              messages;
  int              errors;
  longint unsigned last_progress;
  err_event_t      events        [$];
  int              event_lanes   [$];
  order_model      model = new(NL);

  // Window requests of every lane are taken between the edges, and the
  // answers and admissions go out at the next edge.
  logic [NL-1:0]              request_valid;
  logic [NL-1:0][QID_W-1:0]   request_query;
  logic [NL-1:0][CHUNK_W-1:0] request_chunk;
  logic [NL-1:0][CTX_W-1:0]   request_context;
  int                         request_donors;
  int                         head_requests;

  always @(negedge clk) begin
    for (int l = 0; l < NL; l++) begin
      if (rst_n && request_valid[l]) begin
        model.request(l, int'(request_query[l]), int'(request_chunk[l]), int'(request_context[l]));
      end
    end
    model.step(rst_n && ctl.active[0] && !ctl.kill[0]);
  end

  for (genvar l = 0; l < NL; l++) begin : g_out
    int credit_delay[$];
    int ack_delay   [$];

    assign request_valid[l]   = result[l].window_request;
    assign request_query[l]   = result[l].window_query;
    assign request_chunk[l]   = result[l].window_chunk;
    assign request_context[l] = result[l].window_context;

    always @(posedge clk) begin
      result[l].window_answer         <= model.answer_valid[l];
      result[l].window_granted        <= model.answer_granted[l];
      result[l].window_answer_context <= CTX_W'(model.answer_ctx[l]);
      result[l].horizon_valid         <= model.horizon_valid;
      result[l].horizon_query         <= '0;
      result[l].horizon_chunk         <= CHUNK_W'(model.horizon_chunk);
    end

    // Root chunks enter the order as they are handed out, and split chunks
    // as their registration arrives.
    always @(posedge clk) begin
      if (rst_n && work[l].item_valid && work[l].item_ready && !work[l].item.split
          && ctl.active[0] && !ctl.kill[0] && (work[l].item.epoch == ctl.epoch[0])) begin
        model.append(work[l].item.chunk);
      end
    end

    always @(posedge clk) begin
      result[l].head_valid    <= {{(QUERIES - 1) {1'b0}}, model.head_valid()};
      result[l].head_chunk    <= '0;
      result[l].head_chunk[0] <= CHUNK_W'(model.head());
    end

    always @(posedge clk) begin
      result[l].ready         <= ($urandom_range(0, 99) < 70);
      result[l].credit_valid  <= 1'b0;
      result[l].credit_query  <= 0;
      result[l].reg_ack       <= 1'b0;
      if (!rst_n) begin
        credit_delay.delete();
        ack_delay.delete();
      end
      if (result[l].valid && result[l].ready) begin
        result_t r;
        r = result[l].result;
        messages++;
        last_progress <= cycle;
        if (model.take(l, r)) credit_delay.push_back($urandom_range(1, 6));
        unique case (r.kind)
          RES_FINISH: begin
            finishes++;
            got_count += r.count;
          end
          RES_BLOCK: begin
            for (int i = 0; i < BLOCK_IDS; i++) begin
              if (r.mask[i]) begin
                string key;
                key = "";
                for (int v = 0; v < r.depth; v++) key = {key, $sformatf("%0d,", r.prefix[v])};
                key = {key, $sformatf("%0d", r.keys[i])};
                tuples[key]++;
              end
            end
          end
          RES_GROUP: begin
            groups[int'(r.prefix[0])] += r.count;
          end
          RES_SPLIT: begin
            // A registration takes no credit and is acknowledged in order.
            registered++;
            ack_delay.push_back($urandom_range(1, 20));
          end
          default: begin
            $error("lane %0d: result kind %0d", l, r.kind);
            errors++;
          end
        endcase
      end
      foreach (credit_delay[k]) credit_delay[k]--;
      if (credit_delay.size() > 0 && credit_delay[0] <= 0) begin
        result[l].credit_valid <= 1'b1;
        void'(credit_delay.pop_front());
      end
      foreach (ack_delay[k]) ack_delay[k]--;
      if (ack_delay.size() > 0 && ack_delay[0] <= 0) begin
        result[l].reg_ack <= 1'b1;
        void'(ack_delay.pop_front());
      end
    end

    // A lane event kills its query, as the error unit does.
    always @(posedge clk) begin
      if (rst_n && err[l].valid) begin
        $display("lane %0d event code %0d address %h", l, err[l].ev.code, err[l].ev.addr);
        events.push_back(err[l].ev);
        event_lanes.push_back(l);
        ctl.kill[err[l].ev.query] <= 1'b1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > last_progress + WATCHDOG) begin
      $error("watchdog: no result message for %0d cycles", WATCHDOG);
      $finish;
    end
  end

  // ==========================================================================
  // Dispatcher model: root chunks, split requests and beat forwarding
  // ==========================================================================
  int splits_asked;
  int splits_taken;
  int splits_refused;
  int within_taken;
  int split_forms[4];
  int wait_donors;
  // BLOCK hand-overs of one candidate, with a gallop pending, with LABEL pending
  int block_single;
  int block_moved;
  int block_label;
  int next_chunk;
  bit splitting;
  int split_pct;

  // Work items of a lane are driven by one process at a time.
  semaphore work_lock[NL];

  initial begin
    foreach (work_lock[l]) work_lock[l] = new(1);
  end

  task automatic send_item(int l, work_t item);
    work_lock[l].get(1);
    @(negedge clk);
    case (l)
      0: begin
        work[0].item_valid = 1'b1;
        work[0].item       = item;
        while (!work[0].item_ready) @(negedge clk);
        @(negedge clk);
        work[0].item_valid = 1'b0;
      end
      default: begin
        work[1].item_valid = 1'b1;
        work[1].item       = item;
        while (!work[1].item_ready) @(negedge clk);
        @(negedge clk);
        work[1].item_valid = 1'b0;
      end
    endcase
    work_lock[l].put(1);
  endtask

  // The donor's beats go to the target lane behind a split item.
  task automatic forward_beats(int donor, int target, work_t item);
    bit last;
    work_lock[target].get(1);
    @(negedge clk);
    if (target == 0) begin
      work[0].item_valid = 1'b1;
      work[0].item       = item;
      while (!work[0].item_ready) @(negedge clk);
      @(negedge clk);
      work[0].item_valid = 1'b0;
    end else begin
      work[1].item_valid = 1'b1;
      work[1].item       = item;
      while (!work[1].item_ready) @(negedge clk);
      @(negedge clk);
      work[1].item_valid = 1'b0;
    end
    last = 1'b0;
    while (!last) begin
      if (donor == 0) begin
        while (!split[0].beat_valid) @(negedge clk);
        last = split[0].beat.last;
        work[1].beat_valid = 1'b1;
        work[1].beat_last = split[0].beat.last;
        work[1].beat_data = split[0].beat.data;
        while (!work[1].beat_ready) @(negedge clk);
        split[0].beat_ready = 1'b1;
        @(negedge clk);
        split[0].beat_ready = 1'b0;
        work[1].beat_valid  = 1'b0;
      end else begin
        while (!split[1].beat_valid) @(negedge clk);
        last = split[1].beat.last;
        work[0].beat_valid = 1'b1;
        work[0].beat_last = split[1].beat.last;
        work[0].beat_data = split[1].beat.data;
        while (!work[0].beat_ready) @(negedge clk);
        split[1].beat_ready = 1'b1;
        @(negedge clk);
        split[1].beat_ready = 1'b0;
        work[0].beat_valid  = 1'b0;
      end
    end
    split[0].beat_ready = 1'b0;
    split[1].beat_ready = 1'b0;
    work_lock[target].put(1);
  endtask

  // One split request from lane donor to lane target, waiting for its reply
  task automatic ask_split(int donor, int target, output bit accepted);
    split_req_t req;
    work_t      item;
    req             = '0;
    req.query       = 0;
    req.epoch       = ctl.epoch[0];
    req.chunk       = next_chunk;
    req.group_valid = 1'b1;
    req.group       = next_chunk % GROUP_SLOTS;
    req.target      = target;
    item            = '0;
    item.query      = 0;
    item.epoch      = ctl.epoch[0];
    item.chunk      = next_chunk;
    item.split      = 1'b1;
    next_chunk++;
    splits_asked++;
    @(negedge clk);
    if (donor == 0) begin
      split[0].req_valid = 1'b1;
      split[0].req       = req;
      while (!split[0].req_ready) @(negedge clk);
      @(negedge clk);
      split[0].req_valid = 1'b0;
    end else begin
      split[1].req_valid = 1'b1;
      split[1].req       = req;
      while (!split[1].req_ready) @(negedge clk);
      @(negedge clk);
      split[1].req_valid = 1'b0;
    end
    fork
      begin
        // Beats appear only for an accepted split.
        if (donor == 0) begin
          while (!split[0].beat_valid && !split[0].rep_valid) @(negedge clk);
          if (split[0].beat_valid) forward_beats(0, 1, item);
        end else begin
          while (!split[1].beat_valid && !split[1].rep_valid) @(negedge clk);
          if (split[1].beat_valid) forward_beats(1, 0, item);
        end
      end
      begin
        if (donor == 0) begin
          while (!split[0].rep_valid) @(posedge clk);
          accepted = split[0].rep.accepted;
        end else begin
          while (!split[1].rep_valid) @(posedge clk);
          accepted = split[1].rep.accepted;
        end
      end
    join
    if (accepted) splits_taken++;
    else splits_refused++;
  endtask

  // Splits run until the query is drained, from the busier lane to the other.
  // With +WITHIN every other split stays in the donor's lane. No item goes to
  // that lane from the request to the reply, and the request is made only
  // when the lane has an idle context, as the dispatcher's reservation
  // guarantees.
  task automatic split_loop();
    while (splitting) begin
      int donor;
      bit accepted;
      repeat ($urandom_range(10, 150)) @(posedge clk);
      if (!splitting) break;
      donor = (split[1].splittable[0] && !split[0].splittable[0]) ? 1
            : (split[0].splittable[0] && !split[1].splittable[0]) ? 0
            : $urandom_range(0, 1);
      if ($urandom_range(0, 99) >= split_pct) continue;
      if ($test$plusargs("WITHIN") && ($urandom_range(0, 1) == 1)) begin
        work_lock[donor].get(1);
        repeat (3) @(posedge clk);
        if (((donor == 0) ? work[0].idle : work[1].idle) != 0) begin
          ask_split(donor, donor, accepted);
          within_taken += int'(accepted);
        end
        work_lock[donor].put(1);
        continue;
      end
      if (donor == 0 && work[1].idle == 0) continue;
      if (donor == 1 && work[0].idle == 0) continue;
      ask_split(donor, 1 - donor, accepted);
    end
  endtask

  // Root chunks go to lane 0 only, so lane 1 gets work by splits alone.
  task automatic run_query(int chunks, int lo, int hi);
    int sent;
    sent       = 0;
    finishes   = 0;
    registered = 0;
    next_chunk = 0;
    splitting  = 1'b1;
    fork
      begin
        for (int c = 0; c < chunks; c++) begin
          work_t item;
          item       = '0;
          item.query = 0;
          item.epoch = ctl.epoch[0];
          item.chunk = next_chunk++;
          item.lo    = lo + (c * (hi - lo)) / chunks;
          item.hi    = lo + ((c + 1) * (hi - lo)) / chunks;
          send_item(0, item);
          sent++;
        end
        while (finishes < sent + splits_taken || splits_asked != splits_taken + splits_refused)
        @(posedge clk);
        splitting = 1'b0;
      end
      split_loop();
    join
    repeat (30) @(posedge clk);
    if (!quiet[0][0] || !quiet[1][0]) begin
      $error("lanes not quiet after the last finish");
      errors++;
    end
    if (registered != splits_taken) begin
      $error("%0d registrations for %0d accepted splits", registered, splits_taken);
      errors++;
    end
  endtask

  // ==========================================================================
  // Plans and references
  // ==========================================================================
  task automatic load_plan(form_e form, int nvars, var_t vrec[LEVELS], rel_t rrec[$],
                           bit ordered = 1'b0);
    plan_wr_t wr;
    model.start(ordered);
    wr              = '0;
    wr.kind         = PLAN_QUERY;
    wr.query        = 0;
    wr.qrec.form    = form;
    wr.qrec.ordered = ordered;
    wr.qrec.nvars   = nvars;
    wr.qrec.nrel    = rrec.size();
    wr.qrec.root_hi = NV;
    @(posedge clk);
    plan.valid <= 1'b1;
    plan.wr    <= wr;
    foreach (rrec[r]) begin
      wr       = '0;
      wr.kind  = PLAN_REL;
      wr.index = r;
      wr.rrec  = rrec[r];
      @(posedge clk);
      plan.wr <= wr;
    end
    for (int v = 0; v < LEVELS; v++) begin
      wr       = '0;
      wr.kind  = PLAN_VAR;
      wr.index = v;
      wr.vrec  = vrec[v];
      @(posedge clk);
      plan.wr <= wr;
    end
    @(posedge clk);
    plan.valid <= 1'b0;
  endtask

  function automatic rel_t graph_rel(int n);
    rel_t r;
    r          = '0;
    r.off_base = OFF_BASE;
    r.nbr_base = NBR_BASE;
    r.n        = n;
    r.e        = nbr.size();
    return r;
  endfunction

  function automatic var_t clique_var(int v);
    var_t r;
    r = '0;
    r.natoms = v;
    for (int a = 0; a < v; a++) begin
      r.atoms[a].rel = 0;
      r.atoms[a].src = a;
    end
    if (v > 0) r.gt_mask = 6'(1 << (v - 1));
    return r;
  endfunction

  // k-cliques in increasing vertex order, as tuples and per first vertex
  function automatic void ref_cliques(int k, int depth, int keys[LEVELS], ref int want[string],
                                      ref longint unsigned per_root[int]);
    if (depth == k) begin
      string key;
      key = "";
      for (int v = 0; v < k - 1; v++) key = {key, $sformatf("%0d,", keys[v])};
      key = {key, $sformatf("%0d", keys[k-1])};
      want[key]++;
      per_root[keys[0]]++;
      return;
    end
    for (int x = (depth == 0) ? 0 : keys[depth-1] + 1; x < NV; x++) begin
      bit ok;
      ok = 1'b1;
      for (int v = 0; v < depth; v++) if (!adj[keys[v]][x]) ok = 1'b0;
      if (ok) begin
        keys[depth] = x;
        ref_cliques(k, depth + 1, keys, want, per_root);
      end
    end
  endfunction

  task automatic end_query();
    ctl.active[0] = 1'b0;
    ctl.kill[0]   = 1'b0;
    repeat (3) @(posedge clk);
    ctl.epoch[0] = ctl.epoch[0] + 1'b1;
    events.delete();
    event_lanes.delete();
  endtask

  task automatic start_counts();
    splits_asked   = 0;
    splits_taken   = 0;
    splits_refused = 0;
    got_count      = 0;
    foreach (split_forms[f]) split_forms[f] = 0;
    wait_donors = 0;
    request_donors = 0;
    head_requests  = 0;
    tuples.delete();
    groups.delete();
  endtask

  // Ordered 4-cliques with window requests held for up to 300 cycles, so
  // that donors are picked and heads move while requests are out
  task automatic request_out_case();
    model.hold_max = 300;
    clique_case("request_out, 4-clique tuples, ordered", 4, FORM_TUPLES, 3, 1'b1);
    model.hold_max = 8;
    $display("request_out: %0d donor picks with a request of the lane out, %0d requests, %0d delays",
             request_donors, model.requests, model.delays);
    $display("request_out: %0d cycles of a head context waiting on its request, %0d window entries of the head",
             head_requests, model.head_window_entries);
    if (request_donors == 0) begin
      $error("request_out: no donor was picked while a window request was out");
      errors++;
    end
  endtask

  // One clique query in one form, split repeatedly, against the reference
  task automatic clique_case(string name, int k, form_e form, int chunks, bit ordered = 1'b0);
    var_t            vrec    [LEVELS];
    int              keys    [LEVELS];
    int              want    [string];
    longint unsigned per_root[int];
    longint unsigned total;
    int              bad;
    foreach (vrec[v]) vrec[v] = (v < k) ? clique_var(v) : '0;
    foreach (keys[v]) keys[v] = 0;
    ref_cliques(k, 0, keys, want, per_root);
    total = 0;
    foreach (per_root[r]) total += per_root[r];
    load_plan(form, k, vrec, '{graph_rel(NV)}, ordered);
    ctl.active[0] = 1'b1;
    start_counts();
    run_query(chunks, 0, NV);
    model.check_drained(name);
    bad = 0;
    unique case (form)
      FORM_TUPLES: begin
        foreach (want[t]) if (!tuples.exists(t) || tuples[t] != 1) bad++;
        foreach (tuples[t]) if (!want.exists(t)) bad++;
        $display("%s: %0d tuples, expected %0d, %0d wrong", name, tuples.size(), want.size(), bad);
      end
      FORM_COUNT: begin
        bad = (got_count != total);
        $display("%s: count %0d, expected %0d", name, got_count, total);
      end
      default: begin
        foreach (per_root[r]) if (!groups.exists(r) || groups[r] != per_root[r]) bad++;
        foreach (groups[r]) if (!per_root.exists(r) && groups[r] != 0) bad++;
        $display("%s: %0d groups, expected %0d, %0d wrong", name, groups.size(), per_root.size(),
                 bad);
      end
    endcase
    $display("%s: %0d splits asked, %0d taken, %0d refused, forms %0d %0d %0d %0d", name,
             splits_asked, splits_taken, splits_refused, split_forms[0], split_forms[1],
             split_forms[2], split_forms[3]);
    $display("%s: %0d window entries, %0d donors waiting for a window credit", name,
             model.window_entries, wait_donors);
    if (bad != 0) begin
      $error("%s: results differ from the reference", name);
      errors++;
    end
    if (splits_taken == 0) begin
      $error("%s: no split was taken", name);
      errors++;
    end
    end_query();
  endtask

  // Hand-over forms seen at the donors, and donors that waited for a window
  // credit when the split reached them

  for (genvar l = 0; l < NL; l++) begin : g_forms
    always @(posedge clk) begin
      if (split[l].rep_valid && split[l].rep.accepted) begin
        split_forms[g_lane[l].dut.u_split.hand.form]++;
        if (g_lane[l].dut.u_split.hand.form == HAND_BLOCK) begin
          if ($countones(g_lane[l].dut.u_split.hand.mask) == 1) block_single++;
          if (g_lane[l].dut.u_split.hand.moved) block_moved++;
          if (g_lane[l].dut.u_split.hand.label) block_label++;
        end
      end
      if ((g_lane[l].dut.u_ctx.u_res.u_window.is_head & g_lane[l].dut.u_ctx.u_res.requested
           & g_lane[l].dut.u_ctx.ctx_wait) != '0)
        head_requests++;
      if (g_lane[l].dut.u_ctx.inj_go && (g_lane[l].dut.u_ctx.inj_op == OP_SPLIT)) begin
        if (g_lane[l].dut.u_ctx.ctx_wait[g_lane[l].dut.u_ctx.inj_ctx]) wait_donors++;
        // Donor picks while a request of the lane is out
        if (g_lane[l].dut.u_ctx.u_res.requested != '0) request_donors++;
        if (g_lane[l].dut.u_ctx.u_res.requested[g_lane[l].dut.u_ctx.inj_ctx]) begin
          $error("lane %0d: context %0d taken as a donor with a window request out", l,
                 g_lane[l].dut.u_ctx.inj_ctx);
          errors++;
        end
      end
    end
  end

  // ==========================================================================
  // One long list: vertex 0 with LEN neighbors, every third key
  // ==========================================================================
  localparam int LEN = 400;

  task automatic long_list();
    clear_image();
    for (int i = 0; i < LEN; i++) nbr.push_back(3 * i);
    poke32(OFF_BASE, 0);
    poke32(OFF_BASE + 4, 0);
    poke32(OFF_BASE + 8, LEN);
    poke32(OFF_BASE + 12, 0);
    foreach (nbr[p]) poke32(NBR_BASE + 4 * p, nbr[p]);
  endtask

  function automatic void path_plan(output var_t vrec[LEVELS]);
    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 1;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[0].src = 0;
  endfunction

  task automatic wait_quiet(string name);
    int waited;
    waited = 0;
    while (!(quiet[0][0] && quiet[1][0] && !work[0].busy && !work[1].busy) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100000) begin
      $error("%s: lanes not quiet", name);
      errors++;
    end
  endtask

  // A split of the long list, with a duplicate key placed across the boundary
  // once the donor has decided where it splits.
  task automatic boundary_case(string name, bit duplicate, bit do_split);
    var_t  vrec[LEVELS];
    work_t item;
    bit    accepted;
    long_list();
    path_plan(vrec);
    load_plan(FORM_COUNT, 2, vrec, '{graph_rel(1)});
    ctl.active[0] = 1'b1;
    start_counts();
    finishes   = 0;
    registered = 0;
    next_chunk = 1;
    item       = '0;
    item.epoch = ctl.epoch[0];
    item.hi    = 1;
    send_item(0, item);
    accepted = 1'b0;
    if (duplicate && !do_split) poke32(NBR_BASE + 4 * 208, peek32(NBR_BASE + 4 * 207));
    if (do_split) begin
      repeat (150) @(posedge clk);
      fork
        ask_split(0, 1, accepted);
        if (duplicate) begin
          while (g_lane[0].dut.u_split.state != 3'd4 && !split[0].rep_valid) @(posedge clk);
          if (!split[0].rep_valid) begin
            longint mid;
            mid = g_lane[0].dut.u_split.hand.start;
            poke32(NBR_BASE + 4 * mid, peek32(NBR_BASE + 4 * (mid - 1)));
            $display("%s: split at position %0d, key %0d placed twice", name, mid, peek32(
                     NBR_BASE + 4 * mid));
          end
        end
      join
      if (!accepted) begin
        $error("%s: split refused", name);
        errors++;
      end
    end
    if (duplicate) begin
      wait_quiet(name);
      if (events.size() != 1 || events[0].code != ST_LIST_ORDER) begin
        $error("%s: %0d events, expected one LIST_ORDER", name, events.size());
        errors++;
      end
    end else begin
      while (finishes < 1 + splits_taken) @(posedge clk);
      $display("%s: count %0d, expected %0d, forms %0d %0d %0d %0d", name, got_count, LEN,
               split_forms[0], split_forms[1], split_forms[2], split_forms[3]);
      if (got_count != LEN || (do_split && split_forms[HAND_HALF] != 1)) begin
        $error("%s: wrong count or no half split", name);
        errors++;
      end
      wait_quiet(name);
    end
    end_query();
  endtask

  // A context whose lists hold one key each is on its last key at every depth.
  task automatic last_key_case();
    var_t  vrec[LEVELS];
    work_t item;
    bit    accepted;
    clear_image();
    nbr.push_back(5);
    poke32(OFF_BASE, 0);
    poke32(OFF_BASE + 8, 1);
    poke32(NBR_BASE, 5);
    path_plan(vrec);
    load_plan(FORM_TUPLES, 2, vrec, '{graph_rel(1)});
    ctl.active[0] = 1'b1;
    start_counts();
    finishes   = 0;
    next_chunk = 1;
    item       = '0;
    item.epoch = ctl.epoch[0];
    item.hi    = 1;
    fork
      send_item(0, item);
      begin
        repeat (8) @(posedge clk);
        ask_split(0, 1, accepted);
      end
    join
    while (finishes < 1) @(posedge clk);
    if (accepted || splits_refused != 1 || !tuples.exists("0,5") || tuples.size() != 1) begin
      $error("last key: split accepted %0b, %0d tuples", accepted, tuples.size());
      errors++;
    end else begin
      $display("last key: split refused, tuple 0,5 found once");
    end
    wait_quiet("last key");
    end_query();
  endtask

  // A kill in mid-run with splits in flight, then a split item and beat of
  // the old epoch, which the recipient lane takes and drops.
  task automatic kill_case();
    var_t  vrec[LEVELS];
    work_t item;
    int    settled;
    foreach (vrec[v]) vrec[v] = (v < 4) ? clique_var(v) : '0;
    load_plan(FORM_COUNT, 4, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    start_counts();
    finishes   = 0;
    registered = 0;
    next_chunk = 1;
    splitting  = 1'b1;
    item       = '0;
    item.epoch = ctl.epoch[0];
    item.hi    = NV;
    fork
      send_item(0, item);
      split_loop();
      begin
        repeat ($urandom_range(1500, 4000)) @(posedge clk);
        ctl.kill[0] = 1'b1;
        splitting   = 1'b0;
      end
    join
    wait_quiet("kill");
    settled = messages;
    repeat (200) @(posedge clk);
    if (messages != settled || splits_asked != splits_taken + splits_refused
        || work[0].idle != CTX_PER_LANE || work[1].idle != CTX_PER_LANE) begin
      $error("kill: %0d messages after quiet, %0d of %0d requests answered, idle %0d %0d",
             messages - settled, splits_taken + splits_refused, splits_asked, work[0].idle,
             work[1].idle);
      errors++;
    end else begin
      $display("kill: %0d splits taken and %0d refused before the lanes were quiet", splits_taken,
               splits_refused);
    end
    end_query();

    load_plan(FORM_COUNT, 4, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    item          = '0;
    item.epoch    = ctl.epoch[0] - 1'b1;
    item.split    = 1'b1;
    send_item(1, item);
    @(negedge clk);
    work[1].beat_valid = 1'b1;
    work[1].beat_last  = 1'b1;
    work[1].beat_data  = {BEAT_HEAD, {(SPLIT_BEAT_W - 2) {1'b0}}};
    while (!work[1].beat_ready) @(negedge clk);
    @(negedge clk);
    work[1].beat_valid = 1'b0;
    work[1].beat_last  = 1'b0;
    repeat (20) @(posedge clk);
    if (work[1].idle != CTX_PER_LANE || !quiet[1][0] || work[1].busy) begin
      $error("old epoch: split item kept, idle %0d", work[1].idle);
      errors++;
    end else begin
      $display("old epoch: split item and beat dropped");
    end
    end_query();
  endtask

  // ==========================================================================
  // Kill at a donor pick
  // ==========================================================================
  // One split request per run, with the kill raised from the split unit's own
  // donor pick. In even runs it is at the port in the cycle in which SPLIT
  // enters the local slot, in odd runs one cycle earlier, as the split unit
  // registers its pick. The kill is driven after the falling edge, so the port
  // holds it from the middle of the cycle that the probes saw.
  localparam int KILL_PICK_RUNS = 24;
  localparam int KILL_PICK_MIN  = 10;

  int kill_picks;
  int kill_early;

  function automatic bit donor_in_slot();
    return g_lane[0].dut.u_ctx.inj_go && (g_lane[0].dut.u_ctx.inj_op == OP_SPLIT);
  endfunction

  // The split unit's pick of this cycle finds a candidate.
  function automatic bit donor_picking();
    bit found;
    found = 1'b0;
    if ((g_lane[0].dut.u_split.state == 3'd1) || (g_lane[0].dut.u_split.state == 3'd2)) begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        if (g_lane[0].dut.u_split.ctx_ok[c] && g_lane[0].dut.u_split.ctx_between[c]
            && (g_lane[0].dut.u_split.ctx_query[c] == g_lane[0].dut.u_split.req.query))
          found = 1'b1;
      end
    end
    return found;
  endfunction

  task automatic kill_pick_case();
    var_t vrec[LEVELS];
    foreach (vrec[v]) vrec[v] = (v < 4) ? clique_var(v) : '0;
    for (int run = 0; run < KILL_PICK_RUNS; run++) begin
      work_t item;
      bit    accepted;
      bit    early;
      int    settled;
      early = (run % 2 == 1);
      load_plan(FORM_COUNT, 4, vrec, '{graph_rel(NV)});
      ctl.active[0] = 1'b1;
      start_counts();
      finishes   = 0;
      registered = 0;
      next_chunk = 1;
      item       = '0;
      item.epoch = ctl.epoch[0];
      item.hi    = NV;
      fork
        send_item(0, item);
        begin
          repeat (300 + 17 * run) @(posedge clk);
          fork
            ask_split(0, 1, accepted);
            begin
              int waited;
              waited = 0;
              @(negedge clk);
              while (!(early ? donor_picking() : donor_in_slot()) && !split[0].rep_valid
                     && waited < 5000) begin
                @(negedge clk);
                waited++;
              end
              ctl.kill[0] = 1'b1;
            end
          join
        end
      join
      wait_quiet("kill at a donor pick");
      settled = messages;
      repeat (100) @(posedge clk);

      // The split is refused and registers nothing, and both lanes end quiet.
      if (accepted || registered != 0 || messages != settled
          || splits_asked != splits_taken + splits_refused
          || work[0].idle != CTX_PER_LANE || work[1].idle != CTX_PER_LANE) begin
        $error("kill at a donor pick, run %0d: accepted %0d, %0d registrations, %0d messages after quiet, %0d of %0d requests answered, idle %0d %0d",
               run, accepted, registered, messages - settled, splits_taken + splits_refused,
               splits_asked, work[0].idle, work[1].idle);
        errors++;
      end
      end_query();
    end
    $display("kill at a donor pick: %0d runs, the kill at the port as SPLIT entered the slot in %0d and a cycle earlier in %0d",
             KILL_PICK_RUNS, kill_picks, kill_early);
    if (kill_picks < KILL_PICK_MIN || kill_early < KILL_PICK_MIN) begin
      $error("kill at a donor pick: fewer than %0d runs of each kind", KILL_PICK_MIN);
      errors++;
    end

    // The killed splits must leave every queue entry and credit to the next query.
    clique_case("4-clique count after the kills", 4, FORM_COUNT, 1);
  endtask

  // ==========================================================================
  // Split after a merge return
  // ==========================================================================
  // Root key 0 joins a list of relation 0 with MERGE_DENSE keys below
  // 5 * MERGE_DENSE and MERGE_SPARSE above, against a longer list of relation
  // 1 with MERGE_NEAR keys in the dense range and the rest spread above it.
  // The merge runs through the dense part while relation 1 moves a few lines,
  // so the lists diverge and the merge returns both positions beyond their
  // begins and without their last keys. The split is asked for as soon as
  // lane 0 offers the returned context, so a HALF or REST hand-over at the
  // leaf passes the returned position of relation 1 on.
  localparam int MERGE_DENSE  = 400;
  localparam int MERGE_SPARSE = 80;
  localparam int MERGE_NEAR   = 48;
  localparam int MERGE_LONG   = 2048;

  int merge_handbacks;
  int returned_sends;
  int returned_starts;

  always @(posedge clk) begin
    if (rst_n && g_lane[0].dut.u_merge.ret_valid && g_lane[0].dut.u_merge.ret_take
        && (g_lane[0].dut.u_merge.ret.kind == MRET_RESUME) && !g_lane[0].dut.u_merge.ret_done)
      merge_handbacks++;
  end

  for (genvar l = 0; l < NL; l++) begin : g_returned
    always @(posedge clk) begin
      if (rst_n && g_lane[l].dut.u_chk.send_passed) returned_sends++;
      if (rst_n && g_lane[l].dut.u_chk.start_valid && (g_lane[l].dut.u_chk.start_passed != '0))
        returned_starts++;
    end
  end

  task automatic merge_lists(output var_t vrec[LEVELS], output rel_t rrec[$]);
    int unsigned long_ids[$];
    clear_image();
    for (int i = 0; i < MERGE_LONG; i++) begin
      long_ids.push_back((i < MERGE_NEAR) ? 40 * i + 1
                                          : 5 * MERGE_DENSE + 1 + 200 * (i - MERGE_NEAR));
    end
    for (int i = 0; i < MERGE_DENSE; i++) nbr.push_back(5 * i);
    // Keys shared with relation 1 in the dense part
    for (int i = 0; i < MERGE_DENSE; i += 40) nbr[i] = long_ids[i / 10];
    for (int i = 0; i < MERGE_SPARSE; i++) begin
      int unsigned id;
      id = long_ids[MERGE_NEAR + i * ((MERGE_LONG - MERGE_NEAR) / MERGE_SPARSE)];
      if (i % 2 == 0) id++;
      nbr.push_back(id);
    end
    nbr.sort();
    poke32(OFF_BASE, 0);
    poke32(OFF_BASE + 8, nbr.size());
    foreach (nbr[p]) poke32(NBR_BASE + 4 * p, nbr[p]);
    poke32(OFF_LONG, 0);
    poke32(OFF_LONG + 8, MERGE_LONG);
    foreach (long_ids[p]) poke32(NBR_LONG + 4 * p, long_ids[p]);

    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 2;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[1].rel = 1;
    rrec.delete();
    rrec.push_back(graph_rel(1));
    rrec.push_back(graph_rel(1));
    rrec[1].off_base = OFF_LONG;
    rrec[1].nbr_base = NBR_LONG;
    rrec[1].e        = MERGE_LONG;
  endtask

  task automatic merge_return_case(int runs);
    var_t vrec[LEVELS];
    rel_t rrec[$];
    int   h;
    merge_lists(vrec, rrec);
    h = reference(FORM_TUPLES, 2, vrec, rrec, 0, 1);
    for (int run = 0; run < runs; run++) begin
      work_t item;
      bit    accepted;
      int    bad;
      int    handbacks_at;
      int    waited;
      handbacks_at = merge_handbacks;
      load_plan(FORM_TUPLES, 2, vrec, rrec);
      ctl.active[0] = 1'b1;
      start_counts();
      finishes   = 0;
      registered = 0;
      next_chunk = 1;
      item       = '0;
      item.epoch = ctl.epoch[0];
      item.hi    = 1;
      send_item(0, item);

      // The first offer of the context after its merge returned
      waited = 0;
      while (!(merge_handbacks > handbacks_at && split[0].splittable[0]) && finishes < 1
             && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      repeat (run % 4) @(posedge clk);
      if (finishes < 1) begin
        ask_split(0, split_target, accepted);
        if (split_target == 0) within_taken += int'(accepted);
      end
      while (finishes < 1 + splits_taken && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      wait_quiet("split after a merge return");
      bad = tuples_wrong(h, 2);
      if (bad != 0 || events.size() != 0 || registered != splits_taken
          || merge_handbacks == handbacks_at) begin
        $error("split after a merge return, run %0d: %0d tuples wrong of %0d, %0d events, %0d registrations for %0d splits, %0d hand-backs",
               run, bad, tg_ref_count(h), events.size(), registered, splits_taken,
               merge_handbacks - handbacks_at);
        errors++;
      end
      model.check_drained("split after a merge return");
      end_query();
    end
    $display("split after a merge return: model %0d tuples, %0d hand-backs, %0d returned positions sent, %0d recipients started with one",
             tg_ref_count(h), merge_handbacks, returned_sends, returned_starts);
    if (returned_starts == 0) begin
      $error("split after a merge return: no recipient started with a returned position");
      errors++;
    end
  endtask

  // ==========================================================================
  // Reference model runs
  // ==========================================================================
  localparam longint DESC_BASE = 64'h8_0000;
  localparam longint PLAN_BASE = 64'h8_0040;
  localparam longint OUT_BASE  = 64'h10_0000;

  // The descriptor and plan go into the model's image only, because the
  // lanes take the plan from the plan port.
  function automatic int reference(form_e form, int nvars, var_t vrec[LEVELS], rel_t rrec[$],
                                   longint lo, longint hi);
    tg_mem_write32(DESC_BASE, 32'h01 | (int'(form) << 8) | (2 << 16) | (nvars << 24));
    tg_mem_write32(DESC_BASE + 'h04, rrec.size() | ((4 + (nvars + 1) / 2) << 8));
    tg_mem_write64(DESC_BASE + 'h08, 0);
    tg_mem_write64(DESC_BASE + 'h10, lo);
    tg_mem_write64(DESC_BASE + 'h18, hi);
    tg_mem_write64(DESC_BASE + 'h20, PLAN_BASE);
    tg_mem_write64(DESC_BASE + 'h28, OUT_BASE);
    tg_mem_write32(DESC_BASE + 'h30, 10);
    foreach (rrec[r]) begin
      tg_mem_write64(PLAN_BASE + 32 * r, rrec[r].off_base);
      tg_mem_write64(PLAN_BASE + 32 * r + 'h08, rrec[r].nbr_base);
      tg_mem_write64(PLAN_BASE + 32 * r + 'h10, rrec[r].n);
      tg_mem_write64(PLAN_BASE + 32 * r + 'h18, rrec[r].e);
    end
    for (int v = 0; v < nvars; v++) begin
      longint record;
      int     atoms;
      record = PLAN_BASE + 256 + 32 * v;
      atoms  = 0;
      for (int a = 0; a < ATOMS; a++)
        atoms |= (int'(vrec[v].atoms[a].rel) | (int'(vrec[v].atoms[a].src) << 4)) << (8 * a);
      tg_mem_write32(record, int'(vrec[v].natoms) | (int'(vrec[v].gt_mask) << 8)
                     | (int'(vrec[v].lt_mask) << 16) | (int'(vrec[v].ne_mask) << 24));
      tg_mem_write32(record + 'h04, atoms);
      tg_mem_write32(record + 'h08, int'(vrec[v].has_label));
      tg_mem_write64(record + 'h10, vrec[v].label_base);
      tg_mem_write64(record + 'h18, vrec[v].label_n);
    end
    tg_ref_reset();
    return tg_ref_run(DESC_BASE, 0);
  endfunction

  // Tuples that differ from those of model run h
  function automatic int tuples_wrong(int h, int nvars);
    int want[string];
    int bad;
    for (longint t = 0; t < tg_ref_count(h); t++) begin
      string key;
      key = "";
      for (int v = 0; v < nvars - 1; v++) key = {key, $sformatf("%0d,", tg_ref_key(h, t, v))};
      key = {key, $sformatf("%0d", tg_ref_key(h, t, nvars - 1))};
      want[key]++;
    end
    bad = 0;
    foreach (want[t]) if (!tuples.exists(t) || tuples[t] != want[t]) bad++;
    foreach (tuples[t]) if (!want.exists(t)) bad++;
    return bad;
  endfunction

  // ==========================================================================
  // Directed splits: one root key, a short list against a long one
  // ==========================================================================
  localparam longint OFF_LONG = 64'h4_0000;
  localparam longint NBR_LONG = 64'h5_0000;
  localparam int     LONG_LEN = 4000;
  localparam int     GAP      = 2 * LONG_LEN / BLOCK_IDS;
  localparam longint LBL_LONG = 64'h6_0000;

  int     split_target;
  longint dup_position;
  bit     label_block;
  bit     take_pick;
  int     take_meets;
  int     block_boundary;
  int     i1_lineups;
  int     recipient_events;

  // Vertex 0 has one block of candidates in relation 0 and the even keys
  // below 2*LONG_LEN in relation 1. Candidates lie GAP apart, so that every
  // candidate after the first is found by a gallop, and every third misses.
  task automatic two_lists(output var_t vrec[LEVELS], output rel_t rrec[$]);
    clear_image();
    for (int i = 0; i < BLOCK_IDS; i++) nbr.push_back(i * GAP + ((i % 3 == 2) ? 1 : 0));
    poke32(OFF_BASE, 0);
    poke32(OFF_BASE + 8, nbr.size());
    foreach (nbr[p]) poke32(NBR_BASE + 4 * p, nbr[p]);
    poke32(OFF_LONG, 0);
    poke32(OFF_LONG + 8, LONG_LEN);
    for (int p = 0; p < LONG_LEN; p++) poke32(NBR_LONG + 4 * p, 2 * p);
    if (dup_position >= 0) poke32(NBR_LONG + 4 * dup_position, 2 * (dup_position - 1));

    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 2;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[1].rel = 1;
    rrec.delete();
    rrec.push_back(graph_rel(1));
    rrec.push_back(graph_rel(1));
    rrec[1].off_base = OFF_LONG;
    rrec[1].nbr_base = NBR_LONG;
    rrec[1].e        = LONG_LEN;

    // With label_block every fourth candidate fails its label, and the
    // survivors' bits lie in lines of their own, so LABEL takes several steps.
    // The word of a failing candidate is written too, because the line server
    // answers a line that was never written with a filler pattern.
    if (label_block) begin
      vrec[1].has_label  = 1'b1;
      vrec[1].label_base = LBL_LONG;
      vrec[1].label_n    = 2 * LONG_LEN;
      for (int i = 0; i < BLOCK_IDS; i++) begin
        poke32(LBL_LONG + 4 * (nbr[i] / 32), (i % 4 == 3) ? 32'd0 : 32'd1 << (nbr[i] % 32));
      end
    end
  endtask

  // A context of lane 0 waits with LABEL pending
  function automatic bit label_pending();
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if ((g_lane[0].dut.u_ctx.state[c] != CTX_IDLE) && (g_lane[0].dut.u_ctx.op[c] == OP_LABEL))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // One run of root key 0 on lane 0, whose context is asked for a split
  // delay cycles after its item and again after every reply.
  task automatic directed_run(string name, int delay, var_t vrec[LEVELS], rel_t rrec[$], int h);
    work_t item;
    bit    accepted;
    int    asked;
    int    boundary_seen;
    bit    sent;
    int    items;
    boundary_seen = block_boundary;
    load_plan(FORM_TUPLES, 2, vrec, rrec);
    ctl.active[0] = 1'b1;
    start_counts();
    finishes   = 0;
    registered = 0;
    next_chunk = 1;
    item       = '0;
    item.epoch = ctl.epoch[0];
    item.hi    = 1;
    asked      = 0;
    sent       = 1'b0;
    items      = 1 + int'(take_pick);
    fork
      begin
        send_item(0, item);
        sent = 1'b1;
      end
      // With take_pick a second root item, of one key that no relation
      // holds, goes to lane 0 while the first split waits for its
      // acknowledgement, so that its intake can meet the recipient's take.
      begin
        if (take_pick) begin
          work_t late;
          while ((g_lane[0].dut.u_split.state != 3'd4) && (finishes < 1 + splits_taken))
            @(posedge clk);
          repeat (delay % 24) @(posedge clk);
          late    = item;
          late.lo = 1;
          late.hi = 2;
          send_item(0, late);
        end
      end
      begin
        // With label_block the delay counts from the first LABEL pending.
        if (label_block) begin
          while (!label_pending() && finishes < 1) @(posedge clk);
        end
        repeat (delay) @(posedge clk);

        // A split within lane 0 is asked for only once its item is in, as the
        // dispatcher sends no item to the donor's lane while one is open.
        while ((split_target == 0) && !sent) @(posedge clk);
        while (asked < 8 && events.size() == 0 && finishes < items + splits_taken) begin
          ask_split(0, split_target, accepted);
          if (split_target == 0) within_taken += int'(accepted);
          asked++;
          repeat ($urandom_range(0, 40)) @(posedge clk);
        end
      end
    join

    // Status from the model
    if (tg_ref_status(h) == ST_OK) begin
      int bad;
      while (finishes < items + splits_taken && events.size() == 0) @(posedge clk);
      wait_quiet(name);
      bad = tuples_wrong(h, 2);
      if (bad != 0 || events.size() != 0 || registered != splits_taken) begin
        $error("%s, delay %0d: %0d tuples wrong of %0d, %0d events, %0d registrations for %0d splits",
               name, delay, bad, tg_ref_count(h), events.size(), registered, splits_taken);
        errors++;
      end
      model.check_drained(name);
    end else begin
      longint line;
      line = tg_ref_err_addr(h) >> 6;
      wait_quiet(name);
      if (events.size() == 0) begin
        $error("%s, delay %0d: no event, the model stops with status %0d at line %h", name, delay,
               tg_ref_status(h), line);
        errors++;
      end
      if ((split_target == 1) && (block_boundary != boundary_seen) && (events.size() > 0)
          && (event_lanes[0] != 1)) begin
        $error("%s, delay %0d: the recipient of the duplicate did not report it first", name, delay);
        errors++;
      end
      foreach (events[e]) begin
        if (events[e].code != status_e'(tg_ref_status(h)) || (events[e].addr >> 6) != line) begin
          $error("%s, delay %0d: event code %0d at line %h, the model gives %0d at line %h", name,
                 delay, events[e].code, events[e].addr >> 6, tg_ref_status(h), line);
          errors++;
        end
      end
    end
    end_query();
  endtask

  // Request delays swept over the first part of the run, one cycle apart
  task automatic directed_sweep(string name, int runs);
    var_t vrec[LEVELS];
    rel_t rrec[$];
    int   h;
    two_lists(vrec, rrec);
    h = reference(FORM_TUPLES, 2, vrec, rrec, 0, 1);
    $display("%s: the model gives status %0d, %0d tuples", name, tg_ref_status(h), tg_ref_count(h));
    for (int run = 0; run < runs; run++) directed_run(name, run, vrec, rrec, h);
    $display("%s: BLOCK hand-overs %0d of one candidate, %0d with a gallop pending", name,
             block_single, block_moved);
    $display("%s: %0d BLOCK hand-overs at the duplicate, %0d events from lane 1", name,
             block_boundary, recipient_events);
    $display("%s: %0d accepted splits whose donor had a line read in I1 during the donor search",
             name, i1_lineups);
  endtask

  // BLOCK hand-overs at the duplicate, and donors seen in I1 while the split
  // unit sought a donor (states PICK and WAIT)
  for (genvar l = 0; l < NL; l++) begin : g_directed
    logic [CTX_PER_LANE-1:0] in_i1;
    always @(posedge clk) begin
      if (!rst_n || (g_lane[l].dut.u_split.state == 3'd0)) begin
        in_i1 <= '0;
      end else if (((g_lane[l].dut.u_split.state == 3'd1) || (g_lane[l].dut.u_split.state == 3'd2))
                   && g_lane[l].dut.u_ctx.i1_take) begin
        in_i1[g_lane[l].dut.u_ctx.i1_ctx] <= 1'b1;
      end
      if (split[l].rep_valid && split[l].rep.accepted) begin
        if (in_i1[g_lane[l].dut.u_split.donor]) i1_lineups++;
        if ((g_lane[l].dut.u_split.hand.form == HAND_BLOCK)
            && (longint'(g_lane[l].dut.u_split.hand.rpos) == dup_position))
          block_boundary++;
      end
      if (rst_n && err[l].valid && (l == 1)) recipient_events++;
    end
  end

  // A kill at the port in the cycle in which SPLIT enters the slot, which the
  // split unit sees in the next cycle, and a kill that the split unit sees
  // with its registered pick. No SPLIT may enter the slot once the split unit
  // sees the kill. A refusal that meets a summary update of its own donor is
  // counted too.
  int hint_meets;

  for (genvar l = 0; l < NL; l++) begin : g_meets
    logic pick_before;
    logic kill_before;
    always @(posedge clk) begin
      pick_before <= g_lane[l].dut.u_ctx.inj_go && (g_lane[l].dut.u_ctx.inj_op == OP_SPLIT);
      kill_before <= g_lane[l].dut.u_split.kill[0];
      if (rst_n && pick_before && g_lane[l].dut.u_split.kill[0] && !kill_before) kill_picks++;
      if (rst_n && (g_lane[l].dut.u_split.state == 3'd2) && g_lane[l].dut.u_split.pick_any
          && g_lane[l].dut.u_split.kill[0] && !kill_before)
        kill_early++;
      if (rst_n && g_lane[l].dut.u_ctx.inj_go && (g_lane[l].dut.u_ctx.inj_op == OP_SPLIT)
          && g_lane[l].dut.u_split.kill[0]) begin
        $error("lane %0d: SPLIT entered the slot with the kill of its query registered", l);
        errors++;
      end
      if (rst_n && (g_lane[l].dut.u_ctx.copy_sel != '0) && g_lane[l].dut.u_ctx.intake_valid)
        take_meets++;
      if (rst_n && g_lane[l].dut.u_split.decide_refused && g_lane[l].dut.u_split.a_valid
          && (g_lane[l].dut.u_split.a_ctx == g_lane[l].dut.u_split.donor))
        hint_meets++;
    end
  end

  initial begin
    rst_n               = 1'b0;
    kill_picks          = 0;
    kill_early          = 0;
    hint_meets          = 0;
    cycle               = 0;
    errors              = 0;
    split_pct           = 100;
    block_single        = 0;
    block_moved         = 0;
    block_label         = 0;
    block_boundary      = 0;
    i1_lineups          = 0;
    recipient_events    = 0;
    dup_position        = -1;
    label_block         = 1'b0;
    take_pick           = 1'b0;
    take_meets          = 0;
    split_target        = 1;
    plan.valid          = 1'b0;
    ctl.active          = '0;
    ctl.epoch           = '0;
    ctl.kill            = '0;
    last_progress       = 0;
    work[0].item_valid  = 1'b0;
    work[1].item_valid  = 1'b0;
    work[0].beat_valid  = 1'b0;
    work[1].beat_valid  = 1'b0;
    work[0].beat_last   = 1'b0;
    work[1].beat_last   = 1'b0;
    work[0].beat_data   = '0;
    work[1].beat_data   = '0;
    split[0].req_valid  = 1'b0;
    split[1].req_valid  = 1'b0;
    split[0].req        = '0;
    split[1].req        = '0;
    split[0].beat_ready = 1'b0;
    split[1].beat_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Directed cases run alone, each against its own cover
    if ($test$plusargs("MERGE_RETURN")) begin
      if ($test$plusargs("WITHIN")) split_target = 0;
      merge_return_case(8);
    end else if ($test$plusargs("KILL_PICK")) begin
      random_graph(7, 45);
      kill_pick_case();
    end else if ($test$plusargs("BLOCK_COVER") || $test$plusargs("BLOCK_DUP")
                 || $test$plusargs("LINE_UP") || $test$plusargs("BLOCK_LABEL")
                 || $test$plusargs("TAKE_PICK")) begin
      if ($test$plusargs("WITHIN")) split_target = 0;
      if ($test$plusargs("BLOCK_COVER")) directed_sweep("gallop pending", 60);
      if ($test$plusargs("BLOCK_DUP")) begin
        dup_position = BLOCK_IDS;
        if (split_target == 1) slow_line = (NBR_LONG + 4 * dup_position) >> 6;
        directed_sweep("duplicate at a BLOCK boundary", 160);
        if (block_boundary == 0) begin
          $error("no BLOCK hand-over at the duplicate");
          errors++;
        end
      end
      if ($test$plusargs("TAKE_PICK")) begin
        take_pick = 1'b1;
        directed_sweep("take against a pending item", 72);
        $display("take against a pending item: %0d takes met an item waiting in the intake",
                 take_meets);
        if (take_meets == 0) begin
          $error("no take of a split within the lane met an item waiting in the intake");
          errors++;
        end
      end
      if ($test$plusargs("BLOCK_LABEL")) begin
        label_block = 1'b1;
        directed_sweep("BLOCK hand-over with LABEL pending", 40);
        if (block_label == 0) begin
          $error("no BLOCK hand-over with LABEL pending");
          errors++;
        end
      end
      if ($test$plusargs("LINE_UP")) begin
        directed_sweep("split against a line read in I1", 60);
        if (i1_lineups == 0) begin
          $error("no accepted split whose donor had a line read in I1 during the donor search");
          errors++;
        end
      end
    end else begin
      random_graph(1, 25);
      clique_case("triangle tuples", 3, FORM_TUPLES, 2);
      clique_case("triangle tuples, ordered", 3, FORM_TUPLES, 2, 1'b1);
      clique_case("triangle count", 3, FORM_COUNT, 1);
      clique_case("triangle groups", 3, FORM_GROUPED, 2);
      clique_case("triangle groups, ordered", 3, FORM_GROUPED, 2, 1'b1);
      clique_case("one-variable groups, ordered", 1, FORM_GROUPED, 1, 1'b1);
      random_graph(7, 45);
      clique_case("4-clique count", 4, FORM_COUNT, 1);
      clique_case("4-clique tuples", 4, FORM_TUPLES, 3);
      clique_case("4-clique tuples, ordered", 4, FORM_TUPLES, 3, 1'b1);
      clique_case("4-clique groups", 4, FORM_GROUPED, 1);
      clique_case("4-clique groups, ordered", 4, FORM_GROUPED, 1, 1'b1);
      request_out_case();

      last_key_case();
      boundary_case("long list", 1'b0, 1'b1);
      boundary_case("duplicate without a split", 1'b1, 1'b0);
      boundary_case("duplicate at a split boundary", 1'b1, 1'b1);
      random_graph(7, 45);
      kill_case();
    end

    errors += model.errors;
    // With +BLOCK_COVER the directed runs must reach the BLOCK cut on one
    // candidate and the BLOCK cut of an atom whose gallop is pending.
    $display("BLOCK hand-overs: %0d of one candidate, %0d with a gallop pending, %0d with LABEL pending",
             block_single, block_moved, block_label);
    $display("%0d splits taken within a lane", within_taken);
    $display("%0d refusals met a summary update of their donor", hint_meets);
    if ($test$plusargs("WITHIN") && (within_taken == 0)) begin
      $error("no split within a lane was taken");
      errors++;
    end
    if ($test$plusargs("BLOCK_COVER") && (block_single == 0 || block_moved == 0)) begin
      $error("no BLOCK hand-over of one candidate, or none with a gallop pending");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
