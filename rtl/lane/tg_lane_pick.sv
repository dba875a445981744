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

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // after marks the positions past the last pick, so the lowest ready one
  // among them wins, else the lowest ready one overall.
  logic [      N-1:0] upper;
  logic               upper_found;
  logic [      N-1:0] upper_onehot;
  logic [INDEX_W-1:0] upper_index;
  logic [      N-1:0] all_onehot;
  logic [INDEX_W-1:0] all_index;

  assign upper = ready & after;

  tg_first_set #(
      .WIDTH(N)
  ) u_upper (
      .set  (upper),
      .found(upper_found),
      .hot  (upper_onehot),
      .index(upper_index)
  );

  tg_first_set #(
      .WIDTH(N)
  ) u_all (
      .set  (ready),
      .found(any),
      .hot  (all_onehot),
      .index(all_index)
  );

  assign onehot = upper_found ? upper_onehot : all_onehot;
  assign index  = upper_found ? W'(upper_index) : W'(all_index);

endmodule
