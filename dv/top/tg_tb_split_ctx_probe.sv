// ============================================================================
// tg_tb_split_ctx_probe.sv : Context states and recipient starts of one lane
// ============================================================================

module tg_tb_split_ctx_probe
  import tg_pkg::*;
  import tg_lane_pkg::*;
  import tg_tb_split_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input ctx_state_e [CTX_PER_LANE-1:0]          state,
    input op_e  [CTX_PER_LANE-1:0]                op,
    input logic [CTX_PER_LANE-1:0]                held,
    input logic [CTX_PER_LANE-1:0]                filling,
    input logic [CTX_PER_LANE-1:0][  QID_W-1:0]   query,
    input logic [CTX_PER_LANE-1:0][CHUNK_W-1:0]   chunk,
    input logic                                   req_valid,
    input logic                                   req_ready,
    input logic [LANE_TAG_W-1:0]                  req_tag
);

  logic [CTX_PER_LANE-1:0] was_filling = '0;
  logic [CTX_PER_LANE-1:0] run;
  bit                      first_wait   [CTX_PER_LANE];
  longint                  now = 0;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) run[c] = (state[c] != CTX_IDLE);
  end

  always @(posedge clk) begin
    now++;
    if (enabled && started && rst_n) begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        int key;
        key = key_of(int'(query[c]), int'(chunk[c]));
        idle_sum += longint'(!run[c]);
        seek_sum += longint'(run[c] && (op[c] == OP_SEEK) && !held[c] && !filling[c]);
        held_sum += longint'(held[c]);
        filling_sum += longint'(filling[c]);
        if (was_filling[c] && !filling[c] && run[c]) begin
          mark(key, PHASE_FILL, now);
          first_wait[c] = 1'b1;
        end
        if (!run[c]) first_wait[c] = 1'b0;
      end
      if (req_valid && req_ready) begin
        int c;
        c = int'(req_tag[LANE_TAG_W-1:1]);
        if (first_wait[c]) begin
          mark(key_of(int'(query[c]), int'(chunk[c])), PHASE_FIRST_READ, now);
          first_wait[c] = 1'b0;
        end
      end
    end
    was_filling = filling;
  end

endmodule

bind tg_ctx tg_tb_split_ctx_probe u_split_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .state    (state),
    .op       (op),
    .held     (held),
    .filling  (filling | copying),
    .query    (query),
    .chunk    (chunk),
    .req_valid(line.req_valid),
    .req_ready(line.req_ready),
    .req_tag  (line.req.tag)
);
