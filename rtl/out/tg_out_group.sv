// ============================================================================
// tg_out_group.sv : Split registration, group slots and the LIMIT cut
// ============================================================================

module tg_out_group
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0]              active,
    input logic [QUERIES-1:0][EPOCH_W-1:0] epoch,
    input logic [QUERIES-1:0]              start,
    input logic [QUERIES-1:0]              killed,
    input logic [QUERIES-1:0]              tuple_form,
    input logic [QUERIES-1:0][        2:0] nvars,
    input logic [QUERIES-1:0][COUNT_W-1:0] limit,

    // Registrations
    input  logic    [LANES-1:0] split_valid,
    input  result_t [LANES-1:0] split,
    output logic    [LANES-1:0] reg_ack,

    // Entries from the intake, on to the packer slots
    input  logic             in_valid,
    input  logic [QID_W-1:0] in_query,
    input  slot_t            in,
    output logic             out_valid,
    output logic [QID_W-1:0] out_query,
    output slot_t            out,

    // Slot returns and LIMIT
    output logic                              group_free_valid,
    output group_free_t                       group_free,
    output logic        [QUERIES-1:0]         limit_hit,
    output logic        [QUERIES-1:0][GROUP_SLOTS-1:0] group_busy,

    // Error port, shared with the write unit's events
    input  logic                              write_err_valid,
    input  err_event_t                        write_err_ev,
    output logic                              err_valid,
    output err_event_t                        err_ev
);

  localparam int HITS_W = $clog2(LANES + 1);
  localparam int NEAR_W = $clog2(2 * BLOCK_IDS + 1);
  localparam int LIMBS = 4;
  localparam int LIMB_W = COUNT_W / LIMBS;
  localparam int STAGES = LIMBS;

  // ==========================================================================
  // Registration inputs
  // ==========================================================================
  // A registration is checked against its query as it is taken, counted per
  // slot a cycle later, and added to its slot in the cycle of its
  // acknowledge. A killed or stale one is acknowledged with nothing counted.
  logic [LANES-1:0]                    reg_valid;
  logic [LANES-1:0]                    reg_live;
  logic [LANES-1:0][QID_W-1:0]         reg_query;
  logic [LANES-1:0][GROUP_W-1:0]       reg_group;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][HITS_W-1:0] hits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_valid <= '0;
      reg_live  <= '0;
      reg_ack   <= '0;
    end else begin
      reg_valid <= split_valid;
      reg_ack   <= reg_valid;
      for (int l = 0; l < LANES; l++) begin
        reg_live[l] <= split_valid[l] && split[l].group_valid && active[split[l].query] &&
            !killed[split[l].query] && (split[l].epoch == epoch[split[l].query]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      reg_query[l] <= split[l].query;
      reg_group[l] <= split[l].group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        for (int g = 0; g < GROUP_SLOTS; g++) begin
          logic [HITS_W-1:0] count;
          count = '0;
          for (int l = 0; l < LANES; l++) begin
            count = count + HITS_W'(reg_live[l] && (reg_query[l] == QID_W'(q)) &&
                (reg_group[l] == GROUP_W'(g)));
          end
          hits[q][g] <= count;
        end
      end
    end
  end

  // The lane answers a registration by the kill it reads with reg_ack, a
  // cycle after the acknowledge, and refuses at a kill, after which the
  // dispatcher returns the slot. The count is therefore taken a cycle later
  // still, and dropped at a kill, so no refused split makes its slot busy.
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][HITS_W-1:0] hits_late;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][HITS_W-1:0] joins;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hits_late <= '0;
    end else begin
      hits_late <= hits;
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      joins[q] = killed[q] ? '0 : hits_late[q];
    end
  end

  // ==========================================================================
  // Group slots
  // ==========================================================================
  // A slot counts its sharers: two at its first registration (donor and
  // recipient), one more at each later one, one less at each shared report.
  // Every slot works out its own count after a report, so the report's slot
  // select comes after the arithmetic. A slot's sum is added in 16-bit
  // limbs, one limb a cycle from the lowest, and the finished sum is read for
  // the record and cleared in the cycle after the top limb.
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][SHARER_W-1:0]           sharers;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][SHARER_W-1:0]           joined;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0]                         slot_last;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][LIMBS-1:0][LIMB_W-1:0]  sum;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][LIMBS-1:0]              carry;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0]                         take_now;
  logic [LIMBS-1:1][QUERIES-1:0][GROUP_SLOTS-1:0]              limb_take;
  logic [LIMBS-1:0][QUERIES-1:0][GROUP_SLOTS-1:0]              last_take;
  logic [LIMBS-1:1][COUNT_W-1:0]                               limb_count;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0]                         release_hot;
  logic                                                        shared;
  logic                                                        own;
  logic                                                        last;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int g = 0; g < GROUP_SLOTS; g++) begin
        joined[q][g] = sharers[q][g] + SHARER_W'(joins[q][g]) +
            SHARER_W'(!group_busy[q][g] && (joins[q][g] != '0));
        slot_last[q][g] = (joined[q][g] == SHARER_W'(1));
      end
    end
    shared = in_valid && (in.kind == RES_GROUP) && in.group_valid && !killed[in_query];
    own    = in_valid && (in.kind == RES_GROUP) && !in.group_valid;
    last   = shared && slot_last[in_query][in.group];
  end

  // Limb k of a report is added k cycles after the report
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int g = 0; g < GROUP_SLOTS; g++) begin
        take_now[q][g] = shared && (in_query == QID_W'(q)) && (in.group == GROUP_W'(g));
      end
    end
  end

  always_ff @(posedge clk) begin
    limb_count[1] <= in.count;
    for (int k = 2; k < LIMBS; k++) begin
      limb_count[k] <= limb_count[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_busy <= '0;
      sharers    <= '0;
      sum        <= '0;
      carry      <= '0;
      last_take  <= '0;
      for (int k = 1; k < LIMBS; k++) begin
        limb_take[k] <= '0;
      end
    end else begin
      limb_take[1] <= take_now;
      for (int k = 2; k < LIMBS; k++) begin
        limb_take[k] <= limb_take[k-1];
      end
      last_take <= {last_take[LIMBS-2:0], take_now & slot_last};
      for (int q = 0; q < QUERIES; q++) begin
        for (int g = 0; g < GROUP_SLOTS; g++) begin
          if (start[q] || release_hot[q][g] || (take_now[q][g] && slot_last[q][g])) begin
            group_busy[q][g] <= 1'b0;
            sharers[q][g]    <= '0;
          end else if (take_now[q][g]) begin
            group_busy[q][g] <= 1'b1;
            sharers[q][g]    <= joined[q][g] - SHARER_W'(1);
          end else if (joins[q][g] != '0) begin
            group_busy[q][g] <= 1'b1;
            sharers[q][g]    <= joined[q][g];
          end
          for (int k = 0; k < LIMBS; k++) begin
            logic [LIMB_W-1:0] addend;
            if (k == 0) begin
              addend = take_now[q][g] ? in.count[LIMB_W-1:0] : '0;
            end else begin
              addend = limb_take[(k>0)?k:1][q][g] ? limb_count[(k>0)?k:1][k*LIMB_W+:LIMB_W] : '0;
            end
            if (start[q] || last_take[LIMBS-1][q][g]) begin
              sum[q][g][k]   <= '0;
              carry[q][g][k] <= 1'b0;
            end else begin
              {carry[q][g][k], sum[q][g][k]} <= {1'b0, sum[q][g][k]} + {1'b0, addend} +
                  (LIMB_W + 1)'((k > 0) && carry[q][g][(k>0)?k-1:0]);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Slot returns
  // ==========================================================================
  // A slot is returned once its record has been read. The slots still held
  // by a killed query are returned one a cycle in the gaps between those,
  // and a report that reaches a killed query is not counted, so no slot is
  // returned twice.
  localparam int HELD = QUERIES * GROUP_SLOTS;

  logic [STAGES-1:0]              free_stage;
  logic [STAGES-1:0][QID_W-1:0]   free_query;
  logic [STAGES-1:0][GROUP_W-1:0] free_group;
  logic [  HELD-1:0]              held;
  logic [  HELD-1:0]              held_first;
  logic [$clog2(HELD)-1:0]        held_index;
  logic                           held_found;
  logic                           release_now;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      held[q*GROUP_SLOTS+:GROUP_SLOTS] = killed[q] ? group_busy[q] : '0;
    end
  end

  tg_first_set #(
      .WIDTH(HELD)
  ) u_held (
      .set  (held),
      .found(held_found),
      .hot  (held_first),
      .index(held_index)
  );

  assign release_now = held_found && !free_stage[STAGES-1];
  assign release_hot = release_now ? held_first : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_stage       <= '0;
      group_free_valid <= 1'b0;
    end else begin
      free_stage       <= {free_stage[STAGES-2:0], last};
      group_free_valid <= free_stage[STAGES-1] || release_now;
    end
  end

  always_ff @(posedge clk) begin
    free_query <= {free_query[STAGES-2:0], in_query};
    free_group <= {free_group[STAGES-2:0], in.group};
    if (free_stage[STAGES-1]) begin
      group_free.query <= free_query[STAGES-1];
      group_free.group <= free_group[STAGES-1];
    end else begin
      group_free.query <= held_index[GROUP_W+:QID_W];
      group_free.group <= held_index[GROUP_W-1:0];
    end
  end

  // ==========================================================================
  // LIMIT
  // ==========================================================================
  // Tuples left before the limit, in two 32-bit halves. The borrow of the
  // low half reaches the high half a cycle later, so the count is the high
  // half less that borrow, then the low half. The flag that fewer than
  // 2^NEAR_W are left is taken from the count a cycle late. The count only
  // falls, and by at most one block a cycle, so the flag is already set when
  // the count can reach the end of a block.
  logic [QUERIES-1:0]       limit_raise;
  logic [QUERIES-1:0]       limit_on;
  logic [QUERIES-1:0][31:0] left_low;
  logic [QUERIES-1:0][31:0] left_high;
  logic [QUERIES-1:0]       borrow;
  logic [QUERIES-1:0]       near;
  logic                     limited;
  logic                     cut;
  logic                     over;

  always_comb begin
    limited = in_valid && (in.kind == RES_BLOCK) && tuple_form[in_query] && limit_on[in_query];
    over    = limited && limit_hit[in_query];
    cut     = limited && !limit_hit[in_query] && near[in_query] &&
        (left_low[in_query][NEAR_W-1:0] <= NEAR_W'(in.tuples));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_on    <= '0;
      left_low    <= '0;
      left_high   <= '0;
      borrow      <= '0;
      near        <= '0;
      limit_hit   <= '0;
      limit_raise <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        limit_raise[q] <= 1'b0;
        if (start[q]) begin
          limit_on[q]  <= (limit[q] != '0);
          left_low[q]  <= limit[q][31:0];
          left_high[q] <= limit[q][63:32];
          borrow[q]    <= 1'b0;
          near[q]      <= (limit[q][COUNT_W-1:NEAR_W] == '0);
          limit_hit[q] <= 1'b0;
        end else begin
          near[q]      <= (left_high[q] == 32'(borrow[q])) && (left_low[q][31:NEAR_W] == '0);
          left_high[q] <= left_high[q] - 32'(borrow[q]);
          borrow[q]    <= 1'b0;
          if (in_query == QID_W'(q)) begin
            if (cut) begin
              limit_hit[q]   <= 1'b1;
              limit_raise[q] <= 1'b1;
            end else if (limited && !over) begin
              {borrow[q], left_low[q]} <= {1'b0, left_low[q]} - 33'(in.tuples);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // LIMIT events
  // ==========================================================================
  // A LIMIT event waits while a write error event takes the port
  logic [QUERIES-1:0] limit_wait;
  logic               limit_ev_valid;
  logic [  QID_W-1:0] limit_ev_query;
  logic               limit_sent;

  assign limit_sent = limit_ev_valid && !write_err_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_wait     <= '0;
      limit_ev_valid <= 1'b0;
      limit_ev_query <= '0;
    end else begin
      logic [QUERIES-1:0] waiting;
      waiting = (limit_wait | limit_raise) & ~start;
      if (!limit_ev_valid || limit_sent) begin
        logic found;
        found          = 1'b0;
        limit_ev_valid <= 1'b0;
        for (int q = 0; q < QUERIES; q++) begin
          if (waiting[q] && !found) begin
            found          = 1'b1;
            waiting[q]     = 1'b0;
            limit_ev_valid <= 1'b1;
            limit_ev_query <= QID_W'(q);
          end
        end
      end
      limit_wait <= waiting;
    end
  end

  always_comb begin
    err_valid = write_err_valid || limit_ev_valid;
    err_ev    = write_err_ev;
    if (!write_err_valid) begin
      err_ev.query = limit_ev_query;
      err_ev.code  = ST_LIMIT;
      err_ev.addr  = '0;
    end
  end

  // ==========================================================================
  // Entry out
  // ==========================================================================
  // Entries that write nothing go on as count entries, which the packer drops,
  // so the packer slot reservation made at the arbiter is returned as usual.
  // A shared key's record takes its total from the slot STAGES cycles on,
  // once every limb of the last report is in.
  logic             stage_valid [STAGES];
  logic [QID_W-1:0] stage_query [STAGES];
  slot_t            stage_entry [STAGES];
  logic             stage_shared[STAGES];
  logic             stage_own   [STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) begin
        stage_valid[k] <= 1'b0;
      end
      out_valid <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
      for (int k = 1; k < STAGES; k++) begin
        stage_valid[k] <= stage_valid[k-1];
      end
      out_valid <= stage_valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    slot_t entry;
    entry = in;
    if (over || (shared && !last)) begin
      entry.kind = RES_COUNT;
    end else if (cut) begin
      entry.tuples = TUPLE_W'(left_low[in_query][NEAR_W-1:0]);
      entry.words  = WORD_W'(left_low[in_query][NEAR_W-1:0]) * WORD_W'(nvars[in_query]);
    end
    stage_query[0]  <= in_query;
    stage_entry[0]  <= entry;
    stage_shared[0] <= last;
    stage_own[0]    <= own;
    for (int k = 1; k < STAGES; k++) begin
      stage_query[k]  <= stage_query[k-1];
      stage_entry[k]  <= stage_entry[k-1];
      stage_shared[k] <= stage_shared[k-1];
      stage_own[k]    <= stage_own[k-1];
    end
  end

  always_ff @(posedge clk) begin
    slot_t              entry;
    logic [COUNT_W-1:0] total;
    entry = stage_entry[STAGES-1];
    total = stage_own[STAGES-1] ? stage_entry[STAGES-1].count :
        sum[stage_query[STAGES-1]][stage_entry[STAGES-1].group];
    if (stage_shared[STAGES-1] || stage_own[STAGES-1]) begin
      if (total == '0) begin
        entry.kind = RES_COUNT;
      end else begin
        entry.kind      = RES_BLOCK;
        entry.prefix    = '0;
        entry.prefix[0] = stage_entry[STAGES-1].prefix[0];
        entry.prefix[2] = total[31:0];
        entry.keys      = '0;
        entry.keys[0]   = total[63:32];
        entry.tuples    = TUPLE_W'(1);
        entry.words     = WORD_W'(RECORD_WORDS);
      end
    end
    out_query <= stage_query[STAGES-1];
    out       <= entry;
  end

endmodule
