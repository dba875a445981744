// ============================================================================
// tg_out_intake.sv : Result intake queues, arbiter and block compaction
// ============================================================================

module tg_out_intake
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
           tg_result_if.out                            result      [LANES],
    input  logic            [QUERIES-1:0]              active,
    input  logic            [QUERIES-1:0][EPOCH_W-1:0] epoch,
    input  logic            [QUERIES-1:0]              stop,
    input  logic            [QUERIES-1:0]              tuple_form,
    input  logic            [QUERIES-1:0]              group_form,
    input  logic            [QUERIES-1:0][        2:0] nvars,
    input  logic            [QUERIES-1:0]              slot_pop,
    output logic                                       entry_valid,
    output logic            [  QID_W-1:0]              entry_query,
    output slot_t                                      entry,
    output logic            [QUERIES-1:0][ RESV_W-1:0] reserved,
    output logic            [QUERIES-1:0]              intake_empty,
    output logic            [  LANES-1:0]              split_valid,
    output result_t         [  LANES-1:0]              split,
    input  logic            [  LANES-1:0]              reg_ack,
    output logic            [  LANES-1:0]              lane_valid,
    output logic            [  LANES-1:0]              lane_accept,
    output result_t         [  LANES-1:0]              lane_entry,
    output logic            [  LANES-1:0]              lane_push,
    output logic            [  LANES-1:0][  QID_W-1:0] lane_query,
    output logic            [  LANES-1:0]              credit_valid,
    output logic            [  LANES-1:0][  QID_W-1:0] credit_query
);

  localparam int SOURCES = LANES * QUERIES;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int INTAKE_CNT_W = $clog2(RESULT_CREDITS + 1);

  // ==========================================================================
  // Intake queues, one per lane and query
  // ==========================================================================
  logic    [SOURCES-1:0]                   head_valid;
  result_t [SOURCES-1:0]                   head;
  logic    [SOURCES-1:0]                   head_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic    [SOURCES-1:0]                   queue_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic    [SOURCES-1:0][INTAKE_CNT_W-1:0] queue_count;

  // Credits guarantee room in the queue of every entry a lane sends, so ready
  // is a register and never depends on the entry's query. An entry sent
  // without a credit would be lost, which the checker flags. Registrations
  // take no credit and no queue.
  logic                                    intake_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_on <= 1'b0;
    end else begin
      intake_on <= 1'b1;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      localparam int S = l * QUERIES + q;

      tg_fifo #(
          .WIDTH($bits(result_t)),
          .DEPTH(RESULT_CREDITS)
      ) u_intake (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (result[l].valid && (result[l].result.query == QID_W'(q)) &&
                     (result[l].result.kind != RES_SPLIT)),
          .in_ready (queue_ready[S]),
          .in_data  (result[l].result),
          .out_valid(head_valid[S]),
          .out_ready(head_pop[S]),
          .out_data (head[S]),
          .count    (queue_count[S])
      );
    end

    assign result[l].ready        = rst_n && intake_on;
    assign lane_push[l]           = result[l].valid && result[l].ready;
    assign split_valid[l]         = lane_push[l] && (result[l].result.kind == RES_SPLIT);
    assign split[l]               = result[l].result;
    assign lane_valid[l]          = result[l].valid;
    assign lane_accept[l]         = result[l].ready;
    assign lane_entry[l]          = result[l].result;
    assign lane_query[l]          = result[l].result.query;
    assign result[l].credit_valid = credit_valid[l];
    assign result[l].credit_query = credit_query[l];
    assign result[l].credit_window = 1'b0;
    assign result[l].reg_ack       = reg_ack[l];
    assign result[l].head_valid    = '0;
    assign result[l].head_chunk    = '0;
  end

  // ==========================================================================
  // Intake arbiter
  // ==========================================================================
  // Entries that are dropped need no packer slot. Every entry taken out of a
  // queue returns one credit to its lane. The granted head is read and popped
  // in the cycle after the grant, so that source is not granted again then.
  logic [ SOURCES-1:0] drop;
  logic                pop_valid;
  logic [ SOURCES-1:0] pop_source;
  logic [  LANE_W-1:0] pop_lane;
  logic [   QID_W-1:0] pop_query;
  logic                pop_drop;
  logic [ SOURCES-1:0] request;
  logic [SOURCE_W-1:0] last_grant;
  logic                grant_valid;
  logic [SOURCE_W-1:0] grant;
  logic [  LANE_W-1:0] grant_lane;
  logic [   QID_W-1:0] grant_query;
  logic                grant_drop;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      int q;
      q = s % QUERIES;
      drop[s] = !active[q] || stop[q] || (head[s].epoch != epoch[q]) ||
          (head[s].kind == RES_COUNT) || ((head[s].kind == RES_BLOCK) && !tuple_form[q]) ||
          ((head[s].kind == RES_GROUP) && !group_form[q]);
      request[s] = head_valid[s] && !(pop_valid && pop_source[s]) &&
          (drop[s] || (reserved[q] != RESV_W'(SLOT_DEPTH)));
    end
  end

  // Round robin from the source after the last grant
  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] masked;
    grant_valid = 1'b0;
    grant       = '0;
    doubled     = {request, request};
    masked      = doubled & ({2 * SOURCES{1'b1}} << (int'(last_grant) + 1));
    for (int s = 2 * SOURCES - 1; s >= 0; s--) begin
      if (masked[s]) begin
        grant_valid = 1'b1;
        grant       = SOURCE_W'(s);
      end
    end
    grant_lane  = LANE_W'({1'b0, grant} >> QID_W);
    grant_query = QID_W'(grant);
    grant_drop  = drop[grant];
    for (int s = 0; s < SOURCES; s++) begin
      head_pop[s] = pop_valid && pop_source[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant   <= '0;
      pop_valid    <= 1'b0;
      pop_source   <= '0;
      credit_valid <= '0;
      credit_query <= '0;
      reserved     <= '0;
    end else begin
      if (grant_valid) begin
        last_grant <= grant;
      end
      pop_valid <= grant_valid;
      for (int s = 0; s < SOURCES; s++) begin
        pop_source[s] <= grant_valid && (grant == SOURCE_W'(s));
      end
      for (int l = 0; l < LANES; l++) begin
        credit_valid[l] <= pop_valid && (pop_lane == LANE_W'(l));
        credit_query[l] <= pop_query;
      end
      for (int q = 0; q < QUERIES; q++) begin
        reserved[q] <= reserved[q]
            + RESV_W'(grant_valid && !grant_drop && (grant_query == QID_W'(q)))
            - RESV_W'(slot_pop[q]);
      end
    end
  end

  // ==========================================================================
  // Block compaction
  // ==========================================================================
  logic                                 take_valid;
  logic    [    QID_W-1:0]              take_query;
  result_t                              take;
  // The query, epoch and depth fields are spent at the arbiter
  // verilator lint_off UNUSEDSIGNAL
  result_t                              rank_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic    [BLOCK_IDS-1:0][TUPLE_W-1:0] rank;
  logic    [  TUPLE_W-1:0]              rank_tuples;
  logic    [          2:0]              rank_nvars;

  always_ff @(posedge clk) begin
    pop_lane  <= grant_lane;
    pop_query <= grant_query;
    pop_drop  <= grant_drop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid  <= 1'b0;
      entry_valid <= 1'b0;
    end else begin
      take_valid  <= pop_valid && !pop_drop;
      entry_valid <= take_valid;
    end
  end

  // One-hot read of the popped head
  always_ff @(posedge clk) begin
    result_t selected;
    selected = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (pop_source[s]) begin
        selected = selected | head[s];
      end
    end
    take_query <= pop_query;
    take       <= selected;
  end

  // Rank of every key among the set mask bits, and the block's word count
  always_ff @(posedge clk) begin
    logic [TUPLE_W-1:0] running;
    running = '0;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      rank[i] <= running;
      running = running + TUPLE_W'(take.mask[i]);
    end
    if (take.kind != RES_BLOCK) begin
      running = '0;
    end
    rank_tuples <= running;
    rank_nvars  <= nvars[take_query];
    entry_query <= take_query;
    rank_entry  <= take;
  end

  always_comb begin
    entry.kind   = rank_entry.kind;
    entry.chunk  = rank_entry.chunk;
    entry.group_valid = rank_entry.group_valid;
    entry.group  = rank_entry.group;
    entry.prefix = rank_entry.prefix;
    entry.tuples = rank_tuples;
    entry.words  = WORD_W'(rank_tuples) * WORD_W'(rank_nvars);
    entry.count  = rank_entry.count;
    for (int t = 0; t < BLOCK_IDS; t++) begin
      entry.keys[t] = '0;
      for (int i = 0; i < BLOCK_IDS; i++) begin
        if (rank_entry.mask[i] && (rank[i] == TUPLE_W'(t))) begin
          entry.keys[t] = entry.keys[t] | rank_entry.keys[i];
        end
      end
    end
  end


  // Queues with no entry of each query
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      intake_empty[q] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (queue_count[l*QUERIES+q] != '0) begin
          intake_empty[q] = 1'b0;
        end
      end
    end
  end

endmodule
