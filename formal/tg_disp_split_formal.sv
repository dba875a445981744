// ============================================================================
// tg_disp_split_formal.sv : Proof harness of the split request records
// ============================================================================

module tg_disp_split_formal
  import tg_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic       [QUERIES-1:0]                              active,
    input logic       [QUERIES-1:0]                              start,
    input logic       [QUERIES-1:0]                              stop,
    input logic       [QUERIES-1:0][EPOCH_W-1:0]                 epoch,
    input logic       [  LANES-1:0][QUERIES-1:0]                 splittable,
    input logic       [  LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_left,
    input logic       [QUERIES-1:0]                              waiting,
    input logic                                                  issue_in,
    input logic       [  QID_W-1:0]                              issue_query,
    input split_req_t                                            next_req,
    input logic       [  LANES-1:0]                              req_ready,
    input logic       [  LANES-1:0]                              rep_valid_in,
    input split_rep_t [  LANES-1:0]                              rep
);

  localparam int ID_W = 8;

  localparam logic [1:0] REC_IDLE = 2'd0;
  localparam logic [1:0] REC_SEND = 2'd1;
  localparam logic [1:0] REC_WAIT = 2'd2;
  localparam logic [1:0] REC_RELEASE = 2'd3;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // ==========================================================================
  // Records
  // ==========================================================================
  // The dispatcher issues a request only for a query whose donor is ready,
  // to that query's donor, as its hand-out does. A lane replies once to each
  // request it has taken.
  logic       [QUERIES-1:0]             donor_ok;
  logic       [QUERIES-1:0][LANE_W-1:0] best_donor;
  logic                                 issue;
  logic       [ LANE_W-1:0]             donor_pick;
  logic       [  LANES-1:0]             rep_valid;
  logic       [  LANES-1:0]             req_valid;
  split_req_t [  LANES-1:0]             req;
  logic       [  LANES-1:0]             rec_busy;
  logic       [  LANES-1:0]             rec_wait;
  logic                                 rel_valid;
  logic                                 rel_all;
  logic       [  QID_W-1:0]             rel_query;
  logic       [QUERIES-1:0]             rel_current;
  logic       [   ID_W-1:0]             rel_chunk;
  logic                                 rel_group_valid;
  logic       [GROUP_W-1:0]             rel_group;
  logic       [ LANE_W-1:0]             rel_target;

  assign issue      = issue_in && donor_ok[issue_query];
  assign donor_pick = best_donor[issue_query];
  assign rep_valid  = rep_valid_in & rec_wait;

  tg_disp_split #(
      .ID_W   (ID_W),
      .MIN_LOG(1)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .start          (start),
      .stop           (stop),
      .epoch          (epoch),
      .splittable     (splittable),
      .work_left      (work_left),
      .waiting        (waiting),
      .donor_ok       (donor_ok),
      .best_donor     (best_donor),
      .issue          (issue),
      .donor_pick     (donor_pick),
      .next_req       (next_req),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rep_valid      (rep_valid),
      .rep            (rep),
      .rec_busy       (rec_busy),
      .rec_wait       (rec_wait),
      .rel_valid      (rel_valid),
      .rel_all        (rel_all),
      .rel_query      (rel_query),
      .rel_current    (rel_current),
      .rel_chunk      (rel_chunk),
      .rel_group_valid(rel_group_valid),
      .rel_group      (rel_group),
      .rel_target     (rel_target)
  );

  // ==========================================================================
  // One tracked lane
  // ==========================================================================
  // Every request of the lane ends either handed over to the lane or with
  // exactly one release, which carries the request's own fields. The mark
  // has no reset and holds its value.
  logic       [LANE_W-1:0] mark;
  logic                    open;
  logic                    owed;
  logic                    sent;
  split_req_t              held;
  logic                    released;

  always_ff @(posedge clk) begin
    mark <= mark;
  end

  assign released = rel_valid && (u_dut.rel_last == mark);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      owed <= 1'b0;
      sent <= 1'b0;
    end else begin
      if (issue && (donor_pick == mark)) begin
        open <= 1'b1;
        sent <= 1'b0;
        held <= next_req;
      end else if (open && (u_dut.rec_state[mark] == REC_SEND) && req_ready[mark]) begin
        sent <= 1'b1;
      end
      if (open && (u_dut.rec_state[mark] == REC_RELEASE) && u_dut.rel_grant[mark]) begin
        owed <= 1'b1;
      end
      if (released) begin
        owed <= 1'b0;
      end
      if (open && ((u_dut.rec_state[mark] == REC_RELEASE) && u_dut.rel_grant[mark] ||
                   (u_dut.rec_state[mark] == REC_WAIT) && rep_valid[mark] && rep[mark].accepted &&
                   !(held.group_valid && !rep[mark].group_used))) begin
        open <= 1'b0;
      end
    end
  end

  // A query with a waiting context in the cycle before has no donor
  logic [QUERIES-1:0] waiting_last = '0;

  always_ff @(posedge clk) begin
    waiting_last <= waiting;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (checking) begin
      // No donor while a context of the query waits
      for (int q = 0; q < QUERIES; q++) begin
        assert (!waiting_last[q] || !donor_ok[q]);
      end

      // One open request per lane
      assert (!(issue && (donor_pick == mark)) || !open);
      assert (!(issue && (donor_pick == mark)) || (u_dut.rec_state[mark] == REC_IDLE));

      // The request sent to the lane is the one issued
      assert (!(req_valid[mark]) || (open && !sent && (req[mark] == held)));

      // Exactly one release per released request, with its fields
      assert (!released || owed);
      assert (!released || (rel_chunk == ID_W'(held.chunk) && rel_query == held.query &&
                            rel_target == held.target && rel_group == held.group &&
                            rel_group_valid == held.group_valid));
      assert (!(owed && open));

      // Invariants
      assert (open == (u_dut.rec_state[mark] != REC_IDLE));
      assert (!open || (u_dut.req[mark] == held));
      assert ((u_dut.rec_state[mark] != REC_SEND) || (open && !sent));
      assert ((u_dut.rec_state[mark] != REC_WAIT) || (open && sent));
      assert (!owed || (u_dut.rel_valid && (u_dut.rel_last == mark)));
    end
  end

endmodule
