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
    output logic        [QUERIES-1:0]         limit_raise,
    output logic        [QUERIES-1:0][GROUP_SLOTS-1:0] group_busy
);

  localparam int HITS_W = $clog2(LANES + 1);

  // ==========================================================================
  // Registration inputs
  // ==========================================================================
  // A registration is taken a cycle after the lane sends it and acknowledged
  // in the cycle it is counted. A killed or stale one is acknowledged alone.
  logic    [LANES-1:0] reg_valid;
  result_t [LANES-1:0] reg_entry;
  logic    [LANES-1:0] reg_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_valid <= '0;
      reg_ack   <= '0;
    end else begin
      reg_valid <= split_valid;
      reg_ack   <= reg_valid;
    end
  end

  always_ff @(posedge clk) begin
    reg_entry <= split;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      reg_live[l] = reg_valid[l] && reg_entry[l].group_valid && active[reg_entry[l].query] &&
          !killed[reg_entry[l].query] && (reg_entry[l].epoch == epoch[reg_entry[l].query]);
    end
  end

  // ==========================================================================
  // Group slots
  // ==========================================================================
  // A slot counts its sharers: two at its first registration (donor and
  // recipient), one more at each later one, one less at each shared report.
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][ SHARER_W-1:0] sharers;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][  COUNT_W-1:0] sum;
  logic [QUERIES-1:0][GROUP_SLOTS-1:0][   HITS_W-1:0] hits;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int g = 0; g < GROUP_SLOTS; g++) begin
        hits[q][g] = '0;
        for (int l = 0; l < LANES; l++) begin
          hits[q][g] = hits[q][g] + HITS_W'(reg_live[l] &&
              (reg_entry[l].query == QID_W'(q)) && (reg_entry[l].group == GROUP_W'(g)));
        end
      end
    end
  end

  // Shared report of the entry
  logic                  shared;
  logic                  own;
  logic [  COUNT_W-1:0]  sel_sum;
  logic [ SHARER_W-1:0]  sel_left;
  logic                  last;
  logic [  COUNT_W-1:0]  total;

  always_comb begin
    logic [SHARER_W-1:0] sel_sharers;
    logic [  HITS_W-1:0] sel_hits;
    logic                sel_busy;
    shared      = in_valid && (in.kind == RES_GROUP) && in.group_valid;
    own         = in_valid && (in.kind == RES_GROUP) && !in.group_valid;
    sel_sharers = sharers[in_query][in.group];
    sel_hits    = hits[in_query][in.group];
    sel_busy    = group_busy[in_query][in.group];
    sel_sum     = sum[in_query][in.group];
    sel_left    = sel_sharers + SHARER_W'(sel_hits) + SHARER_W'(!sel_busy && (sel_hits != '0))
                  - SHARER_W'(1);
    last        = shared && (sel_left == '0);
    total       = shared ? sel_sum + in.count : in.count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_busy <= '0;
      sharers    <= '0;
      sum        <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        for (int g = 0; g < GROUP_SLOTS; g++) begin
          logic take;
          take = shared && (in_query == QID_W'(q)) && (in.group == GROUP_W'(g));
          if (start[q]) begin
            group_busy[q][g] <= 1'b0;
            sharers[q][g]    <= '0;
            sum[q][g]        <= '0;
          end else if (take && last) begin
            group_busy[q][g] <= 1'b0;
            sharers[q][g]    <= '0;
            sum[q][g]        <= '0;
          end else if (take) begin
            group_busy[q][g] <= 1'b1;
            sharers[q][g]    <= sel_left;
            sum[q][g]        <= total;
          end else if (hits[q][g] != '0) begin
            group_busy[q][g] <= 1'b1;
            sharers[q][g]    <= sharers[q][g] + SHARER_W'(hits[q][g]) +
                SHARER_W'(!group_busy[q][g]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_free_valid <= 1'b0;
    end else begin
      group_free_valid <= last;
    end
  end

  always_ff @(posedge clk) begin
    group_free.query <= in_query;
    group_free.group <= in.group;
  end

  // ==========================================================================
  // LIMIT
  // ==========================================================================
  // Tuples left before the limit, with a flag for a count below one block
  logic [QUERIES-1:0]              limit_on;
  logic [QUERIES-1:0][COUNT_W-1:0] left;
  logic [QUERIES-1:0]              left_small;
  logic                            limited;
  logic                            cut;
  logic                            over;

  always_comb begin
    limited = in_valid && (in.kind == RES_BLOCK) && tuple_form[in_query] && limit_on[in_query];
    over    = limited && limit_hit[in_query];
    cut     = limited && !limit_hit[in_query] && left_small[in_query] &&
        (left[in_query][TUPLE_W-1:0] <= in.tuples);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_on    <= '0;
      left        <= '0;
      left_small  <= '0;
      limit_hit   <= '0;
      limit_raise <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [COUNT_W-1:0] next;
        next           = left[q] - COUNT_W'(in.tuples);
        limit_raise[q] <= 1'b0;
        if (start[q]) begin
          limit_on[q]   <= (limit[q] != '0);
          left[q]       <= limit[q];
          left_small[q] <= (limit[q][COUNT_W-1:TUPLE_W] == '0);
          limit_hit[q]  <= 1'b0;
        end else if (in_query == QID_W'(q)) begin
          if (cut) begin
            limit_hit[q]   <= 1'b1;
            limit_raise[q] <= 1'b1;
          end else if (limited && !over) begin
            left[q]       <= next;
            left_small[q] <= (next[COUNT_W-1:TUPLE_W] == '0);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Entry out
  // ==========================================================================
  // Entries that write nothing go on as count entries, which the packer drops,
  // so the packer slot reservation made at the arbiter is returned as usual.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_t entry;
    entry = in;
    if (over) begin
      entry.kind = RES_COUNT;
    end else if (cut) begin
      entry.tuples = left[in_query][TUPLE_W-1:0];
      entry.words  = WORD_W'(left[in_query][TUPLE_W-1:0]) * WORD_W'(nvars[in_query]);
    end else if (shared || own) begin
      if ((shared && !last) || (total == '0)) begin
        entry.kind = RES_COUNT;
      end else begin
        entry.kind      = RES_BLOCK;
        entry.prefix    = '0;
        entry.prefix[0] = in.prefix[0];
        entry.prefix[2] = total[31:0];
        entry.keys      = '0;
        entry.keys[0]   = total[63:32];
        entry.tuples    = TUPLE_W'(1);
        entry.words     = WORD_W'(RECORD_WORDS);
      end
    end
    out_query <= in_query;
    out       <= entry;
  end

endmodule
