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
      .wb        (wb)
  );

  tg_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .qry       (qry),
      .rel       (rel),
      .vars      (vars),
      .step_valid(step_valid),
      .step      (step),
      .wb        (wb)
  );

  // ==========================================================================
  // Merge stream engine port, not used by the step operations
  // ==========================================================================
  assign stream.open_valid = 1'b0;
  assign stream.open       = '0;
  assign stream.close      = '0;
  assign stream.data_ready = '0;

  assign work.beat_ready = 1'b0;

  assign split.req_ready  = 1'b0;
  assign split.rep_valid  = 1'b0;
  assign split.rep        = '0;
  assign split.beat_valid = 1'b0;
  assign split.beat       = '0;
  assign split.splittable = '0;
  assign split.work_left  = '0;

endmodule
