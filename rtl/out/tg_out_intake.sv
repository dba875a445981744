// ============================================================================
// tg_out_intake.sv : Result intake queues, arbiter and block compaction
// ============================================================================

module tg_out_intake
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
           tg_result_if.out                            result         [LANES],
    input  logic            [QUERIES-1:0]              active,
    input  logic            [QUERIES-1:0][EPOCH_W-1:0] epoch,
    input  logic            [QUERIES-1:0]              stop,
    input  logic            [QUERIES-1:0]              tuple_form,
    input  logic            [QUERIES-1:0]              group_form,
    input  logic            [QUERIES-1:0][        2:0] nvars,
    input  logic            [QUERIES-1:0]              slot_pop,
    input  logic            [QUERIES-1:0]              head_valid,
    input  logic            [QUERIES-1:0][CHUNK_W-1:0] head_chunk,
    input  logic                                       hold,
    output logic                                       store_valid,
    output logic            [ LANE_W-1:0]              store_lane,
    output result_t                                    store_entry,
    output logic                                       insert_valid,
    output result_t                                    insert_entry,
    input  logic            [QUERIES-1:0]              head_stored,
    input  logic            [QUERIES-1:0]              drain_ready,
    output logic                                       drain_pop,
    output logic            [  QID_W-1:0]              drain_query,
    input  result_t                                    drain_entry,
    output logic            [  LANES-1:0]              request_valid,
    output logic            [  LANES-1:0][  QID_W-1:0] request_query,
    output logic            [  LANES-1:0][CHUNK_W-1:0] request_chunk,
    output logic            [  LANES-1:0][  CTX_W-1:0] request_context,
    input  logic            [  LANES-1:0]              answer_valid,
    input  logic            [  LANES-1:0]              answer_granted,
    input  logic            [  LANES-1:0][  CTX_W-1:0] answer_context,
    input  logic                                       horizon_valid,
    input  logic            [  QID_W-1:0]              horizon_query,
    input  logic            [CHUNK_W-1:0]              horizon_chunk,
    output logic                                       commit_valid,
    output logic            [  QID_W-1:0]              commit_query,
    output result_t                                    commit_entry,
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
  localparam int ALL = SOURCES + QUERIES;
  localparam int SOURCE_W = $clog2(ALL);
  localparam int QUEUE_W = $clog2(SOURCES);
  localparam int INTAKE_CNT_W = $clog2(RESULT_CREDITS + 1);
  localparam int PLACE_W = (RESULT_CREDITS > 1) ? $clog2(RESULT_CREDITS) : 1;
  localparam int WORDS = SOURCES << PLACE_W;
  localparam int WORD_ADDR_W = $clog2(WORDS);

  // ==========================================================================
  // Lane acceptance
  // ==========================================================================
  // Entries are written into one RAM of RESULT_CREDITS words per lane and
  // query, one entry a cycle, which is what the arbiter takes out. Ready is a
  // one-hot register. It moves to a lane that waits, and stays on the lane it
  // is on while no other lane waits, so a lone lane sends every cycle.
  // Registrations take no credit and no word. Acceptance holds while the
  // order list's registration queue is half full.
  logic [ LANES-1:0] ready;
  logic [ LANES-1:0] accept;
  logic [ LANES-1:0] waiting;
  logic [LANE_W-1:0] last_ready;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      accept[l]  = ready[l] && lane_valid[l];
      waiting[l] = lane_valid[l] && !accept[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready      <= '0;
      last_ready <= '0;
    end else if (hold) begin
      ready <= '0;
    end else if (waiting != '0) begin
      logic [2*LANES-1:0] doubled;
      logic [2*LANES-1:0] masked;
      logic [ LANE_W-1:0] choice;
      doubled = {waiting, waiting};
      masked  = doubled & ({2 * LANES{1'b1}} << (int'(last_ready) + 1));
      choice  = '0;
      for (int s = 2 * LANES - 1; s >= 0; s--) begin
        if (masked[s]) begin
          choice = LANE_W'(s);
        end
      end
      ready      <= LANES'(1) << choice;
      last_ready <= choice;
    end else if (ready == '0) begin
      ready <= LANES'(1);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign result[l].ready                 = ready[l];
    assign lane_push[l]                    = accept[l];
    assign split_valid[l]                  = accept[l] && (result[l].result.kind == RES_SPLIT);
    assign split[l]                        = result[l].result;
    assign lane_valid[l]                   = result[l].valid;
    assign lane_accept[l]                  = ready[l];
    assign lane_entry[l]                   = result[l].result;
    assign lane_query[l]                   = result[l].result.query;
    assign result[l].credit_valid          = credit_valid[l];
    assign result[l].credit_query          = credit_query[l];
    assign result[l].reg_ack               = reg_ack[l];
    assign result[l].head_valid            = head_valid;
    assign result[l].head_chunk            = head_chunk;
    assign result[l].window_answer         = answer_valid[l];
    assign result[l].window_granted        = answer_granted[l];
    assign result[l].window_answer_context = answer_context[l];
    assign result[l].horizon_valid         = horizon_valid;
    assign result[l].horizon_query         = horizon_query;
    assign result[l].horizon_chunk         = horizon_chunk;
    assign request_valid[l]                = result[l].window_request;
    assign request_query[l]                = result[l].window_query;
    assign request_chunk[l]                = result[l].window_chunk;
    assign request_context[l]              = result[l].window_context;
  end

  // ==========================================================================
  // Intake RAM and queue state
  // ==========================================================================
  // Only the kind and epoch of each word stay in flops, for the arbiter's
  // drop decision. A word is written a cycle after the lane sends it, read a
  // cycle after its grant, and never read in the cycle it is written.
  logic                                                            write;
  logic         [     LANE_W-1:0]                                  write_lane;
  result_t                                                         write_entry;
  logic         [WORD_ADDR_W-1:0]                                  write_addr;
  logic         [WORD_ADDR_W-1:0]                                  read_addr;
  result_t                                                         read_entry;

  logic         [    SOURCES-1:0]                                  queue_valid;
  logic         [    SOURCES-1:0]                                  head_pop;
  logic         [    SOURCES-1:0][  INTAKE_CNT_W-1:0]              queue_count;
  logic         [    SOURCES-1:0][       PLACE_W-1:0]              write_place;
  logic         [    SOURCES-1:0][       PLACE_W-1:0]              read_place;
  result_kind_e [    SOURCES-1:0][RESULT_CREDITS-1:0]              word_kind;
  logic         [    SOURCES-1:0][RESULT_CREDITS-1:0][EPOCH_W-1:0] word_epoch;

  // The accepted entry is registered before it is written, which keeps the
  // lane ports off the RAM's address and enable pins.
  // Entries sent against a window credit go to the reorder window from the
  // same register, and registrations go to the order list.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write        <= 1'b0;
      store_valid  <= 1'b0;
      insert_valid <= 1'b0;
    end else begin
      write        <= 1'b0;
      store_valid  <= 1'b0;
      insert_valid <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (accept[l]) begin
          if (lane_entry[l].kind == RES_SPLIT) begin
            insert_valid <= 1'b1;
          end else if (lane_entry[l].window) begin
            store_valid <= 1'b1;
          end else begin
            write <= 1'b1;
          end
        end
      end
    end
  end

  assign store_lane   = write_lane;
  assign store_entry  = write_entry;
  assign insert_entry = write_entry;

  always_ff @(posedge clk) begin
    result_t selected;
    selected = '0;
    for (int l = 0; l < LANES; l++) begin
      if (ready[l]) begin
        write_lane <= LANE_W'(l);
        selected = selected | lane_entry[l];
      end
    end
    write_entry <= selected;
  end

  always_comb begin
    logic [QUEUE_W-1:0] source;
    source     = QUEUE_W'((32'(write_lane) << QID_W) | 32'(write_entry.query));
    write_addr = WORD_ADDR_W'({source, write_place[source]});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      write_place <= '0;
      read_place  <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        logic push;
        push = write && (write_lane == LANE_W'(s / QUERIES)) &&
            (write_entry.query == QID_W'(s % QUERIES));
        queue_count[s] <= queue_count[s] + INTAKE_CNT_W'(push) - INTAKE_CNT_W'(head_pop[s]);
        if (push) begin
          write_place[s] <= (write_place[s] == PLACE_W'(RESULT_CREDITS - 1)) ? '0 :
              write_place[s] + PLACE_W'(1);
        end
        if (head_pop[s]) begin
          read_place[s] <= (read_place[s] == PLACE_W'(RESULT_CREDITS - 1)) ? '0 :
              read_place[s] + PLACE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (write && (write_lane == LANE_W'(s / QUERIES)) &&
          (write_entry.query == QID_W'(s % QUERIES))) begin
        word_kind[s][write_place[s]]  <= write_entry.kind;
        word_epoch[s][write_place[s]] <= write_entry.epoch;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      queue_valid[s] = (queue_count[s] != '0);
    end
  end

  // The drop flag of every queue head is registered. It is worked out from
  // the head that the queue will show in the next cycle, and from the query
  // state of this cycle. A kill that the flag misses by a cycle reaches the
  // packer, which drops the entry there.
  logic [SOURCES-1:0] drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        int                         q;
        logic                       push;
        logic         [PLACE_W-1:0] next_place;
        result_kind_e               kind;
        logic         [EPOCH_W-1:0] word_ep;
        q = s % QUERIES;
        push = write && (write_lane == LANE_W'(s / QUERIES)) &&
            (write_entry.query == QID_W'(s % QUERIES));
        next_place = read_place[s];
        if (head_pop[s]) begin
          next_place = (read_place[s] == PLACE_W'(RESULT_CREDITS - 1)) ? '0 :
              read_place[s] + PLACE_W'(1);
        end
        kind    = word_kind[s][next_place];
        word_ep = word_epoch[s][next_place];
        if (push && (queue_count[s] == INTAKE_CNT_W'(head_pop[s]))) begin
          kind    = write_entry.kind;
          word_ep = write_entry.epoch;
        end
        drop[s] <= !active[q] || stop[q] || (word_ep != epoch[q]) || (kind == RES_COUNT) ||
            ((kind == RES_BLOCK) && !tuple_form[q]) || ((kind == RES_GROUP) && !group_form[q]);
      end
    end
  end

  // ==========================================================================
  // Intake arbiter
  // ==========================================================================
  // The sources are every intake queue and, after them, the window drain of
  // each query. Entries that are dropped need no packer slot. Every entry
  // taken out of a queue returns one credit to its lane. The granted head is
  // read and popped in the cycle after the grant, so that source is not
  // granted again then. A queue of an ordered query waits while the window
  // still holds entries of the query's head chunk.
  logic                pop_valid;
  logic [ SOURCES-1:0] pop_source;
  logic                pop_window;
  logic [   QID_W-1:0] pop_query;
  logic [ QUERIES-1:0] pop_query_hot;
  logic [   LANES-1:0] pop_lane_hot;
  logic                pop_drop;
  logic [     ALL-1:0] request;
  logic [     ALL-1:0] after_last;
  logic [     ALL-1:0] granted;
  logic                grant_valid_any;
  logic [SOURCE_W-1:0] grant;
  logic                grant_drop;

  // A packer slot is charged to its query in the pop cycle, a cycle after the
  // grant, to keep the grant out of the slot counts. At most one charge is
  // pending, so the arbiter grants only while one slot more than it needs is
  // free. The entry stays counted in its intake queue until it is charged.
  logic [ QUERIES-1:0] charge;
  logic [ QUERIES-1:0] slot_free;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      charge[q]    = pop_query_hot[q] && !pop_drop;
      slot_free[q] = (reserved[q] < RESV_W'(SLOT_DEPTH - 1));
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      request[s] = queue_valid[s] && !pop_source[s] &&
          (drop[s] || (slot_free[s%QUERIES] && !head_stored[s%QUERIES]));
    end
    for (int q = 0; q < QUERIES; q++) begin
      request[SOURCES+q] = drain_ready[q] && slot_free[q];
    end
  end

  // Round robin from the source after the last grant, as a one-hot grant
  always_comb begin
    logic [ALL-1:0] masked;
    logic [ALL-1:0] choice;
    logic           seen;
    masked     = request & after_last;
    choice     = (masked != '0) ? masked : request;
    seen       = 1'b0;
    grant      = '0;
    grant_drop = 1'b0;
    for (int s = 0; s < ALL; s++) begin
      granted[s] = choice[s] && !seen;
      seen       = seen || choice[s];
      if (granted[s]) begin
        grant = grant | SOURCE_W'(s);
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      grant_drop = grant_drop || (granted[s] && drop[s]);
    end
    grant_valid_any = (request != '0);
    for (int s = 0; s < SOURCES; s++) begin
      head_pop[s] = pop_source[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last    <= '0;
      pop_valid     <= 1'b0;
      pop_source    <= '0;
      pop_window    <= 1'b0;
      pop_query_hot <= '0;
      pop_lane_hot  <= '0;
      credit_valid  <= '0;
      credit_query  <= '0;
      reserved      <= '0;
    end else begin
      if (grant_valid_any) begin
        logic seen;
        seen = 1'b0;
        for (int s = 0; s < ALL; s++) begin
          after_last[s] <= seen;
          seen = seen || granted[s];
        end
      end
      pop_valid  <= grant_valid_any;
      pop_source <= granted[SOURCES-1:0];
      pop_window <= (granted[ALL-1:SOURCES] != '0);
      for (int q = 0; q < QUERIES; q++) begin
        logic hit;
        hit = granted[SOURCES+q];
        for (int l = 0; l < LANES; l++) begin
          hit = hit || granted[l*QUERIES+q];
        end
        pop_query_hot[q] <= hit;
      end
      for (int l = 0; l < LANES; l++) begin
        pop_lane_hot[l] <= (granted[l*QUERIES+:QUERIES] != '0);
      end
      for (int l = 0; l < LANES; l++) begin
        credit_valid[l] <= pop_lane_hot[l];
        credit_query[l] <= pop_query;
      end
      for (int q = 0; q < QUERIES; q++) begin
        reserved[q] <= reserved[q] + RESV_W'(charge[q]) - RESV_W'(slot_pop[q]);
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

  // The read address is formed with the grant, from the granted queue's
  // read place, which does not move before its pop.
  always_ff @(posedge clk) begin
    logic [WORD_ADDR_W-1:0] addr;
    addr = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (granted[s]) begin
        addr = addr | WORD_ADDR_W'({QUEUE_W'(s), read_place[s]});
      end
    end
    read_addr <= addr;
  end

  tg_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH($bits(result_t))
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(write_addr),
      .wdata(write_entry),
      .re   (pop_valid && !pop_window),
      .raddr(read_addr),
      .rdata(read_entry)
  );

  always_ff @(posedge clk) begin
    pop_query <= QID_W'(grant);
    pop_drop  <= grant_drop;
  end

  assign drain_pop   = pop_valid && pop_window;
  assign drain_query = pop_query;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid  <= 1'b0;
      entry_valid <= 1'b0;
    end else begin
      take_valid  <= pop_valid && !pop_drop;
      entry_valid <= take_valid;
    end
  end

  logic take_window;

  always_ff @(posedge clk) begin
    take_query  <= pop_query;
    take_window <= pop_window;
  end

  assign take = take_window ? drain_entry : read_entry;

  // Entries leave the intake here in commit order, and a head chunk's finish
  // moves the order list on.
  assign commit_valid = take_valid;
  assign commit_query = take_query;
  assign commit_entry = take;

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
    entry.kind = rank_entry.kind;
    entry.chunk = rank_entry.chunk;
    entry.group_valid = rank_entry.group_valid;
    entry.group = rank_entry.group;
    entry.prefix = rank_entry.prefix;
    entry.tuples = rank_tuples;
    entry.words = WORD_W'(rank_tuples) * WORD_W'(rank_nvars);
    entry.count = rank_entry.count;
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
