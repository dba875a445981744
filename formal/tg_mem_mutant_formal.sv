// ============================================================================
// tg_mem_mutant_formal.sv : Memory unit or its mutant copy on flat ports
// ============================================================================

module tg_mem_mutant_formal
  import tg_pkg::*;
#(
    parameter bit MUTANT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Cache side
    input  logic  [READ_PORTS-1:0] miss_valid,
    output logic  [READ_PORTS-1:0] miss_ready,
    input  miss_t [READ_PORTS-1:0] miss,
    output logic  [READ_PORTS-1:0] fill_valid,
    input  logic  [READ_PORTS-1:0] fill_ready,
    output fill_t [READ_PORTS-1:0] fill,

    // Command reads
    input  logic        cmd_req_valid,
    output logic        cmd_req_ready,
    input  cmd_rd_req_t cmd_req,
    output logic        cmd_rsp_valid,
    output cmd_rd_rsp_t cmd_rsp,

    // Lane streams
    input  logic         [LANES-1:0]                          open_valid,
    output logic         [LANES-1:0]                          open_ready,
    input  stream_open_t [LANES-1:0]                          open,
    input  logic         [LANES-1:0][STREAMS-1:0]             close,
    output logic         [LANES-1:0][STREAMS-1:0]             data_valid,
    input  logic         [LANES-1:0][STREAMS-1:0]             data_ready,
    output logic         [LANES-1:0][STREAMS-1:0]             data_err,
    output logic         [LANES-1:0][STREAMS-1:0][LINE_W-1:0] data,

    // Read counts
    output logic        [READ_PORTS-1:0] count_valid,
    output read_count_t [READ_PORTS-1:0] count,

    // Reads in flight
    output logic [QUERIES-1:0] quiet,

    // AXI4 read masters
    output logic [READ_PORTS-1:0]               m_axi_arvalid,
    input  logic [READ_PORTS-1:0]               m_axi_arready,
    output logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid,
    output logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    output logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    output logic [READ_PORTS-1:0][         2:0] m_axi_arsize,
    output logic [READ_PORTS-1:0][         1:0] m_axi_arburst,
    input  logic [READ_PORTS-1:0]               m_axi_rvalid,
    output logic [READ_PORTS-1:0]               m_axi_rready,
    input  logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid,
    input  logic [READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata,
    input  logic [READ_PORTS-1:0][         1:0] m_axi_rresp,
    input  logic [READ_PORTS-1:0]               m_axi_rlast
);

  tg_fill_if       fill_port ();
  tg_cmd_rd_if     cmd_port ();
  tg_stream_if     stream [LANES] ();
  tg_read_count_if count_port ();

  assign fill_port.miss_valid = miss_valid;
  assign fill_port.miss       = miss;
  assign fill_port.fill_ready = fill_ready;
  assign miss_ready           = fill_port.miss_ready;
  assign fill_valid           = fill_port.fill_valid;
  assign fill                 = fill_port.fill;

  assign cmd_port.req_valid = cmd_req_valid;
  assign cmd_port.req       = cmd_req;
  assign cmd_req_ready      = cmd_port.req_ready;
  assign cmd_rsp_valid      = cmd_port.rsp_valid;
  assign cmd_rsp            = cmd_port.rsp;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign stream[l].open_valid = open_valid[l];
    assign stream[l].open       = open[l];
    assign stream[l].close      = close[l];
    assign stream[l].data_ready = data_ready[l];
    assign open_ready[l]        = stream[l].open_ready;
    assign data_valid[l]        = stream[l].data_valid;
    assign data_err[l]          = stream[l].data_err;
    assign data[l]              = stream[l].data;
  end

  assign count_valid = count_port.valid;
  assign count       = count_port.count;

  // Both copies sit at the same place in the hierarchy, so that their
  // registers and nets carry the same names
  if (MUTANT) begin : g_unit
    tg_mem_mutant u_mem (
        .clk          (clk),
        .rst_n        (rst_n),
        .fill         (fill_port),
        .cmd_rd       (cmd_port),
        .stream       (stream),
        .read_count   (count_port),
        .quiet        (quiet),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast)
    );
  end else begin : g_unit
    tg_mem u_mem (
        .clk          (clk),
        .rst_n        (rst_n),
        .fill         (fill_port),
        .cmd_rd       (cmd_port),
        .stream       (stream),
        .read_count   (count_port),
        .quiet        (quiet),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast)
    );
  end

endmodule
