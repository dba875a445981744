// ============================================================================
// tg_mem_alloc.sv : Read request to port assignment
// ============================================================================

module tg_mem_alloc
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port state
    input logic [READ_PORTS-1:0][TAG_CNT_W-1:0] free_tags,
    input logic [READ_PORTS-1:0]                port_ready,

    // Requesters
    input logic [DIRECT_SRCS-1:0] direct_valid,
    input logic                   stream_valid,
    input logic [ READ_PORTS-1:0] stream_ports,

    // Assignment
    output logic [ READ_PORTS-1:0]            port_take,
    output logic [ READ_PORTS-1:0][SRC_W-1:0] port_src,
    output logic [DIRECT_SRCS-1:0]            direct_take,
    output logic                              stream_take,
    output logic [     PORT_W-1:0]            stream_port
);

  localparam int RANK_W = $clog2(DIRECT_SRCS + 2);
  localparam int SCORE_W = TAG_CNT_W + 1;

  logic [     PORT_W-1:0]                 tie_ptr;
  logic [      SRC_W-1:0]                 src_ptr;
  logic                                   stream_first;

  // Ranking stage
  logic [ READ_PORTS-1:0][   SCORE_W-1:0] score;
  logic [ READ_PORTS-1:0][READ_PORTS-1:0] ahead;
  logic [ READ_PORTS-1:0][    PORT_W-1:0] rank;
  logic [ READ_PORTS-1:0][    PORT_W-1:0] port_at;
  logic [     RANK_W-1:0]                 usable_count;
  logic [ READ_PORTS-1:0]                 rank_usable;
  logic [ READ_PORTS-1:0][    PORT_W-1:0] port_at_q;
  logic [ READ_PORTS-1:0]                 rank_usable_q;

  // Placement stage
  logic [ READ_PORTS-1:0]                 rank_open;
  logic [ READ_PORTS-1:0]                 rank_room;
  logic [DIRECT_SRCS-1:0][     SRC_W-1:0] order;
  logic [DIRECT_SRCS-1:0][    RANK_W-1:0] position;
  logic [     RANK_W-1:0]                 direct_count;
  logic [     RANK_W-1:0]                 stream_floor;
  logic [     RANK_W-1:0]                 stream_rank;
  logic                                   stream_found;

  // ==========================================================================
  // Port ranking, a cycle ahead
  // ==========================================================================
  // Ready ports rank ahead of the others, then by free tags, then by a
  // rotating tie order. The ranks are a permutation, so the port at each rank
  // and whether it was usable are registered, and the placement in the next
  // cycle starts from flops. A port that has since filled or taken its last
  // tag is caught by its present ready, which only closes its rank.
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      score[p] = {port_ready[p], free_tags[p]};
    end

    for (int i = 0; i < READ_PORTS; i++) begin
      for (int j = 0; j < READ_PORTS; j++) begin
        ahead[i][j] = 1'b0;
        if (j != i) begin
          if ((score[j] > score[i]) ||
              ((score[j] == score[i]) &&
               (PORT_W'(PORT_W'(j) - tie_ptr) < PORT_W'(PORT_W'(i) - tie_ptr)))) begin
            ahead[i][j] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    usable_count = '0;
    for (int p = 0; p < READ_PORTS; p++) begin
      usable_count = usable_count + RANK_W'(port_ready[p]);
    end

    for (int i = 0; i < READ_PORTS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < READ_PORTS; j++) begin
        rank[i] = rank[i] + PORT_W'(ahead[i][j]);
      end
    end

    port_at = '0;
    for (int r = 0; r < READ_PORTS; r++) begin
      for (int i = 0; i < READ_PORTS; i++) begin
        if (rank[i] == PORT_W'(r)) begin
          port_at[r] = port_at[r] | PORT_W'(i);
        end
      end
      rank_usable[r] = RANK_W'(r) < usable_count;
    end
  end

  // The reset order ranks the lower port ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_usable_q <= '0;
      for (int r = 0; r < READ_PORTS; r++) begin
        port_at_q[r] <= PORT_W'(r);
      end
    end else begin
      rank_usable_q <= rank_usable;
      port_at_q     <= port_at;
    end
  end

  // ==========================================================================
  // Open ranks
  // ==========================================================================
  always_comb begin
    for (int r = 0; r < READ_PORTS; r++) begin
      rank_open[r] = rank_usable_q[r] && port_ready[port_at_q[r]];
      rank_room[r] = rank_open[r] && stream_ports[port_at_q[r]];
    end
  end

  // ==========================================================================
  // Direct requester order
  // ==========================================================================
  always_comb begin
    direct_count = '0;
    for (int k = 0; k < DIRECT_SRCS; k++) begin
      if (SRC_W'(k) >= src_ptr) begin
        order[k] = SRC_W'(k) - src_ptr;
      end else begin
        order[k] = SRC_W'(k) + SRC_W'(DIRECT_SRCS) - src_ptr;
      end
      direct_count = direct_count + RANK_W'(direct_valid[k]);
    end

    for (int k = 0; k < DIRECT_SRCS; k++) begin
      position[k] = '0;
      for (int j = 0; j < DIRECT_SRCS; j++) begin
        if (direct_valid[j] && (order[j] < order[k])) begin
          position[k] = position[k] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Stream burst placement
  // ==========================================================================
  // The stream candidate goes first on alternate cycles, so four busy miss
  // channels cannot starve prefetch.
  always_comb begin
    stream_floor = stream_first ? '0 : direct_count;

    stream_found = 1'b0;
    stream_rank  = '0;
    for (int r = READ_PORTS - 1; r >= 0; r--) begin
      if ((RANK_W'(r) >= stream_floor) && rank_room[r]) begin
        stream_found = 1'b1;
        stream_rank  = RANK_W'(r);
      end
    end

    stream_take = stream_valid && stream_found;
    stream_port = port_at_q[stream_rank[PORT_W-1:0]];
  end

  // ==========================================================================
  // Port assignment
  // ==========================================================================
  // A direct requester whose rank was closed this cycle waits, and the ranks
  // behind it are not compacted.
  always_comb begin
    logic [RANK_W-1:0] slot;

    port_take   = '0;
    port_src    = '0;
    direct_take = '0;

    for (int k = 0; k < DIRECT_SRCS; k++) begin
      slot = position[k];
      if (stream_take && stream_first && (position[k] >= stream_rank)) begin
        slot = position[k] + 1'b1;
      end
      if (direct_valid[k] && (slot < RANK_W'(READ_PORTS)) && rank_open[slot[PORT_W-1:0]]) begin
        direct_take[k]                         = 1'b1;
        port_take[port_at_q[slot[PORT_W-1:0]]] = 1'b1;
        port_src[port_at_q[slot[PORT_W-1:0]]]  = SRC_W'(k);
      end
    end

    if (stream_take) begin
      port_take[stream_port] = 1'b1;
      port_src[stream_port]  = SRC_W'(SRC_STREAM);
    end
  end

  // ==========================================================================
  // Fairness pointers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tie_ptr      <= '0;
      src_ptr      <= '0;
      stream_first <= 1'b0;
    end else begin
      tie_ptr <= tie_ptr + 1'b1;
      if (|direct_take) begin
        src_ptr <= (src_ptr == SRC_W'(DIRECT_SRCS - 1)) ? '0 : src_ptr + 1'b1;
      end
      if (stream_valid) begin
        stream_first <= !stream_first;
      end
    end
  end

endmodule
