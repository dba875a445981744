// ============================================================================
// tg_top.sv : Tanager-WCOJ join engine top level
// ============================================================================

module tg_top
  import tg_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // AXI4-Lite register slave
  input  logic                                   s_axil_awvalid,
  output logic                                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]                 s_axil_awaddr,
  input  logic [2:0]                             s_axil_awprot,
  input  logic                                   s_axil_wvalid,
  output logic                                   s_axil_wready,
  input  logic [31:0]                            s_axil_wdata,
  input  logic [3:0]                             s_axil_wstrb,
  output logic                                   s_axil_bvalid,
  input  logic                                   s_axil_bready,
  output logic [1:0]                             s_axil_bresp,
  input  logic                                   s_axil_arvalid,
  output logic                                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]                 s_axil_araddr,
  input  logic [2:0]                             s_axil_arprot,
  output logic                                   s_axil_rvalid,
  input  logic                                   s_axil_rready,
  output logic [31:0]                            s_axil_rdata,
  output logic [1:0]                             s_axil_rresp,

  // AXI4 read masters to HBM
  output logic [READ_PORTS-1:0]                  m_axi_arvalid,
  input  logic [READ_PORTS-1:0]                  m_axi_arready,
  output logic [READ_PORTS-1:0][AXI_ID_W-1:0]    m_axi_arid,
  output logic [READ_PORTS-1:0][ADDR_W-1:0]      m_axi_araddr,
  output logic [READ_PORTS-1:0][7:0]             m_axi_arlen,
  output logic [READ_PORTS-1:0][2:0]             m_axi_arsize,
  output logic [READ_PORTS-1:0][1:0]             m_axi_arburst,
  input  logic [READ_PORTS-1:0]                  m_axi_rvalid,
  output logic [READ_PORTS-1:0]                  m_axi_rready,
  input  logic [READ_PORTS-1:0][AXI_ID_W-1:0]    m_axi_rid,
  input  logic [READ_PORTS-1:0][LINE_W-1:0]      m_axi_rdata,
  input  logic [READ_PORTS-1:0][1:0]             m_axi_rresp,
  input  logic [READ_PORTS-1:0]                  m_axi_rlast,

  // AXI4 write master for output and completion rings
  output logic                                   m_axi_awvalid,
  input  logic                                   m_axi_awready,
  output logic [AXI_ID_W-1:0]                    m_axi_awid,
  output logic [ADDR_W-1:0]                      m_axi_awaddr,
  output logic [7:0]                             m_axi_awlen,
  output logic [2:0]                             m_axi_awsize,
  output logic [1:0]                             m_axi_awburst,
  output logic                                   m_axi_wvalid,
  input  logic                                   m_axi_wready,
  output logic [LINE_W-1:0]                      m_axi_wdata,
  output logic [LINE_BYTES-1:0]                  m_axi_wstrb,
  output logic                                   m_axi_wlast,
  input  logic                                   m_axi_bvalid,
  output logic                                   m_axi_bready,
  input  logic [AXI_ID_W-1:0]                    m_axi_bid,
  input  logic [1:0]                             m_axi_bresp,

  output logic                                   irq
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================
  tg_csr_if        csr ();
  tg_read_count_if read_count ();
  tg_plan_if       plan ();
  tg_ctl_if        ctl ();
  tg_cmd_rd_if     cmd_rd ();
  tg_flush_if      flush ();
  tg_finish_if     finish_bus ();
  tg_fill_if       fill_bus ();
  tg_line_if       line [LANES] ();
  tg_work_if       work [LANES] ();
  tg_split_if      split_bus [LANES] ();
  tg_result_if     result_bus [LANES] ();
  tg_stream_if     stream [LANES] ();
  tg_err_if        lane_err [LANES] ();
  tg_err_if        out_err ();

  logic [QUERIES-1:0]            drained;
  logic [QUERIES-1:0]            out_stalled;
  logic [QUERIES-1:0][CHUNK_W-1:0] root_base;
  logic [QUERIES-1:0]            disp_quiet;
  logic [QUERIES-1:0]            out_quiet;
  logic [QUERIES-1:0]            mem_quiet;
  logic [LANES-1:0][QUERIES-1:0] lane_quiet;
  logic [QUERIES-1:0]            quiet;

  always_comb begin
    quiet = disp_quiet & out_quiet & mem_quiet;
    for (int lane = 0; lane < LANES; lane++) begin
      quiet &= lane_quiet[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_busy
    assign csr.lane_busy[lane] = work[lane].busy;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  tg_regs u_regs (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .csr            (csr.regs),
    .read_count     (read_count.regs),
    .irq            (irq)
  );

  // ==========================================================================
  // Command unit
  // ==========================================================================
  tg_cmd u_cmd (
    .clk     (clk),
    .rst_n   (rst_n),
    .csr     (csr.cmd),
    .rd      (cmd_rd.cmd),
    .plan    (plan.cmd),
    .ctl     (ctl.cmd),
    .flush   (flush.cmd),
    .drained (drained),
    .quiet   (quiet)
  );

  // ==========================================================================
  // Error unit
  // ==========================================================================
  tg_err u_err (
    .clk      (clk),
    .rst_n    (rst_n),
    .csr      (csr.err),
    .ctl      (ctl.err),
    .lane_err (lane_err),
    .out_err  (out_err.err)
  );

  // ==========================================================================
  // Dispatcher
  // ==========================================================================
  tg_disp u_disp (
    .clk         (clk),
    .rst_n       (rst_n),
    .plan        (plan.unit),
    .ctl         (ctl.unit),
    .work        (work),
    .split       (split_bus),
    .finish      (finish_bus.disp),
    .out_stalled (out_stalled),
    .root_base   (root_base),
    .drained     (drained),
    .quiet       (disp_quiet)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tg_lane #(
      .LANE_ID (lane)
    ) u_lane (
      .clk    (clk),
      .rst_n  (rst_n),
      .plan   (plan.unit),
      .ctl    (ctl.unit),
      .work   (work[lane]),
      .split  (split_bus[lane]),
      .line   (line[lane]),
      .stream (stream[lane]),
      .result (result_bus[lane]),
      .err    (lane_err[lane]),
      .quiet  (lane_quiet[lane])
    );
  end

  // ==========================================================================
  // Adjacency cache
  // ==========================================================================
  tg_cache u_cache (
    .clk  (clk),
    .rst_n(rst_n),
    .line (line),
    .fill (fill_bus.cache),
    .csr  (csr.cache)
  );

  // ==========================================================================
  // Read ports
  // ==========================================================================
  tg_mem u_mem (
    .clk           (clk),
    .rst_n         (rst_n),
    .fill          (fill_bus.mem),
    .cmd_rd        (cmd_rd.mem),
    .stream        (stream),
    .read_count    (read_count.mem),
    .quiet         (mem_quiet),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast)
  );

  // ==========================================================================
  // Output unit
  // ==========================================================================
  tg_out u_out (
    .clk           (clk),
    .rst_n         (rst_n),
    .plan          (plan.unit),
    .ctl           (ctl.unit),
    .result        (result_bus),
    .finish        (finish_bus.out),
    .flush         (flush.out),
    .csr           (csr.out),
    .err           (out_err.src),
    .stalled       (out_stalled),
    .quiet         (out_quiet),
    .root_base     (root_base),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp)
  );

endmodule
