// ============================================================================
// tg_out_grant.sv : Window requests, answers and reservations
// ============================================================================

module tg_out_grant
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0]              start,
    input logic [QUERIES-1:0]              active,
    input logic [QUERIES-1:0]              killed,
    input logic [QUERIES-1:0]              ordered,
    input logic [QUERIES-1:0][EPOCH_W-1:0] epoch,

    // Requests from the lanes, registered here on entry
    input logic [LANES-1:0]              request_valid,
    input logic [LANES-1:0][  QID_W-1:0] request_query,
    input logic [LANES-1:0][CHUNK_W-1:0] request_chunk,
    input logic [LANES-1:0][  CTX_W-1:0] request_context,

    // Answers, one channel per lane
    output logic [LANES-1:0]            answer_valid,
    output logic [LANES-1:0]            answer_granted,
    output logic [LANES-1:0][CTX_W-1:0] answer_context,

    // Horizon and head of each query
    input logic [QUERIES-1:0][NODE_COUNT-1:0] admitted,
    input logic [QUERIES-1:0]                 head_valid,
    input logic [QUERIES-1:0][    NODE_W-1:0] head_node,

    // Window entries, which spend grants, and the words held per query
    input logic                              store_valid,
    input logic [ LANE_W-1:0]                store_lane,
    input logic [  QID_W-1:0]                store_query,
    input logic [EPOCH_W-1:0]                store_epoch,
    input logic [QUERIES-1:0][WIN_CNT_W-1:0] held,

    // Reservations
    output logic [    LANES-1:0][  QUERIES-1:0][GRANT_W-1:0] unused,
    output logic [  QUERIES-1:0][WIN_CNT_W-1:0]              reserved,
    output logic [WIN_CNT_W+1:0]                             total,
    output logic [  QUERIES-1:0]                             admit_room,
    output logic [  QUERIES-1:0]                             busy
);

  localparam int TOTAL_W = WIN_CNT_W + 2;

  // ==========================================================================
  // Request registers
  // ==========================================================================
  // Requests are registered on entry and then held per lane and query until
  // they are answered.
  logic [ LANES-1:0]             entry_valid;
  logic [ LANES-1:0][ QID_W-1:0] entry_query;
  logic [ LANES-1:0][NODE_W-1:0] entry_node;
  logic [ LANES-1:0][ CTX_W-1:0] entry_context;

  logic [ PAIRS-1:0]             hold_valid;
  logic [ PAIRS-1:0][NODE_W-1:0] hold_node;
  logic [ PAIRS-1:0][ CTX_W-1:0] hold_context;

  // Decision stage
  logic                          decide_valid;
  logic [PAIR_W-1:0]             decide_pair;
  logic [ PAIRS-1:0]             decide_hot;
  logic                          decide_admitted;
  logic                          decide_head;
  logic                          decide_live;
  logic                          decide_room;
  logic                          decide_refuse;
  logic                          decide_grant;

  // Grants entering the counts
  logic                          count_valid;
  logic [PAIR_W-1:0]             count_pair;

  // Answers in flight, per lane, with their query
  logic [ LANES-1:0][ QID_W-1:0] answer_query;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= request_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      entry_query[l]   <= request_query[l];
      entry_node[l]    <= node_of(request_chunk[l]);
      entry_context[l] <= request_context[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid   <= '0;
      hold_node    <= '0;
      hold_context <= '0;
    end else begin
      if (decide_valid && (decide_refuse || decide_grant)) begin
        hold_valid[decide_pair] <= 1'b0;
      end
      for (int l = 0; l < LANES; l++) begin
        if (entry_valid[l]) begin
          hold_valid[l*QUERIES+int'(entry_query[l])]   <= 1'b1;
          hold_node[l*QUERIES+int'(entry_query[l])]    <= entry_node[l];
          hold_context[l*QUERIES+int'(entry_query[l])] <= entry_context[l];
        end
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================
  // Round robin from the pair after the last pick, over the held requests
  // that are not being decided. The admitted flag and the query state are
  // read here and the answer is decided in the next cycle. Pairs are numbered
  // lane by lane, so the low bits of a pair's index are its query.
  logic  [  PAIRS-1:0] open;
  logic  [  PAIRS-1:0] after_last;
  pick_t               pick;
  logic  [ PAIR_W-1:0] pick_pair;
  logic  [  PAIRS-1:0] pick_hot;
  logic  [  QID_W-1:0] pick_query;
  logic  [ NODE_W-1:0] pick_node;

  // Room per query and in total, from the registered counts
  logic  [QUERIES-1:0] room;
  logic  [TOTAL_W-1:0] total_sum;

  assign open = hold_valid & ~(decide_valid ? decide_hot : '0);

  always_comb begin
    pick       = rotate_pick(open, after_last);
    pick_pair  = pick.index;
    pick_hot   = pick.hot;
    pick_query = pick_pair[QID_W-1:0];
    pick_node  = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (pick_hot[p]) begin
        pick_node = pick_node | hold_node[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last      <= '0;
      decide_valid    <= 1'b0;
      decide_pair     <= '0;
      decide_hot      <= '0;
      decide_admitted <= 1'b0;
      decide_head     <= 1'b0;
      decide_live     <= 1'b0;
      decide_room     <= 1'b0;
    end else begin
      decide_valid <= pick.valid;
      if (pick.valid) begin
        after_last <= pick.after;
      end
      decide_pair <= pick_pair;
      decide_hot <= pick_hot;
      decide_admitted <= admitted[pick_query][pick_node];
      decide_head <= head_valid[pick_query] && (head_node[pick_query] == pick_node);
      decide_live     <= active[pick_query] && !killed[pick_query] && ordered[pick_query] &&
          !start[pick_query];
      decide_room <= room[pick_query] && (total_sum < TOTAL_W'(WINDOW_WORDS - 2));
    end
  end

  // ==========================================================================
  // Decision and answer
  // ==========================================================================
  // The refusal is checked first, so a request whose chunk has become the
  // head is refused even when the window is full. A request with no room is
  // left held and picked again.
  logic [LANE_W-1:0] decide_lane;

  always_comb begin
    decide_lane   = LANE_W'({1'b0, decide_pair} >> QID_W);
    decide_refuse = !decide_live || !decide_admitted || decide_head;
    decide_grant  = !decide_refuse && decide_room;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid   <= '0;
      answer_granted <= '0;
      answer_context <= '0;
      answer_query   <= '0;
      count_valid    <= 1'b0;
      count_pair     <= '0;
    end else begin
      answer_valid <= '0;
      for (int l = 0; l < LANES; l++) begin
        if (decide_valid && (decide_refuse || decide_grant) && (decide_lane == LANE_W'(l))) begin
          answer_valid[l]   <= 1'b1;
          answer_granted[l] <= decide_grant;
          answer_context[l] <= hold_context[decide_pair];
          answer_query[l]   <= decide_pair[QID_W-1:0];
        end
      end
      count_valid <= decide_valid && decide_grant;
      count_pair  <= decide_pair;
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================
  // A grant enters the counts a cycle after its decision, and a pick can
  // miss the grants of the two decisions before its own, so the share and
  // the total are tested two words short. Unused grants are dropped at the
  // kill and at the end of the query.
  logic [QUERIES-1:0][WIN_CNT_W-1:0] unused_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unused     <= '0;
      unused_sum <= '0;
      admit_room <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic spent_any;
        logic granted_any;
        spent_any   = 1'b0;
        granted_any = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          logic granted;
          logic spent;
          granted = count_valid && (count_pair == PAIR_W'(l * QUERIES + q));
          spent   = store_valid && (store_lane == LANE_W'(l)) &&
              (store_query == QID_W'(q)) && (store_epoch == epoch[q]);
          granted_any = granted_any || granted;
          spent_any = spent_any || spent;
          if (start[q] || !active[q] || killed[q]) begin
            unused[l][q] <= '0;
          end else begin
            unused[l][q] <= unused[l][q] + GRANT_W'(granted) - GRANT_W'(spent);
          end
        end
        if (start[q] || !active[q] || killed[q]) begin
          unused_sum[q] <= '0;
        end else begin
          unused_sum[q] <= unused_sum[q] + WIN_CNT_W'(granted_any) - WIN_CNT_W'(spent_any);
        end
        admit_room[q] <= (reserved[q] < WIN_CNT_W'(WIN_ADMIT));
      end
    end
  end

  always_comb begin
    total_sum = '0;
    for (int q = 0; q < QUERIES; q++) begin
      reserved[q] = (!active[q] || killed[q]) ? '0 : unused_sum[q] + held[q];
      room[q]     = (reserved[q] < WIN_CNT_W'(WIN_SHARE - 2));
      total_sum   = total_sum + TOTAL_W'(unused_sum[q]) + TOTAL_W'(held[q]);
    end
    total = total_sum;
  end

  // A query is busy while a request of it is held, decided or answered
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      busy[q] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        busy[q] = busy[q] || hold_valid[l*QUERIES+q] ||
            (entry_valid[l] && (entry_query[l] == QID_W'(q))) ||
            (answer_valid[l] && (answer_query[l] == QID_W'(q)));
      end
    end
  end

endmodule
