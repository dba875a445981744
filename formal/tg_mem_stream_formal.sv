// ============================================================================
// tg_mem_stream_formal.sv : Proof harness of the stream burst sizing
// ============================================================================

module tg_mem_stream_formal
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    open_fire,
    input stream_open_t                            open,
    input logic                                    close,
    input logic                                    pending,
    input logic                                    issue,
    input logic         [    PORT_W-1:0]           issue_port,
    input logic         [     LEN_W-1:0]           issue_len,
    input logic         [READ_PORTS-1:0]           wr_valid,
    input stream_beat_t [READ_PORTS-1:0]           wr_beat,
    input logic         [READ_PORTS-1:0][LINE_W:0] wr_line,
    input logic                                    data_ready
);

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Stream
  // ==========================================================================
  logic                     open_ok;
  logic                     req_valid;
  stream_req_t              req;
  logic                     data_valid;
  logic                     data_err;
  logic        [LINE_W-1:0] data;

  tg_mem_stream u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_fire (open_fire),
      .open      (open),
      .open_ok   (open_ok),
      .close     (close),
      .clear     ({2{close}}),
      .pending   (pending),
      .req_valid (req_valid),
      .req       (req),
      .issue     (issue),
      .issue_port(issue_port),
      .issue_len (issue_len),
      .wr_valid  (wr_valid),
      .wr_beat   (wr_beat),
      .wr_line   (wr_line),
      .data_ready(data_ready),
      .data_valid(data_valid),
      .data_err  (data_err),
      .data      (data)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every burst offered ends inside the 4 KiB page of its first line
  always_comb begin
    if (started && rst_n && req_valid) begin
      assert ((7'(req.line[PAGE_LINES_W-1:0]) + 7'(req.len)) < 7'(1 << PAGE_LINES_W));
    end
  end

endmodule
