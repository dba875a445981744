// ============================================================================
// tg_disp.sv : Root chunking and work hand-out to the lanes
// ============================================================================

module tg_disp
  import tg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           tg_plan_if.unit                 plan,
           tg_ctl_if.unit                  ctl,
           tg_work_if.disp                 work       [LANES],
           tg_split_if.disp                split      [LANES],
           tg_finish_if.disp               finish,
    input  logic             [QUERIES-1:0] out_stalled,
    output logic             [QUERIES-1:0] drained,
    output logic             [QUERIES-1:0] quiet
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Chunks are sized to about four per context of the whole block.
  localparam int CHUNK_SHIFT = $clog2(4 * CTX_TOTAL);
  localparam int LOG_W = $clog2(BOUND_W + 1);
  localparam int LEFT_W = CHUNK_SHIFT + 2;
  localparam int LIVE_W = CTX_TOTAL_W + 2;
  localparam int IDLE_W = CTX_CNT_W;
  localparam int FREE_W = CTX_TOTAL_W + 2;
  localparam int QSEL_W = (QUERIES > 1) ? $clog2(QUERIES) : 1;

  typedef enum logic [2:0] {
    CUR_IDLE = 3'd0,
    CUR_SIZE = 3'd1,
    CUR_LOG  = 3'd2,
    CUR_STEP = 3'd3,
    CUR_CEIL = 3'd4,
    CUR_RUN  = 3'd5
  } cursor_state_e;

  // ==========================================================================
  // Plan copy
  // ==========================================================================
  query_t [QUERIES-1:0]                qry;
  // verilator lint_off UNUSEDSIGNAL
  rel_t   [QUERIES-1:0][RELATIONS-1:0] rel_unused;
  var_t   [QUERIES-1:0][   LEVELS-1:0] vars_unused;
  // verilator lint_on UNUSEDSIGNAL

  tg_plan_table u_plan (
      .clk (clk),
      .plan(plan),
      .qry (qry),
      .rel (rel_unused),
      .vars(vars_unused)
  );

  // ==========================================================================
  // Lane ports
  // ==========================================================================
  logic  [LANES-1:0]             item_ready;
  logic  [LANES-1:0][IDLE_W-1:0] idle_in;
  logic  [LANES-1:0]             item_valid;
  work_t [LANES-1:0]             item;

  for (genvar l = 0; l < LANES; l++) begin : g_port
    assign item_ready[l]      = work[l].item_ready;
    assign idle_in[l]         = work[l].idle;
    assign work[l].item_valid = item_valid[l];
    assign work[l].item       = item[l];
    assign work[l].beat_valid = 1'b0;
    assign work[l].beat_last  = 1'b0;
    assign work[l].beat_data  = '0;
    assign split[l].req_valid  = 1'b0;
    assign split[l].req        = '0;
    assign split[l].beat_ready = 1'b0;
  end

  assign finish.append_valid = 1'b0;
  assign finish.append       = '0;

  // ==========================================================================
  // Input registers
  // ==========================================================================
  logic [  LANES-1:0][IDLE_W-1:0] idle_r;
  logic [  LANES-1:0]             taken_r;
  logic [QUERIES-1:0]             stalled_r;
  logic                           finish_valid_r;
  logic [  QID_W-1:0]             finish_query_r;
  logic [  LANES-1:0]             taken;
  // verilator lint_off UNUSEDSIGNAL
  logic [CHUNK_W-1:0]             finish_chunk;
  // verilator lint_on UNUSEDSIGNAL

  // Chunk identifiers of finishes matter only to ordered mode
  assign taken        = item_valid & item_ready;
  assign finish_chunk = finish.finish.chunk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_r         <= '0;
      taken_r        <= '0;
      stalled_r      <= '0;
      finish_valid_r <= 1'b0;
      finish_query_r <= '0;
    end else begin
      idle_r         <= idle_in;
      taken_r        <= taken;
      stalled_r      <= out_stalled;
      finish_valid_r <= finish.valid;
      finish_query_r <= finish.finish.query;
    end
  end

  // ==========================================================================
  // Query slot events
  // ==========================================================================
  // Slot controls are registered on entry, so a start or a kill acts one
  // cycle after tg_cmd or tg_err raises it.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              stop;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      stop[q]  = killed[q];
    end
  end

  tg_slot_ctl u_slot_ctl (
    .clk   (clk),
    .rst_n (rst_n),
    .ctl   (ctl),
    .active(active),
    .epoch (epoch),
    .start (start),
    .killed(killed)
  );

  // ==========================================================================
  // Root cursors
  // ==========================================================================
  cursor_state_e [QUERIES-1:0]              cur_state;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_lo;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_next;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_after;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_size;
  logic          [QUERIES-1:0][  LOG_W-1:0] cur_log2;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_step;
  logic          [QUERIES-1:0][BOUND_W-1:0] cur_mask;
  logic          [QUERIES-1:0]              cur_round;
  logic          [QUERIES-1:0][ LEFT_W-1:0] cur_left;
  logic          [QUERIES-1:0][CHUNK_W-1:0] cur_chunk;
  logic          [QUERIES-1:0]              cur_last;
  logic          [QUERIES-1:0]              handout;

  function automatic logic [LOG_W-1:0] leading_one(input logic [BOUND_W-1:0] value);
    logic [LOG_W-1:0] index;
    index = '0;
    for (int b = 0; b < BOUND_W; b++) begin
      if (value[b]) begin
        index = LOG_W'(b);
      end
    end
    return index;
  endfunction

  function automatic logic [BOUND_W-1:0] range_size(input logic [BOUND_W-1:0] lo,
                                                    input logic [BOUND_W-1:0] hi);
    logic [BOUND_W:0] diff;
    diff = {1'b0, hi} - {1'b0, lo};
    return diff[BOUND_W] ? '0 : diff[BOUND_W-1:0];
  endfunction

  // Both chunk-end updates take this one sum of flops, so the add has no
  // select in front of it.
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      cur_last[q]  = (cur_left[q] == LEFT_W'(1));
      cur_after[q] = cur_next[q] + cur_step[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        cur_state[q] <= CUR_IDLE;
      end
      cur_lo    <= '0;
      cur_next  <= '0;
      cur_size  <= '0;
      cur_log2  <= '0;
      cur_step  <= '0;
      cur_mask  <= '0;
      cur_round <= '0;
      cur_left  <= '0;
      cur_chunk <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          cur_state[q] <= CUR_SIZE;
          cur_lo[q]    <= qry[q].root_lo;
          cur_chunk[q] <= '0;
          cur_left[q]  <= '0;
          cur_size[q]  <= range_size(qry[q].root_lo, qry[q].root_hi);
        end else if (!active[q]) begin
          cur_state[q] <= CUR_IDLE;
          cur_left[q]  <= '0;
        end else begin
          unique case (cur_state[q])
            CUR_SIZE: begin
              cur_state[q] <= CUR_LOG;
              if (leading_one(cur_size[q]) > LOG_W'(CHUNK_SHIFT)) begin
                cur_log2[q] <= leading_one(cur_size[q]) - LOG_W'(CHUNK_SHIFT);
              end else begin
                cur_log2[q] <= '0;
              end
            end

            CUR_LOG: begin
              cur_state[q] <= CUR_STEP;
              cur_step[q]  <= BOUND_W'(1) << cur_log2[q];
              cur_mask[q]  <= ~({BOUND_W{1'b1}} << cur_log2[q]);
              cur_next[q]  <= cur_lo[q];
            end

            // Round the chunk count up, and place the end of the first chunk
            CUR_STEP: begin
              cur_state[q] <= CUR_CEIL;
              cur_left[q]  <= LEFT_W'(cur_size[q] >> cur_log2[q]);
              cur_round[q] <= |(cur_size[q] & cur_mask[q]);
              cur_next[q]  <= cur_after[q];
            end

            // A part chunk at the end counts as one more
            CUR_CEIL: begin
              cur_state[q] <= CUR_RUN;
              cur_left[q]  <= cur_left[q] + LEFT_W'(cur_round[q]);
            end

            CUR_RUN: begin
              if (stop[q]) begin
                cur_left[q] <= '0;
              end else if (handout[q]) begin
                cur_lo[q]    <= cur_next[q];
                cur_next[q]  <= cur_after[q];
                cur_left[q]  <= cur_left[q] - LEFT_W'(1);
                cur_chunk[q] <= cur_chunk[q] + CHUNK_W'(1);
              end
            end

            default: ;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Live chunks
  // ==========================================================================
  logic [QUERIES-1:0][LIVE_W-1:0] live;
  logic [QUERIES-1:0][  LANE_W:0] dropped;
  logic [QUERIES-1:0][ LANES-1:0] drop_of;
  logic [  LANES-1:0]             drop;

  // Drops are counted a cycle later, which is harmless because a killed
  // query gets no more work.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      drop[l] = item_valid[l] && !item_ready[l] && stop[item[l].query];
      for (int q = 0; q < QUERIES; q++) begin
        drop_of[q][l] = drop[l] && (item[l].query == QID_W'(q));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        dropped[q] <= (LANE_W + 1)'($countones(drop_of[q]));
      end
    end
  end

  // The registered part of the change is summed first, so the count sees one
  // add after the hand-out decision. A finish with no live chunk is a fault
  // that the checker flags.
  logic [QUERIES-1:0][LANE_W+1:0] release_r;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      release_r[q] = (LANE_W + 2)'(dropped[q]) +
          (LANE_W + 2)'(finish_valid_r && (finish_query_r == QID_W'(q)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          live[q] <= '0;
        end else if (handout[q]) begin
          live[q] <= live[q] + LIVE_W'(1) - LIVE_W'(release_r[q]);
        end else begin
          live[q] <= live[q] - LIVE_W'(release_r[q]);
        end
      end
    end
  end

  // ==========================================================================
  // Free contexts and the reserve
  // ==========================================================================
  // A lane counts an item's context as busy from the cycle after the
  // handshake, so the registered count is corrected by one for that cycle.
  logic [  LANES-1:0][IDLE_W-1:0] idle_eff;
  logic [ FREE_W-1:0]             free_sum;
  logic [ FREE_W-1:0]             free_r;
  logic                           issue;
  logic                           issue_r;
  logic [ FREE_W-1:0]             free_now;
  logic [QUERIES-1:0]             wants;
  logic [ QSEL_W+1:0]             reserve;
  logic [QUERIES-1:0]             reserve_ok;

  always_comb begin
    free_sum = '0;
    for (int l = 0; l < LANES; l++) begin
      idle_eff[l] = (taken_r[l] && (idle_r[l] != '0)) ? idle_r[l] - IDLE_W'(1) : idle_r[l];
      free_sum = free_sum + FREE_W'(idle_eff[l]) - FREE_W'(item_valid[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_r  <= '0;
      issue_r <= 1'b0;
    end else begin
      free_r  <= free_sum;
      issue_r <= issue;
    end
  end

  // Slots that are free or active without a context each keep one context
  // back, so a query that holds every context cannot starve a later one.
  always_comb begin
    free_now = free_r - FREE_W'(issue_r);
    reserve  = '0;
    for (int q = 0; q < QUERIES; q++) begin
      wants[q] = !active[q] ||
          (!killed[q] && (live[q] == '0) && ((cur_state[q] != CUR_RUN) || (cur_left[q] != '0)));
      reserve = reserve + (QSEL_W + 2)'(wants[q]);
    end
    for (int q = 0; q < QUERIES; q++) begin
      reserve_ok[q] = !free_now[FREE_W-1] && (free_now > FREE_W'(reserve) - FREE_W'(wants[q]));
    end
  end

  // ==========================================================================
  // Query choice
  // ==========================================================================
  logic [QUERIES-1:0] eligible;
  logic               query_found;
  logic [ QSEL_W-1:0] query_pick;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      eligible[q] = active[q] && (cur_state[q] == CUR_RUN) && !stop[q] &&
          (cur_left[q] != '0) && !stalled_r[q] && reserve_ok[q];
    end
  end

  // Fewest live chunks wins, and the lower slot wins a tie. The pairwise
  // order is registered, so it is one cycle old.
  logic [QUERIES-1:0][QUERIES-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      for (int a = 0; a < QUERIES; a++) begin
        for (int b = 0; b < QUERIES; b++) begin
          ahead[a][b] <= (a < b) ? (live[a] <= live[b]) : (live[a] < live[b]);
        end
      end
    end
  end

  always_comb begin
    query_found = |eligible;
    query_pick  = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      logic best;
      best = eligible[q];
      for (int b = 0; b < QUERIES; b++) begin
        if (b != q && eligible[b] && !ahead[q][b]) begin
          best = 1'b0;
        end
      end
      if (best) begin
        query_pick = QSEL_W'(q);
      end
    end
  end

  // ==========================================================================
  // Lane choice
  // ==========================================================================
  logic              lane_found;
  logic [LANE_W-1:0] lane_pick;

  // Most idle contexts wins, and the lower lane wins a tie
  localparam int LANE_POW = 1 << LANE_W;

  logic [2*LANE_POW-2:0]             node_valid;
  logic [2*LANE_POW-2:0][IDLE_W-1:0] node_idle;
  logic [2*LANE_POW-2:0][LANE_W-1:0] node_lane;

  always_comb begin
    for (int n = 0; n < LANE_POW; n++) begin
      node_valid[LANE_POW-1+n] = 1'b0;
      node_idle[LANE_POW-1+n]  = '0;
      node_lane[LANE_POW-1+n]  = LANE_W'(n);
      if (n < LANES) begin
        node_valid[LANE_POW-1+n] = !item_valid[n] && (idle_eff[n] != '0);
        node_idle[LANE_POW-1+n]  = idle_eff[n];
      end
    end
    for (int n = LANE_POW - 2; n >= 0; n--) begin
      if (node_valid[2*n+1] && (!node_valid[2*n+2] || (node_idle[2*n+1] >= node_idle[2*n+2]))) begin
        node_valid[n] = 1'b1;
        node_idle[n]  = node_idle[2*n+1];
        node_lane[n]  = node_lane[2*n+1];
      end else begin
        node_valid[n] = node_valid[2*n+2];
        node_idle[n]  = node_idle[2*n+2];
        node_lane[n]  = node_lane[2*n+2];
      end
    end
    lane_found = node_valid[0];
    lane_pick  = node_lane[0];
  end

  // ==========================================================================
  // Hand-out
  // ==========================================================================
  work_t next_item;

  assign issue = query_found && lane_found;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      handout[q] = issue && (query_pick == QSEL_W'(q));
    end
    next_item.query = QID_W'(query_pick);
    next_item.epoch = epoch[query_pick];
    next_item.chunk = cur_chunk[query_pick];
    next_item.split       = 1'b0;
    next_item.group_valid = 1'b0;
    next_item.group       = '0;
    next_item.lo    = cur_lo[query_pick];
    next_item.hi    = cur_last[query_pick] ? qry[query_pick].root_hi : cur_next[query_pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (issue && (lane_pick == LANE_W'(l))) begin
          item_valid[l] <= 1'b1;
        end else if (taken[l] || drop[l]) begin
          item_valid[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (issue && (lane_pick == LANE_W'(l))) begin
        item[l] <= next_item;
      end
    end
  end

  // ==========================================================================
  // Drain and quiet
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= '0;
      quiet   <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        drained[q] <= ctl.active[q] && active[q] && !start[q] && (cur_state[q] == CUR_RUN) &&
            (cur_left[q] == '0) && (live[q] == '0);
        quiet[q] <= 1'b1;
        for (int l = 0; l < LANES; l++) begin
          if (item_valid[l] && (item[l].query == QID_W'(q))) begin
            quiet[q] <= 1'b0;
          end
        end
        if (handout[q]) begin
          quiet[q] <= 1'b0;
        end
      end
    end
  end

endmodule
