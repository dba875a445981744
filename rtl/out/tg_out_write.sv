// ============================================================================
// tg_out_write.sv : Output write port and write response accounting
// ============================================================================

module tg_out_write
  import tg_pkg::*;
  import tg_out_pkg::*;
#(
    parameter int WQ_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Plan fields and slot starts
    input logic [QUERIES-1:0]             start,
    input logic [QUERIES-1:0][       2:0] nvars,
    input logic [QUERIES-1:0][ADDR_W-1:0] out_base,
    input logic [QUERIES-1:0][       4:0] out_log2,

    // Lines from the packer, one write queue slot reserved for each
    output logic              line_room,
    input  logic              line_reserve,
    input  logic [ QID_W-1:0] reserve_query,
    input  logic              line_valid,
    input  logic [ QID_W-1:0] line_query,
    input  logic [      31:0] line_index,
    input  logic [LINE_W-1:0] line_data,
    input  logic [       4:0] line_words,
    input  logic              line_last,

    // Completion records
    input  logic       rec_valid,
    output logic       rec_ready,
    input  record_wr_t rec,
    output logic       rec_done_valid,
    output logic       rec_done_err,

    // Per-query results
    output logic       [QUERIES-1:0]              idle,
    output logic       [QUERIES-1:0][       31:0] lines_written,
    output logic       [QUERIES-1:0][COUNT_W-1:0] tuples_written,
    output logic       [QUERIES-1:0]              write_err,
    output logic       [QUERIES-1:0][ ADDR_W-1:0] write_err_addr,
    output logic                                  err_valid,
    output err_event_t                            err_ev,

    // AXI4 write master
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [    LINE_W-1:0] m_axi_wdata,
    output logic [LINE_BYTES-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  localparam int CREDIT_W = $clog2(WQ_DEPTH + 1);
  localparam int PENDING_W = 16;
  localparam logic [AXI_ID_W-1:0] RECORD_ID = AXI_ID_W'(QUERIES);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
  } wq_entry_t;

  // ==========================================================================
  // Line register and address
  // ==========================================================================
  // Addresses are added in two halves, the low one into the line register.
  localparam int OFFSET_W = 30;
  localparam int ADD_LOW_W = 24;

  logic [OFFSET_W-1:0] line_offset;

  assign line_offset = (OFFSET_W'(line_index) & ~({OFFSET_W{1'b1}} << out_log2[line_query])) << 6;

  logic                        hold_valid;
  logic [           QID_W-1:0] hold_query;
  logic [                31:0] hold_index;
  logic [          LINE_W-1:0] hold_data;
  logic [OFFSET_W-1:ADD_LOW_W] hold_offset_high;
  logic [         ADD_LOW_W:0] hold_addr_low;
  logic [  ADDR_W-1:ADD_LOW_W] hold_base_high;
  logic [      LINE_BYTES-1:0] hold_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= line_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      hold_query <= line_query;
      hold_index <= line_index;
      hold_data <= line_data;
      hold_offset_high <= line_offset[OFFSET_W-1:ADD_LOW_W];
      hold_addr_low <= {1'b0, out_base[line_query][ADD_LOW_W-1:0]} +
          {1'b0, line_offset[ADD_LOW_W-1:0]};
      hold_base_high <= out_base[line_query][ADDR_W-1:ADD_LOW_W];
      for (int b = 0; b < LINE_BYTES; b++) begin
        hold_strb[b] <= !line_last || (b < 4 * int'(line_words));
      end
    end
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================
  wq_entry_t                          wq_in;
  wq_entry_t                          wq_out;
  logic                               wq_push;
  logic                               wq_in_ready;
  logic                               wq_valid;
  logic                               wq_pop;
  logic      [          CREDIT_W-1:0] credits;
  logic                               rec_take;
  logic                               aw_sent;
  logic                               w_sent;
  // verilator lint_off UNUSEDSIGNAL
  logic      [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic      [                  31:0] hold_index_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign hold_index_unused = hold_index;
  assign rec_take = rec_valid && rec_ready;
  assign wq_push = hold_valid || rec_take;
  assign line_room = (credits != '0);
  // A record needs two free slots, so it never depends on the packer's choice
  // in the same cycle.
  assign rec_ready = rst_n && !hold_valid && (credits > CREDIT_W'(1));

  always_comb begin
    if (hold_valid) begin
      wq_in.id = AXI_ID_W'(hold_query);
      wq_in.addr = {
        hold_base_high + (ADDR_W - ADD_LOW_W)'(hold_offset_high) +
                    (ADDR_W - ADD_LOW_W)'(hold_addr_low[ADD_LOW_W]),
        hold_addr_low[ADD_LOW_W-1:0]
      };
      wq_in.strb = hold_strb;
      wq_in.data = hold_data;
    end else begin
      wq_in.id   = RECORD_ID;
      wq_in.addr = {rec.line, 6'd0};
      wq_in.strb = '1;
      wq_in.data = rec.data;
    end
  end

  tg_fifo #(
      .WIDTH($bits(wq_entry_t)),
      .DEPTH(WQ_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out),
      .count    (wq_count)
  );

  // Slots are reserved a cycle ahead, so the queue never refuses a push
  // verilator lint_off UNUSEDSIGNAL
  logic wq_in_ready_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign wq_in_ready_unused = wq_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(WQ_DEPTH);
    end else begin
      credits <= credits - CREDIT_W'(line_reserve) - CREDIT_W'(rec_take) + CREDIT_W'(wq_pop);
    end
  end

  // ==========================================================================
  // Address and data channels
  // ==========================================================================
  // Flops take their reset value only at the end of the first reset cycle,
  // so the channel controls are gated with rst_n to stay low from its start.
  assign m_axi_awvalid = rst_n && wq_valid && !aw_sent;
  assign m_axi_awid    = wq_out.id;
  assign m_axi_awaddr  = wq_out.addr;
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'd1;
  assign m_axi_wvalid  = rst_n && wq_valid && !w_sent;
  assign m_axi_wdata   = wq_out.data;
  assign m_axi_wstrb   = wq_out.strb;
  assign m_axi_wlast   = 1'b1;

  assign wq_pop = wq_valid && (aw_sent || m_axi_awready) && (w_sent || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent <= 1'b0;
      w_sent  <= 1'b0;
    end else if (wq_pop) begin
      aw_sent <= 1'b0;
      w_sent  <= 1'b0;
    end else begin
      aw_sent <= aw_sent || (m_axi_awvalid && m_axi_awready);
      w_sent  <= w_sent || (m_axi_wvalid && m_axi_wready);
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  logic                b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic                b_err;

  logic                bready_q;

  assign m_axi_bready = rst_n && bready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      b_valid  <= 1'b0;
      b_id     <= '0;
      b_err    <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      b_valid  <= m_axi_bvalid && m_axi_bready;
      b_id     <= m_axi_bid;
      b_err    <= (m_axi_bresp == 2'b10) || (m_axi_bresp == 2'b11);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_done_valid <= 1'b0;
      rec_done_err   <= 1'b0;
    end else begin
      rec_done_valid <= b_valid && (b_id == RECORD_ID);
      rec_done_err   <= b_err;
    end
  end

  // ==========================================================================
  // Per-query write accounting
  // ==========================================================================
  // Responses of one ID return in order, so the n-th response of a query
  // belongs to its n-th line, and tuples are counted from the word phase.
  logic [QUERIES-1:0][PENDING_W-1:0] pending;
  logic [QUERIES-1:0][         31:0] resp_line;
  logic [QUERIES-1:0][          2:0] phase;
  logic [QUERIES-1:0]                last_sent;
  logic [QUERIES-1:0][         31:0] last_index;
  logic [QUERIES-1:0][          4:0] last_words;
  logic [QUERIES-1:0]                resp_hit;
  logic [  QID_W-1:0]                resp_query;
  logic [QUERIES-1:0]                err_busy;
  logic [QUERIES-1:0]                ok_hit;
  logic [QUERIES-1:0][          4:0] ok_tuples;

  assign resp_query = QID_W'(b_id);

  // Response decode straight from the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_hit <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        resp_hit[q] <= m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_W'(q));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      phase      <= '0;
      last_sent  <= '0;
      last_index <= '0;
      last_words <= '0;
      ok_hit     <= '0;
      ok_tuples  <= '0;
      write_err  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [4:0] words;
        logic [7:0] step;
        words = (last_sent[q] && (resp_line[q] == last_index[q])) ? last_words[q] : 5'd16;
        step  = split_words(nvars[q], words + 5'(phase[q]));
        if (start[q]) begin
          pending[q]   <= '0;
          phase[q]     <= '0;
          last_sent[q] <= 1'b0;
          ok_hit[q]    <= 1'b0;
          write_err[q] <= 1'b0;
        end else begin
          pending[q] <= pending[q] + PENDING_W'(line_reserve && (reserve_query == QID_W'(q)))
                        - PENDING_W'(resp_hit[q]);
          if (line_valid && line_last && (line_query == QID_W'(q))) begin
            last_sent[q]  <= 1'b1;
            last_index[q] <= line_index;
            last_words[q] <= line_words;
          end
          ok_hit[q]    <= resp_hit[q] && !b_err && !write_err[q];
          ok_tuples[q] <= step[7:3];
          if (resp_hit[q]) begin
            if (b_err) begin
              write_err[q] <= 1'b1;
            end else if (!write_err[q]) begin
              phase[q] <= step[2:0];
            end
          end
        end
      end
    end
  end

  // Response line, and the counts of a good response a cycle later
  for (genvar q = 0; q < QUERIES; q++) begin : g_count
    tg_out_tally #(
        .WIDTH (32),
        .STEP_W(1)
    ) u_resp_line (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(start[q]),
        .add  (resp_hit[q]),
        .step (1'b1),
        .value(resp_line[q])
    );

    tg_out_tally #(
        .WIDTH (32),
        .STEP_W(1)
    ) u_lines (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(start[q]),
        .add  (ok_hit[q]),
        .step (1'b1),
        .value(lines_written[q])
    );

    tg_out_tally #(
        .WIDTH (COUNT_W),
        .STEP_W(5)
    ) u_tuples (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(start[q]),
        .add  (ok_hit[q]),
        .step (ok_tuples[q]),
        .value(tuples_written[q])
    );
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      idle[q] = (pending[q] == '0) && !ok_hit[q] && !err_busy[q];
    end
  end

  // ==========================================================================
  // Write errors
  // ==========================================================================
  // Only the first error response of a query raises an event. The event
  // address is added in two registered halves and kept per query, and the
  // query stays busy until it is kept, so no done answer overtakes it.

  logic                        err_stage_1;
  logic [           QID_W-1:0] err_query_1;
  logic [        OFFSET_W-1:0] err_offset_1;
  logic                        err_stage_2;
  logic [           QID_W-1:0] err_query_2;
  logic [         ADD_LOW_W:0] err_sum_low;
  logic [  ADDR_W-1:ADD_LOW_W] err_base_high;
  logic [OFFSET_W-1:ADD_LOW_W] err_offset_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_stage_1 <= 1'b0;
      err_stage_2 <= 1'b0;
      err_valid   <= 1'b0;
    end else begin
      err_stage_1 <= b_valid && b_err && (b_id != RECORD_ID) && !write_err[resp_query];
      err_stage_2 <= err_stage_1;
      err_valid   <= err_stage_2;
    end
  end

  // The ring base is selected in the first stage, so the second adds flops
  logic [ADDR_W-1:0] err_base_1;

  always_ff @(posedge clk) begin
    err_query_1 <= resp_query;
    err_base_1 <= out_base[resp_query];
    err_offset_1    <= (OFFSET_W'(resp_line[resp_query]) &
                        ~({OFFSET_W{1'b1}} << out_log2[resp_query])) << 6;
    err_query_2 <= err_query_1;
    err_sum_low <= {1'b0, err_base_1[ADD_LOW_W-1:0]} + {1'b0, err_offset_1[ADD_LOW_W-1:0]};
    err_base_high <= err_base_1[ADDR_W-1:ADD_LOW_W];
    err_offset_high <= err_offset_1[OFFSET_W-1:ADD_LOW_W];
    err_ev.query <= err_query_2;
    err_ev.code <= ST_WRITE_ERROR;
    err_ev.addr <= {
      err_base_high + (ADDR_W - ADD_LOW_W)'(err_offset_high) +
                        (ADDR_W - ADD_LOW_W)'(err_sum_low[ADD_LOW_W]),
      err_sum_low[ADD_LOW_W-1:0]
    };
  end

  // First failing line of each query
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_err_addr <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          write_err_addr[q] <= '0;
        end else if (err_valid && (err_ev.query == QID_W'(q))) begin
          write_err_addr[q] <= err_ev.addr;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      err_busy[q] = (err_stage_1 && (err_query_1 == QID_W'(q))) ||
          (err_stage_2 && (err_query_2 == QID_W'(q))) ||
          (err_valid && (err_ev.query == QID_W'(q)));
    end
  end

endmodule
