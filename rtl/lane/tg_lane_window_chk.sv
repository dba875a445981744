// ============================================================================
// tg_lane_window_chk.sv : Lane window credit invariants, bound to tg_lane
// ============================================================================

module tg_lane_window_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the ordered flag of a query record is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input query_t [QUERIES-1:0] qry,
    /* verilator lint_on UNUSEDSIGNAL */

    // requests and answers
    input logic             request,
    input logic [QID_W-1:0] request_query,
    input logic [CTX_W-1:0] request_context,
    input logic             answer,
    input logic             answer_granted,
    input logic [CTX_W-1:0] answer_context,

    // contexts
    input logic       [CTX_PER_LANE-1:0]            granted,
    input logic       [CTX_PER_LANE-1:0]            refused,
    input logic       [CTX_PER_LANE-1:0]            requested,
    input logic       [CTX_PER_LANE-1:0]            asked,
    input logic       [CTX_PER_LANE-1:0]            killed,
    input logic       [CTX_PER_LANE-1:0][QID_W-1:0] ctx_query,
    input ctx_state_e [CTX_PER_LANE-1:0]            ctx_state,

    // credit use
    input logic               charge_pending,
    input logic               charge_window,
    input logic [  CTX_W-1:0] charge_ctx,
    input logic               credit_take,
    input logic [  CTX_W-1:0] take_ctx,
    input logic               merge_take,
    input logic               merge_granted,
    input logic [  CTX_W-1:0] merge_owner,
    input logic               split_go,
    input logic [  CTX_W-1:0] split_ctx,
    input logic [QUERIES-1:0] quiet,

    // donor rank
    input logic [CTX_PER_LANE-1:0][1:0] ctx_class,
    input logic [CTX_PER_LANE-1:0][1:0] donor_near,
    input logic [       QID_W-1:0]      donor_query,
    input logic                         pick_any,
    input logic [       CTX_W-1:0]      pick_ctx,
    input logic [     QUERIES-1:0][1:0] advertised_near
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  // ==========================================================================
  // Requests out, as seen at the port
  // ==========================================================================
  logic [CTX_PER_LANE-1:0]            pending;
  logic [CTX_PER_LANE-1:0][QID_W-1:0] pending_query;
  logic [     QUERIES-1:0]            query_pending;

  always_comb begin
    query_pending = '0;
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (pending[c]) query_pending[pending_query[c]] = 1'b1;
    end
  end

  // The answer reaches the context a cycle after the port, through the
  // boundary register, so the port's request is compared with that view.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        if (request && (request_context == CTX_W'(c))) begin
          pending[c]       <= 1'b1;
          pending_query[c] <= request_query;
        end else if (answer && (answer_context == CTX_W'(c))) begin
          pending[c] <= 1'b0;
        end
      end
    end
  end

  a_window_request :
  assert property (@(posedge clk) disable iff (!rst_n) request |->
      !query_pending[request_query] && !pending[request_context] && !granted[request_context]
      && !refused[request_context])
  else $error("window request of query %0d out of turn", request_query);

  a_request_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> qry[request_query].ordered)
  else $error("window request of an unordered query");

  a_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> pending[answer_context])
  else $error("window answer for context %0d, which has no request out", answer_context);

  for (genvar q = 0; q < QUERIES; q++) begin : g_quiet
    a_quiet_answered :
    assert property (@(posedge clk) disable iff (!rst_n) quiet[q] |-> !query_pending[q])
    else $error("lane quiet for query %0d with a window request out", q);
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  a_window_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer && answer_granted && asked[answer_context] && !killed[answer_context] |->
      !granted[answer_context])
  else $error("second window credit for context %0d", answer_context);

  a_window_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_pending && charge_window |-> granted[charge_ctx])
  else $error("window entry of context %0d without a window credit", charge_ctx);

  a_merge_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_take && merge_granted |-> granted[merge_owner])
  else $error("merge block sent as a window entry without a window credit");

  a_request_no_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_take && !granted[take_ctx] |-> !requested[take_ctx])
  else $error("head credit taken by context %0d with a window request out", take_ctx);

  a_donor_request :
  assert property (@(posedge clk) disable iff (!rst_n) split_go |-> !requested[split_ctx])
  else $error("context %0d taken as a split donor with a window request out", split_ctx);

  for (genvar c = 0; c < CTX_PER_LANE; c++) begin : g_context
    a_window_range :
    assert property (@(posedge clk) disable iff (!rst_n) !(granted[c] && refused[c]))
    else $error("context %0d holds a window credit and a refusal", c);

    a_idle_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        (ctx_state[c] == CTX_IDLE) && $past(
        ctx_state[c] == CTX_IDLE
    ) |-> !granted[c])
    else $error("idle context %0d of query %0d holds a window credit", c, ctx_query[c]);
  end

  // ==========================================================================
  // Donor rank
  // ==========================================================================
  // The donor pick is registered, so it answers the classes and the
  // advertised class of the cycle before.
  logic [CTX_PER_LANE-1:0][1:0] donor_near_d;
  logic [     QUERIES-1:0][1:0] advertised_d;
  logic [       QID_W-1:0]      donor_query_d;

  always_ff @(posedge clk) begin
    donor_near_d  <= donor_near;
    advertised_d  <= advertised_near;
    donor_query_d <= donor_query;
  end

  a_donor_near :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
      pick_any |-> (donor_near_d[pick_ctx] >= advertised_d[donor_query_d]))
  else
    $error(
        "split donor %0d of class %0d picked while the lane advertises class %0d",
        pick_ctx,
        donor_near_d[pick_ctx],
        advertised_d[donor_query_d]
    );

  for (genvar c = 0; c < CTX_PER_LANE; c++) begin : g_near
    a_near_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_class[c] != '0) && (ctx_state[c] != CTX_IDLE) |-> qry[ctx_query[c]].ordered)
    else $error("context %0d is near the head of a query that is not ordered", c);
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_advertised
    a_advertise_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
        (advertised_near[q] != '0) |-> qry[q].ordered)
    else $error("donor class advertised for query %0d, which is not ordered", q);
  end

endmodule
