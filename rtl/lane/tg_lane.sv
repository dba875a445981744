// ============================================================================
// tg_lane.sv : One join lane with its contexts and compare units
// ============================================================================

module tg_lane
  import tg_pkg::*;
  import tg_lane_pkg::*;
#(
    // Kept for the top-level instance and for checker messages.
    /* verilator lint_off UNUSEDPARAM */
    parameter int LANE_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk,
    input  logic                           rst_n,
           tg_plan_if.unit                 plan,
           tg_ctl_if.unit                  ctl,
           tg_work_if.lane                 work,
           tg_split_if.lane                split,
           tg_line_if.lane                 line,
           tg_stream_if.lane               stream,
           tg_result_if.lane               result,
           tg_err_if.src                   err,
    output logic             [QUERIES-1:0] quiet
);

  // ==========================================================================
  // Plan copy
  // ==========================================================================
  query_t [QUERIES-1:0]                qry;
  rel_t   [QUERIES-1:0][RELATIONS-1:0] rel;
  var_t   [QUERIES-1:0][   LEVELS-1:0] vars;

  tg_plan_table u_plan (
      .clk (clk),
      .plan(plan),
      .qry (qry),
      .rel (rel),
      .vars(vars)
  );

  // ==========================================================================
  // Contexts and step datapath
  // ==========================================================================
  logic  step_valid;
  step_t step;
  wb_t   wb;

  logic                         merge_busy;
  logic                         merge_offer_valid;
  merge_start_t                 merge_offer;
  logic                         merge_go_valid;
  logic                         merge_go;
  logic                         merge_res_valid;
  result_t                      merge_res;
  logic                         merge_res_take;
  logic                         merge_cnt_valid;
  logic         [  KEY_W-1:0]   merge_cnt_inc;
  logic                         merge_cnt_take;
  logic         [  CTX_W-1:0]   merge_owner;
  logic         [  QID_W-1:0]   merge_query;
  logic                         merge_ret_valid;
  merge_ret_t                   merge_ret;
  logic                         merge_ret_take;
  logic         [1:0][POS_W-1:0] merge_ret_pos;
  logic                         merge_ret_done;
  logic                         mret_used;
  logic                         merge_owner_idle;

  tg_ctx u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .qry       (qry),
      .ctl       (ctl),
      .work      (work),
      .line      (line),
      .result    (result),
      .err       (err),
      .quiet     (quiet),
      .step_valid(step_valid),
      .step      (step),
      .wb        (wb),
      .merge_res_valid (merge_res_valid),
      .merge_res       (merge_res),
      .merge_res_take  (merge_res_take),
      .merge_cnt_valid (merge_cnt_valid),
      .merge_cnt_inc   (merge_cnt_inc),
      .merge_cnt_take  (merge_cnt_take),
      .merge_owner     (merge_owner),
      .merge_query     (merge_query),
      .merge_ret_valid (merge_ret_valid),
      .merge_ret       (merge_ret),
      .merge_ret_take  (merge_ret_take),
      .merge_go_valid  (merge_go_valid),
      .merge_go        (merge_go),
      .merge_owner_idle(merge_owner_idle)
  );

  tg_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .qry       (qry),
      .rel       (rel),
      .vars      (vars),
      .step_valid(step_valid),
      .step      (step),
      .wb        (wb),
      .merge_busy       (merge_busy),
      .merge_offer_valid(merge_offer_valid),
      .merge_offer      (merge_offer),
      .merge_ret_pos    (merge_ret_pos),
      .merge_ret_done   (merge_ret_done),
      .mret_used        (mret_used)
  );

  // ==========================================================================
  // Merge stream engine
  // ==========================================================================
  tg_merge u_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (ctl.kill),
      .busy       (merge_busy),
      .offer_valid(merge_offer_valid),
      .offer      (merge_offer),
      .go_valid   (merge_go_valid),
      .go         (merge_go),
      .stream     (stream),
      .res_valid  (merge_res_valid),
      .res        (merge_res),
      .res_take   (merge_res_take),
      .cnt_valid  (merge_cnt_valid),
      .cnt_inc    (merge_cnt_inc),
      .cnt_take   (merge_cnt_take),
      .owner      (merge_owner),
      .owner_query(merge_query),
      .ret_valid  (merge_ret_valid),
      .ret        (merge_ret),
      .ret_take   (merge_ret_take),
      .ret_pos    (merge_ret_pos),
      .ret_done   (merge_ret_done),
      .mret_used  (mret_used),
      .owner_idle (merge_owner_idle)
  );

  assign work.beat_ready = 1'b0;

  assign split.req_ready  = 1'b0;
  assign split.rep_valid  = 1'b0;
  assign split.rep        = '0;
  assign split.beat_valid = 1'b0;
  assign split.beat       = '0;
  assign split.splittable = '0;
  assign split.work_left  = '0;

endmodule
