// ============================================================================
// tg_mem_chk.sv : Read port protocol and fill checks
// ============================================================================

module tg_mem_chk
  import tg_pkg::*;
#(
    parameter int MISS_BOUND = 4096
) (
    input logic clk,
    input logic rst_n,

    // AXI4 read masters
    input logic [READ_PORTS-1:0]               m_axi_arvalid,
    input logic [READ_PORTS-1:0]               m_axi_arready,
    input logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid,
    input logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    input logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    input logic [READ_PORTS-1:0][         2:0] m_axi_arsize,
    input logic [READ_PORTS-1:0][         1:0] m_axi_arburst,
    input logic [READ_PORTS-1:0]               m_axi_rvalid,
    input logic [READ_PORTS-1:0]               m_axi_rready,
    input logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid,
    input logic [READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata,
    input logic [READ_PORTS-1:0][         1:0] m_axi_rresp,
    input logic [READ_PORTS-1:0]               m_axi_rlast,

    // Misses and fills
    input logic  [READ_PORTS-1:0] miss_valid,
    input logic  [READ_PORTS-1:0] miss_ready,
    input miss_t [READ_PORTS-1:0] miss,
    input logic  [READ_PORTS-1:0] fill_valid,
    input logic  [READ_PORTS-1:0] fill_ready,
    input fill_t [READ_PORTS-1:0] fill,

    // Command reads
    input logic cmd_req_ready,
    input logic cmd_rsp_valid,

    // Landing buffers
    input logic [READ_PORTS-1:0] landing_full,

    // Read counts and reads in flight
    input logic        [READ_PORTS-1:0] count_valid,
    input read_count_t [READ_PORTS-1:0] count,
    input logic        [   QUERIES-1:0] quiet
);

  localparam int MISS_SLOTS = CACHE_BANKS * CACHE_MSHRS;
  localparam int AGE_W = $clog2(MISS_BOUND + 1);

  logic [READ_PORTS-1:0][PORT_TAGS-1:0]            outstanding;
  logic [READ_PORTS-1:0][PORT_TAGS-1:0][      7:0] burst_len;
  logic [READ_PORTS-1:0][PORT_TAGS-1:0][      7:0] beats;
  logic [READ_PORTS-1:0][   AXI_ID_W:0]            open_bursts;
  logic [MISS_SLOTS-1:0]                           miss_open;
  logic [MISS_SLOTS-1:0][    AGE_W-1:0]            miss_age;
  logic [READ_PORTS-1:0][PORT_TAGS-1:0]            burst_counted;
  logic [READ_PORTS-1:0][PORT_TAGS-1:0][QID_W-1:0] burst_query;
  logic [   QUERIES-1:0][ AXI_ID_W+2:0]            query_bursts;

  // ==========================================================================
  // Outputs in reset
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> (m_axi_arvalid == '0) && (m_axi_rready == '0) && (miss_ready == '0) &&
               (fill_valid == '0) && !cmd_req_ready && !cmd_rsp_valid);

  // ==========================================================================
  // Burst bookkeeping
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      beats       <= '0;
      open_bursts <= '0;
    end else begin
      for (int p = 0; p < READ_PORTS; p++) begin
        logic ar_fire;
        logic r_end;
        ar_fire = m_axi_arvalid[p] && m_axi_arready[p];
        r_end   = m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p];
        if (ar_fire) begin
          outstanding[p][m_axi_arid[p]] <= 1'b1;
          burst_len[p][m_axi_arid[p]]   <= m_axi_arlen[p];
        end
        if (m_axi_rvalid[p] && m_axi_rready[p]) begin
          beats[p][m_axi_rid[p]] <= m_axi_rlast[p] ? 8'd0 : beats[p][m_axi_rid[p]] + 8'd1;
          if (m_axi_rlast[p]) begin
            outstanding[p][m_axi_rid[p]] <= 1'b0;
          end
        end
        open_bursts[p] <= open_bursts[p] + (AXI_ID_W + 1)'(ar_fire) - (AXI_ID_W + 1)'(r_end);
      end
    end
  end

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
    // Handshake stability
    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axi_arvalid[p] && !m_axi_arready[p] |=>
        m_axi_arvalid[p] && $stable(
        m_axi_arid[p]
    ) && $stable(
        m_axi_araddr[p]
    ) && $stable(
        m_axi_arlen[p]
    ) && $stable(
        m_axi_arsize[p]
    ) && $stable(
        m_axi_arburst[p]
    ));

    a_r_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axi_rvalid[p] && !m_axi_rready[p] |=>
        m_axi_rvalid[p] && $stable(
        m_axi_rid[p]
    ) && $stable(
        m_axi_rdata[p]
    ) && $stable(
        m_axi_rresp[p]
    ) && $stable(
        m_axi_rlast[p]
    ));

    // Burst shape
    a_ar_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid[p] |->
        (m_axi_arsize[p] == 3'd6) && (m_axi_arburst[p] == 2'b01) &&
        (m_axi_araddr[p][5:0] == 6'd0) && (m_axi_arlen[p] < 8'(BURST_MAX)));

    a_ar_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid[p] |->
        (7'(m_axi_araddr[p][11:6]) + 7'(m_axi_arlen[p][2:0])) < 7'd64);

    // Tags
    a_id_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid[p] && m_axi_arready[p] |-> !outstanding[p][m_axi_arid[p]]);

    a_tag_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      open_bursts[p] <= (AXI_ID_W + 1)'(PORT_TAGS));

    a_r_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid[p] |-> outstanding[p][m_axi_rid[p]]);

    // Known routing fields, so that an unknown value is caught where it
    // enters rather than in the landing buffer's handshake
    a_r_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid[p] && m_axi_rready[p] |->
        !$isunknown(
        {m_axi_rid[p], m_axi_rlast[p], m_axi_rresp[p]}
    ));

    a_miss_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        miss_valid[p]
    ) && (!miss_valid[p] || !$isunknown(
        miss[p]
    )));

    a_fill_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {fill_valid[p], fill_ready[p]}
    ) && (!fill_valid[p] || !$isunknown(
        {fill[p].bank, fill[p].mshr, fill[p].err}
    )));

    a_r_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid[p] |->
        (m_axi_rlast[p] == (beats[p][m_axi_rid[p]] == burst_len[p][m_axi_rid[p]])));

    // The R channel only stalls on a full landing buffer
    a_rready :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !m_axi_rready[p] |-> landing_full[p]);
  end

  // ==========================================================================
  // Reads in flight per query
  // ==========================================================================
  // A counted AR is the one that read_count reports in its cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_counted <= '0;
      query_bursts  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [AXI_ID_W+2:0] bursts;
        bursts = query_bursts[q];
        for (int p = 0; p < READ_PORTS; p++) begin
          if (m_axi_arvalid[p] && m_axi_arready[p] && count_valid[p] &&
              (count[p].query == QID_W'(q))) begin
            bursts += 1'b1;
          end
          if (m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p] &&
              burst_counted[p][m_axi_rid[p]] && (burst_query[p][m_axi_rid[p]] == QID_W'(q))) begin
            bursts -= 1'b1;
          end
        end
        query_bursts[q] <= bursts;
      end
      for (int p = 0; p < READ_PORTS; p++) begin
        if (m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p]) begin
          burst_counted[p][m_axi_rid[p]] <= 1'b0;
        end
        if (m_axi_arvalid[p] && m_axi_arready[p]) begin
          burst_counted[p][m_axi_arid[p]] <= count_valid[p];
          burst_query[p][m_axi_arid[p]]   <= count[p].query;
        end
      end
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    a_quiet_reads :
    assert property (@(posedge clk) disable iff (!rst_n) (query_bursts[q] != '0) |-> !quiet[q])
    else $error("query %0d quiet with %0d counted bursts outstanding", q, query_bursts[q]);
  end

  // ==========================================================================
  // Every miss answered exactly once
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_open <= '0;
      miss_age  <= '0;
    end else begin
      for (int m = 0; m < MISS_SLOTS; m++) begin
        if (miss_open[m] && (miss_age[m] != AGE_W'(MISS_BOUND))) begin
          miss_age[m] <= miss_age[m] + 1'b1;
        end
      end
      for (int p = 0; p < READ_PORTS; p++) begin
        if (fill_valid[p] && fill_ready[p]) begin
          miss_open[{fill[p].bank, fill[p].mshr}] <= 1'b0;
        end
      end
      for (int p = 0; p < READ_PORTS; p++) begin
        if (miss_valid[p] && miss_ready[p]) begin
          miss_open[{miss[p].bank, miss[p].mshr}] <= 1'b1;
          miss_age[{miss[p].bank, miss[p].mshr}]  <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_miss
    a_miss_new :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid[p] && miss_ready[p] |-> !miss_open[{
      miss[p].bank, miss[p].mshr
    }]);

    a_fill_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid[p] && fill_ready[p] |-> miss_open[{
      fill[p].bank, fill[p].mshr
    }]);

    for (genvar q = p + 1; q < READ_PORTS; q++) begin : g_pair
      a_fill_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[p] && fill_ready[p] && fill_valid[q] && fill_ready[q] |->
          ({fill[p].bank, fill[p].mshr} != {fill[q].bank, fill[q].mshr}));
    end

    a_fill_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_valid[p] && !fill_ready[p] |=> fill_valid[p] && $stable(
        fill[p]
    ));
  end

  for (genvar m = 0; m < MISS_SLOTS; m++) begin : g_age
    a_miss_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_open[m] |-> (miss_age[m] != AGE_W'(MISS_BOUND)));
  end

endmodule
