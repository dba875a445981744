// ============================================================================
// tg_lane_pick.sv : Round-robin pick over the contexts of a lane
// ============================================================================

module tg_lane_pick #(
    parameter int N = 32,
    parameter int W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [N-1:0] ready,
    input  logic [N-1:0] after,
    output logic         any,
    output logic [N-1:0] onehot,
    output logic [W-1:0] index
);

  // after marks the positions past the last pick, so the lowest ready one
  // among them wins, else the lowest ready one overall.
  logic [N-1:0] upper;
  logic [N-1:0] upper_below;
  logic [N-1:0] all_below;
  logic         upper_any;

  assign upper = ready & after;

  // Parallel prefix OR, so the lowest set bit is found in log2(N) levels.
  always_comb begin
    logic [N-1:0] upper_prefix;
    logic [N-1:0] all_prefix;
    upper_prefix = upper;
    all_prefix   = ready;
    for (int span = 1; span < N; span *= 2) begin
      for (int i = N - 1; i >= span; i--) begin
        upper_prefix[i] = upper_prefix[i] | upper_prefix[i-span];
        all_prefix[i]   = all_prefix[i] | all_prefix[i-span];
      end
    end
    upper_below = upper_prefix << 1;
    all_below   = all_prefix << 1;
    upper_any   = upper_prefix[N-1];
    any         = all_prefix[N-1];
  end

  always_comb begin
    onehot = upper_any ? (upper & ~upper_below) : (ready & ~all_below);
    index  = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) index |= W'(i);
    end
  end

endmodule
