// ============================================================================
// tg_cache_mshr_formal.sv : Proof harness of one bank's MSHR table
// ============================================================================

module tg_cache_mshr_formal
  import tg_pkg::*;
#(
    parameter int LINE_BITS = 5,
    parameter bit WAITERS = 1'b0,
    parameter bit MITER = 1'b0,
    localparam int LOCAL_W = LINE_ADDR_W - BANK_W,
    localparam int WAITER_COUNT_W = $clog2(MSHR_WAITERS + 1),
    localparam int INDEX_W = (MSHR_WAITERS > 1) ? $clog2(MSHR_WAITERS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s1_valid,
    input logic                  s1_fill,
    input logic                  s1_err,
    input logic [   LOCAL_W-1:0] s1_line,
    input logic [    MSHR_W-1:0] s1_mshr,
    input logic [     QID_W-1:0] s1_query,
    input logic [    LANE_W-1:0] s1_lane,
    input logic [LANE_TAG_W-1:0] s1_tag,
    input logic                  s2_hit,
    input logic                  replay_stall,
    input logic                  mem_ready
);

  localparam logic [1:0] M_FREE = 2'd0;
  localparam logic [1:0] M_PENDING = 2'd1;
  localparam logic [1:0] M_FILLED = 2'd2;
  localparam logic [1:0] M_REPLAY = 2'd3;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // S1 to S2 stage of the bank
  // ==========================================================================
  // The registers below repeat the bank's S2 stage, so the table sees the
  // compare vector, the same-line bypass and the fill close as in the bank.
  logic                   s2_valid;
  logic                   s2_fill;
  logic                   s2_err;
  logic [    LOCAL_W-1:0] s2_line;
  logic [     MSHR_W-1:0] s2_mshr;
  logic [      QID_W-1:0] s2_query;
  logic [     LANE_W-1:0] s2_lane;
  logic [ LANE_TAG_W-1:0] s2_tag;
  logic [CACHE_MSHRS-1:0] s2_match;
  logic                   s2_same;
  logic [CACHE_MSHRS-1:0] compare_match;
  logic [    LOCAL_W-1:0] fill_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_fill  <= s1_fill;
    s2_err   <= s1_err;
    s2_line  <= s1_line;
    s2_mshr  <= s1_mshr;
    s2_query <= s1_query;
    s2_lane  <= s1_lane;
    s2_tag   <= s1_tag;
    s2_match <= compare_match;
    s2_same  <= s2_valid && !s2_fill && (s2_line == s1_line);
  end

  logic                  miss_op;
  logic                  miss_retry;
  logic                  replay_valid;
  logic                  replay_take;
  logic [    LANE_W-1:0] replay_lane;
  logic [LANE_TAG_W-1:0] replay_tag;
  logic [   LOCAL_W-1:0] replay_line;
  logic [     QID_W-1:0] replay_query;
  logic                  replay_err;
  logic                  mem_valid;
  logic [   LOCAL_W-1:0] mem_line;
  logic [     QID_W-1:0] mem_query;
  logic [    MSHR_W-1:0] mem_mshr;
  logic                  busy;

  assign miss_op     = s2_valid && !s2_fill && !s2_err && !s2_hit;
  assign replay_take = replay_valid && !replay_stall;

  tg_cache_mshr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .compare_line (s1_line),
      .compare_match(compare_match),
      .fill_mshr    (s1_mshr),
      .fill_line    (fill_line),
      .miss_op      (miss_op),
      .miss_line    (s2_line),
      .miss_query   (s2_query),
      .miss_lane    (s2_lane),
      .miss_tag     (s2_tag),
      .miss_match   (s2_match),
      .miss_same    (s2_same),
      .miss_retry   (miss_retry),
      .close_valid  (s2_valid && s2_fill),
      .close_mshr   (s2_mshr),
      .close_err    (s2_err),
      .replay_valid (replay_valid),
      .replay_take  (replay_take),
      .replay_lane  (replay_lane),
      .replay_tag   (replay_tag),
      .replay_line  (replay_line),
      .replay_query (replay_query),
      .replay_err   (replay_err),
      .mem_valid    (mem_valid),
      .mem_ready    (mem_ready),
      .mem_line     (mem_line),
      .mem_query    (mem_query),
      .mem_mshr     (mem_mshr),
      .busy         (busy)
  );

  // ==========================================================================
  // Mutant copy
  // ==========================================================================
  // A mutant row of the table, applied to a renamed copy of the module, runs
  // beside the design from the same state on the same inputs. Every output
  // must stay equal.
  if (MITER) begin : g_miter
    logic [CACHE_MSHRS-1:0] mutant_compare_match;
    logic [    LOCAL_W-1:0] mutant_fill_line;
    logic                   mutant_miss_retry;
    logic                   mutant_replay_valid;
    logic [     LANE_W-1:0] mutant_replay_lane;
    logic [ LANE_TAG_W-1:0] mutant_replay_tag;
    logic [    LOCAL_W-1:0] mutant_replay_line;
    logic [      QID_W-1:0] mutant_replay_query;
    logic                   mutant_replay_err;
    logic                   mutant_mem_valid;
    logic [    LOCAL_W-1:0] mutant_mem_line;
    logic [      QID_W-1:0] mutant_mem_query;
    logic [     MSHR_W-1:0] mutant_mem_mshr;
    logic                   mutant_busy;

    tg_cache_mshr_mutant u_mutant (
        .clk          (clk),
        .rst_n        (rst_n),
        .compare_line (s1_line),
        .compare_match(mutant_compare_match),
        .fill_mshr    (s1_mshr),
        .fill_line    (mutant_fill_line),
        .miss_op      (miss_op),
        .miss_line    (s2_line),
        .miss_query   (s2_query),
        .miss_lane    (s2_lane),
        .miss_tag     (s2_tag),
        .miss_match   (s2_match),
        .miss_same    (s2_same),
        .miss_retry   (mutant_miss_retry),
        .close_valid  (s2_valid && s2_fill),
        .close_mshr   (s2_mshr),
        .close_err    (s2_err),
        .replay_valid (mutant_replay_valid),
        .replay_take  (replay_take),
        .replay_lane  (mutant_replay_lane),
        .replay_tag   (mutant_replay_tag),
        .replay_line  (mutant_replay_line),
        .replay_query (mutant_replay_query),
        .replay_err   (mutant_replay_err),
        .mem_valid    (mutant_mem_valid),
        .mem_ready    (mem_ready),
        .mem_line     (mutant_mem_line),
        .mem_query    (mutant_mem_query),
        .mem_mshr     (mutant_mem_mshr),
        .busy         (mutant_busy)
    );

    // A row may change a reset value, so registers with a reset may differ
    // in the first cycle after reset, as in the equivalence checker's reset
    // mode. Every other cycle the copies hold the same state.
    logic last_rst_n;

    always_ff @(posedge clk) begin
      last_rst_n <= rst_n;
    end

    always_comb begin
      if (!started) begin
        assume (u_mutant.state == u_dut.state);
        assume (u_mutant.unsent == u_dut.unsent);
        assume (u_mutant.err == u_dut.err);
        assume (u_mutant.count == u_dut.count);
        assume (u_mutant.alloc_last_valid == u_dut.alloc_last_valid);
        assume (u_mutant.alloc_last == u_dut.alloc_last);
        assume (u_mutant.rp_busy == u_dut.rp_busy);
        assume (u_mutant.rp_index == u_dut.rp_index);
        assume (u_mutant.rp_mask == u_dut.rp_mask);
        assume (u_mutant.rp_charge == u_dut.rp_charge);
        assume (u_mutant.rp_charge_grant == u_dut.rp_charge_grant);
        assume (u_mutant.rp_copy == u_dut.rp_copy);
        assume (u_mutant.rp_copy_grant == u_dut.rp_copy_grant);
        assume (mutant_mem_valid == mem_valid);
        assume (u_mutant.line == u_dut.line);
        assume (u_mutant.query == u_dut.query);
        assume (u_mutant.waiters == u_dut.waiters);
        assume (u_mutant.rp_id == u_dut.rp_id);
        assume (u_mutant.rp_count == u_dut.rp_count);
        assume (u_mutant.rp_err == u_dut.rp_err);
        assume (u_mutant.rp_line == u_dut.rp_line);
        assume (u_mutant.rp_query == u_dut.rp_query);
        assume (u_mutant.rp_waiters == u_dut.rp_waiters);
        assume (mutant_mem_line == mem_line);
        assume (mutant_mem_query == mem_query);
        assume (mutant_mem_mshr == mem_mshr);
      end else begin
        assert (u_mutant.line == u_dut.line);
        assert (u_mutant.query == u_dut.query);
        assert (u_mutant.waiters == u_dut.waiters);
        assert (u_mutant.rp_id == u_dut.rp_id);
        assert (u_mutant.rp_count == u_dut.rp_count);
        assert (u_mutant.rp_err == u_dut.rp_err);
        assert (u_mutant.rp_line == u_dut.rp_line);
        assert (u_mutant.rp_query == u_dut.rp_query);
        assert (u_mutant.rp_waiters == u_dut.rp_waiters);
        assert (mutant_mem_line == mem_line);
        assert (mutant_mem_query == mem_query);
        assert (mutant_mem_mshr == mem_mshr);
        if (last_rst_n) begin
          assert (u_mutant.state == u_dut.state);
          assert (u_mutant.unsent == u_dut.unsent);
          assert (u_mutant.err == u_dut.err);
          assert (u_mutant.count == u_dut.count);
          assert (u_mutant.alloc_last_valid == u_dut.alloc_last_valid);
          assert (u_mutant.alloc_last == u_dut.alloc_last);
          assert (u_mutant.rp_busy == u_dut.rp_busy);
          assert (u_mutant.rp_index == u_dut.rp_index);
          assert (u_mutant.rp_mask == u_dut.rp_mask);
          assert (u_mutant.rp_charge == u_dut.rp_charge);
          assert (u_mutant.rp_charge_grant == u_dut.rp_charge_grant);
          assert (u_mutant.rp_copy == u_dut.rp_copy);
          assert (u_mutant.rp_copy_grant == u_dut.rp_copy_grant);
          assert (mutant_mem_valid == mem_valid);
        end
      end
      if (started && rst_n) begin
        assert (mutant_compare_match == compare_match);
        assert (mutant_fill_line == fill_line);
        assert (mutant_miss_retry == miss_retry);
        assert (mutant_replay_valid == replay_valid);
        assert (!replay_valid || ((mutant_replay_lane == replay_lane) &&
                                  (mutant_replay_tag == replay_tag) &&
                                  (mutant_replay_line == replay_line) &&
                                  (mutant_replay_query == replay_query) &&
                                  (mutant_replay_err == replay_err)));
        assert (mutant_mem_valid == mem_valid);
        assert (!mem_valid || ((mutant_mem_line == mem_line) && (mutant_mem_query == mem_query) &&
                               (mutant_mem_mshr == mem_mshr)));
        assert (mutant_busy == busy);
      end
    end
  end

  // ==========================================================================
  // Memory side
  // ==========================================================================
  // An entry is requested from its miss handshake until its fill enters S1.
  // A fill is issued only for a requested entry and carries that entry's line.
  logic [CACHE_MSHRS-1:0] requested;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (mem_valid && mem_ready && (mem_mshr == MSHR_W'(m))) begin
          requested[m] <= 1'b1;
        end else if (s1_valid && s1_fill && (s1_mshr == MSHR_W'(m))) begin
          requested[m] <= 1'b0;
        end
      end
    end
  end

  // The table only compares lines for equality, so lines are drawn from
  // 2^LINE_BITS values, more than the table and its stages can hold at once.
  always_comb begin
    if (started && rst_n) begin
      assume (s1_line[LOCAL_W-1:LINE_BITS] == '0);
    end
  end

  always_comb begin
    if (started && rst_n && s1_valid && s1_fill) begin
      assume (requested[s1_mshr]);
      assume (s1_line == fill_line);
    end
  end

  // ==========================================================================
  // One tracked waiter
  // ==========================================================================
  // The waiter is any lane and tag, fixed for the run. A lane has one request
  // per tag in flight, so the tag enters S1 only while it waits nowhere.
  // The mark registers have no reset and hold their value, so the solver
  // picks them once in the first cycle.
  logic [    LANE_W-1:0] mark_lane;
  logic [LANE_TAG_W-1:0] mark_tag;

  always_ff @(posedge clk) begin
    mark_lane <= mark_lane;
    mark_tag  <= mark_tag;
  end

  logic               waiting;
  logic [ MSHR_W-1:0] mark_mshr;
  logic [INDEX_W-1:0] mark_index;
  logic               s1_mark;
  logic               s2_mark;
  logic               replay_mark;

  assign s1_mark     = s1_valid && !s1_fill && (s1_lane == mark_lane) && (s1_tag == mark_tag);
  assign s2_mark     = s2_valid && !s2_fill && (s2_lane == mark_lane) && (s2_tag == mark_tag);
  assign replay_mark = replay_take && (replay_lane == mark_lane) && (replay_tag == mark_tag);

  always_comb begin
    if (started && rst_n && s1_mark) begin
      assume (!waiting && !s2_mark);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else if (replay_mark) begin
      waiting <= 1'b0;
    end else if (s2_mark && (u_dut.do_join || u_dut.do_alloc)) begin
      waiting    <= 1'b1;
      mark_mshr  <= u_dut.do_alloc ? u_dut.free_id : u_dut.match_id;
      mark_index <= u_dut.do_alloc ? '0 : INDEX_W'(u_dut.match_count);
    end
  end

  // ==========================================================================
  // Table properties
  // ==========================================================================
  // The table proof asserts this group. The waiter proof takes it as proved
  // and assumes it, which keeps each induction small.
  always_comb begin
    if (started && rst_n) begin
      // One pending entry per line
      for (int i = 0; i < CACHE_MSHRS; i++) begin
        for (int j = i + 1; j < CACHE_MSHRS; j++) begin
          if (WAITERS) begin
            assume (!((u_dut.state[i] == M_PENDING) && (u_dut.state[j] == M_PENDING) &&
                      (u_dut.line[i] == u_dut.line[j])));
          end else begin
            assert (!((u_dut.state[i] == M_PENDING) && (u_dut.state[j] == M_PENDING) &&
                      (u_dut.line[i] == u_dut.line[j])));
          end
        end
      end

      // A fill finds its entry pending, so no fill is lost
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (WAITERS) begin
          assume (!requested[m] || (u_dut.state[m] == M_PENDING));
        end else begin
          assert (!requested[m] || (u_dut.state[m] == M_PENDING));
        end
      end
      if (WAITERS) begin
        assume (!(s2_valid && s2_fill) || (u_dut.state[s2_mshr] == M_PENDING));
      end else begin
        assert (!(s2_valid && s2_fill) || (u_dut.state[s2_mshr] == M_PENDING));
      end
    end
  end

  // Invariants of the table
  logic [CACHE_MSHRS-1:0] entry_ok;
  logic                   stages_ok;

  always_comb begin
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      entry_ok[m] = ((u_dut.state[m] == M_FREE) ||
                     (u_dut.line[m][LOCAL_W-1:LINE_BITS] == '0)) &&
          ((u_dut.state[m] == M_FREE) == (u_dut.count[m] == '0)) &&
          (u_dut.count[m] <= WAITER_COUNT_W'(MSHR_WAITERS)) &&
          (!u_dut.unsent[m] || (u_dut.state[m] == M_PENDING)) &&
          (!requested[m] || !u_dut.unsent[m]) &&
          !(requested[m] && mem_valid && (mem_mshr == MSHR_W'(m))) &&
          ((u_dut.state[m] == M_REPLAY) == (u_dut.rp_busy && (u_dut.rp_id == MSHR_W'(m)))) &&
          (!u_dut.rp_charge_grant[m] || ((u_dut.state[m] == M_FILLED) && !u_dut.rp_busy)) &&
          (!(s2_valid && s2_fill && (s2_mshr == MSHR_W'(m))) || !requested[m]) &&
          (!s2_valid || (u_dut.alloc_last_valid && (u_dut.alloc_last == MSHR_W'(m))) ||
           (s2_match[m] == (u_dut.line[m] == s2_line)));
    end
    stages_ok = (!s2_valid || (s2_line[LOCAL_W-1:LINE_BITS] == '0)) &&
        (!mem_valid || ((u_dut.state[mem_mshr] == M_PENDING) && !u_dut.unsent[mem_mshr] &&
                        (mem_line == u_dut.line[mem_mshr]))) &&
        (!u_dut.alloc_last_valid || (u_dut.state[u_dut.alloc_last] == M_PENDING)) &&
        (!(s2_valid && u_dut.alloc_last_valid) ||
         (s2_same == (u_dut.line[u_dut.alloc_last] == s2_line))) &&
        (u_dut.rp_charge == (u_dut.rp_charge_grant != '0)) &&
        (u_dut.rp_copy == {2{u_dut.rp_charge}}) &&
        (u_dut.rp_copy_grant == {2{u_dut.rp_charge_grant}}) &&
        ((u_dut.rp_charge_grant & (u_dut.rp_charge_grant - 1'b1)) == '0) &&
        (!u_dut.rp_busy || ((u_dut.rp_count == u_dut.count[u_dut.rp_id]) &&
                            (WAITER_COUNT_W'(u_dut.rp_index) < u_dut.rp_count) &&
                            (u_dut.rp_line == u_dut.line[u_dut.rp_id])));
  end

  always_comb begin
    if (started && rst_n) begin
      for (int m = 0; m < CACHE_MSHRS; m++) begin
        if (WAITERS) begin
          assume (entry_ok[m]);
        end else begin
          assert (entry_ok[m]);
        end
      end
      if (WAITERS) begin
        assume (stages_ok);
      end else begin
        assert (stages_ok);
      end
    end
  end

  // ==========================================================================
  // Waiter properties
  // ==========================================================================
  if (WAITERS) begin : g_waiters
    always_comb begin
      if (started && rst_n) begin
        // The tracked waiter is answered once, only while it waits, with its
        // own line
        assert (!replay_mark || waiting);
        assert (!replay_mark || (replay_line == u_dut.line[mark_mshr]));
        assert (!(miss_op && miss_retry && (u_dut.do_join || u_dut.do_alloc)));

        // Invariants: the waiter is stored once, where it was put
        for (int m = 0; m < CACHE_MSHRS; m++) begin
          for (int i = 0; i < MSHR_WAITERS; i++) begin
            if ((u_dut.state[m] == M_PENDING || u_dut.state[m] == M_FILLED) &&
                (WAITER_COUNT_W'(i) < u_dut.count[m]) &&
                (u_dut.waiters[m][i].lane == mark_lane) && (u_dut.waiters[m][i].tag == mark_tag)) begin
              assert (waiting && (mark_mshr == MSHR_W'(m)) && (mark_index == INDEX_W'(i)));
            end
          end
        end
        for (int i = 0; i < MSHR_WAITERS; i++) begin
          if (u_dut.rp_busy && (INDEX_W'(i) >= u_dut.rp_index) &&
              (WAITER_COUNT_W'(i) < u_dut.rp_count) && (u_dut.rp_waiters[i].lane == mark_lane) &&
              (u_dut.rp_waiters[i].tag == mark_tag)) begin
            assert (waiting && (mark_mshr == u_dut.rp_id) && (mark_index == INDEX_W'(i)));
          end
        end
        if (waiting) begin
          assert (u_dut.state[mark_mshr] != M_FREE);
          assert (WAITER_COUNT_W'(mark_index) < u_dut.count[mark_mshr]);
          if (u_dut.state[mark_mshr] == M_REPLAY) begin
            assert ((u_dut.rp_waiters[mark_index].lane == mark_lane) &&
                    (u_dut.rp_waiters[mark_index].tag == mark_tag) &&
                    (mark_index >= u_dut.rp_index));
          end else begin
            assert ((u_dut.waiters[mark_mshr][mark_index].lane == mark_lane) &&
                    (u_dut.waiters[mark_mshr][mark_index].tag == mark_tag));
          end
          assert (!s2_mark);
        end
      end
    end

    // The tracked waiter is answered after a fill, behind another waiter
    always_comb begin
      if (started && rst_n) begin
        cover (replay_mark && waiting && (mark_index != '0));
      end
    end
  end

endmodule
