// ============================================================================
// tg_ctx_window.sv : Window credits, requests and answers per context
// ============================================================================

module tg_ctx_window
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input query_t           [QUERIES-1:0] qry,
    input logic             [QUERIES-1:0] active,
          tg_result_if.lane               result,

    // Context summaries
    input logic [CTX_PER_LANE-1:0]              ctx_idle,
    input logic [CTX_PER_LANE-1:0]              ctx_wait,
    input logic [CTX_PER_LANE-1:0]              killed,
    input logic [CTX_PER_LANE-1:0][  QID_W-1:0] query,
    input logic [CTX_PER_LANE-1:0][CHUNK_W-1:0] chunk,
    input logic [CTX_PER_LANE-1:0]              alloc_sel,
    input logic [CTX_PER_LANE-1:0]              copy_sel,

    // Credit use
    input logic             charge_pending,
    input logic             charge_window,
    input logic [CTX_W-1:0] charge_ctx,
    input logic             give_window,
    input logic [CTX_W-1:0] give_ctx,
    input logic             merge_res_valid,
    input logic             merge_res_take,
    input logic [CTX_W-1:0] merge_owner,
    input logic [QID_W-1:0] merge_query,

    // Flags
    output logic [CTX_PER_LANE-1:0]      window_need,
    output logic [CTX_PER_LANE-1:0]      granted,
    output logic [CTX_PER_LANE-1:0]      requested,
    output logic [CTX_PER_LANE-1:0]      refused,
    output logic [CTX_PER_LANE-1:0]      no_donor,
    output logic [CTX_PER_LANE-1:0][1:0] donor_class,
    output logic                         merge_window,
    output logic                         merge_granted,
    output logic                         merge_requested,
    output logic [     QUERIES-1:0]      window_busy
);

  localparam int PICK_N = CTX_PER_LANE + 1;
  localparam int PICK_W = $clog2(PICK_N);

  // ==========================================================================
  // Head and horizon compares
  // ==========================================================================
  logic [CTX_PER_LANE-1:0] is_head;
  logic [CTX_PER_LANE-1:0] admitted;
  logic [CTX_PER_LANE-1:0] in_horizon;
  logic [CTX_PER_LANE-1:0] renewed;

  // Both compares are registered, so the lane sees a new head or an admitted
  // chunk two cycles after it reaches the boundary.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_head     <= '0;
      window_need <= '0;
      admitted    <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        logic head;
        head = result.head_valid[query[c]] && (result.head_chunk[query[c]] == chunk[c]);
        is_head[c]     <= qry[query[c]].ordered && head;
        window_need[c] <= qry[query[c]].ordered && !head;
      end
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        admitted[c] <= result.horizon_valid && (result.horizon_query == query[c])
                    && (result.horizon_chunk == chunk[c]);
      end
    end
  end

  // ==========================================================================
  // Request pick
  // ==========================================================================
  logic [CTX_PER_LANE-1:0]            asked;
  logic [CTX_PER_LANE-1:0]            seen;
  logic [CTX_PER_LANE-1:0][QID_W-1:0] asked_query;
  logic [     QUERIES-1:0]            outstanding;
  logic [CTX_PER_LANE-1:0]            base_ok;
  logic                               merge_ok;
  logic [      PICK_N-1:0]            want;
  logic [      PICK_N-1:0]            after;
  logic                               pick_any;
  logic [      PICK_N-1:0]            pick_hot;
  logic [      PICK_W-1:0]            pick_index;
  logic                               cand_valid;
  logic [      PICK_N-1:0]            cand_hot;
  logic [      PICK_W-1:0]            cand_index;
  logic                               cand_merge;
  logic [       CTX_W-1:0]            cand_ctx;
  logic                               cand_ok;
  logic                               send;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      base_ok[c] = ctx_wait[c] && window_need[c] && !granted[c] && !refused[c] && !requested[c]
                && !killed[c];
    end
    merge_ok = merge_res_valid && merge_window && !granted[merge_owner] && !refused[merge_owner]
            && !requested[merge_owner] && !killed[merge_owner];
    want = '0;
    for (int c = 0; c < CTX_PER_LANE; c++) want[c] = base_ok[c] && !outstanding[query[c]];
    want[CTX_PER_LANE] = merge_ok && !outstanding[merge_query];
  end

  tg_lane_pick #(
      .N(PICK_N),
      .W(PICK_W)
  ) u_pick (
      .ready (want & {PICK_N{!cand_valid}}),
      .after (after),
      .any   (pick_any),
      .onehot(pick_hot),
      .index (pick_index)
  );

  // The pick is checked again a cycle later against the state of that
  // cycle, and a new pick waits while a candidate is held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_hot   <= '0;
      after      <= '0;
    end else begin
      cand_valid <= pick_any && !cand_valid;
      cand_hot   <= (pick_any && !cand_valid) ? pick_hot : '0;
      if (cand_valid) begin
        for (int i = 0; i < PICK_N; i++) after[i] <= (PICK_W'(i) > cand_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_index <= pick_index;
  end

  assign cand_merge = (cand_index == PICK_W'(CTX_PER_LANE));
  assign cand_ctx = cand_merge ? merge_owner : CTX_W'(cand_index);
  assign cand_ok    = cand_valid && !outstanding[query[cand_ctx]]
                   && (cand_merge ? merge_ok : base_ok[cand_ctx]);
  assign send = cand_ok;

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.window_request <= 1'b0;
    end else begin
      result.window_request <= send;
    end
  end

  always_ff @(posedge clk) begin
    result.window_query   <= query[cand_ctx];
    result.window_chunk   <= chunk[cand_ctx];
    result.window_context <= cand_ctx;
  end

  // ==========================================================================
  // Answers and flags
  // ==========================================================================
  logic             answer;
  logic [CTX_W-1:0] answer_ctx;
  logic             answer_live;
  logic             merge_use;

  assign answer      = result.window_answer;
  assign answer_ctx  = result.window_answer_context;
  assign answer_live = asked[answer_ctx] && !killed[answer_ctx];
  assign merge_use   = merge_res_take && (merge_granted || merge_window);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted     <= '0;
      refused     <= '0;
      in_horizon  <= '0;
      renewed     <= '0;
      requested   <= '0;
      asked       <= '0;
      seen        <= '0;
      outstanding <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (send && (query[cand_ctx] == QID_W'(q))) begin
          outstanding[q] <= 1'b1;
        end else if (answer && (asked_query[answer_ctx] == QID_W'(q))) begin
          outstanding[q] <= 1'b0;
        end
      end

      for (int c = 0; c < CTX_PER_LANE; c++) begin
        logic mine;
        logic clear;
        mine  = answer && (answer_ctx == CTX_W'(c));
        clear = ctx_idle[c] || alloc_sel[c] || copy_sel[c] || !active[query[c]];

        // A request stays outstanding across a kill or a new chunk, so that
        // its answer is matched to it and dropped.
        if (send && (cand_ctx == CTX_W'(c))) begin
          requested[c] <= 1'b1;
          asked[c]     <= 1'b1;
          seen[c]      <= admitted[c];
        end else begin
          if (mine) requested[c] <= 1'b0;
          if (mine || clear) asked[c] <= 1'b0;
          if (mine) seen[c] <= 1'b0;
          else if (admitted[c] && requested[c]) seen[c] <= 1'b1;
        end

        // One window credit per context
        if (clear) begin
          granted[c] <= 1'b0;
        end else if (mine && result.window_granted && answer_live) begin
          granted[c] <= 1'b1;
        end else if (give_window && (give_ctx == CTX_W'(c))) begin
          granted[c] <= 1'b1;
        end else if (charge_pending && charge_window && (charge_ctx == CTX_W'(c))) begin
          granted[c] <= 1'b0;
        end else if (merge_use && merge_granted && (merge_owner == CTX_W'(c))) begin
          granted[c] <= 1'b0;
        end

        // Chunk known to be admitted. The admission compare of the cycle
        // after a new chunk still names the old one, so it is skipped.
        renewed[c] <= clear;
        if (clear) begin
          in_horizon[c] <= 1'b0;
        end else if ((admitted[c] && !renewed[c]) ||
                     (mine && result.window_granted && answer_live)) begin
          in_horizon[c] <= 1'b1;
        end

        // An admission named while the request was out, up to the compare of
        // the cycle in which the refusal is applied, makes the context ask
        // again rather than wait for its chunk to become the head.
        if (clear || admitted[c] || is_head[c]) begin
          refused[c] <= 1'b0;
        end else if (mine && !result.window_granted && answer_live && !seen[c]) begin
          refused[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) asked_query[cand_ctx] <= query[cand_ctx];
  end

  // The owner's flags are registered for the merge engine, to keep the owner
  // select out of the local pick. A grant is seen a cycle late, and its use
  // clears the copy at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_window    <= 1'b0;
      merge_granted   <= 1'b0;
      merge_requested <= 1'b0;
    end else begin
      merge_window    <= window_need[merge_owner];
      merge_granted   <= granted[merge_owner] && !(merge_use && merge_granted);
      merge_requested <= requested[merge_owner] || (cand_valid && cand_merge);
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      no_donor[c] = requested[c] || cand_hot[c];
      // The head compare is a cycle behind a new chunk, so the class is
      // gated by the ordered bit of the query that the context holds now.
      donor_class[c] = !qry[query[c]].ordered ? 2'd0 : is_head[c] ? 2'd2 : {1'b0, in_horizon[c]};
    end
  end

  assign window_busy = outstanding;

endmodule
