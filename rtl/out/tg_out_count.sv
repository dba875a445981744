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

  localparam int LIMBS = 4;
  localparam int LIMB_W = COUNT_W / LIMBS;

  // The count is steered to its query first and then added in 16-bit limbs,
  // one limb a cycle from the lowest, each with the carry of the limb below
  // from the cycle before. A limb's adder has no select in front of it.
  logic [QUERIES-1:0][LIMBS-1:0]              stage_valid;
  logic [QUERIES-1:0][LIMBS-1:0][COUNT_W-1:0] stage_add;
  logic [QUERIES-1:0][LIMBS-1:0]              carry;
  logic [QUERIES-1:0][LIMBS-1:0][ LIMB_W-1:0] sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_add   <= '0;
      carry       <= '0;
      sum         <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic hit;
        hit = count_valid && (count_query == QID_W'(q));
        stage_valid[q][0] <= hit;
        stage_add[q][0]   <= hit ? count_value : '0;
        for (int k = 1; k < LIMBS; k++) begin
          stage_valid[q][k] <= stage_valid[q][k-1];
          stage_add[q][k]   <= stage_add[q][k-1];
        end
        for (int k = 0; k < LIMBS; k++) begin
          if (start[q]) begin
            carry[q][k] <= 1'b0;
            sum[q][k]   <= '0;
          end else begin
            {carry[q][k], sum[q][k]} <= {1'b0, sum[q][k]} +
                {1'b0, stage_add[q][k][k*LIMB_W+:LIMB_W]} +
                (LIMB_W + 1)'((k > 0) && carry[q][(k>0)?k-1:0]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      total[q] = sum[q];
      busy[q]  = (stage_valid[q] != '0) || (carry[q] != '0);
    end
  end

endmodule
