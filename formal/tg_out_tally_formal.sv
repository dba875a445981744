// ============================================================================
// tg_out_tally_formal.sv : Proof harness of the limb counter
// ============================================================================

module tg_out_tally_formal #(
    parameter int WIDTH  = 32,
    parameter int STEP_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              add,
    input logic [STEP_W-1:0] step
);

  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] expected;

  tg_out_tally #(
      .WIDTH (WIDTH),
      .STEP_W(STEP_W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (add),
      .step (step),
      .value(value)
  );

  // Plain counter as the reference
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expected <= '0;
    end else if (add) begin
      expected <= expected + WIDTH'(step);
    end
  end

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Value and the carry flags
  always_comb begin
    if (started) begin
      a_value : assert (value == expected);
      a_low_top : assert (u_dut.low_top == (&value[15:STEP_W]));
      for (int k = 1; k < WIDTH / 16; k++) begin
        assert (u_dut.limb_full[k] == (&value[16*k+:16]));
      end
    end
  end

endmodule
