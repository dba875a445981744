// ============================================================================
// tg_out_chk.sv : Output unit handshake, credit and ring checks
// ============================================================================

module tg_out_chk
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic       [     LANES-1:0]                               lane_valid,
    input logic       [     LANES-1:0]                               lane_ready,
    input result_t    [     LANES-1:0]                               lane_entry,
    input logic       [     LANES-1:0]                               lane_push,
    input logic       [     LANES-1:0][      QID_W-1:0]              lane_query,
    input logic       [     LANES-1:0]                               credit_valid,
    input logic       [     LANES-1:0][      QID_W-1:0]              credit_query,
    input logic       [   QUERIES-1:0]                               sent,
    input logic       [   QUERIES-1:0]                               start,
    input logic       [   QUERIES-1:0][           31:0]              lines_made,
    input logic       [   QUERIES-1:0][           31:0]              out_cons,
    input logic       [   QUERIES-1:0][            4:0]              out_log2,
    input logic       [   QUERIES-1:0]                               stop,
    input logic                                                      m_axi_awvalid,
    input logic                                                      m_axi_awready,
    input logic       [  AXI_ID_W-1:0]                               m_axi_awid,
    input logic       [    ADDR_W-1:0]                               m_axi_awaddr,
    input logic       [           7:0]                               m_axi_awlen,
    input logic                                                      m_axi_wvalid,
    input logic                                                      m_axi_wready,
    input logic       [    LINE_W-1:0]                               m_axi_wdata,
    input logic       [LINE_BYTES-1:0]                               m_axi_wstrb,
    input logic                                                      m_axi_wlast,
    input logic                                                      m_axi_bvalid,
    input logic                                                      m_axi_bready,
    input logic       [  AXI_ID_W-1:0]                               m_axi_bid,
    input logic                                                      flush_valid,
    input logic                                                      flush_ready,
    input logic       [     QID_W-1:0]                               flush_query,
    input logic                                                      rec_valid,
    input logic                                                      rec_ready,
    input record_wr_t                                                rec,
    input logic                                                      finish_valid,
    input logic                                                      done_valid,
    input logic       [     LANES-1:0]                               split_valid,
    input logic       [     LANES-1:0]                               reg_ack,
    input logic                                                      intake_valid,
    input logic       [     QID_W-1:0]                               intake_query,
    input slot_t                                                     intake_entry,
    input logic       [   QUERIES-1:0][GROUP_SLOTS-1:0]              group_busy,
    input logic                                                      entry_valid,
    input logic       [     QID_W-1:0]                               entry_query,
    input slot_t                                                     entry,
    input logic       [   QUERIES-1:0]                               active,
    input logic       [   QUERIES-1:0]                               tuple_form,
    input logic       [   QUERIES-1:0][    COUNT_W-1:0]              limit,
    input logic       [   QUERIES-1:0]                               limit_hit,
    input logic                                                      step_flush,
    input logic       [     QID_W-1:0]                               step_query,
    input logic       [     LANES-1:0]                               request_valid,
    input logic       [     LANES-1:0][      QID_W-1:0]              request_query,
    input logic       [     LANES-1:0][      CTX_W-1:0]              request_context,
    input logic       [     LANES-1:0]                               answer_valid,
    input logic       [     LANES-1:0]                               answer_granted,
    input logic       [     LANES-1:0][      CTX_W-1:0]              answer_context,
    input logic       [   QUERIES-1:0]                               ordered,
    input logic       [   QUERIES-1:0]                               killed,
    input logic       [   QUERIES-1:0][    EPOCH_W-1:0]              epoch,
    input logic       [   QUERIES-1:0]                               head_valid,
    input logic       [   QUERIES-1:0][    CHUNK_W-1:0]              head_chunk,
    input logic       [   QUERIES-1:0]                               block_free,
    input logic                                                      commit_valid,
    input logic       [     QID_W-1:0]                               commit_query,
    input result_t                                                   commit_entry,
    input logic       [   QUERIES-1:0][  WIN_CNT_W-1:0]              window_reserved,
    input logic       [ WIN_CNT_W+1:0]                               window_total,
    input logic       [     LANES-1:0][    QUERIES-1:0][GRANT_W-1:0] window_unused,
    input logic                                                      insert_valid,
    input logic                                                      insert_ready,
    input logic       [   QUERIES-1:0]                               head_stored,
    input logic                                                      drain_pop,
    input logic       [     QID_W-1:0]                               drain_query,
    input logic       [   QUERIES-1:0][    CHUNK_W-1:0]              order_appended,
    input logic       [   QUERIES-1:0][    CHUNK_W-1:0]              order_root_next,
    input logic       [           1:0]                               m_axi_bresp,
    input logic       [   QUERIES-1:0][     ADDR_W-1:0]              out_base,
    input logic       [     QID_W-1:0]                               done_query,
    input flush_rsp_t                                                done,
    input logic       [   QUERIES-1:0]                               group_form,
    input logic       [   QUERIES-1:0]                               ring_stall
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Bit n is low in the first n + 1 cycles after reset. disable iff reads
  // current values, so the properties that look back take its sampled value.
  logic [2:0] past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n ? {past_valid[1:0], 1'b1} : '0;
  end

  localparam int HELD_W = $clog2(RESULT_CREDITS + 2) + 1;

  // ==========================================================================
  // Write channels
  // ==========================================================================
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("%m: AW changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("%m: W changed before WREADY");

  a_aw_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen == 8'd0) && (m_axi_awaddr[5:0] == 6'd0) &&
      (m_axi_awid <= AXI_ID_W'(QUERIES)))
  else $error("%m: AW is not a single aligned beat with a slot or record ID");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast)
  else $error("%m: WLAST low");

  // The write port is held quiet from the first cycle of reset, before any
  // flop has taken its reset value.
  a_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("%m: write port active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready}
  ))
  else $error("%m: write port control unknown");

  // Every response answers an address already sent
  logic [15:0] writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + 16'(m_axi_awvalid && m_axi_awready)
                     - 16'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> (writes_open != '0) || (m_axi_awvalid && m_axi_awready))
  else $error("%m: write response %0d with no write open", m_axi_bid);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ))
  else $error("%m: B changed before BREADY");

  // ==========================================================================
  // Flush and record requests
  // ==========================================================================
  a_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_query
  ))
  else $error("%m: flush request withdrawn before ready");

  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ))
  else $error("%m: record withdrawn before ready");

  // One flush step per flush request. The step writes the partial line, and a
  // second step of the same request would only come from a lost flag.
  for (genvar q = 0; q < QUERIES; q++) begin : g_flush
    logic [1:0] steps;

    always_ff @(posedge clk) begin
      if (!rst_n || start[q] || (flush_valid && flush_ready && (flush_query == QID_W'(q)))) begin
        steps <= '0;
      end else if (step_flush && (step_query == QID_W'(q)) && (steps != 2'd3)) begin
        steps <= steps + 2'd1;
      end
    end

    a_flush_once :
    assert property (@(posedge clk) disable iff (!rst_n) steps <= 2'd1)
    else $error("%m: query %0d flushed %0d times for one request", q, steps);
  end

  a_out_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !flush_ready && !rec_ready && !finish_valid && !done_valid)
  else $error("%m: flush, record or finish channel active in reset");

  // ==========================================================================
  // Result credits
  // ==========================================================================
  // Entries held per lane and query never exceed the credits, and no credit
  // comes back for an entry that was never taken.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      logic [HELD_W-1:0] held;

      a_result_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
          (q == 0) && lane_valid[l] && !lane_ready[l] |=> lane_valid[l] && $stable(
          lane_entry[l]
      ))
      else $error("%m: lane %0d result changed before ready", l);

      a_ready_reset :
      assert property (@(posedge clk) (q == 0) && !rst_n ##1 !rst_n |-> !lane_ready[l])
      else $error("%m: lane %0d result ready in reset", l);
      logic push;
      logic back;

      assign push = lane_push[l] && (lane_query[l] == QID_W'(q)) &&
          (lane_entry[l].kind != RES_SPLIT) && !lane_entry[l].window;
      assign back = credit_valid[l] && (credit_query[l] == QID_W'(q));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held <= '0;
        end else begin
          held <= held + HELD_W'(push) - HELD_W'(back);
        end
      end

      a_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(RESULT_CREDITS))
      else $error("%m: lane %0d query %0d holds %0d entries", l, q, held);

      a_credit_return :
      assert property (@(posedge clk) disable iff (!rst_n) back |-> (held != '0) || push)
      else $error("%m: lane %0d query %0d credit above its initial count", l, q);
    end
  end

  // ==========================================================================
  // Ordered mode
  // ==========================================================================
  // Cycles with ring and write queue room within which an entry of a head
  // chunk at the intake is taken: a full window share of the head chunk and
  // the packer slots ahead of it, each granted within one round of the
  // arbiter and packed within six lines of every query.
  localparam int PROGRESS_BOUND = (WIN_SHARE + SLOT_DEPTH + RESULT_CREDITS) *
      (LANES * QUERIES + QUERIES + 6 * QUERIES + 16);
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);
  localparam int ANSWER_BOUND = LANES * QUERIES + 2;
  localparam int ANSWER_W = $clog2(ANSWER_BOUND + 2);

  function automatic logic live(input logic [QID_W-1:0] q, input logic [EPOCH_W-1:0] ep);
    return active[q] && !killed[q] && (ep == epoch[q]);
  endfunction

  // Query of each lane's outstanding request by context
  logic [LANES-1:0][CTX_PER_LANE-1:0][QID_W-1:0] asked_query;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (request_valid[l]) begin
        asked_query[l][request_context[l]] <= request_query[l];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_window
    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      logic                asked;
      logic                answered;
      logic                grant;
      logic                use_credit;
      logic                head_push;
      logic                head_back;
      logic [   GRANT_W:0] held;
      logic [  HELD_W-1:0] pending;
      logic [  WAIT_W-1:0] waited;
      logic                outstanding;
      logic [ANSWER_W-1:0] gone_wait;

      assign asked = request_valid[l] && (request_query[l] == QID_W'(q));
      assign answered = answer_valid[l] && (asked_query[l][answer_context[l]] == QID_W'(q));
      assign grant = answered && answer_granted[l];
      assign use_credit = lane_push[l] && (lane_query[l] == QID_W'(q)) &&
          (lane_entry[l].kind != RES_SPLIT) && lane_entry[l].window &&
          (lane_entry[l].epoch == epoch[q]);

      // Every request is answered once, and one is outstanding at a time
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 1'b0;
        end else if (asked) begin
          outstanding <= 1'b1;
        end else if (answered) begin
          outstanding <= 1'b0;
        end
      end

      a_request_single :
      assert property (@(posedge clk) disable iff (!rst_n) asked |-> !outstanding)
      else $error("%m: lane %0d query %0d request while one is outstanding", l, q);

      a_request_answered :
      assert property (@(posedge clk) disable iff (!rst_n) answered |-> outstanding)
      else $error("%m: lane %0d query %0d answer without a request", l, q);

      // A request of a killed or ended query is refused within the bound
      always_ff @(posedge clk) begin
        if (!rst_n || !outstanding || answered || (active[q] && !killed[q])) begin
          gone_wait <= '0;
        end else if (gone_wait != '1) begin
          gone_wait <= gone_wait + 1'b1;
        end
      end

      a_request_gone :
      assert property (@(posedge clk) disable iff (!rst_n) gone_wait <= ANSWER_W'(ANSWER_BOUND))
      else $error("%m: lane %0d query %0d request of a gone query not refused", l, q);

      a_gone_refused :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[2]))
          answered && $past(
          killed[q] || !active[q], 3
      ) && (killed[q] || !active[q]) |-> !answer_granted[l])
      else $error("%m: lane %0d query %0d grant to a gone query", l, q);

      // Grants held by the lane, dropped on both sides at the kill and end
      always_ff @(posedge clk) begin
        if (!rst_n || start[q] || !active[q] || killed[q]) begin
          held <= '0;
        end else begin
          held <= held + (GRANT_W + 1)'(grant) - (GRANT_W + 1)'(use_credit);
        end
      end

      a_window_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n) held <= (GRANT_W + 1)'(CTX_PER_LANE))
      else $error("%m: lane %0d query %0d holds %0d window grants", l, q, held);

      a_window_credit_used :
      assert property (@(posedge clk) disable iff (!rst_n)
          use_credit && active[q] && !killed[q] |-> (held != '0) || grant)
      else $error("%m: lane %0d query %0d window entry without a grant", l, q);

      a_unused_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          window_unused[l][q] <= GRANT_W'(CTX_PER_LANE))
      else $error("%m: lane %0d query %0d counts %0d unused grants", l, q, window_unused[l][q]);

      // No unused grant is left at the normal end of a query
      a_grants_spent :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0])) $fell(
          active[q]
      ) && !$past(
          killed[q]
      ) |-> ($past(
          window_unused[l][q]
      ) == '0))
      else $error("%m: lane %0d query %0d ends with unused grants", l, q);

      // An ordinary entry of a live ordered query belongs to the head chunk
      a_head_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_push[l] && (lane_query[l] == QID_W'(q)) && ordered[q] &&
          (lane_entry[l].kind != RES_SPLIT) && !lane_entry[l].window &&
          live(
          QID_W'(q), lane_entry[l].epoch
      ) |-> head_valid[q] && (lane_entry[l].chunk == head_chunk[q]))
      else
        $error(
            "%m: lane %0d query %0d entry of chunk %0h on a head credit, head %0h",
            l,
            q,
            lane_entry[l].chunk,
            head_chunk[q]
        );

      // Bounded progress of the head chunk: an entry waiting in the intake
      // queue of a live ordered query leaves it within PROGRESS_BOUND cycles
      // in which the query's ring and the write queue have room.
      assign head_push = lane_push[l] && (lane_query[l] == QID_W'(q)) &&
          (lane_entry[l].kind != RES_SPLIT) && !lane_entry[l].window;
      assign head_back = credit_valid[l] && (credit_query[l] == QID_W'(q));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pending <= '0;
          waited  <= '0;
        end else begin
          pending <= pending + HELD_W'(head_push) - HELD_W'(head_back);
          if (head_back || (pending == '0) || !ordered[q] || !active[q] || killed[q]) begin
            waited <= '0;
          end else if (block_free[q] && (waited != '1)) begin
            waited <= waited + 1'b1;
          end
        end
      end

      a_head_progress :
      assert property (@(posedge clk) disable iff (!rst_n) waited <= WAIT_W'(PROGRESS_BOUND))
      else $error("%m: lane %0d query %0d head entry waited %0d cycles with room", l, q, waited);
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_order
    // Entries of a live ordered query leave the intake in commit order, so
    // each belongs to the head chunk of its time.
    a_commit_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid && (commit_query == QID_W'(q)) && ordered[q] &&
        live(
        QID_W'(q), commit_entry.epoch
    ) |-> head_valid[q] && (commit_entry.chunk == head_chunk[q]))
    else
      $error(
          "%m: query %0d committed chunk %0h ahead of head %0h",
          q,
          commit_entry.chunk,
          head_chunk[q]
      );

    // The window entries of a head chunk drain within the same bound
    logic [WAIT_W-1:0] drain_waited;

    always_ff @(posedge clk) begin
      if (!rst_n || !head_stored[q] || !active[q] || killed[q] ||
          (drain_pop && (drain_query == QID_W'(q)))) begin
        drain_waited <= '0;
      end else if (block_free[q] && (drain_waited != '1)) begin
        drain_waited <= drain_waited + 1'b1;
      end
    end

    a_window_progress :
    assert property (@(posedge clk) disable iff (!rst_n) drain_waited <= WAIT_W'(PROGRESS_BOUND))
    else
      $error(
          "%m: query %0d head chunk window entries waited %0d cycles with room", q, drain_waited
      );

    // Root nodes in use never wrap onto one another
    a_root_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        ordered[q] |-> ((order_appended[q] - order_root_next[q]) < CHUNK_W'(ROOT_NODES)))
    else
      $error(
          "%m: query %0d holds a run of %0d root chunks", q, order_appended[q] - order_root_next[q]
      );

    a_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_reserved[q] <= WIN_CNT_W'(WIN_SHARE))
    else $error("%m: query %0d reserves %0d window words", q, window_reserved[q]);

    a_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
        head_valid[q] && $past(
        head_valid[q]
    ) && !start[q] |-> $stable(
        head_chunk[q]
    ))
    else $error("%m: query %0d head chunk changed without a finish", q);
  end

  a_share_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_total <= (WIN_CNT_W + 2)'(WINDOW_WORDS))
  else $error("%m: window reservations of %0d words above %0d", window_total, WINDOW_WORDS);

  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> insert_ready)
  else $error("%m: registration queue of the order list overflowed");

  // ==========================================================================
  // Registration and group slots
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_reg
    a_reg_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
        split_valid[l] |-> ##2 reg_ack[l])
    else $error("%m: lane %0d registration not acknowledged", l);

    a_reg_ack_sent :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[1]))
        reg_ack[l] |-> $past(split_valid[l], 2))
    else $error("%m: lane %0d acknowledge without a registration", l);
  end

  // A shared report always follows the registration that made its slot busy.
  // A killed query's slots are returned at the kill, so its late reports may
  // find them idle.
  a_group_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && (intake_entry.kind == RES_GROUP) && intake_entry.group_valid &&
      !killed[intake_query] |->
      group_busy[intake_query][intake_entry.group])
  else $error("%m: query %0d report to idle group slot %0d", intake_query, intake_entry.group);

  // ==========================================================================
  // LIMIT
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_limit
    logic [COUNT_W-1:0] packed_tuples;
    logic               take;

    assign take = entry_valid && (entry_query == QID_W'(q)) && (entry.kind == RES_BLOCK) &&
        tuple_form[q];

    always_ff @(posedge clk) begin
      if (!rst_n || start[q] || !active[q]) begin
        packed_tuples <= '0;
      end else if (take) begin
        packed_tuples <= packed_tuples + COUNT_W'(entry.tuples);
      end
    end

    a_limit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[q] && (limit[q] != '0) |-> (packed_tuples <= limit[q]))
    else $error("%m: query %0d packed %0d tuples over its limit %0d", q, packed_tuples, limit[q]);

    a_limit_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0])) $rose(
        limit_hit[q]
    ) |-> ##5 (packed_tuples == limit[q]))
    else $error("%m: query %0d limit reached at %0d tuples of %0d", q, packed_tuples, limit[q]);
  end

  // ==========================================================================
  // Packer
  // ==========================================================================
  a_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sent))
  else $error("%m: more than one line in a cycle");

  for (genvar q = 0; q < QUERIES; q++) begin : g_ring
    a_ring_space :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent[q] && !start[q] |->
        ((lines_made[q] - out_cons[q]) < (32'd1 << out_log2[q])))
    else $error("%m: query %0d line %0d written into a full ring", q, lines_made[q]);

    // The room reaches the stall six cycles after OUT_CONS, so a ring that
    // stays full for seven cycles must stall its query in both forms that
    // write lines. Count form writes none and never stalls on its ring.
    logic       full;
    logic [2:0] full_age;

    assign full = active[q] && !start[q] &&
        ((lines_made[q] - out_cons[q]) >= (32'd1 << out_log2[q]));

    always_ff @(posedge clk) begin
      if (!rst_n || !full) begin
        full_age <= '0;
      end else if (full_age != 3'd7) begin
        full_age <= full_age + 3'd1;
      end
    end

    a_ring_stall :
    assert property (@(posedge clk) disable iff (!rst_n)
        full && (full_age >= 3'd6) && (tuple_form[q] || group_form[q]) |-> ring_stall[q])
    else $error("%m: query %0d ring full for seven cycles and not stalled", q);

    a_ring_stall_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[q] && !tuple_form[q] && !group_form[q] |-> !ring_stall[q])
    else $error("%m: query %0d in count form stalled on its ring", q);
  end

  // ==========================================================================
  // First failing line
  // ==========================================================================
  // The n-th write response of a query answers its line n, so the address of
  // the first failing line follows from the response count alone.
  for (genvar q = 0; q < QUERIES; q++) begin : g_write_err
    logic [      31:0] responses;
    logic              failed;
    logic [ADDR_W-1:0] failed_addr;
    logic [      31:0] ring_mask;

    assign ring_mask = ~(32'hFFFF_FFFF << out_log2[q]);

    always_ff @(posedge clk) begin
      if (!rst_n || start[q]) begin
        responses   <= '0;
        failed      <= 1'b0;
        failed_addr <= '0;
      end else if (m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_W'(q))) begin
        responses <= responses + 32'd1;
        if (m_axi_bresp[1] && !failed) begin
          failed      <= 1'b1;
          failed_addr <= out_base[q] + (ADDR_W'(responses & ring_mask) << 6);
        end
      end
    end

    a_done_write_err :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_valid && (done_query == QID_W'(q)) |->
        (done.write_err == failed) && (!failed || (done.err_addr == failed_addr)))
    else
      $error(
          "%m: query %0d done with write error %0d at %0h, first failure %0d at %0h",
          q,
          done.write_err,
          done.err_addr,
          failed,
          failed_addr
      );
  end

endmodule
