// ============================================================================
// tg_cache.sv : Adjacency cache with lane and memory crossbars
// ============================================================================

module tg_cache
  import tg_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tg_line_if.cache line [LANES],
          tg_fill_if.cache fill,
          tg_csr_if.cache  csr
);

  localparam int LOCAL_W = LINE_ADDR_W - BANK_W;
  localparam int SLICE_W = 64;
  localparam int GROUP_BANKS = CACHE_BANKS / READ_PORTS;
  localparam int MEMBER_W = $clog2(GROUP_BANKS);

  typedef enum logic [1:0] {
    INV_IDLE  = 2'd0,
    INV_DRAIN = 2'd1,
    INV_CLEAR = 2'd2
  } inv_state_e;

  // ==========================================================================
  // Bank connections
  // ==========================================================================
  logic       [CACHE_BANKS-1:0]                 bank_lookup_ready;
  logic       [CACHE_BANKS-1:0]                 bank_lookup_valid;
  logic       [CACHE_BANKS-1:0][    LANE_W-1:0] bank_lookup_lane;
  line_req_t  [CACHE_BANKS-1:0]                 bank_lookup_req;
  logic       [CACHE_BANKS-1:0]                 bank_fill_ready;
  logic       [CACHE_BANKS-1:0]                 bank_fill_valid;
  logic       [CACHE_BANKS-1:0]                 bank_mem_valid;
  logic       [CACHE_BANKS-1:0]                 bank_mem_ready;
  logic       [CACHE_BANKS-1:0][   LOCAL_W-1:0] bank_mem_line;
  logic       [CACHE_BANKS-1:0][     QID_W-1:0] bank_mem_query;
  logic       [CACHE_BANKS-1:0][    MSHR_W-1:0] bank_mem_mshr;
  logic       [CACHE_BANKS-1:0]                 bank_rsp_valid;
  logic       [CACHE_BANKS-1:0]                 bank_rsp_ready;
  logic       [CACHE_BANKS-1:0][    LANE_W-1:0] bank_rsp_lane;
  logic       [CACHE_BANKS-1:0][LANE_TAG_W-1:0] bank_rsp_tag;
  rsp_e       [CACHE_BANKS-1:0]                 bank_rsp_status;
  logic       [CACHE_BANKS-1:0][    LINE_W-1:0] bank_rsp_data;
  logic       [CACHE_BANKS-1:0]                 bank_idle;

  // ==========================================================================
  // Run flag and invalidate
  // ==========================================================================
  // Every ready stays low in reset and in the first cycle after it.
  logic                                         running;
  logic                                         block;
  logic                                         clear_next;
  (* keep *)
  logic       [CACHE_BANKS-1:0]                 bank_clear;
  inv_state_e                                   inv_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      inv_state <= INV_IDLE;
    end else begin
      running <= 1'b1;
      case (inv_state)
        INV_IDLE:  if (csr.invalidate) inv_state <= INV_DRAIN;
        INV_DRAIN: if (clear_next) inv_state <= INV_CLEAR;
        default:   inv_state <= INV_IDLE;
      endcase
    end
  end

  // Lookups stop in the cycle after the pulse, and the walk clears the valid
  // bits once every miss has come back, so no fill lands after the clear.
  // The clear passes a register per bank and one per group of sets, so the
  // bits clear in the cycle after the clear state, when lookups may start
  // again. They are safe, because a lookup reads the valid bits in S1.
  assign block               = inv_state != INV_IDLE;
  assign clear_next          = (inv_state == INV_DRAIN) && (&bank_idle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_clear <= '0;
    end else begin
      bank_clear <= {CACHE_BANKS{clear_next}};
    end
  end
  assign csr.invalidate_busy = inv_state != INV_IDLE;

  // ==========================================================================
  // Bank of a line
  // ==========================================================================
  // The low four line bits are folded with every higher nibble, so that lists
  // laid out on a power-of-two stride, whose lines at one offset would share a
  // bank, spread over the banks. The folded nibbles stay in the local line, so
  // the low bits of a miss are rebuilt from its bank and local line.
  function automatic logic [BANK_W-1:0] fold(logic [LOCAL_W-1:0] local_line);
    logic [BANK_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < LOCAL_W; i += BANK_W) begin
      folded ^= BANK_W'(local_line >> i);
    end
    return folded;
  endfunction

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================
  localparam int PICK_W = 32;
  localparam int REQUESTERS = 2 * LANES;

  // Lowest request at or above the mask, else the lowest request, one-hot.
  // The prefix ORs are built by doubling to keep the depth logarithmic.
  function automatic logic [PICK_W-1:0] pick_first(logic [PICK_W-1:0] request,
                                                   logic [PICK_W-1:0] mask);
    logic [PICK_W-1:0] pool;
    logic [PICK_W-1:0] below;
    pool  = ((request & mask) != '0) ? (request & mask) : request;
    below = pool << 1;
    for (int s = 1; s < PICK_W; s *= 2) begin
      below |= below << s;
    end
    return pool & ~below;
  endfunction

  // Every position above the winner, the next mask
  function automatic logic [PICK_W-1:0] past_winner(logic [PICK_W-1:0] grant);
    logic [PICK_W-1:0] above;
    above = grant << 1;
    for (int s = 1; s < PICK_W; s *= 2) begin
      above |= above << s;
    end
    return above;
  endfunction

  // ==========================================================================
  // Lane input buffers
  // ==========================================================================
  // Two entries per lane, either of which its bank may take, so a request
  // held by a busy bank does not stall the lane's next request to another
  // bank. The ready comes from flops, so it never waits on bank arbitration.
  logic      [LANES-1:0][1:0]                  ib_valid;
  line_req_t [LANES-1:0][1:0]                  ib_req;
  logic      [LANES-1:0][1:0][CACHE_BANKS-1:0] ib_bank;
  logic      [LANES-1:0][1:0]                  ib_grant;
  logic      [LANES-1:0]                       lane_req_valid;
  logic      [LANES-1:0]                       lane_req_ready;
  line_req_t [LANES-1:0]                       lane_req;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_in
    logic       take;
    logic [1:0] load;
    assign lane_req_valid[l] = line[l].req_valid;
    assign lane_req[l]       = line[l].req;
    assign lane_req_ready[l] = running && !csr.invalidate_busy && !(&ib_valid[l]);
    assign line[l].req_ready = lane_req_ready[l];
    assign take              = lane_req_valid[l] && lane_req_ready[l];
    assign load              = take ? (ib_valid[l][0] ? 2'b10 : 2'b01) : 2'b00;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ib_valid[l] <= '0;
      end else begin
        for (int e = 0; e < 2; e++) begin
          if (load[e]) begin
            ib_valid[l][e] <= 1'b1;
          end else if (ib_grant[l][e]) begin
            ib_valid[l][e] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < 2; e++) begin
        if (load[e]) begin
          ib_req[l][e] <= lane_req[l];
          ib_bank[l][e] <= CACHE_BANKS'(1) << (lane_req[l].line[BANK_W-1:0] ^ fold(
              lane_req[l].line[LINE_ADDR_W-1:BANK_W]
          ));
        end
      end
    end
  end

  // ==========================================================================
  // Lane buffers to banks: round robin per bank
  // ==========================================================================
  logic [CACHE_BANKS-1:0][REQUESTERS-1:0] lane_mask;
  logic [CACHE_BANKS-1:0][REQUESTERS-1:0] lane_grant;

  always_comb begin
    ib_grant          = '0;
    bank_lookup_valid = '0;
    bank_lookup_lane  = '0;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      logic [REQUESTERS-1:0] request;
      bank_lookup_req[b] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        request[r] = ib_valid[r/2][r%2] && ib_bank[r/2][r%2][b];
      end
      lane_grant[b] = REQUESTERS'(pick_first(PICK_W'(request), PICK_W'(lane_mask[b])));
      if (!bank_lookup_ready[b] || block) begin
        lane_grant[b] = '0;
      end
      bank_lookup_valid[b] = |lane_grant[b];
      for (int r = 0; r < REQUESTERS; r++) begin
        if (lane_grant[b][r]) begin
          bank_lookup_lane[b] |= LANE_W'(r / 2);
          bank_lookup_req[b] |= ib_req[r/2][r%2];
          ib_grant[r/2][r%2] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_mask <= '0;
    end else begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (bank_lookup_valid[b]) begin
          lane_mask[b] <= REQUESTERS'(past_winner(PICK_W'(lane_grant[b])));
        end
      end
    end
  end

  // ==========================================================================
  // Fill channel queues to banks: round robin per bank
  // ==========================================================================
  // Each channel lands in a head and a spare register, so fill_ready comes
  // from flops and a fill held by a bank conflict does not hold the channel.
  // The head is always the older fill, so the banks see flops only. The
  // head and spare load selects and the banks' data selects are copied per
  // slice of SLICE_W bits, as for the responses.
  localparam int FILL_BITS = $bits(fill_t);
  localparam int FILL_SLICES = (FILL_BITS + SLICE_W - 1) / SLICE_W;

  logic  [ READ_PORTS-1:0]                  fq_valid;
  (* keep *)
  logic  [ READ_PORTS-1:0]                  fq_take;
  logic  [ READ_PORTS-1:0][FILL_SLICES*SLICE_W-1:0] fq_word;
  // Observed only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  fill_t [ READ_PORTS-1:0]                  fq_fill;
  // verilator lint_on UNUSEDSIGNAL
  logic  [ READ_PORTS-1:0][CACHE_BANKS-1:0] fq_bank;
  logic  [ READ_PORTS-1:0]                  fs_valid;
  logic  [ READ_PORTS-1:0]                  fill_ready_q;
  logic  [ READ_PORTS-1:0][CACHE_BANKS-1:0] fs_bank;
  logic  [CACHE_BANKS-1:0][ READ_PORTS-1:0] fill_mask;
  (* keep *)
  logic  [CACHE_BANKS-1:0][ READ_PORTS-1:0] fill_request;
  logic  [CACHE_BANKS-1:0][ READ_PORTS-1:0] fill_grant;
  (* dont_touch *)
  logic  [CACHE_BANKS-1:0][FILL_SLICES-1:0][READ_PORTS-1:0] fill_select;
  fill_t [CACHE_BANKS-1:0]                  bank_fill;

  for (genvar c = 0; c < READ_PORTS; c++) begin : g_fill_in
    logic                                     arrive;
    logic                                     head_free;
    logic [CACHE_BANKS-1:0]                   arrive_bank;
    logic [FILL_SLICES*SLICE_W-1:0]           arrive_word;
    logic [FILL_SLICES*SLICE_W-1:0]           spare_word;
    (* dont_touch *)
    logic [FILL_SLICES-1:0]                   head_load;
    (* dont_touch *)
    logic [FILL_SLICES-1:0]                   head_from_spare;
    (* dont_touch *)
    logic [FILL_SLICES-1:0]                   spare_load;

    assign fill.fill_ready[c] = fill_ready_q[c];
    assign arrive             = fill.fill_valid[c] && fill.fill_ready[c];
    assign head_free          = !fq_valid[c] || fq_take[c];
    assign arrive_bank        = CACHE_BANKS'(1) << fill.fill[c].bank;
    assign arrive_word        = (FILL_SLICES * SLICE_W)'(fill.fill[c]);
    assign fq_fill[c]         = fill_t'(fq_word[c][FILL_BITS-1:0]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fq_valid[c] <= 1'b0;
        fs_valid[c] <= 1'b0;
      end else if (head_free) begin
        fq_valid[c] <= fs_valid[c] || arrive;
        fs_valid[c] <= 1'b0;
      end else if (arrive) begin
        fs_valid[c] <= 1'b1;
      end
    end

    // The ready has a register of its own, because the spare's valid also
    // drives the head's load selects
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fill_ready_q[c] <= 1'b0;
      end else begin
        fill_ready_q[c] <= head_free || (!arrive && !fs_valid[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (head_free && fs_valid[c]) begin
        fq_bank[c] <= fs_bank[c];
      end else if (head_free) begin
        fq_bank[c] <= arrive_bank;
      end
      if (arrive && !head_free) begin
        fs_bank[c] <= arrive_bank;
      end
    end

    for (genvar k = 0; k < FILL_SLICES; k++) begin : g_slice
      assign head_load[k]       = !fq_valid[c] || fq_take[c];
      assign head_from_spare[k] = fs_valid[c];
      assign spare_load[k]      = fill.fill_valid[c] && fill_ready_q[c] && fq_valid[c] && !fq_take[c];

      always_ff @(posedge clk) begin
        if (head_load[k]) begin
          fq_word[c][k*SLICE_W+:SLICE_W] <= head_from_spare[k] ? spare_word[k*SLICE_W+:SLICE_W] :
              arrive_word[k*SLICE_W+:SLICE_W];
        end
        if (spare_load[k]) begin
          spare_word[k*SLICE_W+:SLICE_W] <= arrive_word[k*SLICE_W+:SLICE_W];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      for (int c = 0; c < READ_PORTS; c++) begin
        fill_request[b][c] = fq_valid[c] && fq_bank[c][b];
      end
    end
  end

  always_comb begin
    fq_take         = '0;
    bank_fill_valid = '0;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      fill_grant[b] = READ_PORTS'(pick_first(PICK_W'(fill_request[b]), PICK_W'(fill_mask[b])));
      if (!bank_fill_ready[b]) begin
        fill_grant[b] = '0;
      end
      bank_fill_valid[b] = |fill_grant[b];
      fq_take |= fill_grant[b];
    end
  end

  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_fill_select
    for (genvar k = 0; k < FILL_SLICES; k++) begin : g_slice
      assign fill_select[b][k] = bank_fill_ready[b] ?
          READ_PORTS'(pick_first(PICK_W'(fill_request[b]), PICK_W'(fill_mask[b]))) : '0;
    end
  end

  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      logic [FILL_SLICES*SLICE_W-1:0] picked;
      picked = '0;
      for (int k = 0; k < FILL_SLICES; k++) begin
        for (int c = 0; c < READ_PORTS; c++) begin
          if (fill_select[b][k][c]) begin
            picked[k*SLICE_W+:SLICE_W] |= fq_word[c][k*SLICE_W+:SLICE_W];
          end
        end
      end
      bank_fill[b] = fill_t'(picked[FILL_BITS-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_mask <= '0;
    end else begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (bank_fill_valid[b]) begin
          fill_mask[b] <= READ_PORTS'(past_winner(PICK_W'(fill_grant[b])));
        end
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_bank
    tg_cache_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_ready(bank_lookup_ready[b]),
        .lookup_valid(bank_lookup_valid[b]),
        .lookup_lane (bank_lookup_lane[b]),
        .lookup_tag  (bank_lookup_req[b].tag),
        .lookup_query(bank_lookup_req[b].query),
        .lookup_line (bank_lookup_req[b].line[LINE_ADDR_W-1:BANK_W]),
        .fill_ready  (bank_fill_ready[b]),
        .fill_valid  (bank_fill_valid[b]),
        .fill_mshr   (bank_fill[b].mshr),
        .fill_err    (bank_fill[b].err),
        .fill_data   (bank_fill[b].data),
        .mem_valid   (bank_mem_valid[b]),
        .mem_ready   (bank_mem_ready[b]),
        .mem_line    (bank_mem_line[b]),
        .mem_query   (bank_mem_query[b]),
        .mem_mshr    (bank_mem_mshr[b]),
        .rsp_valid   (bank_rsp_valid[b]),
        .rsp_ready   (bank_rsp_ready[b]),
        .rsp_lane    (bank_rsp_lane[b]),
        .rsp_tag     (bank_rsp_tag[b]),
        .rsp_status  (bank_rsp_status[b]),
        .rsp_data    (bank_rsp_data[b]),
        .invalidate  (bank_clear[b]),
        .idle        (bank_idle[b])
    );
  end

  // ==========================================================================
  // Banks to miss channels
  // ==========================================================================
  // Channel c serves one group of banks (bank mod READ_PORTS), and the group
  // each channel serves moves on every cycle, so a held channel starves no
  // bank. The banks of a group take turns. Each group picks its next bank
  // from flops alone, and the channel that serves it in this cycle only
  // gates the pick, so the choice never waits on the rotation. Each channel
  // leaves through a skid buffer, so miss_ready reaches only the buffer and
  // not the pick.
  // The rotation is kept once per group and once per channel, so that no
  // copy drives the selects of every channel.
  (* keep *)
  logic  [ READ_PORTS-1:0][  PORT_W-1:0] rotate_group;
  (* keep *)
  logic  [ READ_PORTS-1:0][  PORT_W-1:0] rotate_channel;
  logic  [ READ_PORTS-1:0][MEMBER_W-1:0] group_ptr;
  logic  [ READ_PORTS-1:0]               group_load;
  logic  [ READ_PORTS-1:0][MEMBER_W-1:0] group_member;
  logic  [ READ_PORTS-1:0]               channel_load;
  logic  [ READ_PORTS-1:0][  BANK_W-1:0] channel_bank;
  logic  [CACHE_BANKS-1:0][  BANK_W-1:0] bank_mem_low;
  logic  [ READ_PORTS-1:0]               channel_ready;
  miss_t [ READ_PORTS-1:0]               channel_miss;

  always_comb begin
    bank_mem_ready = '0;
    for (int g = 0; g < READ_PORTS; g++) begin
      logic [PORT_W-1:0] c;
      logic              free;
      logic              found;
      c               = PORT_W'(g) - rotate_group[g];
      free            = running && channel_ready[c];
      found           = 1'b0;
      group_member[g] = '0;
      for (int k = GROUP_BANKS - 1; k >= 0; k--) begin
        logic [MEMBER_W-1:0] member;
        member = group_ptr[g] + MEMBER_W'(k);
        if (bank_mem_valid[{member, PORT_W'(g)}]) begin
          found           = 1'b1;
          group_member[g] = member;
        end
      end
      group_load[g] = found && free;
      if (group_load[g]) begin
        bank_mem_ready[{group_member[g], PORT_W'(g)}] = 1'b1;
      end
    end
    for (int c = 0; c < READ_PORTS; c++) begin
      logic [PORT_W-1:0] g;
      g               = PORT_W'(c) + rotate_channel[c];
      channel_load[c] = group_load[g];
      channel_bank[c] = {group_member[g], g};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_group   <= '0;
      rotate_channel <= '0;
      group_ptr      <= '0;
    end else begin
      for (int k = 0; k < READ_PORTS; k++) begin
        rotate_group[k]   <= rotate_group[k] + 1'b1;
        rotate_channel[k] <= rotate_channel[k] + 1'b1;
      end
      for (int g = 0; g < READ_PORTS; g++) begin
        if (group_load[g]) begin
          group_ptr[g] <= group_member[g] + 1'b1;
        end
      end
    end
  end

  // Low line bits of each bank's miss, from its registered local line
  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      bank_mem_low[b] = BANK_W'(b) ^ fold(bank_mem_line[b]);
    end
  end

  always_comb begin
    for (int c = 0; c < READ_PORTS; c++) begin
      channel_miss[c].line  = {bank_mem_line[channel_bank[c]], bank_mem_low[channel_bank[c]]};
      channel_miss[c].query = bank_mem_query[channel_bank[c]];
      channel_miss[c].bank  = channel_bank[c];
      channel_miss[c].mshr  = bank_mem_mshr[channel_bank[c]];
    end
  end

  for (genvar c = 0; c < READ_PORTS; c++) begin : g_miss_channel
    tg_skid #(
        .WIDTH($bits(miss_t))
    ) u_miss_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (channel_load[c]),
        .in_ready (channel_ready[c]),
        .in_data  (channel_miss[c]),
        .out_valid(fill.miss_valid[c]),
        .out_ready(fill.miss_ready[c]),
        .out_data (fill.miss[c])
    );
  end

  // ==========================================================================
  // Banks to lanes: round robin per lane, registered
  // ==========================================================================
  // The grant that moves the banks' heads drives only their rsp_ready. The
  // data select is a copy of the grant per slice of SLICE_W response bits,
  // each built from the kept requests with gates of its own, so that no net
  // of the pick drives the whole width of a lane's response register.
  localparam int RSP_BITS = $bits(line_rsp_t);
  localparam int RSP_SLICES = (RSP_BITS + SLICE_W - 1) / SLICE_W;

  logic [LANES-1:0][CACHE_BANKS-1:0] bank_mask;
  logic [LANES-1:0][CACHE_BANKS-1:0] out_grant;
  logic [LANES-1:0]                  out_take;
  logic [LANES-1:0]                  out_valid;
  (* keep *)
  logic [LANES-1:0][CACHE_BANKS-1:0] rsp_request;
  (* dont_touch *)
  logic [LANES-1:0][RSP_SLICES-1:0][CACHE_BANKS-1:0] rsp_select;
  logic [CACHE_BANKS-1:0][RSP_SLICES*SLICE_W-1:0] bank_word;
  logic [LANES-1:0][RSP_SLICES*SLICE_W-1:0] out_word;
  line_rsp_t [LANES-1:0] out_rsp;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        rsp_request[l][b] = bank_rsp_valid[b] && bank_rsp_lane[b] == LANE_W'(l);
      end
    end
  end

  always_comb begin
    bank_rsp_ready = '0;
    for (int l = 0; l < LANES; l++) begin
      out_grant[l] = CACHE_BANKS'(pick_first(PICK_W'(rsp_request[l]), PICK_W'(bank_mask[l])));
      out_take[l]  = |rsp_request[l];
      bank_rsp_ready |= out_grant[l];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_rsp_select
    for (genvar k = 0; k < RSP_SLICES; k++) begin : g_slice
      assign rsp_select[l][k] = CACHE_BANKS'(pick_first(PICK_W'(rsp_request[l]),
                                                        PICK_W'(bank_mask[l])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_mask <= '0;
      out_valid <= '0;
    end else begin
      out_valid <= out_take;
      for (int l = 0; l < LANES; l++) begin
        if (out_take[l]) begin
          bank_mask[l] <= CACHE_BANKS'(past_winner(PICK_W'(out_grant[l])));
        end
      end
    end
  end

  // The response register loads in every cycle, because rsp is read only
  // with rsp_valid, and an enable would put the take on every bit.
  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      bank_word[b] = (RSP_SLICES * SLICE_W)'({bank_rsp_tag[b], bank_rsp_status[b], bank_rsp_data[b]});
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < RSP_SLICES; k++) begin
        logic [SLICE_W-1:0] picked;
        picked = '0;
        for (int b = 0; b < CACHE_BANKS; b++) begin
          if (rsp_select[l][k][b]) begin
            picked |= bank_word[b][k*SLICE_W+:SLICE_W];
          end
        end
        out_word[l][k*SLICE_W+:SLICE_W] <= picked;
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_out
    assign line[l].rsp_valid = out_valid[l];
    assign out_rsp[l]        = line_rsp_t'(out_word[l][RSP_BITS-1:0]);
    assign line[l].rsp       = out_rsp[l];
  end

endmodule
