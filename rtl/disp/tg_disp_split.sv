// ============================================================================
// tg_disp_split.sv : Split request records, releases and donor choice
// ============================================================================

module tg_disp_split
  import tg_pkg::*;
#(
    parameter int ID_W    = 8,
    parameter int MIN_LOG = 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic       [QUERIES-1:0]                              active,
    input  logic       [QUERIES-1:0]                              start,
    input  logic       [QUERIES-1:0]                              stop,
    input  logic       [QUERIES-1:0][EPOCH_W-1:0]                 epoch,
    input  logic       [  LANES-1:0][QUERIES-1:0]                 splittable,
    input  logic       [  LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_left,
    input  logic       [  LANES-1:0][QUERIES-1:0][           1:0] donor_class,
    input  logic       [QUERIES-1:0]                              waiting,
    output logic       [QUERIES-1:0]                              donor_ok,
    output logic       [QUERIES-1:0][ LANE_W-1:0]                 best_donor,
    output logic       [QUERIES-1:0][        1:0]                 best_near,
    input  logic                                                  issue,
    input  logic       [ LANE_W-1:0]                              donor_pick,
    input  split_req_t                                            next_req,
    output logic       [  LANES-1:0]                              req_valid,
    input  logic       [  LANES-1:0]                              req_ready,
    output split_req_t [  LANES-1:0]                              req,
    input  logic       [  LANES-1:0]                              rep_valid,
    input  split_rep_t [  LANES-1:0]                              rep,
    output logic       [  LANES-1:0]                              rec_busy,
    output logic       [  LANES-1:0]                              rec_wait,
    output logic                                                  rel_valid,
    output logic                                                  rel_all,
    output logic       [  QID_W-1:0]                              rel_query,
    output logic       [QUERIES-1:0]                              rel_current,
    output logic       [   ID_W-1:0]                              rel_chunk,
    output logic                                                  rel_group_valid,
    output logic       [GROUP_W-1:0]                              rel_group,
    output logic       [ LANE_W-1:0]                              rel_target
);

  typedef enum logic [1:0] {
    REC_IDLE    = 2'd0,
    REC_SEND    = 2'd1,
    REC_WAIT    = 2'd2,
    REC_RELEASE = 2'd3
  } request_state_e;

  // ==========================================================================
  // Split requests
  // ==========================================================================
  // Each lane has one request record, busy from the request until its reply
  // and any release have been dealt with, so a lane never holds two requests.
  request_state_e [LANES-1:0] rec_state;
  logic           [LANES-1:0] rec_all;
  logic           [LANES-1:0] rec_issue;
  logic           [LANES-1:0] rel_grant;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rec_busy[l]  = (rec_state[l] != REC_IDLE);
      rec_wait[l]  = (rec_state[l] == REC_WAIT);
      req_valid[l] = (rec_state[l] == REC_SEND);
      rec_issue[l] = issue && (donor_pick == LANE_W'(l));
    end
  end

  request_state_e [LANES-1:0] rec_state_next;
  logic           [LANES-1:0] rec_all_next;

  // A request still unsent when its query is killed is withdrawn and
  // released as a refusal, as a waiting work item is.
  always_comb begin
    rec_state_next = rec_state;
    rec_all_next   = rec_all;

    for (int l = 0; l < LANES; l++) begin
      unique case (rec_state[l])
        REC_IDLE: begin
          if (rec_issue[l]) begin
            rec_state_next[l] = REC_SEND;
          end
        end

        REC_SEND: begin
          if (req_ready[l]) begin
            rec_state_next[l] = REC_WAIT;
          end else if (stop[req[l].query]) begin
            rec_state_next[l] = REC_RELEASE;
            rec_all_next[l]   = 1'b1;
          end
        end

        REC_WAIT: begin
          if (rep_valid[l]) begin
            if (!rep[l].accepted) begin
              rec_state_next[l] = REC_RELEASE;
              rec_all_next[l]   = 1'b1;
            end else if (req[l].group_valid && !rep[l].group_used) begin
              rec_state_next[l] = REC_RELEASE;
              rec_all_next[l]   = 1'b0;
            end else begin
              rec_state_next[l] = REC_IDLE;
            end
          end
        end

        REC_RELEASE: begin
          if (rel_grant[l]) begin
            rec_state_next[l] = REC_IDLE;
          end
        end

        default: rec_state_next[l] = REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        rec_state[l] <= REC_IDLE;
      end
      rec_all <= '0;
    end else begin
      rec_state <= rec_state_next;
      rec_all   <= rec_all_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (rec_issue[l]) begin
        req[l] <= next_req;
      end
    end
  end

  // ==========================================================================
  // Releases
  // ==========================================================================
  // One record is released per cycle, round robin, through a register stage
  // that returns the target context, the live chunk, the identifier and the
  // group slot. Releases of an older epoch of the slot touch only the lane.
  logic [  LANES-1:0] rel_want;
  logic [  LANES-1:0] rel_want_after;
  logic               rel_found;
  logic [ LANE_W-1:0] rel_pick;
  logic [ LANE_W-1:0] rel_last;
  logic [EPOCH_W-1:0] rel_epoch;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rel_want[l]       = (rec_state[l] == REC_RELEASE);
      rel_want_after[l] = rel_want[l] && (LANE_W'(l) > rel_last);
    end
    rel_found = |rel_want;
    rel_pick  = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (rel_want[l]) begin
        rel_pick = LANE_W'(l);
      end
    end
    for (int l = LANES - 1; l >= 0; l--) begin
      if (rel_want_after[l]) begin
        rel_pick = LANE_W'(l);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      rel_grant[l] = rel_found && (rel_pick == LANE_W'(l));
    end
    for (int q = 0; q < QUERIES; q++) begin
      rel_current[q] = rel_valid && (rel_query == QID_W'(q)) && active[q] && !start[q] &&
          (rel_epoch == epoch[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_last  <= '0;
    end else begin
      rel_valid <= rel_found;
      if (rel_found) begin
        rel_last <= rel_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    rel_all         <= rec_all[rel_pick];
    rel_query       <= req[rel_pick].query;
    rel_epoch       <= req[rel_pick].epoch;
    rel_chunk       <= ID_W'(req[rel_pick].chunk);
    rel_group_valid <= req[rel_pick].group_valid;
    rel_group       <= req[rel_pick].group;
    rel_target      <= req[rel_pick].target;
  end

  // ==========================================================================
  // Donor choice
  // ==========================================================================
  // Per query, the lane whose best donor is nearest the head wins (the head
  // chunk, then an admitted chunk), then the lane advertising the most
  // remaining work, and the lower lane wins a tie. The class is the top of
  // the rank. The choice is registered, and a
  // donor that took a request since is skipped at the hand-out. A query with
  // a context waiting for a window credit is given no donor at the register,
  // so the query choice gains no term.
  localparam int LANE_POW = 1 << LANE_W;

  logic [QUERIES-1:0][2*LANE_POW-2:0]                 donor_node_valid;
  logic [QUERIES-1:0][2*LANE_POW-2:0][WORK_LOG_W+1:0] donor_node_work;
  logic [QUERIES-1:0][2*LANE_POW-2:0][    LANE_W-1:0] donor_node_lane;
  logic [QUERIES-1:0]                                 best_valid;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int n = 0; n < LANE_POW; n++) begin
        donor_node_valid[q][LANE_POW-1+n] = 1'b0;
        donor_node_work[q][LANE_POW-1+n]  = '0;
        donor_node_lane[q][LANE_POW-1+n]  = LANE_W'(n);
        if (n < LANES) begin
          donor_node_valid[q][LANE_POW-1+n] = splittable[n][q] && !rec_busy[n] &&
              (work_left[n][q] >= WORK_LOG_W'(MIN_LOG));
          donor_node_work[q][LANE_POW-1+n] = {donor_class[n][q], work_left[n][q]};
        end
      end
      for (int n = LANE_POW - 2; n >= 0; n--) begin
        if (donor_node_valid[q][2*n+1] && (!donor_node_valid[q][2*n+2] ||
            (donor_node_work[q][2*n+1] >= donor_node_work[q][2*n+2]))) begin
          donor_node_valid[q][n] = 1'b1;
          donor_node_work[q][n]  = donor_node_work[q][2*n+1];
          donor_node_lane[q][n]  = donor_node_lane[q][2*n+1];
        end else begin
          donor_node_valid[q][n] = donor_node_valid[q][2*n+2];
          donor_node_work[q][n]  = donor_node_work[q][2*n+2];
          donor_node_lane[q][n]  = donor_node_lane[q][2*n+2];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= '0;
      best_donor <= '0;
      best_near  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        best_valid[q] <= donor_node_valid[q][0] && !waiting[q];
        best_donor[q] <= donor_node_lane[q][0];
        best_near[q]  <= donor_node_valid[q][0] ? donor_node_work[q][0][WORK_LOG_W+1:WORK_LOG_W] : 2'd0;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      donor_ok[q] = best_valid[q] && !rec_busy[best_donor[q]];
    end
  end

endmodule
