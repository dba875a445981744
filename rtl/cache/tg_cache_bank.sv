// ============================================================================
// tg_cache_bank.sv : One adjacency cache bank pipeline
// ============================================================================

module tg_cache_bank
  import tg_pkg::*;
#(
    parameter  int SETS      = CACHE_SETS,
    parameter  int RSP_DEPTH = 4,
    localparam int SET_W     = $clog2(SETS),
    localparam int LOCAL_W   = LINE_ADDR_W - BANK_W,
    localparam int TAG_W     = LOCAL_W - SET_W,
    localparam int WORD_W    = CACHE_WAYS * TAG_W
) (
    input logic clk,
    input logic rst_n,

    // Lookups from the lane crossbar
    output logic                  lookup_ready,
    input  logic                  lookup_valid,
    input  logic [    LANE_W-1:0] lookup_lane,
    input  logic [LANE_TAG_W-1:0] lookup_tag,
    input  logic [     QID_W-1:0] lookup_query,
    input  logic [   LOCAL_W-1:0] lookup_line,

    // Fills, taken while fill_ready is high
    output logic              fill_ready,
    input  logic              fill_valid,
    input  logic [MSHR_W-1:0] fill_mshr,
    input  logic              fill_err,
    input  logic [LINE_W-1:0] fill_data,

    // Misses to the channel allocator
    output logic               mem_valid,
    input  logic               mem_ready,
    output logic [LOCAL_W-1:0] mem_line,
    output logic [  QID_W-1:0] mem_query,
    output logic [ MSHR_W-1:0] mem_mshr,

    // Responses to the lane crossbar
    output logic                  rsp_valid,
    input  logic                  rsp_ready,
    output logic [    LANE_W-1:0] rsp_lane,
    output logic [LANE_TAG_W-1:0] rsp_tag,
    output rsp_e                  rsp_status,
    output logic [    LINE_W-1:0] rsp_data,

    // Invalidate
    input  logic invalidate,
    output logic idle
);

  localparam int PLRU_W = CACHE_WAYS - 1;
  localparam int SLICE_W = 64;
  localparam int DATA_SLICES = LINE_W / SLICE_W;
  localparam int CLEAR_SETS = 4;
  localparam int CLEAR_GROUPS = (SETS + CLEAR_SETS - 1) / CLEAR_SETS;
  localparam int TOUCH_GROUPS = (SETS >= 4) ? 4 : SETS;
  localparam int TOUCH_SETS = SETS / TOUCH_GROUPS;
  localparam int TOUCH_W = $clog2(TOUCH_GROUPS);
  localparam int WAY_COPIES = CLEAR_GROUPS;
  localparam int CREDIT_W = $clog2(RSP_DEPTH + 2);
  localparam int RSP_W = LANE_W + LANE_TAG_W + $bits(rsp_e) + LINE_W;

  if (SETS < 2 || (1 << SET_W) != SETS) begin : g_sets_check
    $error("tg_cache_bank: SETS must be a power of two of at least 2");
  end

  // ==========================================================================
  // Tree pseudo-LRU
  // ==========================================================================
  // Each node is read through an AND-OR select, because a computed index
  // would reach past the tree in the last level.
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] tree);
    int   node;
    logic bit_now;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      bit_now = 1'b0;
      for (int n = 0; n < PLRU_W; n++) begin
        bit_now |= (n == node) && tree[n];
      end
      plru_victim[WAY_W-1-level] = bit_now;
      node = 2 * node + 1 + int'(bit_now);
    end
  endfunction

  // Point every node on the way's path away from it
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] tree, logic [WAY_W-1:0] way);
    int node;
    node = 0;
    plru_touch = tree;
    for (int level = 0; level < WAY_W; level++) begin
      plru_touch[node] = !way[WAY_W-1-level];
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
  endfunction

  // Group of a set for the copies of the way registers
  function automatic logic [TOUCH_W-1:0] touch_group(logic [SET_W-1:0] set);
    touch_group = TOUCH_W'(set >> $clog2(TOUCH_SETS));
  endfunction

  // Nodes on the way's path
  function automatic logic [PLRU_W-1:0] plru_path(logic [WAY_W-1:0] way);
    int node;
    node = 0;
    plru_path = '0;
    for (int level = 0; level < WAY_W; level++) begin
      plru_path[node] = 1'b1;
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  logic [               SETS-1:0][CACHE_WAYS-1:0] valid_bits;
  logic [               SETS-1:0][    PLRU_W-1:0] plru;

  // Fill register
  logic                                           fr_valid;
  logic                                           fr_write;
  logic [             MSHR_W-1:0]                 fr_mshr;
  logic                                           fr_err;
  logic [            LOCAL_W-1:0]                 fr_line;
  logic [             LINE_W-1:0]                 fr_data;

  // S1
  logic                                           s1_valid;
  logic                                           s1_fill;
  logic [             LANE_W-1:0]                 s1_lane;
  logic [         LANE_TAG_W-1:0]                 s1_tag;
  logic [              QID_W-1:0]                 s1_query;
  logic [            LOCAL_W-1:0]                 s1_line;
  logic                                           s1_err;
  logic [             MSHR_W-1:0]                 s1_mshr;
  logic [              WAY_W-1:0]                 s1_way;
  (* keep *)
  logic [         CACHE_WAYS-1:0][     SET_W-1:0] s1_set;
  logic [             LINE_W-1:0]                 s1_data;

  // S2
  logic                                           s2_valid;
  logic                                           s2_fill;
  logic [             LANE_W-1:0]                 s2_lane;
  logic [         LANE_TAG_W-1:0]                 s2_tag;
  logic [              QID_W-1:0]                 s2_query;
  logic [            LOCAL_W-1:0]                 s2_line;
  logic                                           s2_err;
  logic [             MSHR_W-1:0]                 s2_mshr;
  logic [              WAY_W-1:0]                 s2_way;
  // Hit way per group of CLEAR_SETS sets, loaded only for its own group
  (* keep *)
  logic [         WAY_COPIES-1:0][     WAY_W-1:0] s2_touch_way;
  logic                                           s2_hit;
  logic [        CACHE_MSHRS-1:0]                 s2_match;
  logic                                           s2_same;
  logic [             LINE_W-1:0]                 s2_data;

  // S3
  logic                                           s3_valid;
  logic                                           s3_respond;
  rsp_e                                           s3_status;
  logic [             LANE_W-1:0]                 s3_lane;
  logic [         LANE_TAG_W-1:0]                 s3_tag;

  // MSHR connections
  logic [        CACHE_MSHRS-1:0]                 compare_match;
  logic [            LOCAL_W-1:0]                 fill_line;
  logic                                           miss_retry;
  logic                                           replay_valid;
  logic                                           replay_take;
  logic [             LANE_W-1:0]                 replay_lane;
  logic [         LANE_TAG_W-1:0]                 replay_tag;
  logic [            LOCAL_W-1:0]                 replay_line;
  logic [              QID_W-1:0]                 replay_query;
  logic                                           replay_err;
  logic                                           mshr_busy;

  // RAM and queue connections
  logic [         CACHE_WAYS-1:0][     TAG_W-1:0] tag_rdata;
  logic [         CACHE_WAYS-1:0][     TAG_W-1:0] tag_wdata;
  logic [             LINE_W-1:0]                 data_rdata;
  logic [$clog2(RSP_DEPTH+1)-1:0]                 rsp_count;
  logic [              RSP_W-1:0]                 rsp_in_data;
  logic [              RSP_W-1:0]                 rsp_out_data;

  // ==========================================================================
  // S0: issue a fill, a replay or a lookup
  // ==========================================================================
  logic                                           credit_ok;
  logic                                           fill_read;
  logic                                           take_fill;
  logic                                           take_replay;
  logic                                           take_lookup;
  logic [             LANE_W-1:0]                 s0_lane;
  logic [         LANE_TAG_W-1:0]                 s0_tag;
  logic [              QID_W-1:0]                 s0_query;
  logic [            LOCAL_W-1:0]                 s0_line;
  logic                                           s0_err;
  logic [              SET_W-1:0]                 s0_set;
  logic                                           install;

  // Victim of the fill in FR, one register per use
  logic [              WAY_W-1:0]                 victim;
  logic [         CACHE_WAYS-1:0]                 victim_way;
  logic [           TOUCH_GROUPS-1:0][PLRU_W-1:0] victim_path;
  logic [           TOUCH_GROUPS-1:0][PLRU_W-1:0] victim_tree;

  // A lookup or replay holds a response credit from S0 until its response
  // leaves the output register, or until it leaves S3 without a response, so
  // the queue never fills while the lane side is held. The queue and the
  // output register hold RSP_DEPTH + 1. The count is kept in a register, so
  // the issue choice starts from flops. A take is registered and added to the
  // count a cycle later, to keep the lane crossbar's grant off the count's
  // adder. Until then the check counts it from the take register.
  logic [           CREDIT_W-1:0]                 credits_used;
  logic                                           credit_take;
  logic                                           credit_take_q;
  logic                                           credit_back;
  logic                                           credit_drop;

  assign credit_take = take_replay || take_lookup;
  assign credit_back = rsp_valid && rsp_ready;
  assign credit_drop = s3_valid && !s3_respond;
  assign credit_ok   = credit_take_q ? credits_used < CREDIT_W'(RSP_DEPTH) :
      credits_used < CREDIT_W'(RSP_DEPTH + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_take_q <= 1'b0;
      credits_used  <= '0;
    end else begin
      credit_take_q <= credit_take;
      credits_used  <= credits_used + CREDIT_W'(credit_take_q) - CREDIT_W'(credit_back)
          - CREDIT_W'(credit_drop);
    end
  end

  assign fill_read    = fr_valid && !fr_write;
  assign take_fill    = fr_valid && fr_write;
  assign lookup_ready = !fr_valid && !replay_valid && credit_ok;
  assign take_replay  = !fr_valid && replay_valid && credit_ok;
  assign take_lookup  = lookup_ready && lookup_valid;
  assign replay_take  = take_replay;
  assign install      = take_fill && !fr_err;

  always_comb begin
    if (take_replay) begin
      s0_lane  = replay_lane;
      s0_tag   = replay_tag;
      s0_query = replay_query;
      s0_line  = replay_line;
      s0_err   = replay_err;
    end else begin
      s0_lane  = lookup_lane;
      s0_tag   = lookup_tag;
      s0_query = lookup_query;
      s0_line  = lookup_line;
      s0_err   = 1'b0;
    end
    s0_set = fr_valid ? fr_line[SET_W-1:0] : s0_line[SET_W-1:0];
  end

  // Victim: first invalid way, else the tree's choice. It is chosen in the
  // tag word read cycle and registered, to keep the set select and the tree
  // walk apart from the update of every set in the write cycle. The set's
  // valid bits cannot change in between, because only this fill sets them
  // and the invalidate waits for an empty FR. The victim is held as a way
  // number for S1, one-hot for the tag word select, and as the path and
  // values of its tree touch, so that no register drives more than one of
  // these wide selects. The valid bit update needs no victim at all.
  // The fill's set is also held once per valid bit and tree node that the
  // victim choice reads, so that each set select has a register of its own.
  // The path and tree values are held once per group of TOUCH_SETS sets, and
  // a copy loads only for a fill of its own group, so that synthesis cannot
  // merge the copies back into one register of about a hundred loads.
  logic [WAY_W-1:0] victim_pick;
  (* keep *)
  logic [CACHE_WAYS-1:0][SET_W-1:0] fr_valid_set;
  (* keep *)
  logic [PLRU_W-1:0][SET_W-1:0] fr_tree_set;

  always_comb begin
    logic [CACHE_WAYS-1:0] set_valid;
    logic [PLRU_W-1:0]     set_tree;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      set_valid[w] = valid_bits[fr_valid_set[w]][w];
    end
    for (int n = 0; n < PLRU_W; n++) begin
      set_tree[n] = plru[fr_tree_set[n]][n];
    end
    victim_pick = plru_victim(set_tree);
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (!set_valid[w]) begin
        victim_pick = WAY_W'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_read) begin
      victim <= victim_pick;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        victim_way[w] <= (victim_pick == WAY_W'(w));
      end
    end
  end

  for (genvar g = 0; g < TOUCH_GROUPS; g++) begin : g_victim_copy
    always_ff @(posedge clk) begin
      if (fill_read && touch_group(fr_line[SET_W-1:0]) == TOUCH_W'(g)) begin
        victim_path[g] <= plru_path(victim_pick);
        victim_tree[g] <= plru_touch('0, victim_pick);
      end
    end
  end

  // Tag word of the fill: the set as read in the last cycle, victim replaced
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      tag_wdata[w] = victim_way[w] ? fr_line[LOCAL_W-1:SET_W] : tag_rdata[w];
    end
  end

  // One tag word per set holds every way
  tg_ram_1p #(
      .WORDS(SETS),
      .WIDTH(WORD_W)
  ) u_tag_ram (
      .clk  (clk),
      .ce   (install || fill_read || ((take_replay || take_lookup) && !s0_err)),
      .we   (install),
      .addr (s0_set),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take_fill || take_replay || take_lookup;
    end
  end

  always_ff @(posedge clk) begin
    s1_fill  <= take_fill;
    s1_lane  <= s0_lane;
    s1_tag   <= s0_tag;
    s1_query <= s0_query;
    s1_line  <= take_fill ? fr_line : s0_line;
    s1_err   <= take_fill ? fr_err : s0_err;
    s1_mshr  <= fr_mshr;
    s1_way   <= victim;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      s1_set[w] <= take_fill ? fr_line[SET_W-1:0] : s0_line[SET_W-1:0];
    end
    s1_data  <= fr_data;
  end

  // ==========================================================================
  // Fill register
  // ==========================================================================
  // A fill holds S0 for two cycles, reading its set's tag word and then
  // writing it back with the victim way replaced. Nothing else reaches the
  // tag RAM in between, so no tag written or read meanwhile can be lost. An
  // error fill installs nothing and skips the read.
  assign fill_ready = !fr_valid || fr_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fr_valid <= 1'b0;
      fr_write <= 1'b0;
    end else if (fill_valid) begin
      fr_valid <= 1'b1;
      fr_write <= fill_err;
    end else begin
      fr_valid <= fr_valid && !take_fill;
      fr_write <= fill_read || (fr_write && !take_fill);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fr_mshr      <= fill_mshr;
      fr_err       <= fill_err;
      fr_line      <= fill_line;
      fr_valid_set <= {CACHE_WAYS{fill_line[SET_W-1:0]}};
      fr_tree_set  <= {PLRU_W{fill_line[SET_W-1:0]}};
    end
  end

  // The line loads whenever the register can take a fill, so that the late
  // fill_valid drives no wide enable. A line loaded without a fill is never
  // read, because fr_valid is then low. The enable is copied per slice.
  (* dont_touch *)
  logic [DATA_SLICES-1:0] fr_data_load;

  for (genvar k = 0; k < DATA_SLICES; k++) begin : g_fr_data
    assign fr_data_load[k] = !fr_valid || fr_write;

    always_ff @(posedge clk) begin
      if (fr_data_load[k]) begin
        fr_data[k*SLICE_W+:SLICE_W] <= fill_data[k*SLICE_W+:SLICE_W];
      end
    end
  end

  // ==========================================================================
  // S1: tag compare and MSHR line compare
  // ==========================================================================
  // The valid bits are read in S1 from a copy of the set per way, which
  // keeps the set select off the crossbar's path into S0. They equal those of
  // the tag word's read in S0, because only a fill in S0 sets them, a lookup
  // in S0 excludes a fill there, and no clear reaches a busy bank.
  logic [CACHE_WAYS-1:0] hit_ways;
  logic [     WAY_W-1:0] hit_way;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      hit_ways[w] = valid_bits[s1_set[w]][w] && tag_rdata[w] == s1_line[LOCAL_W-1:SET_W];
      hit_way |= hit_ways[w] ? WAY_W'(w) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_fill  <= s1_fill;
    s2_lane  <= s1_lane;
    s2_tag   <= s1_tag;
    s2_query <= s1_query;
    s2_line  <= s1_line;
    s2_err   <= s1_err;
    s2_mshr  <= s1_mshr;
    s2_way   <= s1_fill ? s1_way : hit_way;
    for (int g = 0; g < WAY_COPIES; g++) begin
      if (32'(s1_line[SET_W-1:0] >> $clog2(CLEAR_SETS)) == g) begin
        s2_touch_way[g] <= hit_way;
      end
    end
    s2_hit   <= |hit_ways;
    s2_match <= compare_match;
    s2_same  <= s2_valid && !s2_fill && s2_line == s1_line;
    s2_data  <= s1_data;
  end

  // ==========================================================================
  // S2: data RAM access and MSHR update
  // ==========================================================================
  logic s2_lookup;
  logic s2_read;
  logic s2_write;

  assign s2_lookup = s2_valid && !s2_fill && !s2_err;
  assign s2_read   = s2_lookup && s2_hit;
  assign s2_write  = s2_valid && s2_fill && !s2_err;

  tg_ram_1p #(
      .WORDS(SETS * CACHE_WAYS),
      .WIDTH(LINE_W)
  ) u_data_ram (
      .clk  (clk),
      .ce   (s2_read || s2_write),
      .we   (s2_write),
      .addr ({s2_line[SET_W-1:0], s2_way}),
      .wdata(s2_data),
      .rdata(data_rdata)
  );

  tg_cache_mshr u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .compare_line (s1_line),
      .compare_match(compare_match),
      .fill_mshr    (fill_mshr),
      .fill_line    (fill_line),
      .miss_op      (s2_lookup && !s2_hit),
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
      .busy         (mshr_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !s2_fill;
    end
  end

  always_ff @(posedge clk) begin
    s3_respond <= s2_err || s2_hit || miss_retry;
    s3_status  <= s2_err ? RSP_MEMERR : (s2_hit ? RSP_OK : RSP_RETRY);
    s3_lane    <= s2_lane;
    s3_tag     <= s2_tag;
  end

  // ==========================================================================
  // Valid bits and replacement state
  // ==========================================================================
  // A fill at S0 and a hit at S2 may touch one set in the same cycle. Both
  // updates apply, the fill's last. The fill's victim is the set's lowest
  // invalid way whenever the set has one, so the fill sets that bit of its
  // own set, v | (v + 1), and leaves a full set as it is.
  //
  // The reset and the invalidate clear these bits through a register per
  // group of CLEAR_SETS sets, so that neither drives a select of every set.
  // The reset passes a register of its own first, because the reset port
  // comes late in the cycle. The bits are cleared in the first two cycles
  // after reset as well, in which no operation can reach S1.
  logic reset_q;
  (* keep *)
  logic [CLEAR_GROUPS-1:0] clear_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    for (int g = 0; g < CLEAR_GROUPS; g++) begin
      clear_q[g] <= reset_q || invalidate;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SETS; s++) begin
      logic [PLRU_W-1:0] tree;
      if (clear_q[s/CLEAR_SETS]) begin
        valid_bits[s] <= '0;
        plru[s]       <= '0;
      end else begin
        tree = plru[s];
        if (s2_read && s2_line[SET_W-1:0] == SET_W'(s)) begin
          tree = plru_touch(tree, s2_touch_way[s/CLEAR_SETS]);
        end
        if (install && fr_line[SET_W-1:0] == SET_W'(s)) begin
          tree = (tree & ~victim_path[s/TOUCH_SETS]) | victim_tree[s/TOUCH_SETS];
          valid_bits[s] <= valid_bits[s] | (valid_bits[s] + 1'b1);
        end
        plru[s] <= tree;
      end
    end
  end

  // ==========================================================================
  // S3: response queue and output slots
  // ==========================================================================
  // A response goes straight to the two output slots when the queue is empty
  // and a slot is free, else through the queue, in order. The slots are read
  // in turn. The crossbar sees the head's valid flag and lane in registers of
  // their own, so its grant starts from flops, and its rsp_ready only moves
  // the slot pointers and those registers, never a wide load or the queue.
  // The queue and the slots hold RSP_DEPTH + 2 responses, one more than the
  // credits allow.
  //
  // Every select and enable of the wide words is copied per slice of
  // SLICE_W bits, and the head slot's read pointer is kept once per slice,
  // so that no net drives more than a slice of the line.
  localparam int OUT_W = LANE_TAG_W + $bits(rsp_e) + LINE_W;
  localparam int OUT_SLICES = (OUT_W + SLICE_W - 1) / SLICE_W;
  localparam int WORD_BITS = OUT_SLICES * SLICE_W;

  logic                              rsp_push;
  logic                              rsp_bypass;
  logic                              rsp_queue_valid;
  logic                              out_ready;
  logic                              out_push;
  logic                              out_pop;
  logic [      LANE_W-1:0]           out_in_lane;
  logic [           1:0]             out_count;
  logic                              write_slot;
  logic                              read_slot;
  logic                              read_next;
  logic [      LINE_W-1:0]           s3_data;
  logic [   WORD_BITS-1:0]           queue_word;
  logic [   WORD_BITS-1:0]           fresh_word;
  logic [   WORD_BITS-1:0]           out_in_word;
  // The bits past OUT_W are padding of the last slice
  // verilator lint_off UNUSEDSIGNAL
  logic [   WORD_BITS-1:0]           head_word;
  // verilator lint_on UNUSEDSIGNAL
  logic [           1:0][WORD_BITS-1:0] slot_word;
  logic [           1:0][LANE_W-1:0] slot_lane;
  (* dont_touch *)
  logic [ DATA_SLICES-1:0]           data_pass;
  (* dont_touch *)
  logic [  OUT_SLICES-1:0]           from_queue;
  (* dont_touch *)
  logic [           1:0][OUT_SLICES-1:0] slot_write;
  (* keep *)
  logic [  OUT_SLICES-1:0]           read_copy;

  // Line of a hit, zero otherwise
  for (genvar k = 0; k < DATA_SLICES; k++) begin : g_s3_data
    assign data_pass[k] = s3_status == RSP_OK;
    assign s3_data[k*SLICE_W+:SLICE_W] = data_pass[k] ? data_rdata[k*SLICE_W+:SLICE_W] : '0;
  end

  assign rsp_push = s3_valid && s3_respond;
  assign rsp_bypass = rsp_push && out_ready && rsp_count == '0;
  assign rsp_in_data = {s3_lane, s3_tag, s3_status, s3_data};

  tg_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (rsp_push && !rsp_bypass),
      .in_ready (),
      .in_data  (rsp_in_data),
      .out_valid(rsp_queue_valid),
      .out_ready(out_ready),
      .out_data (rsp_out_data),
      .count    (rsp_count)
  );

  assign out_ready   = out_count != 2'd2;
  assign out_push    = (rsp_queue_valid || rsp_bypass) && out_ready;
  assign out_pop     = rsp_valid && rsp_ready;
  assign read_next   = read_slot ^ out_pop;
  assign out_in_lane = rsp_queue_valid ? rsp_out_data[RSP_W-1-:LANE_W] : s3_lane;
  assign queue_word  = WORD_BITS'(rsp_out_data[OUT_W-1:0]);
  assign fresh_word  = WORD_BITS'(rsp_in_data[OUT_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count  <= '0;
      write_slot <= 1'b0;
      read_slot  <= 1'b0;
      rsp_valid  <= 1'b0;
    end else begin
      out_count  <= out_count + 2'(out_push) - 2'(out_pop);
      write_slot <= write_slot ^ out_push;
      read_slot  <= read_next;
      if (out_push) begin
        rsp_valid <= 1'b1;
      end else if (out_pop) begin
        rsp_valid <= out_count == 2'd2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      slot_lane[write_slot] <= out_in_lane;
    end
  end

  // The queue is not empty exactly when its count is not zero, and the count
  // gives each copy of the select gates of its own.
  for (genvar k = 0; k < OUT_SLICES; k++) begin : g_slot
    assign from_queue[k] = rsp_count != '0;
    assign out_in_word[k*SLICE_W+:SLICE_W] = from_queue[k] ? queue_word[k*SLICE_W+:SLICE_W] :
        fresh_word[k*SLICE_W+:SLICE_W];
    assign head_word[k*SLICE_W+:SLICE_W] = slot_word[read_copy[k]][k*SLICE_W+:SLICE_W];

    for (genvar w = 0; w < 2; w++) begin : g_write
      assign slot_write[w][k] = out_push && (write_slot == 1'(w));

      always_ff @(posedge clk) begin
        if (slot_write[w][k]) begin
          slot_word[w][k*SLICE_W+:SLICE_W] <= out_in_word[k*SLICE_W+:SLICE_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_copy[k] <= 1'b0;
      end else begin
        read_copy[k] <= read_next;
      end
    end
  end

  // Lane of the next head: the response written now if it lands in the head
  // slot, else the slot's own
  always_ff @(posedge clk) begin
    if (out_push && (write_slot == read_next)) begin
      rsp_lane <= out_in_lane;
    end else begin
      rsp_lane <= slot_lane[read_next];
    end
  end

  assign {rsp_tag, rsp_status, rsp_data} = head_word[OUT_W-1:0];

  assign idle = !fr_valid && !s1_valid && !s2_valid && !s3_valid && rsp_count == '0 && !rsp_valid
      && !mshr_busy;

endmodule
