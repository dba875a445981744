// ============================================================================
// tg_cache_bank_chk.sv : Bank table invariants, bound to tg_cache_bank
// ============================================================================

module tg_cache_bank_chk
  import tg_pkg::*;
#(
    parameter  int SETS           = 64,
    parameter  int RSP_DEPTH      = 4,
    localparam int SET_W          = $clog2(SETS),
    localparam int LOCAL_W        = LINE_ADDR_W - BANK_W,
    localparam int TAG_W          = LOCAL_W - SET_W,
    localparam int WAITER_COUNT_W = $clog2(MSHR_WAITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Installs and valid bits
    input logic                                  install,
    input logic [   LOCAL_W-1:0]                 fr_line,
    input logic [     WAY_W-1:0]                 victim,
    input logic [CACHE_WAYS-1:0]                 victim_way,
    input logic [      SETS-1:0][CACHE_WAYS-1:0] valid_bits,
    input logic [CACHE_WAYS-1:0][     TAG_W-1:0] tag_wdata,
    input logic                                  reset_clear,
    input logic                                  s0_take,

    // Fill register
    input logic              fill_ready,
    input logic              fill_valid,
    input logic [MSHR_W-1:0] fill_mshr,
    input logic              fill_read,
    input logic              fill_write,

    // Response queue, output slots and credits
    input logic                           push,
    input logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count,
    input logic                           rsp_valid,
    input logic                           rsp_spare,
    input logic                           rsp_ready,
    input logic [  LANE_W+LANE_TAG_W-1:0] rsp_head,
    input logic [                    2:0] in_flight,
    input logic [$clog2(RSP_DEPTH+2)-1:0] credits_used,

    // MSHR table
    input logic [CACHE_MSHRS-1:0][               1:0] mshr_state,
    input logic [CACHE_MSHRS-1:0][WAITER_COUNT_W-1:0] mshr_count,
    input logic [CACHE_MSHRS-1:0][       LOCAL_W-1:0] mshr_line,

    // Waiters taken into the table and answered by replays
    input logic                  wait_take,
    input logic [    LANE_W-1:0] wait_lane,
    input logic [LANE_TAG_W-1:0] wait_tag,
    input logic                  answer,
    input logic [    LANE_W-1:0] answer_lane,
    input logic [LANE_TAG_W-1:0] answer_tag
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  localparam logic [1:0] M_FREE = 2'd0;
  localparam logic [1:0] M_PENDING = 2'd1;

  // ==========================================================================
  // Shadow tags, so that a second install of one line is caught
  // ==========================================================================
  logic [SETS-1:0][CACHE_WAYS-1:0][TAG_W-1:0] shadow;
  logic                                       duplicate;
  logic                                       stale;

  always_comb begin
    duplicate = 1'b0;
    stale     = 1'b0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (WAY_W'(w) != victim && valid_bits[fr_line[SET_W-1:0]][w]
          && shadow[fr_line[SET_W-1:0]][w] == fr_line[LOCAL_W-1:SET_W]) begin
        duplicate = 1'b1;
      end
      if (WAY_W'(w) != victim && valid_bits[fr_line[SET_W-1:0]][w]
          && tag_wdata[w] != shadow[fr_line[SET_W-1:0]][w]) begin
        stale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      shadow[fr_line[SET_W-1:0]][victim] <= fr_line[LOCAL_W-1:SET_W];
    end
  end

  a_one_way_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> !duplicate)
  else $error("%m: line %h installed while another way of the set holds it", fr_line);

  a_tag_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> !stale)
  else $error("%m: install of line %h rewrites another valid way's tag", fr_line);

  // ==========================================================================
  // Victim copies
  // ==========================================================================
  // The bank keeps the victim once per use, and sets the lowest invalid way's
  // valid bit without reading the victim, so both must name the same way.
  logic [CACHE_WAYS-1:0] set_valid;
  logic [CACHE_WAYS-1:0] victim_bit;

  assign set_valid  = valid_bits[fr_line[SET_W-1:0]];
  assign victim_bit = CACHE_WAYS'(1) << victim;

  a_victim_way :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> victim_way == victim_bit)
  else $error("%m: one-hot victim %b against victim %0d", victim_way, victim);

  a_victim_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      install |-> (set_valid | (set_valid + 1'b1)) == (set_valid | victim_bit))
  else $error("%m: victim %0d is not the lowest invalid way of %b", victim, set_valid);

  // The valid bits are still being cleared in the first cycle after reset
  a_reset_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) reset_clear |-> !s0_take)
  else $error("%m: an operation reached S0 while the valid bits were cleared after reset");

  // ==========================================================================
  // Response queue and fills
  // ==========================================================================
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> rsp_count < RSP_DEPTH)
  else $error("%m: response pushed into a full queue");

  // The output slots hold the head until the crossbar takes it
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_head
  ))
  else $error("%m: response head changed before the crossbar took it");

  // The credit register and the take register count every lookup and replay
  // from S1 to the output
  a_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits_used) == 32'(rsp_count) + 32'(rsp_valid) + 32'(rsp_spare) + 32'(in_flight))
  else
    $error(
        "%m: credit count %0d against %0d held",
        credits_used,
        32'(rsp_count) + 32'(rsp_valid) + 32'(rsp_spare) + 32'(in_flight)
    );

  a_fill_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_ready)
  else $error("%m: fill offered while the fill register is busy");

  a_fill_read_write :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
      fill_read |=> fill_write)
  else $error("%m: fill tag read not followed by its write");

  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> mshr_state[fill_mshr] == M_PENDING)
  else $error("%m: fill for MSHR %0d that is not pending", fill_mshr);

  // ==========================================================================
  // MSHR table
  // ==========================================================================
  logic count_bad;
  logic line_twice;

  always_comb begin
    count_bad  = 1'b0;
    line_twice = 1'b0;
    for (int m = 0; m < CACHE_MSHRS; m++) begin
      if (mshr_state[m] == M_FREE) begin
        count_bad |= mshr_count[m] != '0;
      end else begin
        count_bad |= mshr_count[m] == '0 || mshr_count[m] > WAITER_COUNT_W'(MSHR_WAITERS);
      end
      for (int n = m + 1; n < CACHE_MSHRS; n++) begin
        line_twice |= mshr_state[m] == M_PENDING && mshr_state[n] == M_PENDING
            && mshr_line[m] == mshr_line[n];
      end
    end
  end

  a_waiter_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad)
  else $error("%m: MSHR waiter count out of bounds");

  a_one_pending_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("%m: two pending MSHRs hold one line");

  // ==========================================================================
  // Waiters
  // ==========================================================================
  // A lane tag waits in the table at most once, and each wait ends in
  // exactly one replay of that tag.
  logic [LANES-1:0][(1<<LANE_TAG_W)-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (answer) begin
        waiting[answer_lane][answer_tag] <= 1'b0;
      end
      if (wait_take) begin
        waiting[wait_lane][wait_tag] <= 1'b1;
      end
    end
  end

  a_wait_once :
  assert property (@(posedge clk) disable iff (!rst_n) wait_take |-> !waiting[wait_lane][wait_tag])
  else $error("%m: lane %0d tag %0d waits twice", wait_lane, wait_tag);

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> waiting[answer_lane][answer_tag])
  else $error("%m: replay of lane %0d tag %0d, which does not wait", answer_lane, answer_tag);

endmodule
