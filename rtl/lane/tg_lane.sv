// ============================================================================
// tg_lane.sv : One join lane with its contexts and compare units
// ============================================================================

module tg_lane
  import tg_pkg::*;
  import tg_lane_pkg::*;
#(
    parameter int LANE_ID = 0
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
  // Boundary registers
  // ==========================================================================
  tg_ctl_if    ctl_in ();
  tg_plan_if   plan_in ();
  tg_work_if   work_in ();
  tg_line_if   line_in ();
  tg_stream_if stream_in ();
  tg_result_if result_in ();

  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0]              kill_ctx;
  logic [QUERIES-1:0]              kill_split;
  logic [QUERIES-1:0]              kill_merge;

  tg_lane_port u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .plan      (plan),
      .work      (work),
      .line      (line),
      .stream    (stream),
      .result    (result),
      .active    (active),
      .epoch     (epoch),
      .kill_ctx  (kill_ctx),
      .kill_split(kill_split),
      .kill_merge(kill_merge),
      .plan_in   (plan_in),
      .work_in   (work_in),
      .line_in   (line_in),
      .stream_in (stream_in),
      .result_in (result_in)
  );

  assign ctl_in.active   = active;
  assign ctl_in.epoch    = epoch;
  assign ctl_in.kill     = kill_ctx;
  assign ctl_in.err_code = '{default: ST_OK};
  assign ctl_in.err_addr = '0;

  // ==========================================================================
  // Plan copy
  // ==========================================================================
  query_t [QUERIES-1:0]                qry;
  rel_t   [QUERIES-1:0][RELATIONS-1:0] rel;
  var_t   [QUERIES-1:0][   LEVELS-1:0] vars;
  query_t [QUERIES-1:0]                qry_ctx;
  query_t [QUERIES-1:0]                qry_split;

  tg_plan_table u_plan (
      .clk (clk),
      .plan(plan_in),
      .qry (qry),
      .rel (rel),
      .vars(vars)
  );

  // Copies of the query records for the contexts and the split unit, so no
  // field drives the loads of every unit. Records are written before their
  // slot turns active, so the added cycle is never seen. keep stops synthesis
  // from joining the copies again.
  (* keep *)
  always_ff @(posedge clk) begin
    qry_ctx   <= qry;
    qry_split <= qry;
  end

  // ==========================================================================
  // Contexts and step datapath
  // ==========================================================================
  logic                                       step_valid;
  step_t                                      step;
  wb_t                                        wb;
  // Only the split and beat fields of the registered write-back are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wb_t                                        wb_out;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [CTX_PER_LANE-1:0]              ctx_run;
  logic       [CTX_PER_LANE-1:0][  QID_W-1:0] ctx_query;
  logic       [CTX_PER_LANE-1:0][EPOCH_W-1:0] ctx_epoch;
  logic       [CTX_PER_LANE-1:0][LEVEL_W-1:0] ctx_depth;
  logic       [CTX_PER_LANE-1:0]              ctx_alloc;
  logic       [CTX_PER_LANE-1:0]              ctx_between;
  logic       [CTX_PER_LANE-1:0][        1:0] ctx_near;
  logic       [CTX_PER_LANE-1:0]              split_hold;
  logic                                       inj_valid;
  logic       [       CTX_W-1:0]              inj_ctx;
  op_e                                        inj_op;
  logic       [     LEVEL_W-1:0]              inj_depth;
  logic       [      OPEN_W-1:0]              inj_sub;
  beat_kind_e                                 inj_beat;
  logic                                       inj_go;
  logic                                       copy_take;
  logic                                       split_push;
  logic                                       split_group_valid;
  logic       [     GROUP_W-1:0]              split_group;
  logic                                       split_group_used;
  split_req_t                                 split_req;
  logic                                       release_valid;
  logic       [       CTX_W-1:0]              donor;
  logic       [     QUERIES-1:0]              split_busy;
  hand_t                                      hand;
  logic       [       POS_W-1:0]              hand_prior;
  logic                                       hand_group_valid;
  logic       [     GROUP_W-1:0]              hand_group;
  logic                                       sum_valid;
  logic       [       CTX_W-1:0]              sum_ctx;
  logic       [     LEVEL_W-1:0]              sum_depth;
  logic                                       sum_survivors;
  logic                                       sum_deeper;
  frame_t                                     sum_frame;
  logic                                       sum_packed;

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
      .clk              (clk),
      .rst_n            (rst_n),
      .qry              (qry_ctx),
      .ctl              (ctl_in),
      .work             (work_in),
      .line             (line_in),
      .result           (result_in),
      .err              (err),
      .quiet            (quiet),
      .waiting          (split.waiting),
      .step_valid       (step_valid),
      .step             (step),
      .wb               (wb),
      .ctx_run          (ctx_run),
      .ctx_query        (ctx_query),
      .ctx_epoch        (ctx_epoch),
      .ctx_depth        (ctx_depth),
      .ctx_alloc        (ctx_alloc),
      .ctx_between      (ctx_between),
      .ctx_near         (ctx_near),
      .split_hold       (split_hold),
      .inj_valid        (inj_valid),
      .inj_ctx          (inj_ctx),
      .inj_op           (inj_op),
      .inj_depth        (inj_depth),
      .inj_sub          (inj_sub),
      .inj_beat         (inj_beat),
      .inj_go           (inj_go),
      .wb_out           (wb_out),
      .split_push       (split_push),
      .split_group_valid(split_group_valid),
      .split_group      (split_group),
      .split_group_used (split_group_used),
      .split_req        (split_req),
      .release_valid    (release_valid),
      .donor            (donor),
      .split_busy       (split_busy),
      .copy_take        (copy_take),
      .copy_group_valid (hand_group_valid),
      .copy_group       (hand_group),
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
      .clk             (clk),
      .rst_n           (rst_n),
      .qry             (qry),
      .rel             (rel),
      .vars            (vars),
      .step_valid      (step_valid),
      .step            (step),
      .wb              (wb),
      .hand            (hand),
      .hand_prior      (hand_prior),
      .hand_group_valid(hand_group_valid),
      .hand_group      (hand_group),
      .sum_valid       (sum_valid),
      .sum_ctx         (sum_ctx),
      .sum_depth       (sum_depth),
      .sum_survivors   (sum_survivors),
      .sum_deeper      (sum_deeper),
      .sum_frame       (sum_frame),
      .sum_packed      (sum_packed),
      .merge_busy       (merge_busy),
      .merge_offer_valid(merge_offer_valid),
      .merge_offer      (merge_offer),
      .merge_ret_pos    (merge_ret_pos),
      .merge_ret_done   (merge_ret_done),
      .mret_used        (mret_used)
  );

  // ==========================================================================
  // Split requests and hand-over
  // ==========================================================================
  tg_lane_split #(
      .LANE_ID(LANE_ID)
  ) u_split (
      .clk              (clk),
      .rst_n            (rst_n),
      .qry              (qry_split),
      .vars             (vars),
      .active           (active),
      .epoch            (epoch),
      .kill             (kill_split),
      .split            (split),
      .reg_ack          (result_in.reg_ack),
      .ctx_run          (ctx_run),
      .ctx_query        (ctx_query),
      .ctx_epoch        (ctx_epoch),
      .ctx_depth        (ctx_depth),
      .ctx_alloc        (ctx_alloc),
      .ctx_between      (ctx_between),
      .ctx_near         (ctx_near),
      .sum_valid        (sum_valid),
      .sum_ctx          (sum_ctx),
      .sum_depth        (sum_depth),
      .sum_survivors    (sum_survivors),
      .sum_deeper       (sum_deeper),
      .sum_frame        (sum_frame),
      .sum_packed       (sum_packed),
      .inj_valid        (inj_valid),
      .inj_ctx          (inj_ctx),
      .inj_op           (inj_op),
      .inj_depth        (inj_depth),
      .inj_sub          (inj_sub),
      .inj_beat         (inj_beat),
      .inj_go           (inj_go),
      .copy_take        (copy_take),
      .wb_valid         (wb_out.valid),
      .wb_split_done    (wb_out.split_done),
      .wb_cut           (wb_out.cut),
      .wb_beat_valid    (wb_out.beat_valid),
      .wb_beat          (wb_out.beat),
      .wb_hand          (wb_out.hand),
      .split_push       (split_push),
      .split_group_valid(split_group_valid),
      .split_group      (split_group),
      .split_group_used (split_group_used),
      .req              (split_req),
      .hand             (hand),
      .hand_prior       (hand_prior),
      .hand_group_valid (hand_group_valid),
      .hand_group       (hand_group),
      .release_valid    (release_valid),
      .donor            (donor),
      .busy             (split_busy),
      .hold             (split_hold)
  );

  // ==========================================================================
  // Merge stream engine
  // ==========================================================================
  tg_merge u_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (kill_merge),
      .busy       (merge_busy),
      .offer_valid(merge_offer_valid),
      .offer      (merge_offer),
      .go_valid   (merge_go_valid),
      .go         (merge_go),
      .stream     (stream_in),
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

endmodule
