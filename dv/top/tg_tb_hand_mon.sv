// ============================================================================
// tg_tb_hand_mon.sv : Split hand-overs, recipients and kills
// ============================================================================

// ============================================================================
// Requests, split items, replies, finishes and kills at the dispatcher's buses
// ============================================================================
module tg_tb_hand_mon
  import tg_pkg::*;
  import tg_tb_hand_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic       [LANES-1:0] req_take;
  split_req_t [LANES-1:0] req;
  logic       [LANES-1:0] rep_valid;
  split_rep_t [LANES-1:0] rep;
  logic       [LANES-1:0] item_take;
  work_t      [LANES-1:0] item;
  logic     [QUERIES-1:0] kill;
  logic                   finish_valid;
  finish_t                finish;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign req_take[l]  = tb.dut.split_bus[l].req_valid && tb.dut.split_bus[l].req_ready;
    assign req[l]       = tb.dut.split_bus[l].req;
    assign rep_valid[l] = tb.dut.split_bus[l].rep_valid;
    assign rep[l]       = tb.dut.split_bus[l].rep;
    assign item_take[l] = tb.dut.work[l].item_valid && tb.dut.work[l].item_ready;
    assign item[l]      = tb.dut.work[l].item;
  end

  assign kill         = tb.dut.ctl.kill;
  assign finish_valid = tb.dut.finish_bus.valid;
  assign finish       = tb.dut.finish_bus.finish;

  longint             now = 0;
  logic [QUERIES-1:0] kill_r = '0;

  always @(posedge clk) begin
    now++;
    if (!rst_n) kill_r <= '0;
    else begin
      if (finish_valid) finished(int'(finish.query), int'(finish.chunk), now);
      for (int l = 0; l < LANES; l++) begin
        if (item_take[l] && item[l].split) item_taken(int'(item[l].query), int'(item[l].chunk));
        if (rep_valid[l]) reply(int'(rep[l].query), l, rep[l].accepted, now);
        if (req_take[l]) take(int'(req[l].query), int'(req[l].chunk), l, int'(req[l].target), now);
      end
      for (int q = 0; q < QUERIES; q++) if (kill[q] && !kill_r[q]) tg_tb_hand_pkg::kill(q, now);
      kill_r <= kill;
    end
  end

endmodule

bind tb tg_tb_hand_mon u_hand_mon (
    .clk  (clk),
    .rst_n(rst_n)
);

// ============================================================================
// reg_ack of each lane's split unit, from the split probe's ports
// ============================================================================
module tg_tb_hand_unit
  import tg_pkg::*;
  import tg_tb_hand_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input split_req_t req,
    input logic       reg_ack
);

  // Registration state of the split unit, as the split probe decodes it
  localparam logic [2:0] REG = 3'd4;

  longint now = 0;

  always @(posedge clk) begin
    now++;
    if (rst_n && (state == REG) && reg_ack) acked(int'(req.query), int'(req.chunk), now);
  end

endmodule

bind tg_lane_split tg_tb_hand_unit u_hand_unit (
    .clk    (u_split_probe.clk),
    .rst_n  (u_split_probe.rst_n),
    .state  (u_split_probe.state),
    .req    (u_split_probe.req),
    .reg_ack(u_split_probe.reg_ack)
);

// ============================================================================
// Recipients of each lane, from the context probe's ports
// ============================================================================
module tg_tb_hand_ctx
  import tg_pkg::*;
  import tg_tb_hand_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [CTX_PER_LANE-1:0]              run,
    input logic [CTX_PER_LANE-1:0]              filling,
    input logic [CTX_PER_LANE-1:0][  QID_W-1:0] query,
    input logic [CTX_PER_LANE-1:0][CHUNK_W-1:0] chunk
);

  int                      lane;
  longint                  now = 0;
  logic [CTX_PER_LANE-1:0] filling_r = '0;

  initial lane = register_lane();

  always @(posedge clk) begin
    int busy[4];
    now++;
    busy = '{default: 0};
    if (rst_n) begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        if (filling[c] && !filling_r[c]) fills++;
        if (!filling[c] && filling_r[c]) cut(int'(query[c]), int'(chunk[c]), now);
        if (run[c] || filling[c]) busy[int'(query[c])]++;
      end
      filling_r <= filling;
    end else filling_r <= '0;
    for (int q = 0; q < 4; q++) running[lane][q] = busy[q];
    tg_tb_hand_pkg::filling[lane] = $countones(filling);
  end

endmodule

bind tg_ctx tg_tb_hand_ctx u_hand_ctx (
    .clk    (u_split_probe.clk),
    .rst_n  (u_split_probe.rst_n),
    .run    (u_split_probe.run),
    .filling(u_split_probe.filling),
    .query  (u_split_probe.query),
    .chunk  (u_split_probe.chunk)
);
