// ============================================================================
// tg_out_status.sv : Chunk finishes, counts, flush answers and query status
// ============================================================================

module tg_out_status
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0] start,
    input logic [QUERIES-1:0] start_late,
    input logic [QUERIES-1:0] count_form,
    input logic [QUERIES-1:0] limit_hit,
    input logic [QUERIES-1:0] aborted,

    // Finish entries at the packer
    input logic               finish_valid,
    input logic [  QID_W-1:0] finish_query,
    input logic [CHUNK_W-1:0] finish_chunk,
    input logic [COUNT_W-1:0] finish_count,

    // Flush steps, queues and the write unit
    input logic                                     flush_emit,
    input logic [QUERIES-1:0]                       flush_line_done,
    input logic [QUERIES-1:0]                       intake_empty,
    input logic [QUERIES-1:0][tg_out_pkg::RESV_W-1:0] reserved,
    input logic [QUERIES-1:0]                       write_idle,
    input logic [QUERIES-1:0][                31:0] lines_written,
    input logic [QUERIES-1:0][         COUNT_W-1:0] tuples_written,
    input logic [QUERIES-1:0]                       write_err,
    input logic [QUERIES-1:0][          ADDR_W-1:0] write_err_addr,

           tg_finish_if.out               finish,
           tg_flush_if.out                flush,
           tg_csr_if.out                  csr,
    output logic            [QUERIES-1:0] flush_want,
    output logic            [QUERIES-1:0] quiet
);

  // ==========================================================================
  // Chunk finishes and counts
  // ==========================================================================
  logic                            count_valid;
  logic [  QID_W-1:0]              count_query;
  logic [COUNT_W-1:0]              count_value;
  logic [QUERIES-1:0][COUNT_W-1:0] total;
  logic [QUERIES-1:0]              total_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish.valid <= 1'b0;
      count_valid  <= 1'b0;
    end else begin
      finish.valid <= finish_valid;
      count_valid  <= finish_valid && count_form[finish_query];
    end
  end

  always_ff @(posedge clk) begin
    finish.finish.query <= finish_query;
    finish.finish.chunk <= finish_chunk;
    count_query         <= finish_query;
    count_value         <= finish_count;
  end

  tg_out_count u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .count_valid(count_valid),
      .count_query(count_query),
      .count_value(count_value),
      .total      (total),
      .busy       (total_busy)
  );

  // ==========================================================================
  // Flush and query status
  // ==========================================================================
  logic [QUERIES-1:0] count_busy;
  logic [QUERIES-1:0] done_ready;
  logic               flush_accept;
  logic [QUERIES-1:0] abort_early;
  logic [QUERIES-1:0] abort_first;

  // An abort counts after a limit only if it came before the write error, and
  // an abort and an error of the same cycle leave the error first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_early <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          abort_early[q] <= 1'b0;
        end else if (aborted[q] && !write_err[q]) begin
          abort_early[q] <= 1'b1;
        end
      end
    end
  end

  assign abort_first  = aborted & (abort_early | ~write_err);

  assign flush_accept = flush.flush_valid && flush.flush_ready;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      count_busy[q] = (count_valid && (count_query == QID_W'(q))) || total_busy[q];
      done_ready[q] = flush_want[q] && flush_line_done[q] && write_idle[q] && !count_busy[q] &&
          !flush_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush.flush_ready <= 1'b0;
      flush_want        <= '0;
      flush.done_valid  <= 1'b0;
      flush.done_query  <= '0;
      flush.done        <= '0;
    end else begin
      flush.flush_ready <= 1'b1;
      flush.done_valid  <= 1'b0;
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (done_ready[q] && !flush.done_valid) begin
          flush.done_valid     <= 1'b1;
          flush.done_query     <= QID_W'(q);
          flush.done.count     <= count_form[q] ? total[q] : tuples_written[q];
          flush.done.write_err <= write_err[q];
          flush.done.err_addr  <= write_err_addr[q];
          flush.done.limit_hit <= limit_hit[q];
          flush.done.aborted   <= limit_hit[q] && abort_first[q];
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q] || (flush.done_valid && (flush.done_query == QID_W'(q)))) begin
          flush_want[q] <= 1'b0;
        end else if (flush_accept && (flush.flush_query == QID_W'(q))) begin
          flush_want[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet        <= '0;
      csr.out_prod <= '0;
      csr.q_count  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        quiet[q] <= intake_empty[q] && (reserved[q] == '0) && write_idle[q] &&
            !count_busy[q];
        if (start[q] || start_late[q]) begin
          csr.out_prod[q] <= '0;
          csr.q_count[q]  <= '0;
        end else begin
          csr.out_prod[q] <= lines_written[q];
          csr.q_count[q]  <= count_form[q] ? total[q] : tuples_written[q];
        end
      end
    end
  end

endmodule
