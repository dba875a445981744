// ============================================================================
// tb_lane_smoke.sv : Lane smoke test against a brute-force join
// ============================================================================

`timescale 1ns / 1ps

module tb_lane_smoke #(
    parameter int NV       = 40,
    parameter int WATCHDOG = 1000000
);
  import tg_pkg::*;
  import tg_lane_pkg::*;
  import tb_lane_order_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  tg_plan_if plan ();
  tg_ctl_if ctl ();
  tg_work_if work ();
  tg_split_if split ();
  tg_line_if line ();
  tg_stream_if stream ();
  tg_result_if result ();
  tg_err_if err ();
  logic [QUERIES-1:0] quiet;

  tg_lane #(
      .LANE_ID(0)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .plan  (plan.unit),
      .ctl   (ctl.unit),
      .work  (work.lane),
      .split (split.lane),
      .line  (line.lane),
      .stream(stream.lane),
      .result(result.lane),
      .err   (err.src),
      .quiet (quiet)
  );

  assign work.beat_valid  = 1'b0;
  assign work.beat_last   = 1'b0;
  assign work.beat_data   = '0;
  assign split.req_valid  = 1'b0;
  assign split.req        = '0;
  assign split.beat_ready = 1'b0;


  // ==========================================================================
  // Memory image
  // ==========================================================================
  localparam longint OFF_BASE = 64'h1_0000;
  localparam longint NBR_BASE = 64'h2_0000;
  localparam longint LBL_BASE = 64'h3_0000;
  localparam int RES_QUEUE_SLACK = 40;
  localparam int RANDOM_PLANS = 24;

  bit                       adj  [  NV]    [NV];
  int                       off  [NV+1];
  int unsigned              nbr  [   $];
  logic        [LINE_W-1:0] mem  [longint];
  bit                       label[  NV];

  function automatic void poke32(longint addr, logic [31:0] value);
    longint l;
    l = addr >> 6;
    if (!mem.exists(l)) mem[l] = '0;
    mem[l][(addr[5:0]>>2)*32+:32] = value;
  endfunction

  task automatic build_graph(int seed, int density);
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
      label[i] = ($urandom_range(0, 3) != 0);
    end
    mem.delete();
    nbr.delete();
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
    for (int i = 0; i < NV; i++) begin
      longint l;
      l = (LBL_BASE >> 6) + (i >> 9);
      if (!mem.exists(l)) mem[l] = '0;
      mem[l][i%512] = label[i];
    end
  endtask

  // ==========================================================================
  // Plan load
  // ==========================================================================
  task automatic load_plan(int q, form_e form, int nvars, var_t vrec[LEVELS], rel_t rrec[$],
                           bit ordered = 1'b0);
    plan_wr_t wr;
    model.start(ordered);
    wr              = '0;
    wr.kind         = PLAN_QUERY;
    wr.query        = q;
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
      wr.query = q;
      wr.index = r;
      wr.rrec  = rrec[r];
      @(posedge clk);
      plan.wr <= wr;
    end
    for (int v = 0; v < LEVELS; v++) begin
      wr       = '0;
      wr.kind  = PLAN_VAR;
      wr.query = q;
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

  // ==========================================================================
  // Cache model: random acceptance, latency, order and retries
  // ==========================================================================
  typedef struct {
    longint unsigned due;
    line_req_t       req;
  } pending_t;

  pending_t pending[$];
  longint unsigned cycle;
  longint unsigned last_progress;
  int retry_pct;
  int reads;
  longint bad_line;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) pending.delete();
    line.req_ready <= ($urandom_range(0, 99) < 85);
    if (line.req_valid && line.req_ready) begin
      pending_t p;
      p.req = line.req;
      p.due = cycle + $urandom_range(3, 40);
      pending.push_back(p);
      reads++;
    end
    line.rsp_valid <= 1'b0;
    if (pending.size() > 0 && $urandom_range(0, 3) != 0) begin
      int pick;
      pick = $urandom_range(0, pending.size() - 1);
      if (pending[pick].due <= cycle) begin
        line_rsp_t r;
        r.tag    = pending[pick].req.tag;
        r.status = ($urandom_range(0, 99) < retry_pct) ? RSP_RETRY : RSP_OK;
        if ((r.status == RSP_OK) && (longint'(pending[pick].req.line) == bad_line))
          r.status = RSP_MEMERR;
        r.data = mem.exists(pending[pick].req.line) ?
            mem[pending[pick].req.line] : {16{32'hDEAD_BEEF}};
        line.rsp_valid <= 1'b1;
        line.rsp       <= r;
        pending.delete(pick);
      end
    end
  end

  // ==========================================================================
  // Stream prefetch model: lines in list order after a random delay
  // ==========================================================================
  bit     st_on  [STREAMS];
  longint st_line[STREAMS];
  longint st_left[STREAMS];
  longint st_due [STREAMS];
  int     stream_opens;
  int     stream_lines;
  int     merge_returns [3];
  int     merge_handbacks;

  // Returns of the engine, seen inside the lane
  always @(posedge clk) begin
    if (rst_n && dut.u_merge.ret_valid && dut.u_merge.ret_take) begin
      merge_returns[dut.u_merge.ret.kind]++;
      if ((dut.u_merge.ret.kind == tg_lane_pkg::MRET_RESUME) && !dut.u_merge.ret_done) begin
        merge_handbacks++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (st_on[k]) st_on[k] = 1'b0;
      stream.open_ready <= 1'b0;
      stream.data_valid <= '0;
    end else begin
      if (stream.open_valid && stream.open_ready) begin
        int k;
        k          = stream.open.stream;
        st_on[k]   = 1'b1;
        st_line[k] = stream.open.line;
        st_left[k] = stream.open.lines;
        st_due[k]  = cycle + $urandom_range(10, 60);
        stream_opens++;
      end
      stream.open_ready <= ($urandom_range(0, 99) < 70);
      for (int k = 0; k < STREAMS; k++) begin
        if (stream.close[k]) begin
          st_on[k] = 1'b0;
          stream.data_valid[k] <= 1'b0;
        end else begin
          if (stream.data_valid[k] && stream.data_ready[k]) begin
            st_line[k]++;
            st_left[k]--;
            stream_lines++;
            stream.data_valid[k] <= 1'b0;
          end
          if ((!stream.data_valid[k] || stream.data_ready[k]) && st_on[k] && (st_left[k] > 0)
              && (cycle >= st_due[k]) && ($urandom_range(0, 99) < 85)) begin
            stream.data_valid[k] <= 1'b1;
            stream.data[k]       <= mem.exists(st_line[k]) ? mem[st_line[k]] : {16{32'hDEAD_BEEF}};
            stream.data_err[k]   <= (st_line[k] == bad_line);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Result sink with credits, and the order of ordered queries
  // ==========================================================================
  longint unsigned got_count;
  int              finishes;
  int              messages;
  int              tuples      [string];
  longint unsigned groups      [int];
  int              credit_delay[$];
  order_model      model = new(1);

  // Root chunks enter the order as they are handed out.
  always @(posedge clk) begin
    if (rst_n && work.item_valid && work.item_ready && !work.item.split
        && ctl.active[work.item.query] && !ctl.kill[work.item.query]
        && (work.item.epoch == ctl.epoch[work.item.query])) begin
      model.append(work.item.chunk);
    end
  end

  always @(posedge clk) begin
    result.head_valid    <= {{(QUERIES - 1) {1'b0}}, model.head_valid()};
    result.head_chunk    <= '0;
    result.head_chunk[0] <= CHUNK_W'(model.head());
  end

  // Window requests are taken between the edges and answered at the next one
  always @(negedge clk) begin
    if (rst_n && result.window_request) begin
      model.request(0, int'(result.window_query), int'(result.window_chunk),
                    int'(result.window_context));
    end
    model.step(rst_n && ctl.active[0] && !ctl.kill[0]);
    check_races();
  end

  always @(posedge clk) begin
    result.window_answer         <= model.answer_valid[0];
    result.window_granted        <= model.answer_granted[0];
    result.window_answer_context <= CTX_W'(model.answer_ctx[0]);
    result.horizon_valid         <= model.horizon_valid;
    result.horizon_query         <= '0;
    result.horizon_chunk         <= CHUNK_W'(model.horizon_chunk);
  end

  // A refusal raced by its chunk's admission must leave the context free to
  // ask again. The context sees the refusal three cycles after the model
  // sends it, and an admission one cycle late clears the flag two cycles
  // after that.
  int race_checks;
  int race_late;

  function automatic void check_races();
    foreach (model.races[i]) begin
      int since;
      since = model.now - model.races[i].at;
      if (((model.races[i].lead >= 1) && (since >= 3) && (since <= 5))
          || (since == 5)) begin
        race_checks++;
        if (dut.u_ctx.u_res.u_window.refused[model.races[i].ctx]) begin
          $error("refusal: context %0d refused for chunk %0d, admitted %0d cycles ahead",
                 model.races[i].ctx, model.races[i].chunk, model.races[i].lead);
          race_late++;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    result.ready         <= ($urandom_range(0, 99) < 70);
    result.credit_valid  <= 1'b0;
    result.credit_query  <= 0;
    if (!rst_n) begin
      credit_delay.delete();
      model.start(1'b0);
    end
    if (result.valid && result.ready) begin
      result_t r;
      r = result.result;
      messages++;
      if (model.take(0, r)) credit_delay.push_back($urandom_range(1, 6));
      if (r.kind == RES_GROUP) begin
        groups[int'(r.prefix[0])] += r.count;
      end else if (r.kind == RES_FINISH) begin
        finishes++;
        got_count += r.count;
      end else if (r.kind == RES_BLOCK) begin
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
    end
    foreach (credit_delay[k]) credit_delay[k]--;
    if (credit_delay.size() > 0 && credit_delay[0] <= 0) begin
      result.credit_valid <= 1'b1;
      void'(credit_delay.pop_front());
    end
  end

  int         errors;
  err_event_t events [$];

  // A lane event kills its query, as the error unit does.
  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      $display("lane event code %0d address %h", err.ev.code, err.ev.addr);
      events.push_back(err.ev);
      ctl.kill[err.ev.query] <= 1'b1;
    end
  end

  // ==========================================================================
  // Reference joins
  // ==========================================================================
  function automatic longint unsigned ref_triangles(output string list[$], input bit use_label);
    longint unsigned total;
    total = 0;
    for (int a = 0; a < NV; a++)
    for (int b = a + 1; b < NV; b++)
    if (adj[a][b])
      for (int c = b + 1; c < NV; c++)
      if (adj[a][c] && adj[b][c] && (!use_label || label[c])) begin
        total++;
        list.push_back($sformatf("%0d,%0d,%0d", a, b, c));
      end
    return total;
  endfunction

  function automatic longint unsigned ref_cliques();
    longint unsigned total;
    total = 0;
    for (int a = 0; a < NV; a++)
    for (int b = a + 1; b < NV; b++)
    if (adj[a][b])
      for (int c = b + 1; c < NV; c++)
      if (adj[a][c] && adj[b][c])
        for (int d = c + 1; d < NV; d++) if (adj[a][d] && adj[b][d] && adj[c][d]) total++;
    return total;
  endfunction

  // ==========================================================================
  // Random plans over several relations
  // ==========================================================================
  localparam int RELS = 3;
  localparam longint RAND_BASE = 64'h10_0000;

  bit              radj      [  RELS] [NV] [NV];
  int              rn        [  RELS];
  bit              rlabel    [LEVELS] [NV];
  var_t            rvar      [LEVELS];
  int              rnvars;
  longint unsigned ref_total;
  longint unsigned ref_nodes;
  int              ref_tuples[string];

  task automatic build_relations();
    rel_t recs[$];
    mem.delete();
    for (int r = 0; r < RELS; r++) begin
      int density;
      int pos;
      longint ob;
      longint nb;
      density = $urandom_range(8, 45);
      case ($urandom_range(
          0, 5
      ))
        0:       rn[r] = NV / 2;
        1:       rn[r] = (3 * NV) / 4;
        2:       rn[r] = ($urandom_range(0, 3) == 0) ? 0 : NV;
        default: rn[r] = NV;
      endcase
      ob  = RAND_BASE + r * 64'h2_0000;
      nb  = ob + 64'h1_0000;
      pos = 0;
      for (int i = 0; i < NV; i++) begin
        for (int j = 0; j < NV; j++)
        radj[r][i][j] = (i < rn[r]) && ($urandom_range(0, 99) < density);
      end
      for (int i = 0; i <= rn[r]; i++) begin
        poke32(ob + 8 * i, pos);
        poke32(ob + 8 * i + 4, 0);
        if (i < rn[r]) begin
          for (int j = 0; j < NV; j++) begin
            if (radj[r][i][j]) begin
              poke32(nb + 4 * pos, j);
              pos++;
            end
          end
        end
      end
    end
    for (int v = 0; v < LEVELS; v++) begin
      for (int k = 0; k < NV; k++) begin
        longint l;
        rlabel[v][k] = ($urandom_range(0, 3) != 0);
        l = (LBL_BASE >> 6) + v * 2 + (k >> 9);
        if (!mem.exists(l)) mem[l] = '0;
        mem[l][k%512] = rlabel[v][k];
      end
    end
  endtask

  function automatic rel_t random_rel(int r);
    rel_t rec;
    int   total;
    total = 0;
    for (int i = 0; i < rn[r]; i++) for (int j = 0; j < NV; j++) total += radj[r][i][j];
    rec          = '0;
    rec.off_base = RAND_BASE + r * 64'h2_0000;
    rec.nbr_base = RAND_BASE + r * 64'h2_0000 + 64'h1_0000;
    rec.n        = rn[r];
    rec.e        = total;
    return rec;
  endfunction

  task automatic random_plan();
    int per_src[LEVELS];
    rnvars = $urandom_range(2, 5);
    foreach (per_src[s]) per_src[s] = 0;
    foreach (rvar[v]) rvar[v] = '0;
    for (int v = 0; v < rnvars; v++) begin
      if (v > 0) begin
        rvar[v].natoms = $urandom_range(1, (v > 2) ? 3 : 2);
        for (int a = 0; a < rvar[v].natoms; a++) begin
          int src;
          do src = $urandom_range(0, v - 1); while (per_src[src] >= MAX_OPENS);
          per_src[src]++;
          rvar[v].atoms[a].rel = $urandom_range(0, RELS - 1);
          rvar[v].atoms[a].src = src;
        end
        for (int s2 = 0; s2 < v; s2++) begin
          if ($urandom_range(0, 99) < 25) rvar[v].gt_mask[s2] = 1'b1;
          else if ($urandom_range(0, 99) < 10) rvar[v].lt_mask[s2] = 1'b1;
          if ($urandom_range(0, 99) < 20) rvar[v].ne_mask[s2] = 1'b1;
        end
      end
      if ($urandom_range(0, 99) < 30) begin
        rvar[v].has_label  = 1'b1;
        rvar[v].label_base = LBL_BASE + v * 128;
        rvar[v].label_n    = $urandom_range(NV / 2, NV + 5);
      end
    end
  endtask

  function automatic void ref_join(int d, int keys[LEVELS], bit tuples_form);
    ref_nodes++;
    if (d == rnvars) begin
      ref_total++;
      if (tuples_form) begin
        string key;
        key = "";
        for (int v = 0; v < rnvars - 1; v++) key = {key, $sformatf("%0d,", keys[v])};
        key = {key, $sformatf("%0d", keys[rnvars-1])};
        ref_tuples[key]++;
      end
      return;
    end
    for (int k = 0; k < NV; k++) begin
      bit ok;
      ok = 1'b1;
      for (int a = 0; a < rvar[d].natoms; a++) begin
        int r;
        int src_key;
        r       = rvar[d].atoms[a].rel;
        src_key = keys[rvar[d].atoms[a].src];
        if (src_key >= rn[r] || !radj[r][src_key][k]) ok = 1'b0;
      end
      for (int s2 = 0; s2 < d; s2++) begin
        if (rvar[d].gt_mask[s2] && !(k > keys[s2])) ok = 1'b0;
        if (rvar[d].lt_mask[s2] && !(k < keys[s2])) ok = 1'b0;
        if (rvar[d].ne_mask[s2] && (k == keys[s2])) ok = 1'b0;
      end
      if (rvar[d].has_label && (k >= rvar[d].label_n || !rlabel[d][k])) ok = 1'b0;
      if (ok) begin
        keys[d] = k;
        ref_join(d + 1, keys, tuples_form);
      end
    end
  endfunction

  // ==========================================================================
  // Long lists: leaf depth of two atoms, one far longer than the other
  // ==========================================================================
  localparam int SEEK_KEYS = 6;
  localparam int SEEK_ROOT = 3000;
  localparam int SEEK_SPACE = 1 << 20;
  localparam longint SEEK_BASE = 64'h100_0000;

  int unsigned seek_list[2][SEEK_KEYS][$];

  function automatic void random_sorted(ref int unsigned list[$], input int size,
                                        input int unsigned top);
    bit taken[int unsigned];
    while (taken.size() < size) taken[$urandom_range(0, top - 1)] = 1'b1;
    list.delete();
    foreach (taken[k]) list.push_back(k);
  endfunction

  // Atom 1 is 2,000 to 20,000 IDs. Atom 0 is 4 to 60 IDs, about half of them
  // taken from atom 1 and, with below set, most of them under the root key.
  task automatic build_long_lists(bit below, bit top_key);
    for (int k = 0; k < SEEK_KEYS; k++) begin
      int unsigned short_ids[$];
      bit          pick[int unsigned];
      random_sorted(seek_list[1][k], $urandom_range(2000, 20000), SEEK_SPACE);
      if (top_key) seek_list[1][k].push_back(32'hFFFF_FFFF);
      repeat ($urandom_range(4, 60)) begin
        int unsigned id;
        if ($urandom_range(0, 1) == 0) begin
          id = seek_list[1][k][$urandom_range(0, seek_list[1][k].size() - 1)];
        end else if (below && ($urandom_range(0, 3) != 0)) begin
          id = $urandom_range(0, SEEK_ROOT - 1);
        end else begin
          id = $urandom_range(0, SEEK_SPACE - 1);
        end
        pick[id] = 1'b1;
      end
      if (top_key) pick[32'hFFFF_FFFF] = 1'b1;
      seek_list[0][k].delete();
      foreach (pick[id]) seek_list[0][k].push_back(id);
    end
    mem.delete();
    for (int r = 0; r < 2; r++) begin
      longint ob;
      longint nb;
      int     pos;
      ob  = SEEK_BASE + r * 64'h100_0000;
      nb  = ob + 64'h10_0000;
      pos = 0;
      for (int k = 0; k < SEEK_KEYS; k++) begin
        poke32(ob + 8 * (SEEK_ROOT + k), pos);
        poke32(ob + 8 * (SEEK_ROOT + k) + 4, 0);
        for (int i = 0; i < seek_list[r][k].size(); i++) begin
          poke32(nb + 4 * pos, seek_list[r][k][i]);
          pos++;
        end
      end
      poke32(ob + 8 * (SEEK_ROOT + SEEK_KEYS), pos);
      poke32(ob + 8 * (SEEK_ROOT + SEEK_KEYS) + 4, 0);
    end
  endtask

  function automatic rel_t long_rel(int r);
    rel_t rec;
    int   total;
    total = 0;
    for (int k = 0; k < SEEK_KEYS; k++) total += seek_list[r][k].size();
    rec          = '0;
    rec.off_base = SEEK_BASE + r * 64'h100_0000;
    rec.nbr_base = SEEK_BASE + r * 64'h100_0000 + 64'h10_0000;
    rec.n        = SEEK_ROOT + SEEK_KEYS;
    rec.e        = total;
    return rec;
  endfunction

  function automatic void ref_long(bit above, output longint unsigned total,
                                   output string list[$]);
    total = 0;
    for (int k = 0; k < SEEK_KEYS; k++) begin
      bit in_long[int unsigned];
      for (int i = 0; i < seek_list[1][k].size(); i++) in_long[seek_list[1][k][i]] = 1'b1;
      for (int i = 0; i < seek_list[0][k].size(); i++) begin
        int unsigned id;
        id = seek_list[0][k][i];
        if (in_long.exists(id) && (!above || (id > SEEK_ROOT + k))) begin
          total++;
          list.push_back($sformatf("%0d,%0d", SEEK_ROOT + k, id));
        end
      end
    end
  endfunction

  // Atom 1 is searched in seek mode, and with above set the driver gallops to
  // its lower bound first. The lane checker bounds the lines of every seek.
  task automatic long_list_case(string name, bit above, bit top_key, form_e form);
    var_t            vrec     [LEVELS];
    longint unsigned expect_total;
    string           want     [$];
    longint          reads_at;
    build_long_lists(above, top_key);
    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 2;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[1].rel = 1;
    vrec[1].gt_mask[0]   = above;
    load_plan(0, form, 2, vrec, '{long_rel(0), long_rel(1)});
    ctl.active[0] = 1'b1;
    ref_long(above, expect_total, want);
    got_count = 0;
    finishes  = 0;
    tuples.delete();
    reads_at = reads;
    for (int k = 0; k < SEEK_KEYS; k++) begin
      work_t item;
      item       = '0;
      item.epoch = ctl.epoch[0];
      item.chunk = k;
      item.lo    = SEEK_ROOT + k;
      item.hi    = SEEK_ROOT + k + 1;
      send_item(item);
    end
    while (finishes < SEEK_KEYS) @(posedge clk);
    if (form == FORM_COUNT) begin
      $display("%s: count %0d expected %0d, %0d reads", name, got_count, expect_total, reads - reads_at);
      if (got_count != expect_total) begin
        $error("%s: count differs", name);
        errors++;
      end
    end else begin
      int bad;
      bad = 0;
      foreach (want[i]) if (!tuples.exists(want[i]) || tuples[want[i]] != 1) bad++;
      if (tuples.size() != want.size()) bad++;
      $display("%s: %0d tuples expected %0d, %0d reads", name, tuples.size(), want.size(),
               reads - reads_at);
      if (bad != 0) begin
        $error("%s: tuple sets differ", name);
        errors++;
      end
    end
    end_query();
  endtask

  // ==========================================================================
  // Lists for the merge stream engine
  // ==========================================================================
  // List 0 has dense IDs under MERGE_LOW and sparse ones above, so with
  // sparse set the engine hands a long list back to the seek path halfway.
  // Keys equal to the root key are put in both lists for the not-equal mask.
  localparam int MERGE_LOW = 6000;

  task automatic build_merge_lists(int len0, int len1, bit sparse, bit top_key, bit empty_one);
    for (int k = 0; k < SEEK_KEYS; k++) begin
      bit pick[int unsigned];
      random_sorted(seek_list[1][k], len1, SEEK_SPACE);
      pick[SEEK_ROOT + k] = 1'b1;
      seek_list[1][k].push_back(SEEK_ROOT + k);
      while (pick.size() < len0) begin
        int unsigned id;
        if ($urandom_range(0, 1) == 0) begin
          id = seek_list[1][k][$urandom_range(0, seek_list[1][k].size() - 1)];
        end else if (sparse && ($urandom_range(0, 9) != 0)) begin
          id = $urandom_range(0, MERGE_LOW - 1);
        end else begin
          id = $urandom_range(0, SEEK_SPACE - 1);
        end
        pick[id] = 1'b1;
      end
      seek_list[1][k].sort();
      if (top_key) begin
        pick[32'hFFFF_FFFF] = 1'b1;
        seek_list[1][k].push_back(32'hFFFF_FFFF);
      end
      seek_list[0][k].delete();
      foreach (pick[id]) seek_list[0][k].push_back(id);
    end
    if (empty_one) seek_list[1][2].delete();
    mem.delete();
    for (int r = 0; r < 2; r++) begin
      longint ob;
      longint nb;
      int     pos;
      ob  = SEEK_BASE + r * 64'h100_0000;
      nb  = ob + 64'h10_0000;
      pos = 0;
      for (int k = 0; k < SEEK_KEYS; k++) begin
        poke32(ob + 8 * (SEEK_ROOT + k), pos);
        poke32(ob + 8 * (SEEK_ROOT + k) + 4, 0);
        for (int i = 0; i < seek_list[r][k].size(); i++) begin
          poke32(nb + 4 * pos, seek_list[r][k][i]);
          pos++;
        end
      end
      poke32(ob + 8 * (SEEK_ROOT + SEEK_KEYS), pos);
      poke32(ob + 8 * (SEEK_ROOT + SEEK_KEYS) + 4, 0);
    end
  endtask

  function automatic void ref_merge(bit above, bit not_equal, output longint unsigned total,
                                    output string list[$]);
    total = 0;
    for (int k = 0; k < SEEK_KEYS; k++) begin
      bit in_other[int unsigned];
      for (int i = 0; i < seek_list[1][k].size(); i++) in_other[seek_list[1][k][i]] = 1'b1;
      for (int i = 0; i < seek_list[0][k].size(); i++) begin
        int unsigned id;
        id = seek_list[0][k][i];
        if (in_other.exists(id) && (!above || (id > SEEK_ROOT + k))
            && (!not_equal || (id != SEEK_ROOT + k))) begin
          total++;
          list.push_back($sformatf("%0d,%0d", SEEK_ROOT + k, id));
        end
      end
    end
  endfunction

  // Drive and sample on the falling edge, away from the lane's own updates
  task automatic send_item(work_t item);
    @(negedge clk);
    work.item_valid = 1'b1;
    work.item       = item;
    while (!work.item_ready) @(negedge clk);
    @(negedge clk);
    work.item_valid = 1'b0;
  endtask

  task automatic send_seek_keys(int first_gap = 0);
    for (int k = 0; k < SEEK_KEYS; k++) begin
      work_t item;
      if (k == 1) repeat (first_gap) @(posedge clk);
      item       = '0;
      item.epoch = ctl.epoch[0];
      item.chunk = k;
      item.lo    = SEEK_ROOT + k;
      item.hi    = SEEK_ROOT + k + 1;
      send_item(item);
    end
  endtask

  task automatic load_merge_plan(bit above, bit not_equal, form_e form, bit ordered = 1'b0);
    var_t vrec[LEVELS];
    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 2;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[1].rel = 1;
    vrec[1].gt_mask[0]   = above;
    vrec[1].ne_mask[0]   = not_equal;
    load_plan(0, form, 2, vrec, '{long_rel(0), long_rel(1)}, ordered);
    ctl.active[0] = 1'b1;
  endtask

  task automatic merge_case(string name, int len0, int len1, bit sparse, bit above,
                            bit not_equal, bit top_key, form_e form, bit ordered = 1'b0);
    longint unsigned expect_total;
    string           want          [$];
    int              opens_at;
    int              handbacks_at;
    build_merge_lists(len0, len1, sparse, top_key, !above);
    load_merge_plan(above, not_equal, form, ordered);
    ref_merge(above, not_equal, expect_total, want);
    got_count = 0;
    finishes  = 0;
    tuples.delete();
    opens_at     = stream_opens;
    handbacks_at = merge_handbacks;
    send_seek_keys();
    while (finishes < SEEK_KEYS) @(posedge clk);
    if (MERGE_BUILT && (stream_opens == opens_at)) begin
      $error("%s: the merge engine opened no stream", name);
      errors++;
    end
    if (MERGE_BUILT && sparse && (merge_handbacks == handbacks_at)) begin
      $error("%s: the engine never handed a list back to the seek path", name);
      errors++;
    end
    if (form == FORM_COUNT) begin
      $display("%s: count %0d expected %0d, %0d stream opens", name, got_count, expect_total,
               stream_opens - opens_at);
      if (got_count != expect_total) begin
        $error("%s: count differs", name);
        errors++;
      end
    end else begin
      int bad;
      bad = 0;
      foreach (want[i]) if (!tuples.exists(want[i]) || tuples[want[i]] != 1) bad++;
      if (tuples.size() != want.size()) bad++;
      $display("%s: %0d tuples expected %0d, %0d stream opens, %0d window entries", name,
               tuples.size(), want.size(), stream_opens - opens_at, model.window_entries);
      model.check_drained(name);
      if (bad != 0) begin
        $error("%s: tuple sets differ", name);
        errors++;
      end
    end
    end_query();
  endtask

  // A fault in a streamed list ends the query with its event and no message
  // after it, and leaves the lane quiet.
  task automatic merge_fault(string name, int what);
    int  list;
    int  at;
    int  returns_at;
    longint addr;
    build_merge_lists(400, 1200, 1'b0, 1'b0, 1'b0);
    list = (what == 2) ? 0 : 1;
    at   = seek_list[list][0].size() / 2;
    addr = SEEK_BASE + list * 64'h100_0000 + 64'h10_0000 + 4 * at;
    if (what == 1) begin
      bad_line = addr >> 6;
    end else if (what == 2) begin
      poke32(addr, seek_list[list][0][at+1]);
      poke32(addr + 4, seek_list[list][0][at]);
    end
    load_merge_plan(1'b0, 1'b0, FORM_TUPLES);
    returns_at = merge_returns[(what == 0) ? MRET_KILLED : MRET_ERROR];
    fork
      send_seek_keys(200);
      if (what == 0) begin
        repeat (300) @(posedge clk);
        ctl.kill[0] = 1'b1;
      end
    join
    while (!ctl.kill[0]) @(posedge clk);
    repeat (RES_QUEUE_SLACK) @(posedge clk);
    messages = 0;
    wait_quiet(name);
    repeat (50) @(posedge clk);
    if (messages != 0) begin
      $error("%s: %0d messages after the query ended", name, messages);
      errors++;
    end
    if (what == 1) expect_event(name, ST_MEM_ERROR, bad_line << 6, (bad_line << 6) + 1);
    if (what == 2) expect_event(name, ST_LIST_ORDER, addr - 64, addr + 64);
    if (what == 0) events.delete();
    if (MERGE_BUILT && (merge_returns[(what == 0) ? MRET_KILLED : MRET_ERROR] == returns_at)) begin
      $error("%s: the fault did not reach the merge engine", name);
      errors++;
    end
    $display("%s: lane quiet", name);
    bad_line = -1;
    end_query();
  endtask

  // ==========================================================================
  // Faults between the two lines of a paired probe
  // ==========================================================================
  // Atom 0 is {0, target} and drives. Atom 1 begins at position start of its
  // relation, holds key r at list position r except key dup_at - 1 at dup_at,
  // and is searched in seek mode. The event must name the line that holds
  // list position fault_at.
  int pair_orders[2];

  always @(posedge clk) begin
    if (rst_n && dut.u_step.p5_valid && (dut.u_step.p5.op == tg_lane_pkg::OP_SEEK)
        && dut.u_step.p5_sc.state.pair && dut.u_step.wb.err_valid) begin
      pair_orders[dut.u_step.p5.half]++;
    end
  end

  task automatic pair_fault(string name, int start, int len, int dup_at, int target,
                            int fault_at);
    var_t   vrec[LEVELS];
    longint nb[2];
    longint line_addr;
    int     waited;
    mem.delete();
    for (int r = 0; r < 2; r++) begin
      longint ob;
      ob    = SEEK_BASE + r * 64'h100_0000;
      nb[r] = ob + 64'h10_0000;
      poke32(ob + 8 * SEEK_ROOT, (r == 0) ? 0 : start);
      poke32(ob + 8 * SEEK_ROOT + 4, 0);
      poke32(ob + 8 * (SEEK_ROOT + 1), (r == 0) ? 2 : start + len);
      poke32(ob + 8 * (SEEK_ROOT + 1) + 4, 0);
    end
    poke32(nb[0], 0);
    poke32(nb[0] + 4, target);
    for (int p = 0; p < start; p++) poke32(nb[1] + 4 * p, p);
    for (int i = 0; i < len; i++) poke32(nb[1] + 4 * (start + i), (i == dup_at) ? i - 1 : i);
    line_addr = (nb[1] + 4 * (start + fault_at)) & ~64'h3F;

    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms       = 2;
    vrec[1].atoms[0].rel = 0;
    vrec[1].atoms[1].rel = 1;
    load_plan(0, FORM_TUPLES, 2, vrec, '{pair_rel(nb[0], 2), pair_rel(nb[1], start + len)});
    ctl.active[0] = 1'b1;
    finishes = 0;
    begin
      work_t item;
      item       = '0;
      item.epoch = ctl.epoch[0];
      item.lo    = SEEK_ROOT;
      item.hi    = SEEK_ROOT + 1;
      send_item(item);
    end
    waited = 0;
    while (!ctl.kill[0] && (finishes == 0) && (waited < 100000)) begin
      @(posedge clk);
      waited++;
    end
    wait_quiet(name);
    expect_event(name, ST_LIST_ORDER, line_addr, line_addr + 1);
    $display("%s: lane quiet", name);
    end_query();
  endtask

  function automatic rel_t pair_rel(longint nbr_base, int total);
    rel_t rec;
    rec          = '0;
    rec.off_base = nbr_base - 64'h10_0000;
    rec.nbr_base = nbr_base;
    rec.n        = SEEK_ROOT + 1;
    rec.e        = total;
    return rec;
  endfunction

  // ==========================================================================
  // Work
  // ==========================================================================
  task automatic run_chunks(int chunk_size, int expect_finish);
    int sent;
    sent = 0;
    for (int lo = 0; lo < NV; lo += chunk_size) begin
      work_t item;
      item       = '0;
      item.query = 0;
      item.epoch = ctl.epoch[0];
      item.chunk = sent;
      item.lo    = lo;
      item.hi    = (lo + chunk_size < NV) ? lo + chunk_size : NV;
      send_item(item);
      sent++;
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end
    while (finishes < sent) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!quiet[0]) begin
      $error("lane not quiet after the last finish");
      errors++;
    end
  endtask

  task automatic send_chunks(int chunk_size, int epoch);
    int sent;
    sent = 0;
    for (int lo = 0; lo < NV; lo += chunk_size) begin
      work_t item;
      item       = '0;
      item.epoch = epoch;
      item.chunk = sent;
      item.lo    = lo;
      item.hi    = (lo + chunk_size < NV) ? lo + chunk_size : NV;
      send_item(item);
      sent++;
    end
  endtask

  task automatic wait_quiet(string what);
    int waited;
    waited = 0;
    while (!(quiet[0] && !work.busy) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100000) begin
      $error("%s: lane not quiet 100000 cycles after the kill", what);
      errors++;
    end
  endtask

  task automatic expect_event(string what, status_e code, longint lo, longint hi);
    if (events.size() == 0) begin
      $error("%s: no lane event", what);
      errors++;
    end else if (events[0].code != code || events[0].addr < lo || events[0].addr >= hi) begin
      $error("%s: event code %0d address %h", what, events[0].code, events[0].addr);
      errors++;
    end
    events.delete();
  endtask

  task automatic end_query();
    ctl.active[0] = 1'b0;
    ctl.kill[0]   = 1'b0;
    repeat (3) @(posedge clk);
    ctl.epoch[0] = ctl.epoch[0] + 1'b1;
  endtask

  // Ordered triangles in small chunks, where the model admits a requested
  // chunk only as it refuses the request, from one cycle after the refusal to
  // two cycles ahead of it at its outputs.
  task automatic refusal_case();
    var_t  vrec[LEVELS];
    string want[$];
    int    bad;
    build_graph(9, 30);
    foreach (vrec[v]) vrec[v] = (v < 3) ? clique_var(v) : '0;
    load_plan(0, FORM_TUPLES, 3, vrec, '{graph_rel(NV)}, 1'b1);
    ctl.active[0] = 1'b1;
    model.race    = 1'b1;
    race_checks   = 0;
    race_late     = 0;
    void'(ref_triangles(want, 0));
    tuples.delete();
    finishes = 0;
    run_chunks(2, 0);
    model.race = 1'b0;
    bad = 0;
    foreach (want[k]) if (!tuples.exists(want[k]) || (tuples[want[k]] != 1)) bad++;
    if (tuples.size() != want.size()) bad++;
    $display("refusal: %0d tuples expected %0d, %0d requests, %0d grants, %0d refusals",
             tuples.size(), want.size(), model.requests, model.grants, model.refusals);
    $display("refusal: %0d raced refusals (%0d, %0d, %0d, %0d with the admission 2, 1, 0, -1 cycles ahead), %0d asked again, %0d checks",
             model.race_refusals, model.race_leads[2], model.race_leads[1], model.race_leads[0],
             model.race_leads[-1], model.asked_again, race_checks);
    if (bad != 0) begin
      $error("refusal: tuples differ from the reference");
      errors++;
    end
    if ((model.race_leads[1] == 0) || (model.asked_again == 0) || (race_late != 0)) begin
      $error("refusal: no refusal one cycle behind its admission, or a context not asking again");
      errors++;
    end
    model.check_drained("refusal");
    end_query();
  endtask

  // A grouped query of one variable: every root key that passes the label is
  // a group of count 1.
  task automatic group_one_case(string name, bit ordered);
    var_t vrec[LEVELS];
    int   bad;
    int   want;
    build_graph(11, 20);
    foreach (vrec[v]) vrec[v] = '0;
    vrec[0].has_label  = 1'b1;
    vrec[0].label_base = LBL_BASE;
    vrec[0].label_n    = NV - 3;
    load_plan(0, FORM_GROUPED, 1, vrec, '{graph_rel(NV)}, ordered);
    ctl.active[0] = 1'b1;
    groups.delete();
    finishes = 0;
    run_chunks(6, 0);
    bad  = 0;
    want = 0;
    for (int k = 0; k < NV; k++) begin
      if ((k < NV - 3) && label[k]) begin
        want++;
        if (!groups.exists(k) || (groups[k] != 1)) bad++;
      end else if (groups.exists(k)) begin
        bad++;
      end
    end
    $display("%s: %0d groups expected %0d, %0d wrong, %0d window entries", name, groups.size(),
             want, bad, model.window_entries);
    if (bad != 0) begin
      $error("%s: groups differ", name);
      errors++;
    end
    model.check_drained(name);
    end_query();
  endtask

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

  initial begin
    var_t vrec[LEVELS];
    string want[$];
    int nbr_swap;
    longint unsigned expect_count;

    errors = 0;
    rst_n = 1'b0;
    cycle = 0;
    retry_pct = 5;
    plan.valid = 1'b0;
    bad_line = -1;
    last_progress = 0;
    ctl.active = '0;
    ctl.epoch = '0;
    ctl.kill = '0;
    work.item_valid = 1'b0;
    result.credit_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // triangle count
    build_graph(1, 25);
    foreach (vrec[v]) vrec[v] = (v < 3) ? clique_var(v) : '0;
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    expect_count = ref_triangles(want, 0);
    got_count = 0;
    finishes = 0;
    run_chunks(4, 0);
    $display("triangles: got %0d expected %0d, %0d reads", got_count, expect_count, reads);
    if (got_count != expect_count) begin
      $error("triangle count mismatch");
      errors++;
    end

    // triangle tuples with a label on the last variable
    end_query();
    vrec[2].has_label  = 1'b1;
    vrec[2].label_base = LBL_BASE;
    vrec[2].label_n    = NV - 2;
    load_plan(0, FORM_TUPLES, 3, vrec, '{graph_rel(NV)}, 1'b1);
    ctl.active[0] = 1'b1;
    want.delete();
    for (int i = NV - 2; i < NV; i++) label[i] = 0;
    void'(ref_triangles(want, 1));
    tuples.delete();
    finishes = 0;
    run_chunks(7, 0);
    begin
      int matched;
      matched = 0;
      foreach (want[k]) begin
        if (tuples.exists(want[k]) && tuples[want[k]] == 1) matched++;
        else begin
          $error("missing tuple %s", want[k]);
          errors++;
        end
      end
      if (tuples.size() != want.size()) begin
        $error("tuple set size %0d, expected %0d", tuples.size(), want.size());
        errors++;
      end
      $display("labelled triangles, ordered: %0d of %0d, %0d window entries", matched, want.size(),
               model.window_entries);
      model.check_drained("labelled triangles");
    end

    // grouped form with one variable
    end_query();
    group_one_case("one-variable groups", 1'b0);
    group_one_case("one-variable groups, ordered", 1'b1);

    // 4-clique count on a denser graph
    end_query();
    build_graph(7, (NV > 60) ? 10 : 45);
    foreach (vrec[v]) vrec[v] = (v < 4) ? clique_var(v) : '0;
    load_plan(0, FORM_COUNT, 4, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    expect_count = ref_cliques();
    got_count = 0;
    finishes = 0;
    run_chunks(5, 0);
    $display("4-cliques: got %0d expected %0d", got_count, expect_count);
    if (got_count != expect_count) begin
      $error("4-clique count mismatch");
      errors++;
    end

    // path R(x,y) S(y,z) with a smaller S, then with an empty S
    end_query();
    build_graph(3, 20);
    foreach (vrec[v]) vrec[v] = '0;
    vrec[1].natoms = 1;
    vrec[2].natoms = 1;
    vrec[2].atoms[0].rel = 1;
    vrec[2].atoms[0].src = 1;
    for (int n_s = NV / 2; n_s >= 0; n_s -= NV / 2) begin
      load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV), graph_rel(n_s)});
      ctl.active[0] = 1'b1;
      expect_count  = 0;
      for (int x = 0; x < NV; x++)
      for (int y = 0; y < NV; y++) if (adj[x][y] && y < n_s) expect_count += off[y+1] - off[y];
      got_count = 0;
      finishes  = 0;
      run_chunks(6, 0);
      $display("paths with N(S) = %0d: got %0d expected %0d", n_s, got_count, expect_count);
      if (got_count != expect_count) begin
        $error("path count mismatch");
        errors++;
      end
      end_query();
    end

    // kill of an ordered query while its window requests are held
    build_graph(5, 30);
    foreach (vrec[v]) vrec[v] = (v < 3) ? clique_var(v) : '0;
    load_plan(0, FORM_TUPLES, 3, vrec, '{graph_rel(NV)}, 1'b1);
    ctl.active[0] = 1'b1;
    model.hold    = 1'b1;
    fork
      send_chunks(3, ctl.epoch[0]);
      begin
        int waited;
        waited = 0;
        while ((model.held.size() == 0) && (waited < 20000)) begin
          @(posedge clk);
          waited++;
        end
        repeat (50) @(posedge clk);
        while ((model.held.size() == 0) && (waited < 40000)) begin
          @(posedge clk);
          waited++;
        end
        if (model.held.size() == 0) begin
          $error("kill while waiting: no window request was held");
          errors++;
        end
        model.grant_gone = 1'b1;
        ctl.kill[0] = 1'b1;
      end
    join
    repeat (RES_QUEUE_SLACK) @(posedge clk);
    messages = 0;
    wait_quiet("kill while waiting");
    repeat (50) @(posedge clk);
    if ((messages != 0) || !model.idle() || (dut.u_ctx.u_res.granted != '0)) begin
      $error("kill while waiting: %0d messages after the kill, %0d requests held, %0d answers due, credits %b",
             messages, model.held.size(), model.answers.size(), dut.u_ctx.u_res.granted);
      errors++;
    end else begin
      $display("kill while waiting: lane quiet, %0d finishes before the kill, %0d requests",
               finishes, model.requests);
    end
    model.hold       = 1'b0;
    model.grant_gone = 1'b0;
    end_query();

    // refusals raced by the admission of their chunks
    refusal_case();

    // kill in mid-run, then the slot is reused and a stale item is dropped
    build_graph(5, 30);
    foreach (vrec[v]) vrec[v] = (v < 3) ? clique_var(v) : '0;
    load_plan(0, FORM_TUPLES, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    fork
      send_chunks(3, ctl.epoch[0]);
      begin
        repeat (400) @(posedge clk);
        ctl.kill[0] = 1'b1;
      end
    join
    repeat (RES_QUEUE_SLACK) @(posedge clk);
    messages = 0;
    wait_quiet("kill");
    repeat (50) @(posedge clk);
    if (messages != 0) begin
      $error("%0d messages after the kill", messages);
      errors++;
    end
    end_query();
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    send_chunks(10, ctl.epoch[0] - 1'b1);
    expect_count = ref_triangles(want, 0);
    got_count = 0;
    finishes = 0;
    run_chunks(4, 0);
    $display("after reuse: got %0d expected %0d", got_count, expect_count);
    if (got_count != expect_count) begin
      $error("count after slot reuse");
      errors++;
    end

    // unsorted list
    end_query();
    nbr_swap = off[3];
    poke32(NBR_BASE + 4 * nbr_swap, nbr[nbr_swap+1]);
    poke32(NBR_BASE + 4 * (nbr_swap + 1), nbr[nbr_swap]);
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    send_chunks(1, ctl.epoch[0]);
    wait_quiet("list order");
    expect_event("list order", ST_LIST_ORDER, NBR_BASE + 4 * nbr_swap - 64,
                 NBR_BASE + 4 * nbr_swap + 64);

    // offset with upper bits set
    end_query();
    build_graph(5, 30);
    poke32(OFF_BASE + 8 * 6 + 4, 32'h0000_0100);
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    send_chunks(1, ctl.epoch[0]);
    wait_quiet("bounds");
    expect_event("bounds", ST_BOUNDS, OFF_BASE + 8 * 6 - 64, OFF_BASE + 8 * 6 + 64);

    // memory error on one neighbor line
    end_query();
    build_graph(5, 30);
    bad_line = (NBR_BASE + 4 * off[9]) >> 6;
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    send_chunks(1, ctl.epoch[0]);
    wait_quiet("memory error");
    expect_event("memory error", ST_MEM_ERROR, bad_line << 6, (bad_line << 6) + 1);
    bad_line = -1;
    end_query();

    // reset in mid-run
    build_graph(9, 30);
    foreach (vrec[v]) vrec[v] = (v < 3) ? clique_var(v) : '0;
    load_plan(0, FORM_TUPLES, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    fork
      send_chunks(2, ctl.epoch[0]);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        ctl.active = '0;
        ctl.kill = '0;
        repeat (6) begin
          @(negedge clk);
          if (work.item_ready || line.req_valid || result.valid || err.valid) begin
            $error("lane output active during reset");
            errors++;
          end
        end
        rst_n = 1'b1;
      end
    join
    repeat (5) @(posedge clk);
    if (work.idle != CTX_PER_LANE || work.busy || quiet != '1) begin
      $error("lane not idle after reset: idle %0d busy %0b quiet %b", work.idle, work.busy, quiet);
      errors++;
    end
    end_query();
    load_plan(0, FORM_COUNT, 3, vrec, '{graph_rel(NV)});
    ctl.active[0] = 1'b1;
    expect_count = ref_triangles(want, 0);
    got_count = 0;
    finishes = 0;
    run_chunks(4, 0);
    $display("after reset: got %0d expected %0d", got_count, expect_count);
    if (got_count != expect_count) begin
      $error("count after a reset in mid-run");
      errors++;
    end
    end_query();

    // long lists in seek mode
    retry_pct = 0;
    long_list_case("long lists, count", 1'b0, 1'b0, FORM_COUNT);
    long_list_case("long lists above the root key, tuples", 1'b1, 1'b0, FORM_TUPLES);
    retry_pct = 5;
    long_list_case("long lists ending in 0xFFFFFFFF, count", 1'b1, 1'b1, FORM_COUNT);

    // leaf merges through the stream engine
    merge_case("merge, count", 300, 2000, 1'b0, 1'b0, 1'b0, 1'b0, FORM_COUNT);
    merge_case("merge, tuples, ordered", 500, 900, 1'b0, 1'b0, 1'b0, 1'b0, FORM_TUPLES, 1'b1);
    merge_case("merge above the root key, not equal, tuples", 400, 3000, 1'b0, 1'b1, 1'b1, 1'b0,
               FORM_TUPLES);
    merge_case("merge handed back to seek, count", 300, 4000, 1'b1, 1'b0, 1'b0, 1'b0, FORM_COUNT);
    merge_case("merge handed back to seek, tuples, ordered", 300, 4000, 1'b1, 1'b1, 1'b1, 1'b0,
               FORM_TUPLES, 1'b1);
    merge_case("merge ending in 0xFFFFFFFF, count", 600, 600, 1'b0, 1'b0, 1'b1, 1'b1, FORM_COUNT);
    merge_fault("merge cut by a kill", 0);
    merge_fault("merge cut by a memory error", 1);
    merge_fault("merge cut by a list order error", 2);

    // duplicates between the lines of a paired probe, in both orders of arrival
    pair_orders = '{0, 0};
    for (int t = 0; (t < 16) && ((t < 4) || (pair_orders[0] == 0) || (pair_orders[1] == 0)); t++) begin
      pair_fault($sformatf("pair duplicate, lines 1 and 2, run %0d", t), 0, 128, 32, 37, 32);
    end
    $display("pair duplicates: %0d in order, %0d reversed", pair_orders[1], pair_orders[0]);
    if ((pair_orders[0] == 0) || (pair_orders[1] == 0)) begin
      $error("pair duplicates: not seen in both orders of arrival");
      errors++;
    end
    pair_fault("pair duplicate, target in the first line", 0, 128, 32, 20, 32);
    pair_fault("pair duplicate at the list's end", 0, 44, 32, 37, 32);
    pair_fault("pair duplicate, list starting inside a line", 8, 128, 24, 37, 24);
    pair_fault("pair duplicate inside one line", 0, 128, 8, 10, 8);

    // random plans
    // The reference join is exhaustive, so random plans run on small graphs only.
    for (int t = 0; t < ((NV <= 64) ? RANDOM_PLANS : 0); t++) begin
      int keys[LEVELS];
      bit tuples_form;
      bit ordered;
      rel_t recs[$];
      // Plans with a very large answer or search are drawn again, to bound
      // the run time.
      tuples_form = $urandom_range(0, 1);
      ordered     = $urandom_range(0, 1);
      do begin
        build_relations();
        random_plan();
        ref_total = 0;
        ref_nodes = 0;
        ref_tuples.delete();
        foreach (keys[v]) keys[v] = 0;
        ref_join(0, keys, tuples_form);
      end while (ref_total > 20000 || ref_nodes > 40000);
      recs.delete();
      for (int r = 0; r < RELS; r++) recs.push_back(random_rel(r));
      load_plan(0, tuples_form ? FORM_TUPLES : FORM_COUNT, rnvars, rvar, recs, ordered);
      ctl.active[0] = 1'b1;
      got_count = 0;
      finishes = 0;
      tuples.delete();
      run_chunks($urandom_range(1, 4), 0);
      if (tuples_form) begin
        int bad;
        bad = 0;
        foreach (ref_tuples[k]) if (!tuples.exists(k) || tuples[k] != ref_tuples[k]) bad++;
        foreach (tuples[k]) if (!ref_tuples.exists(k)) bad++;
        $display("random plan %0d: %0d variables, ordered %0b, tuples %0d expected %0d, %0d wrong",
                 t, rnvars, ordered, tuples.size(), ref_tuples.size(), bad);
        if (bad != 0) begin
          $error("random plan %0d: tuple sets differ", t);
          errors++;
        end
      end else begin
        $display("random plan %0d: %0d variables, ordered %0b, count %0d expected %0d", t, rnvars,
                 ordered, got_count, ref_total);
        if (got_count != ref_total) begin
          $error("random plan %0d: count differs", t);
          errors++;
        end
      end
      model.check_drained($sformatf("random plan %0d", t));
      end_query();
    end

    errors += model.errors;
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Watchdog: a run fails after WATCHDOG cycles without a result message.

  always @(posedge clk) begin
    if (result.valid && result.ready) last_progress <= cycle;
    if (cycle > last_progress + WATCHDOG) begin
      $error("watchdog: no result message for %0d cycles", WATCHDOG);
      $finish;
    end
  end

endmodule
