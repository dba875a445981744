// ============================================================================
// tg_disp_free.sv : Free contexts, reserve rule and lane choice
// ============================================================================

module tg_disp_free
  import tg_pkg::*;
#(
    parameter int IDLE_W = 6,
    parameter int FREE_W = 10,
    parameter int QSEL_W = 2
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,

    // Lane counts and events
    input  logic       [  LANES-1:0][    IDLE_W-1:0]             idle_in,
    input  logic                                                 issue,
    input  logic                                                 split_issue,
    input  logic       [  LANES-1:0]                             target_hot,
    input  logic       [  LANES-1:0]                             taken,
    input  logic       [  LANES-1:0]                             taken_r,
    input  logic       [  LANES-1:0]                             drop,
    input  logic       [  LANES-1:0]                             discard,
    input  logic       [  LANES-1:0]                             item_valid,
    input  logic       [  LANES-1:0]                             item_split,
    input  logic       [  LANES-1:0]                             item_root,
    input  logic       [  LANES-1:0]                             lane_open,
    input  logic       [  LANES-1:0]                             rel_back,
    input  logic       [  LANES-1:0]                             own_back,

    // Query state
    input  logic       [QUERIES-1:0]                             holding,
    input  logic       [  LANES-1:0][   QUERIES-1:0][WORK_LOG_W-1:0] work_left_r,
    input  logic       [QUERIES-1:0][    LANE_W-1:0]             best_donor,

    // Results
    output logic       [  LANES-1:0][    IDLE_W-1:0]             resv,
    output logic       [  LANES-1:0][      IDLE_W:0]             avail,
    output logic       [QUERIES-1:0]                             reserve_ok,
    output logic                                                 lane_found,
    output logic       [ LANE_W-1:0]                             lane_pick,
    output logic       [  LANES-1:0]                             lane_hot,
    output logic       [QUERIES-1:0]                             own_query,
    output logic       [  LANES-1:0][   QUERIES-1:0][WORK_LOG_W-1:0] work_rank
);

  // ==========================================================================
  // Reserved contexts
  // ==========================================================================
  // A split's target context is reserved from the request until the lane
  // takes the split item, the item is withdrawn, or the refusal is released.
  // The register holds the reservations without the last cycle's request,
  // which is added after it, so the lane choice does not feed the count.
  // A split within the donor's lane returns its context with the accepted
  // reply, one cycle later than the reply arrives. The lane counts the
  // recipient as idle until it sends the reply, and its idle count takes that
  // long to get here, so the context is never seen free in between.
  logic [LANES-1:0][IDLE_W-1:0] resv_held;
  logic [LANES-1:0]             resv_add;
  logic [LANES-1:0]             resv_add_r;
  logic [LANES-1:0]             resv_used;
  logic [LANES-1:0]             resv_used_r;
  logic [LANES-1:0]             own_back_r;
  logic [LANES-1:0][       1:0] resv_back;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      resv_add[l]  = split_issue && target_hot[l];
      resv_used[l] = ((taken[l] || drop[l]) && item_split[l]) || discard[l];
      resv_back[l] = 2'(rel_back[l]) + 2'(own_back_r[l]);
      resv[l]      = resv_held[l] + IDLE_W'(resv_add_r[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_held   <= '0;
      resv_add_r  <= '0;
      resv_used_r <= '0;
      own_back_r  <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        resv_held[l] <= resv[l] - IDLE_W'(resv_used[l]) - IDLE_W'(resv_back[l]);
      end
      resv_add_r  <= resv_add;
      resv_used_r <= resv_used;
      own_back_r  <= own_back;
    end
  end

  // ==========================================================================
  // Free contexts and the reserve
  // ==========================================================================
  // A lane's free contexts are its idle count less its reserved contexts and
  // less the context that took an item in the last cycle, which the lane
  // counts as busy only from the cycle after the handshake. The part known
  // early (idle count, reservations, releases) is registered as a signed
  // base, and the one-bit events of the last cycle (a split request, a take,
  // a split item used) are applied after the register, so the hand-out
  // decision never feeds a subtract in its own cycle.
  logic [  LANES-1:0][  IDLE_W:0] base;
  logic [  LANES-1:0][IDLE_W-1:0] room;
  logic [  LANES-1:0][FREE_W-1:0] lane_free;
  logic [ FREE_W-1:0]             free_sum;
  logic [ FREE_W-1:0]             free_r;
  logic                           issue_r;
  logic [ FREE_W-1:0]             free_now;
  logic [QUERIES-1:0]             wants;
  logic [ QSEL_W+1:0]             reserve;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        base[l] <= {1'b0, idle_in[l]} - {1'b0, resv[l]} + (IDLE_W + 1)'(resv_back[l]);
      end
    end
  end

  // Root items waiting in a register are not free either. The lanes are
  // summed in a tree of pairs, because a chain of eight adds misses the
  // clock behind the clamp.
  function automatic logic [FREE_W-1:0] pair_sum(input logic [LANES-1:0][FREE_W-1:0] terms);
    logic [(1 << LANE_W)-1:0][FREE_W-1:0] part;
    part = '0;
    for (int n = 0; n < LANES; n++) part[n] = terms[n];
    for (int span = 1; span < (1 << LANE_W); span = span * 2) begin
      for (int n = 0; n + span < (1 << LANE_W); n = n + 2 * span) begin
        part[n] = part[n] + part[n+span];
      end
    end
    return part[0];
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      avail[l] = base[l] - (IDLE_W + 1)'(resv_add_r[l]) + (IDLE_W + 1)'(resv_used_r[l]) -
          (IDLE_W + 1)'(taken_r[l]);
      room[l] = avail[l][IDLE_W] ? '0 : avail[l][IDLE_W-1:0];
      lane_free[l] = FREE_W'(room[l]) - FREE_W'(item_root[l]);
    end
    free_sum = pair_sum(lane_free);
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

  // Every slot that holds no context keeps one back, whatever its state, so
  // a query that holds every other context cannot starve a later query or
  // one that gave up its last context.
  always_comb begin
    free_now = free_r - FREE_W'(issue_r);
    reserve  = '0;
    for (int q = 0; q < QUERIES; q++) begin
      wants[q] = !holding[q];
      reserve  = reserve + (QSEL_W + 2)'(wants[q]);
    end
    for (int q = 0; q < QUERIES; q++) begin
      reserve_ok[q] = !free_now[FREE_W-1] && (free_now > FREE_W'(reserve) - FREE_W'(wants[q]));
    end
  end

  // ==========================================================================
  // Lane choice
  // ==========================================================================
  // Most free contexts wins, and the lower lane wins a tie. A lane whose item
  // register is full or that is taking a hand-over is skipped. The same lane
  // is the target of a split. A lane with an event in the last cycle is
  // skipped for one cycle, so the tree reads the registered base with no
  // subtract in front of it.
  localparam int LANE_POW = 1 << LANE_W;

  logic [2*LANE_POW-2:0]             node_valid;
  logic [2*LANE_POW-2:0][IDLE_W-1:0] node_idle;
  logic [2*LANE_POW-2:0][LANE_W-1:0] node_lane;
  // The winner is carried one-hot beside its index, so the reservation
  // needs no compare behind the tree.
  logic [2*LANE_POW-2:0][ LANES-1:0] node_hot;

  always_comb begin
    for (int n = 0; n < LANE_POW; n++) begin
      node_valid[LANE_POW-1+n] = 1'b0;
      node_idle[LANE_POW-1+n]  = '0;
      node_lane[LANE_POW-1+n]  = LANE_W'(n);
      node_hot[LANE_POW-1+n]   = LANES'(1) << n;
      if (n < LANES) begin
        node_valid[LANE_POW-1+n] = !item_valid[n] && lane_open[n] && !taken_r[n] &&
            !resv_add_r[n] && !resv_used_r[n] && !base[n][IDLE_W] && (base[n] != '0);
        node_idle[LANE_POW-1+n] = base[n][IDLE_W-1:0];
      end
    end
    for (int n = LANE_POW - 2; n >= 0; n--) begin
      if (node_valid[2*n+1] && (!node_valid[2*n+2] || (node_idle[2*n+1] >= node_idle[2*n+2]))) begin
        node_valid[n] = 1'b1;
        node_idle[n]  = node_idle[2*n+1];
        node_lane[n]  = node_lane[2*n+1];
        node_hot[n]   = node_hot[2*n+1];
      end else begin
        node_valid[n] = node_valid[2*n+2];
        node_idle[n]  = node_idle[2*n+2];
        node_lane[n]  = node_lane[2*n+2];
        node_hot[n]   = node_hot[2*n+2];
      end
    end
    lane_found = node_valid[0];
    lane_pick  = node_lane[0];
    lane_hot   = node_hot[0];
  end

  // A lane with every context free takes a split ahead of the donor's own
  // lane, so that the work of one hub key spreads over the lanes before
  // splits start to stay within one. The flag is a hint, a cycle behind.
  logic any_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_empty <= 1'b0;
    end else begin
      any_empty <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_open[l] && (base[l] == (IDLE_W + 1)'(CTX_PER_LANE))) begin
          any_empty <= 1'b1;
        end
      end
    end
  end

  // A split stays in the donor's lane when that lane has a free context
  // beyond the one that a root item in its register will take. The lane must
  // have had no take or reservation change in the last cycle, as in the tree.
  logic [  LANES-1:0] own_ok;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      own_ok[l] = !taken_r[l] && !resv_add_r[l] && !resv_used_r[l] && !base[l][IDLE_W]
               && (base[l] != '0) && !any_empty
               && !(item_root[l] && (base[l] == (IDLE_W + 1)'(1)));
    end
    for (int q = 0; q < QUERIES; q++) own_query[q] = own_ok[best_donor[q]];
  end

  // A lane that can keep a split within itself hands over several times
  // faster than through beats, so its work counts four times larger in the
  // donor choice. The rank is registered, one cycle behind the hint.
  localparam int OWN_BONUS = 2;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [WORK_LOG_W:0] raised;
        raised = {1'b0, work_left_r[l][q]} + (WORK_LOG_W + 1)'(OWN_BONUS);
        if (own_ok[l] && (work_left_r[l][q] != '0)) begin
          work_rank[l][q] <= raised[WORK_LOG_W] ? '1 : raised[WORK_LOG_W-1:0];
        end else begin
          work_rank[l][q] <= work_left_r[l][q];
        end
      end
    end
  end

endmodule
