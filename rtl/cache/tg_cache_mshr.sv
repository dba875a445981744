// ============================================================================
// tg_cache_mshr.sv : Miss status registers of one cache bank
// ============================================================================

module tg_cache_mshr
  import tg_pkg::*;
#(
    localparam int LOCAL_W = LINE_ADDR_W - BANK_W
) (
    input logic clk,
    input logic rst_n,

    // S1 line compare, unmasked
    input  logic [    LOCAL_W-1:0] compare_line,
    output logic [CACHE_MSHRS-1:0] compare_match,

    // Fill register line lookup
    input  logic [ MSHR_W-1:0] fill_mshr,
    output logic [LOCAL_W-1:0] fill_line,

    // S2 lookup miss
    input  logic                   miss_op,
    input  logic [    LOCAL_W-1:0] miss_line,
    input  logic [      QID_W-1:0] miss_query,
    input  logic [     LANE_W-1:0] miss_lane,
    input  logic [ LANE_TAG_W-1:0] miss_tag,
    input  logic [CACHE_MSHRS-1:0] miss_match,
    input  logic                   miss_same,
    output logic                   miss_retry,

    // S2 fill close
    input logic              close_valid,
    input logic [MSHR_W-1:0] close_mshr,
    input logic              close_err,

    // Replay of waiters into S0
    output logic                  replay_valid,
    input  logic                  replay_take,
    output logic [    LANE_W-1:0] replay_lane,
    output logic [LANE_TAG_W-1:0] replay_tag,
    output logic [   LOCAL_W-1:0] replay_line,
    output logic [     QID_W-1:0] replay_query,
    output logic                  replay_err,

    // Miss register to memory
    output logic               mem_valid,
    input  logic               mem_ready,
    output logic [LOCAL_W-1:0] mem_line,
    output logic [  QID_W-1:0] mem_query,
    output logic [ MSHR_W-1:0] mem_mshr,

    output logic busy
);

  localparam int WAITER_COUNT_W = $clog2(MSHR_WAITERS + 1);
  localparam int INDEX_W = (MSHR_WAITERS > 1) ? $clog2(MSHR_WAITERS) : 1;

  typedef enum logic [1:0] {
    M_FREE    = 2'd0,
    M_PENDING = 2'd1,
    M_FILLED  = 2'd2,
    M_REPLAY  = 2'd3
  } mshr_state_e;

  typedef struct packed {
    logic [LANE_W-1:0]     lane;
    logic [LANE_TAG_W-1:0] tag;
  } waiter_t;

  // ==========================================================================
  // Entries
  // ==========================================================================
  mshr_state_e [CACHE_MSHRS-1:0]                     state;
  logic        [CACHE_MSHRS-1:0]                     unsent;
  logic        [CACHE_MSHRS-1:0]                     err;
  logic        [CACHE_MSHRS-1:0][WAITER_COUNT_W-1:0] count;
  logic        [CACHE_MSHRS-1:0][       LOCAL_W-1:0] line;
  logic        [CACHE_MSHRS-1:0][         QID_W-1:0] query;
  waiter_t     [CACHE_MSHRS-1:0][  MSHR_WAITERS-1:0] waiters;

  logic                                              alloc_last_valid;
  logic        [     MSHR_W-1:0]                     alloc_last;

  // ==========================================================================
  // Line compare and fill lookup
  // ==========================================================================
  // A 38-bit equality per entry is a six-input AND tree, far shallower than
  // the 32-bit compare that a stage may hold, so all 16 sit in S1.
  always_comb begin
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      compare_match[m] = (line[m] == compare_line);
    end
  end

  assign fill_line = line[fill_mshr];

  // ==========================================================================
  // S2 decision: join, allocate or retry
  // ==========================================================================
  logic [   CACHE_MSHRS-1:0] effective;
  logic [WAITER_COUNT_W-1:0] match_count;
  logic [        MSHR_W-1:0] match_id;
  logic                      any_match;
  logic [        MSHR_W-1:0] free_id;
  logic                      any_free;
  logic                      do_join;
  logic                      do_alloc;

  // The entry allocated in the last cycle was compared against its old line
  // in S1, so its match comes from the same-line bypass instead.
  always_comb begin
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      if (alloc_last_valid && alloc_last == MSHR_W'(m)) begin
        effective[m] = miss_same;
      end else begin
        effective[m] = miss_match[m] && state[m] == M_PENDING;
      end
    end
  end

  always_comb begin
    match_count = '0;
    match_id    = '0;
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      match_count |= effective[m] ? count[m] : '0;
      match_id |= effective[m] ? MSHR_W'(m) : '0;
    end
    any_match = |effective;
  end

  always_comb begin
    free_id  = '0;
    any_free = 1'b0;
    for (int m = CACHE_MSHRS - 1; m >= 0; m--) begin
      if (state[m] == M_FREE) begin
        free_id  = MSHR_W'(m);
        any_free = 1'b1;
      end
    end
  end

  assign do_join    = miss_op && any_match && match_count < WAITER_COUNT_W'(MSHR_WAITERS);
  assign do_alloc   = miss_op && !any_match && any_free;
  assign miss_retry = miss_op && !do_join && !do_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_last_valid <= 1'b0;
      alloc_last       <= '0;
    end else begin
      alloc_last_valid <= do_alloc;
      alloc_last       <= free_id;
    end
  end

  // ==========================================================================
  // Replay engine
  // ==========================================================================
  logic                         rp_busy;
  logic    [        MSHR_W-1:0] rp_id;
  logic    [       INDEX_W-1:0] rp_index;
  logic    [WAITER_COUNT_W-1:0] rp_count;
  logic                         rp_err;
  logic    [       LOCAL_W-1:0] rp_line;
  logic    [         QID_W-1:0] rp_query;
  waiter_t [  MSHR_WAITERS-1:0] rp_waiters;
  logic    [   CACHE_MSHRS-1:0] rp_mask;
  logic    [   CACHE_MSHRS-1:0] rp_grant;
  logic                         rp_pick;
  logic                         rp_charge;
  logic    [   CACHE_MSHRS-1:0] rp_charge_grant;
  (* keep *)
  logic    [               1:0] rp_copy;
  (* keep *)
  logic    [               1:0][CACHE_MSHRS-1:0] rp_copy_grant;
  logic                         rp_last;

  // Round robin over filled entries: the lowest filled entry above the last
  // pick, else the lowest, one-hot. The prefix ORs are built by doubling.
  // The pick is registered and charged in the next cycle, so that the entry
  // states, the copy and the mask load only from registers. The picked entry
  // stays FILLED for that cycle, and no pick is made meanwhile. The copy of
  // the entry takes its enable and select from two copies of the pick
  // registers, one per half of the copied fields.
  always_comb begin
    logic [CACHE_MSHRS-1:0] filled;
    logic [CACHE_MSHRS-1:0] pool;
    logic [CACHE_MSHRS-1:0] below;
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      filled[m] = state[m] == M_FILLED;
    end
    pool  = ((filled & rp_mask) != '0) ? (filled & rp_mask) : filled;
    below = pool << 1;
    for (int step = 1; step < CACHE_MSHRS; step *= 2) begin
      below |= below << step;
    end
    rp_grant = (rp_busy || rp_charge) ? '0 : (pool & ~below);
    rp_pick  = |rp_grant;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_charge       <= 1'b0;
      rp_charge_grant <= '0;
      rp_copy         <= '0;
      rp_copy_grant   <= '0;
    end else begin
      rp_charge       <= rp_pick;
      rp_charge_grant <= rp_grant;
      rp_copy         <= {2{rp_pick}};
      rp_copy_grant   <= {2{rp_grant}};
    end
  end

  assign rp_last = replay_take && WAITER_COUNT_W'(rp_index) + 1'b1 == rp_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_busy  <= 1'b0;
      rp_index <= '0;
      rp_mask  <= '0;
    end else if (rp_charge) begin
      logic [CACHE_MSHRS-1:0] above;
      above = rp_charge_grant << 1;
      for (int step = 1; step < CACHE_MSHRS; step *= 2) begin
        above |= above << step;
      end
      rp_busy  <= 1'b1;
      rp_index <= '0;
      rp_mask  <= above;
    end else if (rp_last) begin
      rp_busy <= 1'b0;
    end else if (replay_take) begin
      rp_index <= rp_index + 1'b1;
    end
  end

  // The entry is copied through a one-hot AND-OR select
  always_ff @(posedge clk) begin
    if (rp_charge) begin
      logic [MSHR_W-1:0] pick_id;
      pick_id = '0;
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        pick_id |= rp_charge_grant[m] ? MSHR_W'(m) : '0;
      end
      rp_id <= pick_id;
    end
  end

  always_ff @(posedge clk) begin
    if (rp_copy[0]) begin
      logic [WAITER_COUNT_W-1:0] pick_count;
      logic                      pick_err;
      logic [       LOCAL_W-1:0] pick_line;
      logic [         QID_W-1:0] pick_query;
      pick_count = '0;
      pick_err   = 1'b0;
      pick_line  = '0;
      pick_query = '0;
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (rp_copy_grant[0][m]) begin
          pick_count |= count[m];
          pick_err |= err[m];
          pick_line |= line[m];
          pick_query |= query[m];
        end
      end
      rp_count <= pick_count;
      rp_err   <= pick_err;
      rp_line  <= pick_line;
      rp_query <= pick_query;
    end
  end

  always_ff @(posedge clk) begin
    if (rp_copy[1]) begin
      waiter_t [MSHR_WAITERS-1:0] pick_waiters;
      pick_waiters = '0;
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (rp_copy_grant[1][m]) begin
          pick_waiters |= waiters[m];
        end
      end
      rp_waiters <= pick_waiters;
    end
  end

  assign replay_valid = rp_busy;
  assign replay_lane  = rp_waiters[rp_index].lane;
  assign replay_tag   = rp_waiters[rp_index].tag;
  assign replay_line  = rp_line;
  assign replay_query = rp_query;
  assign replay_err   = rp_err;

  // ==========================================================================
  // Miss register
  // ==========================================================================
  logic              mr_load;
  logic              mr_found;
  logic [MSHR_W-1:0] mr_id;

  always_comb begin
    mr_found = 1'b0;
    mr_id    = '0;
    for (int m = CACHE_MSHRS - 1; m >= 0; m--) begin
      if (state[m] == M_PENDING && unsent[m]) begin
        mr_found = 1'b1;
        mr_id    = MSHR_W'(m);
      end
    end
  end

  assign mr_load = mr_found && (!mem_valid || mem_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_valid <= 1'b0;
    end else if (mr_load) begin
      mem_valid <= 1'b1;
    end else if (mem_ready) begin
      mem_valid <= 1'b0;
    end
  end

  // The load comes late through the miss channel choice, so each part of
  // the register gets a copy of it.
  (* dont_touch *)
  logic [2:0] mr_load_copy;

  for (genvar k = 0; k < 3; k++) begin : g_mr_load
    assign mr_load_copy[k] = mr_found && (!mem_valid || mem_ready);
  end

  always_ff @(posedge clk) begin
    if (mr_load_copy[0]) begin
      mem_line[LOCAL_W-1:LOCAL_W/2] <= line[mr_id][LOCAL_W-1:LOCAL_W/2];
    end
    if (mr_load_copy[1]) begin
      mem_line[LOCAL_W/2-1:0] <= line[mr_id][LOCAL_W/2-1:0];
    end
    if (mr_load_copy[2]) begin
      mem_query <= query[mr_id];
      mem_mshr  <= mr_id;
    end
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // Allocation, close, replay charge and replay end touch different entries
  // in one cycle, because each needs a different state.
  logic [CACHE_MSHRS-1:0][WAITER_COUNT_W-1:0] count_next;

  always_comb begin
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      count_next[m] = (do_alloc && free_id == MSHR_W'(m)) ? WAITER_COUNT_W'(1) :
          (do_join && match_id == MSHR_W'(m)) ? count[m] + 1'b1 : count[m];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        state[m]  <= M_FREE;
        unsent[m] <= 1'b0;
        err[m]    <= 1'b0;
        count[m]  <= '0;
      end
    end else begin
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (do_alloc && free_id == MSHR_W'(m)) begin
          state[m]  <= M_PENDING;
          unsent[m] <= 1'b1;
          err[m]    <= 1'b0;
        end
        count[m] <= count_next[m];
        if (mr_load && mr_id == MSHR_W'(m)) begin
          unsent[m] <= 1'b0;
        end
        if (close_valid && close_mshr == MSHR_W'(m)) begin
          state[m] <= M_FILLED;
          err[m]   <= close_err;
        end
        if (rp_charge && rp_charge_grant[m]) begin
          state[m] <= M_REPLAY;
        end
        if (rp_last && rp_id == MSHR_W'(m)) begin
          state[m] <= M_FREE;
          count[m] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      if (do_alloc && free_id == MSHR_W'(m)) begin
        line[m]       <= miss_line;
        query[m]      <= miss_query;
        waiters[m][0] <= '{lane: miss_lane, tag: miss_tag};
      end else if (do_join && match_id == MSHR_W'(m)) begin
        waiters[m][INDEX_W'(match_count)] <= '{lane: miss_lane, tag: miss_tag};
      end
    end
  end

  always_comb begin
    busy = rp_busy || mem_valid;
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      busy |= state[m] != M_FREE;
    end
  end

endmodule
