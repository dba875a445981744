// ============================================================================
// tg_out_tally.sv : Line or tuple counter in 16-bit limbs
// ============================================================================

module tg_out_tally #(
    parameter int WIDTH  = 32,
    parameter int STEP_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              add,
    input  logic [STEP_W-1:0] step,
    output logic [ WIDTH-1:0] value
);

  localparam int LIMB_W = 16;
  localparam int LIMBS = WIDTH / LIMB_W;

  // The carry into each upper limb comes from registered all-ones flags and
  // the carry of the low limb's bottom STEP_W bits, so every limb adds in the
  // same cycle and the value never lags a plain counter.
  logic [LIMBS-1:0][LIMB_W-1:0] limb;
  logic [LIMBS-1:0][LIMB_W-1:0] limb_next;
  logic                         low_top;
  logic [LIMBS-1:1]             limb_full;

  always_comb begin
    logic [STEP_W-1:0] amount;
    logic [  STEP_W:0] bottom;
    logic              carry;
    amount       = add ? step : '0;
    bottom       = {1'b0, limb[0][STEP_W-1:0]} + {1'b0, amount};
    limb_next[0] = limb[0] + LIMB_W'(amount);
    carry        = low_top && bottom[STEP_W];
    for (int k = 1; k < LIMBS; k++) begin
      limb_next[k] = limb[k] + LIMB_W'(carry);
      carry        = carry && limb_full[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limb      <= '0;
      low_top   <= 1'b0;
      limb_full <= '0;
    end else if (clear) begin
      limb      <= '0;
      low_top   <= 1'b0;
      limb_full <= '0;
    end else begin
      limb    <= limb_next;
      low_top <= &limb_next[0][LIMB_W-1:STEP_W];
      for (int k = 1; k < LIMBS; k++) begin
        limb_full[k] <= &limb_next[k];
      end
    end
  end

  assign value = limb;

endmodule
