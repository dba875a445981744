// ============================================================================
// tb_disp.sv : Dispatcher unit testbench
// ============================================================================

module tb_disp;
  import tg_pkg::*;

  localparam int CHUNK_SHIFT = $clog2(4 * CTX_TOTAL);
  localparam int WATCHDOG = 400000;
  localparam int FOREVER = 32'h7fff_ffff;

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
  tg_work_if work[LANES] ();
  tg_split_if split[LANES] ();
  tg_finish_if finish ();

  logic [QUERIES-1:0] out_stalled;
  logic [QUERIES-1:0] drained;
  logic [QUERIES-1:0] quiet;

  tg_disp u_disp (
      .clk        (clk),
      .rst_n      (rst_n),
      .plan       (plan.unit),
      .ctl        (ctl.unit),
      .work       (work),
      .split      (split),
      .finish     (finish.disp),
      .out_stalled(out_stalled),
      .drained    (drained),
      .quiet      (quiet)
  );

  // ==========================================================================
  // Lane models
  // ==========================================================================
  // Each context runs its chunk for a random time, or until released when the
  // hold switch is on. A lane counts a context busy from the cycle after the
  // handshake.
  int                  ready_pct;
  int                  min_run;
  int                  max_run;
  bit                  hold        [QUERIES];
  int                  ctx_left    [  LANES] [CTX_PER_LANE];
  int                  ctx_query   [  LANES] [CTX_PER_LANE];
  bit                  ctx_busy    [  LANES] [CTX_PER_LANE];
  work_t               ctx_item    [  LANES] [CTX_PER_LANE];
  int                  idle_count  [  LANES];
  int                  live_tb     [QUERIES];
  bit                  check_fair;
  finish_t             finish_queue[      $];
  logic    [LANES-1:0] lane_ready;
  logic    [LANES-1:0] lane_valid;
  work_t   [LANES-1:0] lane_item;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign work[l].item_ready = lane_ready[l];
    assign work[l].idle       = CTX_CNT_W'(idle_count[l]);
    assign work[l].busy       = (idle_count[l] != CTX_PER_LANE);
    assign lane_valid[l]      = work[l].item_valid;
    assign lane_item[l]       = work[l].item;
    assign work[l].beat_ready  = 1'b0;
    assign split[l].req_ready  = 1'b0;
    assign split[l].rep_valid  = 1'b0;
    assign split[l].rep        = '0;
    assign split[l].beat_valid = 1'b0;
    assign split[l].beat       = '0;
    assign split[l].splittable = '0;
    assign split[l].work_left  = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        idle_count[l] <= CTX_PER_LANE;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          ctx_busy[l][c] <= 1'b0;
        end
      end
      finish_queue.delete();
    end else begin
      for (int l = 0; l < LANES; l++) begin
        int free_ctx;
        int idle_now;
        free_ctx = -1;
        idle_now = 0;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          if (ctx_busy[l][c]) begin
            if (!hold[ctx_query[l][c]] && ctx_left[l][c] <= 1) begin
              ctx_busy[l][c] <= 1'b0;
              finish_queue.push_back('{query: QID_W'(ctx_query[l][c]), chunk: ctx_item[l][c].chunk
                                     });
              note_finish(ctx_query[l][c]);
            end else if (!hold[ctx_query[l][c]]) begin
              ctx_left[l][c] <= ctx_left[l][c] - 1;
            end
          end else begin
            idle_now++;
            if (free_ctx < 0) begin
              free_ctx = c;
            end
          end
        end
        if (lane_valid[l] && lane_ready[l]) begin
          if (free_ctx < 0) begin
            $error("lane %0d took an item with no idle context", l);
          end else begin
            ctx_busy[l][free_ctx]  <= 1'b1;
            ctx_query[l][free_ctx] <= int'(lane_item[l].query);
            ctx_item[l][free_ctx]  <= lane_item[l];
            ctx_left[l][free_ctx]  <= $urandom_range(max_run, min_run);
            idle_now--;
            take_item(l, lane_item[l]);
          end
        end
        idle_count[l] <= idle_now;
      end
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_ready[l] <= rst_n && (idle_count[l] > 1 || (idle_count[l] == 1 && !(lane_valid[l] && lane_ready[l]))) &&
          ($urandom_range(99) < ready_pct);
    end
  end

  // One finish notice per cycle
  always @(posedge clk) begin
    if (rst_n && finish_queue.size() != 0 && $urandom_range(3) != 0) begin
      finish_t notice;
      notice = finish_queue.pop_front();
      finish.valid  <= 1'b1;
      finish.finish <= notice;
      live_tb[notice.query]--;
    end else begin
      finish.valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  logic [BOUND_W-1:0] expect_lo  [QUERIES];
  logic [BOUND_W-1:0] root_lo    [QUERIES];
  logic [BOUND_W-1:0] root_hi    [QUERIES];
  logic [BOUND_W-1:0] chunk_size [QUERIES];
  int                 next_chunk [QUERIES];
  int                 held       [QUERIES];
  int                 lane_items [  LANES];
  int                 errors;
  int                 cycle;
  logic [QUERIES-1:0] stalled_d1;
  logic [QUERIES-1:0] stalled_d2;
  logic [QUERIES-1:0] kill_seen;

  function automatic logic [BOUND_W-1:0] expected_chunk(logic [BOUND_W-1:0] size);
    int msb;
    msb = 0;
    for (int b = 0; b < BOUND_W; b++) begin
      if (size[b]) msb = b;
    end
    return (msb > CHUNK_SHIFT) ? (BOUND_W'(1) << (msb - CHUNK_SHIFT)) : BOUND_W'(1);
  endfunction

  function automatic void take_item(int l, work_t it);
    int q;
    q = int'(it.query);
    lane_items[l]++;
    held[q]++;
    if (kill_seen[q]) begin
      $error("query %0d item taken after kill", q);
      errors++;
    end
  endfunction

  // Items are checked in hand-out order, when they first appear
  function automatic void issue_item(work_t it);
    int q;
    q = int'(it.query);
    // The unit sees live counts about five cycles late
    if (check_fair) begin
      for (int other = 0; other < QUERIES; other++) begin
        if (other != q && ctl.active[other] && expect_lo[other] < root_hi[other] &&
            live_tb[q] > live_tb[other] + 6) begin
          $error("query %0d given work with %0d live chunks, query %0d has %0d", q, live_tb[q],
                 other, live_tb[other]);
          errors++;
        end
      end
    end
    live_tb[q]++;
    if (it.epoch != ctl.epoch[q]) begin
      $error("query %0d item epoch %0d, slot epoch %0d", q, it.epoch, ctl.epoch[q]);
      errors++;
    end
    if (it.chunk != CHUNK_W'(next_chunk[q])) begin
      $error("query %0d chunk id %0d, expected %0d", q, it.chunk, next_chunk[q]);
      errors++;
    end
    if (it.lo != expect_lo[q]) begin
      $error("query %0d chunk %0d starts at %0h, expected %0h", q, it.chunk, it.lo, expect_lo[q]);
      errors++;
    end
    if (!((it.hi - it.lo == chunk_size[q]) || (it.hi == root_hi[q] && it.hi - it.lo <= chunk_size[q]))) begin
      $error("query %0d chunk %0d is [%0h, %0h), chunk size %0h", q, it.chunk, it.lo, it.hi,
             chunk_size[q]);
      errors++;
    end
    next_chunk[q]++;
    expect_lo[q] = it.hi;
  endfunction

  function automatic void note_finish(int q);
    held[q]--;
  endfunction

  // Back-pressure rule: a new item never follows a stalled bit seen two
  // cycles before. Lane rule: the chosen lane had the most idle contexts
  // among lanes with a free item register, within the one-cycle correction
  // that the unit applies after a take.
  logic [LANES-1:0] valid_h1;
  logic [LANES-1:0] valid_h2;
  logic [LANES-1:0] taken_h1;
  logic [LANES-1:0] taken_h2;
  logic [LANES-1:0] taken_h3;
  int               idle_h1     [LANES];
  int               idle_h2     [LANES];
  int               idle_h3     [LANES];
  logic             rst_h1;
  logic             rst_h2;
  logic             rst_h3;
  bit               check_lanes;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
    if (rst_n && rst_h1 && rst_h2 && rst_h3) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && !valid_h1[l]) begin
          issue_item(lane_item[l]);
          if (stalled_d2[lane_item[l].query]) begin
            $error("lane %0d got query %0d work while its output was stalled", l,
                   lane_item[l].query);
            errors++;
          end
          for (int m = 0; m < LANES; m++) begin
            if (check_lanes && m != l &&
                    !valid_h1[m] &&
                idle_h2[m] - int'(taken_h2[m]) > idle_h2[l] - int'(taken_h2[l])) begin
              $error("lane %0d chosen with %0d idle, lane %0d had %0d", l, idle_h2[l], m,
                     idle_h2[m]);
              errors++;
            end
          end
        end
      end
    end
    stalled_d1 <= out_stalled;
    stalled_d2 <= stalled_d1;
    valid_h1   <= lane_valid;
    valid_h2   <= valid_h1;
    taken_h1   <= lane_valid & lane_ready;
    taken_h2   <= taken_h1;
    taken_h3   <= taken_h2;
    rst_h1     <= rst_n;
    rst_h2     <= rst_h1;
    rst_h3     <= rst_h2;
    for (int l = 0; l < LANES; l++) begin
      idle_h1[l] <= idle_count[l];
      idle_h2[l] <= idle_h1[l];
      idle_h3[l] <= idle_h2[l];
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic load_query(int q, logic [BOUND_W-1:0] lo, logic [BOUND_W-1:0] hi);
    plan_wr_t wr;
    wr              = '0;
    wr.kind         = PLAN_QUERY;
    wr.query        = QID_W'(q);
    wr.qrec.form    = FORM_COUNT;
    wr.qrec.nvars   = 3'd2;
    wr.qrec.root_lo = lo;
    wr.qrec.root_hi = hi;
    @(posedge clk);
    plan.valid <= 1'b1;
    plan.wr    <= wr;
    @(posedge clk);
    plan.valid <= 1'b0;
    root_lo[q]    = lo;
    root_hi[q]    = hi;
    expect_lo[q]  = lo;
    next_chunk[q] = 0;
    held[q]       = 0;
    live_tb[q]    = 0;
    kill_seen[q]  = 1'b0;
    chunk_size[q] = expected_chunk((hi > lo) ? hi - lo : '0);
  endtask

  task automatic start_query(int q, logic [BOUND_W-1:0] lo, logic [BOUND_W-1:0] hi);
    load_query(q, lo, hi);
    @(posedge clk);
    ctl.epoch[q]  <= ctl.epoch[q] + 1'b1;
    ctl.active[q] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic end_query(int q);
    @(posedge clk);
    ctl.active[q] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_drained(int q, int limit);
    int waited;
    waited = 0;
    while (!drained[q] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained[q]) begin
      $error("query %0d not drained after %0d cycles", q, limit);
      errors++;
    end
  endtask

  task automatic check_covered(int q);
    if (expect_lo[q] != ((root_hi[q] > root_lo[q]) ? root_hi[q] : root_lo[q])) begin
      $error("query %0d range covered to %0h, expected %0h", q, expect_lo[q], root_hi[q]);
      errors++;
    end
    if (held[q] != 0) begin
      $error("query %0d still holds %0d chunks", q, held[q]);
      errors++;
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    ctl.active <= '0;
    ctl.kill <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random stall toggling on the queries named in the mask
  bit [QUERIES-1:0] stall_random;
  bit [QUERIES-1:0] stall_force;
  always @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (stall_random[q]) begin
        if ($urandom_range(15) == 0) begin
          out_stalled[q] <= !out_stalled[q];
        end
      end else begin
        out_stalled[q] <= stall_force[q];
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  int total_before;

  initial begin
    errors       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    plan.valid   = 1'b0;
    plan.wr      = '0;
    ctl.active   = '0;
    ctl.epoch    = '0;
    ctl.kill     = '0;
    ctl.err_code = '{default: ST_OK};
    ctl.err_addr = '0;
    stall_force  = '0;
    stall_random = '0;
    ready_pct    = 70;
    check_lanes  = 1'b1;
    check_fair   = 1'b0;
    min_run      = 1;
    max_run      = 40;
    for (int q = 0; q < QUERIES; q++) begin
      hold[q]      = 1'b0;
      kill_seen[q] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      lane_items[l] = 0;
    end
    do_reset();

    // ------------------------------------------------------------------------
    // Chunking, order, empty range and the top of the key space
    // ------------------------------------------------------------------------
    $display("phase: chunking");
    stall_random = 4'b0011;
    start_query(0, 33'd5, 33'd5 + 33'd100000);
    start_query(1, 33'h1_0000_0000 - 33'd3000, 33'h1_0000_0000);
    start_query(2, 33'd7, 33'd7);
    start_query(3, 33'd10, 33'd13);
    wait_drained(2, 50);
    wait_drained(3, 2000);
    stall_random = '0;
    stall_force  = '0;
    wait_drained(0, 100000);
    wait_drained(1, 100000);
    for (int q = 0; q < QUERIES; q++) begin
      check_covered(q);
    end
    for (int l = 0; l < LANES; l++) begin
      $display("lane %0d took %0d items", l, lane_items[l]);
    end
    for (int q = 0; q < QUERIES; q++) begin
      end_query(q);
    end

    // ------------------------------------------------------------------------
    // Full root range and one-key chunks
    // ------------------------------------------------------------------------
    $display("phase: full range");
    min_run = 1;
    max_run = 4;
    start_query(0, 33'd0, 33'h1_0000_0000);
    start_query(1, 33'd100, 33'd100 + 33'(CTX_TOTAL));
    wait_drained(0, 200000);
    wait_drained(1, 200000);
    check_covered(0);
    check_covered(1);
    end_query(0);
    end_query(1);

    // ------------------------------------------------------------------------
    // Fairness between two long queries
    // ------------------------------------------------------------------------
    $display("phase: fairness");
    min_run   = 20;
    max_run   = 60;
    ready_pct = 100;
    start_query(0, 33'd0, 33'd1000000);
    start_query(1, 33'd0, 33'd1000000);
    check_fair = 1'b1;
    repeat (1000) @(posedge clk);
    check_fair = 1'b0;
    ctl.kill[0] <= 1'b1;
    ctl.kill[1] <= 1'b1;
    @(posedge clk);
    ctl.kill <= '0;
    repeat (2) @(posedge clk);
    kill_seen[0] = 1'b1;
    kill_seen[1] = 1'b1;
    repeat (200) @(posedge clk);
    end_query(0);
    end_query(1);

    // ------------------------------------------------------------------------
    // Reserve rule with a query whose ring stays full
    // ------------------------------------------------------------------------
    $display("phase: reserve");
    do_reset();
    hold[0]   = 1'b1;
    ready_pct = 80;
    min_run   = 2;
    max_run   = 10;
    start_query(0, 33'd0, 33'(4 * CTX_TOTAL * 4));
    repeat (CTX_TOTAL * 4 + 100) @(posedge clk);
    if (held[0] != CTX_TOTAL - (QUERIES - 1)) begin
      $error("query 0 holds %0d contexts, expected %0d", held[0], CTX_TOTAL - (QUERIES - 1));
      errors++;
    end
    stall_force[0] = 1'b1;
    repeat (2) @(posedge clk);
    total_before = held[0];
    start_query(1, 33'd50, 33'd90);
    wait_drained(1, 20000);
    check_covered(1);
    if (held[0] != total_before) begin
      $error("query 0 grew from %0d to %0d while stalled", total_before, held[0]);
      errors++;
    end
    end_query(1);
    start_query(2, 33'd0, 33'd20);
    start_query(3, 33'd0, 33'd20);
    wait_drained(2, 20000);
    wait_drained(3, 20000);
    check_covered(2);
    check_covered(3);
    end_query(2);
    end_query(3);
    stall_force[0] = 1'b0;
    hold[0] = 1'b0;
    wait_drained(0, 100000);
    check_covered(0);
    end_query(0);

    // ------------------------------------------------------------------------
    // Kill in mid-run, slot reuse, and reset under traffic
    // ------------------------------------------------------------------------
    $display("phase: kill");
    min_run   = 5;
    max_run   = 30;
    ready_pct = 30;
    start_query(0, 33'd0, 33'd200000);
    start_query(1, 33'd1000, 33'd30000);
    repeat (300) @(posedge clk);
    ctl.kill[0] <= 1'b1;
    @(posedge clk);
    ctl.kill[0] <= 1'b0;
    repeat (2) @(posedge clk);
    kill_seen[0] = 1'b1;
    repeat (3) @(posedge clk);
    if (!quiet[0]) begin
      $error("query 0 not quiet after kill");
      errors++;
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_valid[l] && lane_item[l].query == 0) begin
        $error("lane %0d still offered killed query work", l);
        errors++;
      end
    end
    wait_drained(1, 100000);
    check_covered(1);
    end_query(0);
    end_query(1);
    repeat (100) @(posedge clk);
    start_query(0, 33'd3, 33'd5003);
    wait_drained(0, 100000);
    check_covered(0);
    end_query(0);

    start_query(0, 33'd0, 33'd100000);
    repeat (150) @(posedge clk);
    do_reset();
    for (int q = 0; q < QUERIES; q++) begin
      held[q] = 0;
    end
    start_query(0, 33'd0, 33'd5000);
    wait_drained(0, 100000);
    check_covered(0);

    if (errors == 0) begin
      $display("cycles: %0d", cycle);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
