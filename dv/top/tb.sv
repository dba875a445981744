// ============================================================================
// tb.sv : Tanager-WCOJ top-level testbench
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import tg_pkg::*;

  // ==========================================================================
  // Memory image, reference model and scoreboard
  // ==========================================================================
  import "DPI-C" function void tg_mem_clear();
  import "DPI-C" function void tg_mem_write8(
    input longint addr,
    input int value
  );
  import "DPI-C" function void tg_mem_write32(
    input longint addr,
    input int value
  );
  import "DPI-C" function void tg_mem_write64(
    input longint addr,
    input longint value
  );
  import "DPI-C" function int tg_mem_read32(input longint addr);
  import "DPI-C" function longint tg_mem_read64(input longint addr);
  import "DPI-C" function void tg_mem_fill(
    input longint addr,
    input longint bytes,
    input int value
  );
  import "DPI-C" function void tg_rel_clear();
  import "DPI-C" function void tg_rel_edge(
    input int src,
    input int dst
  );
  import "DPI-C" function longint tg_rel_staged();
  import "DPI-C" function longint tg_rel_store(
    input longint off_base,
    input longint nbr_base,
    input longint n,
    input int sorted
  );
  import "DPI-C" function longint tg_rel_packed_lines(
    input longint n,
    input int sorted
  );
  import "DPI-C" function longint tg_rel_store_packed(
    input longint off_base,
    input longint nbr_base,
    input longint n,
    input int sorted
  );
  import "DPI-C" function void tg_line_field(
    input longint addr,
    input int bit_offset,
    input int width,
    input longint value
  );
  import "DPI-C" function int tg_graph_load(input string path);
  import "DPI-C" function int tg_ref_run(
    input longint desc,
    input int read_error
  );
  import "DPI-C" function void tg_ref_reset();
  import "DPI-C" function void tg_ref_block_ids(input int ids);
  import "DPI-C" function int tg_ref_status(input int h);
  import "DPI-C" function int tg_ref_fault(input int h);
  import "DPI-C" function int tg_ref_nvars(input int h);
  import "DPI-C" function longint tg_ref_count(input int h);
  import "DPI-C" function longint tg_ref_err_addr(input int h);
  import "DPI-C" function void tg_sb_line(
    input int h,
    input longint addr
  );
  import "DPI-C" function int tg_sb_check(
    input int h,
    input longint seen,
    input int ordered,
    input int subset
  );
  import "DPI-C" function longint tg_case_count(
    input string path,
    input string name,
    input string kind
  );

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD0 = 12'h008;
  localparam logic [11:0] REG_BUILD1 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_DESC_BASE_LO = 12'h020;
  localparam logic [11:0] REG_DESC_BASE_HI = 12'h024;
  localparam logic [11:0] REG_DESC_SIZE = 12'h028;
  localparam logic [11:0] REG_DESC_PROD = 12'h02C;
  localparam logic [11:0] REG_DESC_CONS = 12'h030;
  localparam logic [11:0] REG_CMPL_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CMPL_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CMPL_SIZE = 12'h048;
  localparam logic [11:0] REG_CMPL_PROD = 12'h04C;
  localparam logic [11:0] REG_CMPL_CONS = 12'h050;
  localparam logic [11:0] REG_LANE_BUSY = 12'h100;
  localparam logic [11:0] REG_SLOT = 12'h200;

  localparam logic [11:0] SLOT_STATE = 12'h00;
  localparam logic [11:0] SLOT_ABORT = 12'h04;
  localparam logic [11:0] SLOT_OUT_PROD = 12'h08;
  localparam logic [11:0] SLOT_OUT_CONS = 12'h0C;
  localparam logic [11:0] SLOT_CYCLES = 12'h10;
  localparam logic [11:0] SLOT_READS = 12'h18;
  localparam logic [11:0] SLOT_COUNT = 12'h20;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam int MAX_QUERIES = 64;
  localparam int IN_FLIGHT = QUERIES;
  localparam longint KEY_SPACE = 64'h1_0000_0000;

  // consumer behaviour of the host per output ring
  localparam int CONSUME_NORMAL = 0;
  localparam int CONSUME_SLOW = 1;
  localparam int CONSUME_NONE = 2;
  localparam int CONSUME_EVERY = 3;

  // ==========================================================================
  // Clock, reset and the block
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #0.87 clk = ~clk;

  logic                                 s_axil_awvalid;
  logic                                 s_axil_awready;
  logic [AXIL_ADDR_W-1:0]               s_axil_awaddr;
  logic [            2:0]               s_axil_awprot;
  logic                                 s_axil_wvalid;
  logic                                 s_axil_wready;
  logic [           31:0]               s_axil_wdata;
  logic [            3:0]               s_axil_wstrb;
  logic                                 s_axil_bvalid;
  logic                                 s_axil_bready;
  logic [            1:0]               s_axil_bresp;
  logic                                 s_axil_arvalid;
  logic                                 s_axil_arready;
  logic [AXIL_ADDR_W-1:0]               s_axil_araddr;
  logic [            2:0]               s_axil_arprot;
  logic                                 s_axil_rvalid;
  logic                                 s_axil_rready;
  logic [           31:0]               s_axil_rdata;
  logic [            1:0]               s_axil_rresp;

  logic [ READ_PORTS-1:0]               m_axi_arvalid;
  logic [ READ_PORTS-1:0]               m_axi_arready;
  logic [ READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid;
  logic [ READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr;
  logic [ READ_PORTS-1:0][         7:0] m_axi_arlen;
  logic [ READ_PORTS-1:0][         2:0] m_axi_arsize;
  logic [ READ_PORTS-1:0][         1:0] m_axi_arburst;
  logic [ READ_PORTS-1:0]               m_axi_rvalid;
  logic [ READ_PORTS-1:0]               m_axi_rready;
  logic [ READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid;
  logic [ READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata;
  logic [ READ_PORTS-1:0][         1:0] m_axi_rresp;
  logic [ READ_PORTS-1:0]               m_axi_rlast;

  logic                                 m_axi_awvalid;
  logic                                 m_axi_awready;
  logic [   AXI_ID_W-1:0]               m_axi_awid;
  logic [     ADDR_W-1:0]               m_axi_awaddr;
  logic [            7:0]               m_axi_awlen;
  logic [            2:0]               m_axi_awsize;
  logic [            1:0]               m_axi_awburst;
  logic                                 m_axi_wvalid;
  logic                                 m_axi_wready;
  logic [     LINE_W-1:0]               m_axi_wdata;
  logic [ LINE_BYTES-1:0]               m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_bvalid;
  logic                                 m_axi_bready;
  logic [   AXI_ID_W-1:0]               m_axi_bid;
  logic [            1:0]               m_axi_bresp;

  logic                                 irq;

  logic                                 wr_done;
  logic [   AXI_ID_W-1:0]               wr_id;
  logic [     ADDR_W-1:0]               wr_addr;
  logic [     LINE_W-1:0]               wr_data;
  logic [ LINE_BYTES-1:0]               wr_strb;
  logic [            1:0]               wr_resp;

  tg_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
      .m_axi_rlast   (m_axi_rlast),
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
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  tg_tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .wr_done(wr_done),
      .wr_id  (wr_id),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_resp(wr_resp)
  );

  tg_tb_axil_host host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tg_tb_axi_chk chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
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

  // ==========================================================================
  // Run state
  // ==========================================================================
  longint cycle = 0;
  longint watchdog_limit = 20_000_000;
  longint budget_base = 400_000;
  int     errors = 0;
  string  cases_dir = "dv/tests/cases";
  string  case_name = "rmat_s6";
  string  pack_mode = "none";
  bit     irq_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_limit) begin
      $error("watchdog: test still running after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ==========================================================================
  // Query table
  // ==========================================================================
  localparam int FORMAT_PLAIN = 0;
  localparam int FORMAT_PACKED = 1;

  typedef struct {
    longint off_base;
    longint nbr_base;
    longint n;
    longint e;
    int     format;
  } tb_rel_t;

  typedef struct {
    int     natoms;
    int     rel[ATOMS];
    int     src[ATOMS];
    int     gt_mask;
    int     lt_mask;
    int     ne_mask;
    bit     label;
    longint label_base;
    longint label_n;
  } tb_var_t;

  typedef struct {
    longint      desc;
    logic [15:0] tag;
    int          form;
    bit          ordered;
    longint      limit;
    int          nvars;
    longint      ring_base;
    int          ring_log2;
    int          consume;
    int          expect_status;
    bit          allow_ok;
    bit          read_error;
    int          handle;
    bit          submitted;
    bit          done;
    int          slot;
    longint      cons;
    longint      cons_visible;
    int          desc_index;
    longint      doorbell_cycle;
    longint      record_cycle;
    longint      ring_writes;
    int          last_strobe_bytes;
    bit          partial_seen;
    int          status;
    longint      count;
    longint      reads;
    longint      cycles;
  } tb_query_t;

  tb_query_t queries                        [MAX_QUERIES];
  int        query_count = 0;
  tb_rel_t   plan_rel                       [  RELATIONS];
  tb_var_t   plan_var                       [     LEVELS];
  tb_rel_t   packed_twin                    [longint];
  longint    next_free = 64'h7A50_0000_0000;
  longint    desc_base;
  longint    cmpl_base;
  int        desc_log2 = 4;
  int        cmpl_log2 = 4;
  int        desc_prod = 0;
  int        cmpl_cons = 0;
  int        pending                        [          $];
  int        active                         [          $];

  // ==========================================================================
  // Memory layout
  // ==========================================================================
  // Regions start at a random line offset so that lists cross 4 KiB
  // boundaries at varied places.
  longint    region_low                     [          $];
  longint    region_high                    [          $];

  function automatic longint alloc(longint bytes);
    longint base = next_free + 64 * $urandom_range(63);
    next_free = (base + bytes + 4095 + 4096) & ~longint'(4095);
    region_low.push_back(base);
    region_high.push_back(base + bytes);
    return base;
  endfunction

  // Every line the block reads must touch a region the host laid out, which
  // also catches a list read past the end of its neighbor array.
  always @(posedge clk) begin
    if (rst_n)
      for (int p = 0; p < READ_PORTS; p++)
      if (m_axi_arvalid[p] && m_axi_arready[p])
        for (int beat = 0; beat <= int'(m_axi_arlen[p]); beat++) begin
          automatic longint line = longint'(m_axi_araddr[p]) + 64 * beat;
          automatic bit     covered = 0;
          foreach (region_low[r]) covered |= line < region_high[r] && line + 64 > region_low[r];
          if (!covered)
            fail($sformatf("port %0d reads line 0x%012x outside every laid-out region", p, line));
        end
  end

  // ==========================================================================
  // Read bounds from the plans
  // ==========================================================================
  // Each submitted query may read the descriptor ring, its own plan lines,
  // and the offset, neighbor and label arrays its plan names. The ranges are
  // taken from the descriptor copy in the ring and from the plan in the image.
  longint read_low  [MAX_QUERIES][$];
  longint read_high [MAX_QUERIES][$];

  function automatic void note_range(int index, longint low, longint bytes);
    if (bytes <= 0) return;
    read_low[index].push_back(low);
    read_high[index].push_back(low + bytes);
  endfunction

  function automatic void note_reads(int index, longint desc);
    longint plan  = tg_mem_read64(desc + 'h20);
    int     lines = tg_mem_read32(desc + 'h04) >> 8 & 8'hFF;
    int     nrel  = tg_mem_read32(desc + 'h04) & 8'hFF;
    int     nvars = tg_mem_read32(desc) >> 24 & 8'hFF;
    read_low[index].delete();
    read_high[index].delete();
    note_range(index, plan, 64 * lines);
    for (int r = 0; r < nrel && r < RELATIONS; r++) begin
      longint off_base = tg_mem_read64(plan + 32 * r + 'h00);
      longint nbr_base = tg_mem_read64(plan + 32 * r + 'h08);
      longint n        = tg_mem_read64(plan + 32 * r + 'h10);
      longint e        = tg_mem_read64(plan + 32 * r + 'h18) & 64'hFF_FFFF_FFFF;
      bit     is_packed = (tg_mem_read32(plan + 32 * r + 'h1C) >> 8 & 8'hFF) == FORMAT_PACKED;
      note_range(index, off_base, 8 * (n + 1));
      note_range(index, nbr_base, is_packed ? 64 * e : 4 * e);
    end
    for (int v = 0; v < nvars && v < LEVELS; v++) begin
      longint record = plan + 256 + 32 * v;
      if ((tg_mem_read32(record + 'h08) & 1) != 0)
        note_range(index, tg_mem_read64(record + 'h10), (tg_mem_read64(record + 'h18) + 7) / 8);
    end
  endfunction

  function automatic bit line_readable(longint line);
    if (line < desc_base + (longint'(64) << desc_log2) && line + 64 > desc_base) return 1;
    for (int i = 0; i < query_count; i++) begin
      if (!queries[i].submitted || queries[i].done) continue;
      for (int k = 0; k < read_low[i].size(); k++)
      if (line < read_high[i][k] && line + 64 > read_low[i][k]) return 1;
    end
    return 0;
  endfunction

  function automatic bit burst_readable(logic [ADDR_W-1:0] addr, logic [7:0] len);
    for (int beat = 0; beat <= int'(len); beat++)
    if (!line_readable(longint'(addr) + 64 * beat)) return 0;
    return 1;
  endfunction

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read_bounds
    a_read_planned :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid[p] && m_axi_arready[p] |-> burst_readable(m_axi_araddr[p], m_axi_arlen[p]))
    else $error("port %0d reads 0x%012x, %0d lines, outside the plans of the running queries",
                p, m_axi_araddr[p], m_axi_arlen[p] + 1);
  end

  function automatic void reset_layout();
    tg_mem_clear();
    tg_ref_reset();
    query_count = 0;
    next_free   = 64'h7A50_0000_0000;
    region_low.delete();
    region_high.delete();
    packed_twin.delete();
    mem.clear_error_ranges();
  endfunction

  // Store the staged edges as a relation with n sources. With +PACKED=all
  // the relation is packed, and with +PACKED=mixed it is stored in both
  // forms, the packed copy kept for write_plan. A format given here wins.
  function automatic tb_rel_t store_plain(longint n, bit sorted);
    tb_rel_t rel;
    longint  staged = tg_rel_staged();
    rel.n        = n;
    rel.off_base = alloc(8 * (n + 1));
    rel.nbr_base = alloc(4 * staged + 64);
    rel.e        = tg_rel_store(rel.off_base, rel.nbr_base, n, int'(sorted));
    rel.format   = FORMAT_PLAIN;
    if (rel.e < 0) fail("relation staging failed");
    return rel;
  endfunction

  function automatic tb_rel_t store_packed(longint n, bit sorted);
    tb_rel_t rel;
    longint  lines = tg_rel_packed_lines(n, int'(sorted));
    rel.n        = n;
    rel.off_base = alloc(8 * (n + 1));
    rel.nbr_base = alloc(64 * (lines < 0 ? 0 : lines) + 64);
    rel.e        = tg_rel_store_packed(rel.off_base, rel.nbr_base, n, int'(sorted));
    rel.format   = FORMAT_PACKED;
    if (lines < 0 || rel.e != lines) fail("packed relation staging failed");
    return rel;
  endfunction

  function automatic tb_rel_t store_relation(longint n, bit sorted, int format = -1);
    tb_rel_t rel;
    if (format == FORMAT_PACKED || (format < 0 && pack_mode == "all")) rel = store_packed(n, sorted);
    else begin
      rel = store_plain(n, sorted);
      if (format < 0 && pack_mode == "mixed") packed_twin[rel.off_base] = store_packed(n, sorted);
    end
    tg_rel_clear();
    return rel;
  endfunction

  function automatic tb_rel_t load_graph(string name);
    int n = tg_graph_load({cases_dir, "/", name, ".txt"});
    if (n < 0) begin
      fail($sformatf("cannot load graph %s", name));
      n = 0;
    end
    return store_relation(n, 1'b1);
  endfunction

  // ==========================================================================
  // Plans and descriptors
  // ==========================================================================
  function automatic void plan_clear();
    foreach (plan_rel[r]) plan_rel[r] = '{default: 0};
    foreach (plan_var[v]) begin
      plan_var[v] = '{default: 0};
      foreach (plan_var[v].rel[i]) begin
        plan_var[v].rel[i] = 0;
        plan_var[v].src[i] = 0;
      end
    end
  endfunction

  function automatic void plan_atom(int v, int rel, int src);
    plan_var[v].rel[plan_var[v].natoms] = rel;
    plan_var[v].src[plan_var[v].natoms] = src;
    plan_var[v].natoms++;
  endfunction

  // Triangle a, b, c over E(a,b), E(a,c), E(b,c), optionally with a < b < c.
  function automatic void plan_triangle(tb_rel_t edges, bit sorted);
    plan_clear();
    plan_rel[0] = edges;
    plan_atom(1, 0, 0);
    plan_atom(2, 0, 0);
    plan_atom(2, 0, 1);
    if (sorted) begin
      plan_var[1].gt_mask = 1;
      plan_var[2].gt_mask = 2;
    end
  endfunction

  // Closed 4-walk a, b, c, d over E(a,b), E(b,c), E(c,d), E(a,d), optionally
  // with c != a and d != b, which leaves the 4-cycles, each listed 8 times.
  function automatic void plan_cycle4(tb_rel_t edges, bit distinct = 0);
    plan_clear();
    plan_rel[0] = edges;
    plan_atom(1, 0, 0);
    plan_atom(2, 0, 1);
    plan_atom(3, 0, 2);
    plan_atom(3, 0, 0);
    if (distinct) begin
      plan_var[2].ne_mask = 1;
      plan_var[3].ne_mask = 2;
    end
  endfunction

  // 4-clique a < b < c < d.
  function automatic void plan_clique4(tb_rel_t edges);
    plan_clear();
    plan_rel[0] = edges;
    for (int v = 1; v < 4; v++) begin
      for (int s = 0; s < v; s++) plan_atom(v, 0, s);
      plan_var[v].gt_mask = 1 << (v - 1);
    end
  endfunction

  function automatic longint write_plan(int nvars, int nrel);
    longint plan = alloc(256 + 32 * LEVELS);
    for (int r = 0; r < nrel; r++) begin
      tg_mem_write64(plan + 32 * r + 'h00, plan_rel[r].off_base);
      tg_mem_write64(plan + 32 * r + 'h08, plan_rel[r].nbr_base);
      tg_mem_write64(plan + 32 * r + 'h10, plan_rel[r].n);
      tg_mem_write64(plan + 32 * r + 'h18, plan_rel[r].e | longint'(plan_rel[r].format) << 40);
    end
    for (int v = 0; v < nvars; v++) begin
      longint record = plan + 256 + 32 * v;
      tg_mem_write8(record + 'h00, plan_var[v].natoms);
      tg_mem_write8(record + 'h01, plan_var[v].gt_mask);
      tg_mem_write8(record + 'h02, plan_var[v].lt_mask);
      tg_mem_write8(record + 'h03, plan_var[v].ne_mask);
      for (int i = 0; i < ATOMS; i++)
      tg_mem_write8(record + 'h04 + i,
                    i < plan_var[v].natoms ? (plan_var[v].src[i] << 4) | plan_var[v].rel[i] : 0);
      tg_mem_write8(record + 'h08, plan_var[v].label);
      tg_mem_write64(record + 'h10, plan_var[v].label_base);
      tg_mem_write64(record + 'h18, plan_var[v].label_n);
    end
    return plan;
  endfunction

  // With +PACKED=mixed, atom i of variable v takes the packed copy of its
  // relation when v + i is odd, so that the atoms of one variable mix both
  // forms. The copies are added as relation records after the plan's own.
  function automatic int mix_formats(int nvars, int nrel);
    int used = nrel;
    for (int v = 1; v < nvars; v++)
      for (int i = 0; i < plan_var[v].natoms; i++) begin
        longint key = plan_rel[plan_var[v].rel[i]].off_base;
        int     twin = -1;
        if ((v + i) % 2 == 0 || !packed_twin.exists(key)) continue;
        for (int r = nrel; r < used; r++) if (plan_rel[r].off_base == packed_twin[key].off_base) twin = r;
        if (twin < 0 && used < RELATIONS) begin
          twin = used++;
          plan_rel[twin] = packed_twin[key];
        end
        if (twin >= 0) plan_var[v].rel[i] = twin;
      end
    for (int v = 1; v < nvars; v++)
      for (int i = 0; i < plan_var[v].natoms; i++) if (plan_var[v].rel[i] >= used) used = plan_var[v].rel[i] + 1;
    return used;
  endfunction

  // Build a query from the current plan. Returns its index in the table.
  function automatic int query_new(int form, int nvars, int nrel, longint limit = 0,
                                   bit ordered = 0, int ring_log2 = 6, longint root_lo = -1,
                                   longint root_hi = -1);
    int        index = query_count++;
    tb_query_t q = '{default: 0};
    longint    plan;
    if (pack_mode == "mixed") nrel = mix_formats(nvars, nrel);
    plan = write_plan(nvars, nrel);
    q.desc          = alloc(64);
    q.tag           = 16'hA000 + 16'(index * 37);
    q.form          = form;
    q.ordered       = ordered;
    q.limit         = limit;
    q.nvars         = nvars;
    q.ring_log2     = ring_log2;
    q.ring_base     = form == 1 ? 0 : alloc(longint'(64) << ring_log2);
    q.expect_status = -1;
    q.slot          = -1;
    q.handle        = -1;
    tg_mem_write8(q.desc + 'h00, 8'h01);
    tg_mem_write8(q.desc + 'h01, form);
    tg_mem_write8(q.desc + 'h02, {6'b0, root_lo >= 0, ordered});
    tg_mem_write8(q.desc + 'h03, nvars);
    tg_mem_write8(q.desc + 'h04, nrel);
    tg_mem_write8(q.desc + 'h05, 4 + (nvars + 1) / 2);
    tg_mem_write8(q.desc + 'h06, q.tag[7:0]);
    tg_mem_write8(q.desc + 'h07, q.tag[15:8]);
    tg_mem_write64(q.desc + 'h08, limit);
    tg_mem_write64(q.desc + 'h10, root_lo >= 0 ? root_lo : 0);
    tg_mem_write64(q.desc + 'h18, root_lo >= 0 ? root_hi : 0);
    tg_mem_write64(q.desc + 'h20, plan);
    tg_mem_write64(q.desc + 'h28, q.ring_base);
    tg_mem_write8(q.desc + 'h30, ring_log2);
    queries[index] = q;
    return index;
  endfunction

  function automatic longint plan_of(int index);
    return tg_mem_read64(queries[index].desc + 'h20);
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  // One process drives the register master, so that its tasks are expanded
  // once and not at every call site.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } reg_response_t;

  mailbox #(reg_request_t)  reg_requests = new();
  mailbox #(reg_response_t) reg_responses = new();
  semaphore                 reg_lock = new(1);

  initial begin
    reg_request_t  request;
    reg_response_t response;
    forever begin
      reg_requests.get(request);
      response.data = 'x;
      if (request.write) host.write(request.addr, request.data, request.strb, response.resp);
      else host.read(request.addr, response.data, response.resp);
      reg_responses.put(response);
    end
  end

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] read_data,
                            output logic [1:0] resp);
    reg_request_t  request;
    reg_response_t response;
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.strb  = strb;
    reg_lock.get(1);
    reg_requests.put(request);
    reg_responses.get(response);
    reg_lock.put(1);
    read_data = response.data;
    resp      = response.resp;
  endtask

  // Drop requests and responses cut short by a reset.
  function automatic void reg_flush();
    reg_request_t  request;
    reg_response_t response;
    while (reg_requests.try_get(request) > 0);
    while (reg_responses.try_get(response) > 0);
    reg_lock = new(1);
  endfunction

  task automatic reg_write(logic [11:0] addr, logic [31:0] data,
                           logic [1:0] expect_resp = RESP_OKAY);
    logic [31:0] unused;
    logic [ 1:0] resp;
    reg_access(1'b1, addr, data, 4'hF, unused, resp);
    if (resp !== expect_resp && rst_n)
      fail($sformatf("write of 0x%03x answered %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    reg_access(1'b0, addr, 32'h0, 4'h0, data, resp);
    if (resp !== expect_resp && rst_n)
      fail($sformatf("read of 0x%03x answered %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_read64(logic [11:0] addr, output longint value);
    logic [31:0] low, high;
    reg_read(addr, low);
    reg_read(addr + 4, high);
    value = {high, low};
  endtask

  function automatic logic [11:0] slot_reg(int slot, logic [11:0] offset);
    return REG_SLOT + 12'(slot * 'h40) + offset;
  endfunction

  // ==========================================================================
  // Reset and set-up
  // ==========================================================================
  task automatic apply_reset(int cycles_low = 16);
    host.abandon();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles_low) @(posedge clk);
    reg_flush();
    rst_n <= 1'b1;
  endtask

  // A ring given an address of its own lies outside the allocator's space
  function automatic longint place(longint base, longint bytes);
    region_low.push_back(base);
    region_high.push_back(base + bytes);
    return base;
  endfunction

  task automatic setup_rings(int desc_size_log2 = 4, int cmpl_size_log2 = 4, bit irq_on = 1,
                             longint desc_at = -1, longint cmpl_at = -1);
    desc_log2 = desc_size_log2;
    cmpl_log2 = cmpl_size_log2;
    desc_base = desc_at < 0 ? alloc(64 << desc_log2) : place(desc_at, 64 << desc_log2);
    cmpl_base = cmpl_at < 0 ? alloc(64 << cmpl_log2) : place(cmpl_at, 64 << cmpl_log2);
    desc_prod = 0;
    cmpl_cons = 0;
    tg_mem_fill(cmpl_base, 64 << cmpl_log2, 8'hEE);
    reg_write(REG_DESC_BASE_LO, desc_base[31:0]);
    reg_write(REG_DESC_BASE_HI, {16'b0, desc_base[47:32]});
    reg_write(REG_DESC_SIZE, desc_log2);
    reg_write(REG_CMPL_BASE_LO, cmpl_base[31:0]);
    reg_write(REG_CMPL_BASE_HI, {16'b0, cmpl_base[47:32]});
    reg_write(REG_CMPL_SIZE, cmpl_log2);
    reg_write(REG_IRQ_ENABLE, irq_on ? 32'h3 : 32'h0);
    reg_write(REG_CTRL, 32'h1);
  endtask

  always @(posedge clk) if (irq) irq_seen <= 1'b1;

  // ==========================================================================
  // Write monitor
  // ==========================================================================
  // Maps every write to its output ring or to the completion ring, and checks
  // the ring's fill limit, line order and tail strobes.
  always @(posedge clk) begin
    if (rst_n && wr_done) begin
      automatic longint addr = longint'(wr_addr);
      automatic bit     matched = 0;
      if (wr_id == 4) begin
        matched = 1;
        if (addr < cmpl_base || addr >= cmpl_base + (64 << cmpl_log2))
          fail($sformatf("completion record written at 0x%012x, outside the completion ring", addr
               ));
        for (int i = 0; i < query_count; i++)
        if (queries[i].submitted && !queries[i].done && wr_data[15:0] == queries[i].tag &&
              queries[i].record_cycle == 0)
          queries[i].record_cycle = cycle;
      end
      for (int i = 0; i < query_count && !matched; i++) begin
        if (!queries[i].submitted || queries[i].done || queries[i].form == 1) continue;
        if (addr >= queries[i].ring_base && addr < queries[i].ring_base + (longint'(64) << queries[i].ring_log2)) begin
          automatic longint size = 64'(1) << queries[i].ring_log2;
          automatic longint expected = queries[i].ring_base + 64 * (queries[i].ring_writes % size);
          automatic int     bytes = $countones(wr_strb);
          matched = 1;
          if (addr != expected)
            fail($sformatf(
                 "query %0d: ring line %0d written at 0x%012x, expected 0x%012x",
                 i,
                 queries[i].ring_writes,
                 addr,
                 expected
                 ));
          if (queries[i].ring_writes >= queries[i].cons_visible + size)
            fail($sformatf(
                 "query %0d: ring line %0d written while the host had consumed only %0d of %0d",
                 i,
                 queries[i].ring_writes,
                 queries[i].cons_visible,
                 size
                 ));
          if (queries[i].slot >= 0 && wr_id != queries[i].slot)
            fail($sformatf(
                 "query %0d: ring write with AWID %0d, slot is %0d", i, wr_id, queries[i].slot));
          if (queries[i].partial_seen)
            fail($sformatf("query %0d: ring line written after a partial line", i));
          if (wr_strb != (LINE_BYTES'(1) << bytes) - 1 && bytes != LINE_BYTES)
            fail($sformatf("query %0d: strobe 0x%016x is not a byte prefix", i, wr_strb));
          queries[i].partial_seen      = bytes != LINE_BYTES;
          queries[i].last_strobe_bytes = bytes;
          queries[i].ring_writes++;
        end
      end
      if (!matched) fail($sformatf("write with AWID %0d at 0x%012x hits no ring", wr_id, addr));
    end
  end

  // ==========================================================================
  // Host model
  // ==========================================================================
  // Copy the descriptor into the ring and run the reference model on it.
  function automatic void submit(int index);
    longint slot_addr = desc_base + 64 * (desc_prod % (1 << desc_log2));
    for (int b = 0; b < 64; b += 8)
    tg_mem_write64(slot_addr + b, tg_mem_read64(queries[index].desc + b));
    queries[index].handle       = tg_ref_run(slot_addr, int'(queries[index].read_error));
    note_reads(index, slot_addr);
    queries[index].desc_index   = desc_prod;
    queries[index].submitted    = 1;
    queries[index].cons_visible = 0;
    desc_prod++;
  endfunction

  task automatic locate_slots();
    logic [31:0] state;
    for (int s = 0; s < QUERIES; s++) begin
      reg_read(slot_reg(s, SLOT_STATE), state);
      if (state[2:0] == 0) continue;
      foreach (active[a])
      if (queries[active[a]].tag == state[31:16] && queries[active[a]].slot < 0)
        queries[active[a]].slot = s;
    end
  endtask

  // Every tuple word taken from the ring, for the exactly-once check
  int unsigned ring_words[MAX_QUERIES][$];

  task automatic take_lines(int index, longint upto);
    longint size = 64'(1) << queries[index].ring_log2;
    while (queries[index].cons < upto) begin
      longint line = queries[index].ring_base + 64 * (queries[index].cons % size);
      tg_sb_line(queries[index].handle, line);
      for (int w = 0; w < 16; w++) ring_words[index].push_back(tg_mem_read32(line + 4 * w));
      queries[index].cons++;
    end
  endtask

  // Each tuple the block counted must appear once in the ring, and the count
  // must equal the complete tuples in the lines it wrote.
  function automatic void check_once(int index, longint count, bit lines_lost);
    int     nvars = queries[index].nvars;
    longint written;
    longint emitted;
    bit     seen[string];
    if (nvars == 0) return;
    written = queries[index].ring_writes == 0 ? 0 :
        64 * (queries[index].ring_writes - 1) + queries[index].last_strobe_bytes;
    emitted = written / (4 * nvars);
    if (!lines_lost && emitted != count)
      fail($sformatf("query %0d: count %0d, but %0d tuples were emitted", index, count, emitted));
    for (longint t = 0; t < count && (t + 1) * nvars <= ring_words[index].size(); t++) begin
      string key = "";
      for (int v = 0; v < nvars; v++)
      key = {key, v == 0 ? "" : ", ", $sformatf("0x%08x", ring_words[index][t*nvars+v])};
      if (seen.exists(key)) begin
        fail($sformatf("query %0d: tuple (%s) emitted twice", index, key));
        break;
      end
      seen[key] = 1;
    end
    ring_words[index].delete();
  endfunction

  task automatic consume(int index);
    logic [31:0] state, produced;
    longint upto;
    int     slot = queries[index].slot;
    if (queries[index].consume == CONSUME_NONE || slot < 0) return;
    reg_read(slot_reg(slot, SLOT_STATE), state);
    if (state[31:16] != queries[index].tag || state[2:0] == 0) return;
    reg_read(slot_reg(slot, SLOT_OUT_PROD), produced);
    if (produced > queries[index].ring_writes)
      fail($sformatf(
           "query %0d: OUT_PROD %0d in slot %0d, but only %0d lines were written",
           index,
           produced,
           slot,
           queries[index].ring_writes
           ));
    upto = produced;
    if (queries[index].consume == CONSUME_SLOW && upto > queries[index].cons) begin
      upto = queries[index].cons + 1;
      repeat ($urandom_range(200, 50)) @(posedge clk);
    end
    if (upto == queries[index].cons && queries[index].consume != CONSUME_EVERY) return;
    take_lines(index, upto);
    reg_write(slot_reg(slot, SLOT_OUT_CONS), queries[index].cons[31:0]);
  endtask

  // The block may act on OUT_CONS as soon as it takes the write, before its
  // response, so the ring limit follows the register write handshakes.
  logic [AXIL_ADDR_W-1:0] lite_addr;
  logic [           31:0] lite_data;
  bit lite_have_addr, lite_have_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      lite_have_addr <= 0;
      lite_have_data <= 0;
    end else begin
      automatic bit                     have_addr = lite_have_addr;
      automatic bit                     have_data = lite_have_data;
      automatic logic [AXIL_ADDR_W-1:0] addr = lite_addr;
      automatic logic [           31:0] data = lite_data;
      if (s_axil_awvalid && s_axil_awready) begin
        have_addr = 1;
        addr      = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        have_data = 1;
        data      = s_axil_wdata;
      end
      if (have_addr && have_data) begin
        for (int s = 0; s < QUERIES; s++)
        if (addr == slot_reg(s, SLOT_OUT_CONS))
          for (int i = 0; i < query_count; i++)
          if (queries[i].slot == s && queries[i].submitted && !queries[i].done)
            queries[i].cons_visible = data;
        have_addr = 0;
        have_data = 0;
      end
      lite_have_addr <= have_addr;
      lite_have_data <= have_data;
      lite_addr      <= addr;
      lite_data      <= data;
    end
  end

  function automatic int expected_status(int index, int status);
    int model = tg_ref_status(queries[index].handle);
    if (queries[index].expect_status >= 0) begin
      if (status == queries[index].expect_status) return status;
      if (queries[index].allow_ok && status == model) return status;
      return queries[index].expect_status;
    end
    if (model == ST_OK && queries[index].form == 0 && queries[index].limit != 0) begin
      longint total = tg_ref_count(queries[index].handle);
      if (total >= queries[index].limit) return ST_LIMIT;
    end
    return model;
  endfunction

  task automatic process_record(int position);
    longint        rec = cmpl_base + 64 * (position % (1 << cmpl_log2));
    logic   [15:0] tag = 16'(tg_mem_read32(rec));
    int            slot = (tg_mem_read32(rec) >> 16) & 8'hFF;
    int            status = (tg_mem_read32(rec) >> 24) & 8'hFF;
    int            fault = tg_mem_read32(rec + 4) & 8'hFF;
    longint        count = tg_mem_read64(rec + 'h08);
    longint        cycles = tg_mem_read64(rec + 'h10);
    longint        reads = tg_mem_read64(rec + 'h18);
    longint        err_addr = tg_mem_read64(rec + 'h20);
    int            desc_index = tg_mem_read32(rec + 'h28);
    longint        out_lines = longint'(unsigned'(tg_mem_read32(rec + 'h2C)));
    int            index = -1;
    int            want;
    int            handle;

    foreach (active[a]) if (queries[active[a]].tag == tag) index = active[a];
    if (index < 0) begin
      fail($sformatf("completion record %0d carries tag 0x%04x of no running query", position, tag
           ));
      return;
    end
    handle = queries[index].handle;
    want = expected_status(index, status);
    queries[index].done = 1;
    queries[index].status = status;
    queries[index].count = count;
    queries[index].reads = reads;
    queries[index].cycles = cycles;
    if (queries[index].record_cycle == 0) queries[index].record_cycle = cycle;
    active = active.find(x) with (x != index);

    $display(
        "[%0d] query %0d tag 0x%04x slot %0d status %0d fault %0d count %0d reads %0d cycles %0d lines %0d",
        cycle, index, tag, slot, status, fault, count, reads, cycles, out_lines);

    // header
    if (status != want) fail($sformatf("query %0d: status %0d, expected %0d", index, status, want));
    if (status == ST_DESC_FAULT) begin
      if (slot != 8'hFF)
        fail($sformatf("query %0d: descriptor fault in slot %0d, expected 0xFF", index, slot));
      if (fault != tg_ref_fault(handle))
        fail($sformatf("query %0d: fault code %0d, expected %0d", index, fault, tg_ref_fault(handle)
             ));
    end else begin
      if (slot >= QUERIES) fail($sformatf("query %0d: slot %0d", index, slot));
      if (queries[index].slot >= 0 && slot != queries[index].slot)
        fail($sformatf(
             "query %0d: record slot %0d, Q_STATE showed slot %0d", index, slot, queries[index].slot
             ));
      if (fault != 0)
        fail($sformatf("query %0d: fault code %0d with status %0d", index, fault, status));
      if (cycles == 0) fail($sformatf("query %0d: zero cycles", index));
    end
    if (desc_index != queries[index].desc_index)
      fail($sformatf(
           "query %0d: desc_index %0d, expected %0d", index, desc_index, queries[index].desc_index
           ));
    if (((tg_mem_read32(
            rec + 4
        ) >> 8) != 0) || tg_mem_read64(
            rec + 'h30
        ) != 0 || tg_mem_read64(
            rec + 'h38
        ) != 0)
      fail($sformatf("query %0d: reserved bytes of the record are not zero", index));
    if ((status == ST_MEM_ERROR || status == ST_LIST_ORDER || status == ST_BOUNDS || status == ST_WRITE_ERROR) &&
        err_addr == 0)
      fail($sformatf("query %0d: status %0d with err_addr 0", index, status));
    if ((status == ST_OK || status == ST_LIMIT || status == ST_ABORTED) && err_addr != 0)
      fail($sformatf("query %0d: err_addr 0x%012x with status %0d", index, err_addr, status));

    // results
    if (queries[index].form == 1) begin
      if (status == ST_OK && count != tg_ref_count(handle))
        fail($sformatf(
             "query %0d: count %0d, reference model %0d", index, count, tg_ref_count(handle)));
      if (out_lines != 0)
        fail($sformatf("query %0d: count form wrote %0d output lines", index, out_lines));
    end else if (queries[index].form == 0 && status != ST_DESC_FAULT) begin
      longint bytes = count * 4 * queries[index].nvars;
      bit     cut_short = status == ST_WRITE_ERROR || status == ST_ABORTED;
      // An aborted query may end on lines written whole before the abort, and
      // then counts only the tuples those lines hold completely.
      if (status == ST_ABORTED && out_lines > 0) begin
        longint written = 64 * (out_lines - 1) + queries[index].last_strobe_bytes;
        if (count != written / (4 * queries[index].nvars))
          fail(
              $sformatf(
              "query %0d: aborted with %0d tuples counted, %0d bytes written", index, count, written
              ));
      end
      if (!cut_short && out_lines != (bytes + 63) / 64)
        fail($sformatf("query %0d: %0d lines for %0d tuples", index, out_lines, count));
      // After a write error the datasheet leaves open whether later lines count.
      if (status == ST_WRITE_ERROR ? queries[index].ring_writes < out_lines : queries[index].ring_writes != out_lines)
        fail($sformatf(
             "query %0d: record says %0d lines, %0d were written",
             index,
             out_lines,
             queries[index].ring_writes
             ));
      if (!cut_short && bytes % 64 != 0 && queries[index].last_strobe_bytes != bytes % 64)
        fail($sformatf(
             "query %0d: last line strobes %0d bytes, expected %0d",
             index,
             queries[index].last_strobe_bytes,
             bytes % 64
             ));
      take_lines(index, out_lines);
      check_once(index, count, status == ST_WRITE_ERROR);
      if (status == ST_OK || status == ST_LIMIT || status == ST_ABORTED || status == ST_MEM_ERROR) begin
        // Ordered output cut short must be the head of the reference order.
        int bad = tg_sb_check(handle, count, int'(queries[index].ordered), int'(status != ST_OK));
        if (bad != 0)
          fail($sformatf("query %0d: %0d tuple mismatches against the reference model", index, bad
               ));
      end
      if (status == ST_LIMIT && count != queries[index].limit)
        fail($sformatf(
             "query %0d: LIMIT status after %0d tuples, limit %0d",
             index,
             count,
             queries[index].limit
             ));
    end else if (queries[index].form == 2 && status != ST_DESC_FAULT) begin
      check_groups(index, status, count, out_lines);
    end

    // slot registers, unless the slot was taken again meanwhile
    if (slot < QUERIES) begin
      logic [31:0] state, state_after, produced;
      longint value_count, value_reads, value_cycles;
      reg_read(slot_reg(slot, SLOT_STATE), state);
      reg_read64(slot_reg(slot, SLOT_COUNT), value_count);
      reg_read64(slot_reg(slot, SLOT_READS), value_reads);
      reg_read64(slot_reg(slot, SLOT_CYCLES), value_cycles);
      reg_read(slot_reg(slot, SLOT_OUT_PROD), produced);
      reg_read(slot_reg(slot, SLOT_STATE), state_after);
      if (state[31:16] == tag && state[2:0] == 0 && state_after == state) begin
        if (state[7:4] != status[3:0])
          fail($sformatf("query %0d: Q_STATE last status %0d, record %0d", index, state[7:4], status
               ));
        if (value_count != count)
          fail($sformatf("query %0d: COUNT register %0d, record %0d", index, value_count, count));
        if (value_reads != reads)
          fail($sformatf("query %0d: READS register %0d, record %0d", index, value_reads, reads));
        // The register may go on counting through the record write, which the
        // datasheet leaves open, so only a shorter count is an error.
        if (value_cycles < cycles)
          fail($sformatf(
               "query %0d: CYCLES register %0d, below the record's %0d", index, value_cycles, cycles
               ));
        if (produced != out_lines)
          fail($sformatf("query %0d: OUT_PROD %0d, record %0d", index, produced, out_lines));
      end
    end
  endtask

  task automatic service_completions();
    logic [31:0] produced, irq_status;
    reg_read(REG_CMPL_PROD, produced);
    if (produced == cmpl_cons) return;
    if (int'(produced - cmpl_cons) > (1 << cmpl_log2))
      fail($sformatf(
           "CMPL_PROD %0d runs more than the ring ahead of CMPL_CONS %0d", produced, cmpl_cons));

    // Interrupt. The clear of the previous service may have taken the bit of
    // a record written while it was in flight, so either the level seen since
    // that clear began or the status bit is enough.
    reg_read(REG_IRQ_STATUS, irq_status);
    for (int w = 0; w < 16 && !irq_seen && !irq_status[0]; w++) @(posedge clk);
    if (!irq_seen && !irq_status[0])
      fail("completion record without interrupt or IRQ_STATUS.COMPLETION");

    while (cmpl_cons != produced) begin
      process_record(cmpl_cons);
      cmpl_cons++;
    end
    reg_write(REG_CMPL_CONS, cmpl_cons);
    irq_seen <= 0;
    reg_write(REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
    reg_read(REG_IRQ_STATUS, irq_status);
    if (irq_status[1])
      fail("IRQ_STATUS.FATAL set, and no test writes a record into an error range");
    if (irq_status[0]) begin
      reg_read(REG_CMPL_PROD, produced);
      if (produced == cmpl_cons) fail("IRQ_STATUS.COMPLETION still set after it was cleared");
    end else if (irq) begin
      // a record written since the read may have raised it again
      reg_read(REG_IRQ_STATUS, irq_status);
      reg_read(REG_CMPL_PROD, produced);
      if (irq && irq_status[1:0] == 0 && produced == cmpl_cons)
        fail("irq high with no IRQ_STATUS bit set");
    end
  endtask

  // Submit, follow and check queries. At most QUERIES descriptors are
  // outstanding, so a slot is never reused before its record is read.
  task automatic host_step();
    bit rang = 0;
    bit missing = 0;
    while (pending.size() > 0 && active.size() < IN_FLIGHT) begin
      int index = pending.pop_front();
      submit(index);
      active.push_back(index);
      rang = 1;
    end
    if (rang) begin
      reg_write(REG_DESC_PROD, desc_prod);
      foreach (active[a])
      if (queries[active[a]].doorbell_cycle == 0) queries[active[a]].doorbell_cycle = cycle;
    end
    foreach (active[a]) missing |= queries[active[a]].slot < 0;
    if (missing) locate_slots();
    foreach (active[a]) consume(active[a]);
    service_completions();
  endtask

  // One host process follows every query, so that the host model is
  // expanded once. Tests hand it queries and wait for them.
  bit host_run = 1;
  bit host_busy = 0;

  initial begin
    forever begin
      if (rst_n && host_run && (pending.size() > 0 || active.size() > 0)) begin
        host_busy = 1;
        host_step();
        host_busy = 0;
      end else @(posedge clk);
    end
  end

  task automatic host_until_done(longint budget = 0);
    longint start = cycle;
    if (budget == 0) budget = budget_base;
    while ((pending.size() > 0 || active.size() > 0) && cycle - start <= budget) @(posedge clk);
    if (pending.size() > 0 || active.size() > 0) begin
      fail($sformatf("queries still running after %0d cycles", budget));
      host_run = 0;
      while (host_busy) @(posedge clk);
      dump_state();
      host_forget();
      host_run = 1;
    end
  endtask

  // Stop the host process between two steps.
  task automatic host_pause();
    host_run = 0;
    while (host_busy) @(posedge clk);
  endtask

  // Forget the host's view of every query, after a reset or a time-out.
  function automatic void host_forget();
    foreach (pending[i]) queries[pending[i]].done = 1;
    foreach (active[i]) queries[active[i]].done = 1;
    pending.delete();
    active.delete();
  endfunction

  task automatic dump_state();
    logic [31:0] value;
    foreach (active[a])
      $display(
          "  query %0d tag 0x%04x slot %0d consumed %0d written %0d",
          active[a],
          queries[active[a]].tag,
          queries[active[a]].slot,
          queries[active[a]].cons,
          queries[active[a]].ring_writes
      );
    foreach (pending[a]) $display("  query %0d not yet submitted", pending[a]);
    for (int s = 0; s < QUERIES; s++) begin
      reg_read(slot_reg(s, SLOT_STATE), value);
      $write("  slot %0d Q_STATE 0x%08x", s, value);
      reg_read(slot_reg(s, SLOT_OUT_PROD), value);
      $write(" OUT_PROD %0d", value);
      reg_read(slot_reg(s, SLOT_OUT_CONS), value);
      $display(" OUT_CONS %0d", value);
    end
    reg_read(REG_STATUS, value);
    $write("  STATUS 0x%08x", value);
    reg_read(REG_DESC_CONS, value);
    $write(" DESC_CONS %0d of %0d", value, desc_prod);
    reg_read(REG_CMPL_PROD, value);
    $display(" CMPL_PROD %0d", value);
  endtask

  task automatic run_queries(int ids[$], longint budget = 0);
    foreach (ids[i]) pending.push_back(ids[i]);
    host_until_done(budget);
  endtask

  // Wait until the query has a slot, or until it is done.
  task automatic wait_slot(int index, longint budget = 100_000);
    longint start = cycle;
    while (queries[index].slot < 0 && !queries[index].done && cycle - start < budget)
      @(posedge clk);
  endtask

  task automatic run_one(int index, longint budget = 0);
    int ids[$];
    ids.push_back(index);
    run_queries(ids, budget);
  endtask

  // Compare a finished count query with the sparse matrix reference.
  function automatic void check_scipy(int index, string kind);
    automatic longint expected = tg_case_count({cases_dir, "/ref_counts.txt"}, case_name, kind);
    if (expected < 0) fail($sformatf("no %s count for %s in ref_counts.txt", kind, case_name));
    else if (queries[index].count != expected)
      fail($sformatf(
           "%s %s: block counted %0d, sparse matrix reference %0d",
           case_name,
           kind,
           queries[index].count,
           expected
           ));
    if (tg_ref_count(queries[index].handle) != expected)
      fail($sformatf(
           "%s %s: reference model %0d, sparse matrix reference %0d",
           case_name,
           kind,
           tg_ref_count(
               queries[index].handle
           ),
           expected
           ));
  endfunction

  // Case files are found from the repository root or from a test folder
  // below build/.
  function automatic void find_cases();
    string candidates[$] = '{
        "dv/tests/cases",
        "../../../../dv/tests/cases",
        "../../../dv/tests/cases",
        "../../dv/tests/cases",
        "../dv/tests/cases"
    };
    foreach (candidates[i]) begin
      int file = $fopen({candidates[i], "/ref_counts.txt"}, "r");
      if (file != 0) begin
        $fclose(file);
        cases_dir = candidates[i];
        return;
      end
    end
    fail("cannot find dv/tests/cases, give +CASES=DIR");
  endfunction

  `include "tg_tb_port_tests.svh"
  `include "tg_tb_tests.svh"
  `include "tg_tb_split_tests.svh"
  `include "tg_tb_order_tests.svh"
  `include "tg_tb_chk_tests.svh"
  `include "tg_tb_cov_tests.svh"
  `include "tg_tb_window_tests.svh"
  `include "tg_tb_packed_tests.svh"
  `include "tg_tb_ahead_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================
  initial begin
    string  test;
    longint value;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    if ($value$plusargs("WATCHDOG=%d", value)) watchdog_limit = value;
    if ($value$plusargs("BUDGET=%d", value)) budget_base = value;
    if (!$value$plusargs("CASES=%s", cases_dir)) find_cases();
    void'($value$plusargs("CASE=%s", case_name));
    void'($value$plusargs("PACKED=%s", pack_mode));
    if (pack_mode != "none" && pack_mode != "all" && pack_mode != "mixed")
      fail($sformatf("+PACKED=%s is none of none, all and mixed", pack_mode));
    if (pack_mode != "none") $display("relations stored %s", pack_mode == "all" ? "packed" : "plain and packed");
    $display("test %s, case %s, LANES %0d, CTX_PER_LANE %0d, BLOCK_IDS %0d, CACHE_KIB %0d", test,
             case_name, LANES, CTX_PER_LANE, BLOCK_IDS, CACHE_KIB);
    tg_ref_block_ids(BLOCK_IDS);
    reset_layout();
    apply_reset();
    @(posedge clk);

    case (test)
      "regs":       test_regs();
      "triangle":   test_triangle();
      "cycle4":     test_cycle4();
      "lane_reuse": test_lane_reuse();
      "corner":     test_corner();
      "desc_fault": test_desc_fault();
      "abort":      test_abort();
      "list_order": test_list_order();
      "mem_error":  test_mem_error();
      "ring_full":  test_ring_full();
      "multi":      test_multi();
      "reset":      test_reset();
      "limit":      test_limit();
      "split_hint": test_split_hint();
      "ordered":    test_ordered();
      "balance":    test_balance();
      "seek_rate":  test_seek_rate();
      "line_carry": test_line_carry();
      "merge":      test_merge();
      "slot_ends":  test_slot_ends();
      default:
        if (split_test(test)) run_split_test(test);
        else if (order_test(test)) run_order_test(test);
        else if (port_test(test)) run_port_test(test);
        else if (window_test(test)) run_window_test(test);
        else if (packed_test(test)) run_packed_test(test);
        else if (ahead_test(test)) run_ahead_test(test);
        else if (status_test(test)) run_status_test(test);
        else if (pair_test(test)) run_pair_test(test);
        else if (reset_test(test)) run_reset_test(test);
        else if (reserve_test(test)) run_reserve_test(test);
        else if (free_slot_test(test)) run_free_slot_test(test);
        else run_sequence(test);
    endcase

    repeat (20) @(posedge clk);
    errors += mem.errors + host.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Tests added after the selection block, so that their monitors come after
  // it and leave the random streams of the earlier processes as they were
  `include "tg_tb_status_tests.svh"
  `include "tg_tb_pair_tests.svh"
  `include "tg_tb_reset_tests.svh"
  `include "tg_tb_reserve_tests.svh"
  `include "tg_tb_free_slot_tests.svh"

endmodule
