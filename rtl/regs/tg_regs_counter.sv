// ============================================================================
// tg_regs_counter.sv : 64-bit event counter in two registered halves
// ============================================================================

module tg_regs_counter #(
    parameter int INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [INC_W-1:0] inc,
    output logic [     63:0] value
);

  logic [31:0] low;
  logic [31:0] low_delayed;
  logic [31:0] high;
  logic        carry;
  logic [32:0] low_sum;

  assign low_sum = {1'b0, low} + 33'(inc);

  // The high half takes the carry one cycle late, so the low half is delayed
  // by the same cycle to keep the pair consistent.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low         <= '0;
      low_delayed <= '0;
      high        <= '0;
      carry       <= 1'b0;
    end else if (clear) begin
      low         <= 32'(inc);
      low_delayed <= '0;
      high        <= '0;
      carry       <= 1'b0;
    end else begin
      low         <= low_sum[31:0];
      carry       <= low_sum[32];
      low_delayed <= low;
      high        <= high + 32'(carry);
    end
  end

  assign value = {high, low_delayed};

endmodule
