// ============================================================================
// tg_err.sv : Per-query error status, abort and kill
// ============================================================================

module tg_err
  import tg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    tg_csr_if.err   csr,
    tg_ctl_if.err   ctl,
    tg_err_if.err   lane_err [LANES],
    tg_err_if.err   out_err
);

  localparam int SOURCES = LANES + 1;

  // ==========================================================================
  // Event input registers
  // ==========================================================================
  logic       [SOURCES-1:0] ev_valid;
  err_event_t [SOURCES-1:0] ev;
  logic       [QUERIES-1:0] abort_q;

  logic       [SOURCES-1:0] ev_valid_in;
  err_event_t [SOURCES-1:0] ev_in;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_in
    assign ev_valid_in[lane] = lane_err[lane].valid;
    assign ev_in[lane]       = lane_err[lane].ev;
  end
  assign ev_valid_in[LANES] = out_err.valid;
  assign ev_in[LANES]       = out_err.ev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid <= '0;
      abort_q  <= '0;
    end else begin
      ev_valid <= ev_valid_in;
      abort_q  <= csr.abort;
    end
  end

  always_ff @(posedge clk) begin
    ev <= ev_in;
  end

  // ==========================================================================
  // Per-query status
  // ==========================================================================
  logic    [QUERIES-1:0]             kill;
  status_e [QUERIES-1:0]             code;
  logic    [QUERIES-1:0][ADDR_W-1:0] addr;

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    logic                 hit;
    status_e              hit_code;
    logic    [ADDR_W-1:0] hit_addr;

    // Lowest source first; an error in the same cycle as an abort wins
    always_comb begin
      hit      = 1'b0;
      hit_code = ST_ABORTED;
      hit_addr = '0;
      for (int source = SOURCES - 1; source >= 0; source--) begin
        if (ev_valid[source] && ev[source].query == QID_W'(q)) begin
          hit      = 1'b1;
          hit_code = ev[source].code;
          hit_addr = ev[source].addr;
        end
      end
      if (!hit && abort_q[q]) begin
        hit = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        kill[q] <= 1'b0;
        code[q] <= ST_OK;
        addr[q] <= '0;
      end else if (!ctl.active[q]) begin
        kill[q] <= 1'b0;
        code[q] <= ST_OK;
        addr[q] <= '0;
      end else if (hit && !kill[q]) begin
        kill[q] <= 1'b1;
        code[q] <= hit_code;
        addr[q] <= hit_addr;
      end
    end
  end

  assign ctl.kill     = kill;
  assign ctl.err_code = code;
  assign ctl.err_addr = addr;

endmodule
