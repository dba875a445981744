// ============================================================================
// tg_out_count.sv : Count-form totals per query
// ============================================================================

module tg_out_count
  import tg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [QUERIES-1:0]                start,
    input  logic                              count_valid,
    input  logic [  QID_W-1:0]                count_query,
    input  logic [COUNT_W-1:0]                count_value,
    output logic [QUERIES-1:0][COUNT_W-1:0]   total,
    output logic [QUERIES-1:0]                busy
);

  logic [QUERIES-1:0]       low_valid;
  logic [QUERIES-1:0][31:0] low_add;
  logic [QUERIES-1:0][31:0] high_add;
  logic [QUERIES-1:0]       high_valid;
  logic [QUERIES-1:0][31:0] high_add_late;
  logic [QUERIES-1:0]       low_carry;
  logic [QUERIES-1:0][31:0] sum_low;
  logic [QUERIES-1:0][31:0] sum_high;

  // The count is steered to its query first, and each half is then added
  // every cycle without a select: the low half, then the high half with the
  // low half's carry a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid     <= '0;
      low_add       <= '0;
      high_add      <= '0;
      high_valid    <= '0;
      high_add_late <= '0;
      low_carry     <= '0;
      sum_low       <= '0;
      sum_high      <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic hit;
        hit = count_valid && (count_query == QID_W'(q));
        low_valid[q]     <= hit;
        low_add[q]       <= hit ? count_value[31:0] : '0;
        high_add[q]      <= hit ? count_value[63:32] : '0;
        high_valid[q]    <= low_valid[q];
        high_add_late[q] <= high_add[q];
        if (start[q]) begin
          low_carry[q] <= 1'b0;
          sum_low[q]   <= '0;
          sum_high[q]  <= '0;
        end else begin
          {low_carry[q], sum_low[q]} <= {1'b0, sum_low[q]} + {1'b0, low_add[q]};
          sum_high[q] <= sum_high[q] + high_add_late[q] + 32'(low_carry[q]);
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      total[q] = {sum_high[q], sum_low[q]};
      busy[q]  = low_valid[q] || high_valid[q];
    end
  end

endmodule
