// ============================================================================
// tg_tb_split_unit_probe.sv : Split requests and replies of one lane
// ============================================================================

module tg_tb_split_unit_probe
  import tg_pkg::*;
  import tg_tb_split_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic       [2:0] state,
    input logic             req_valid,
    input logic             req_ready,
    input split_req_t       req_in,
    input split_req_t       req,
    input logic             inj_go,
    input logic             reg_ack,
    input logic             rep_valid,
    input logic             rep_accepted,
    input logic [LANE_W-1:0] lane_id
);

  // Unit states, in the order of the split unit's encoding
  localparam logic [2:0] PICK = 3'd1;
  localparam logic [2:0] WAIT = 3'd2;
  localparam logic [2:0] REG = 3'd4;
  localparam logic [2:0] REFUSE = 3'd7;

  logic [2:0] last_state;
  longint     now = 0;

  always @(posedge clk) begin
    int key;
    now++;
    key = key_of(int'(req.query), int'(req.chunk));
    if (enabled && started && rst_n) begin
      if (req_valid && req_ready) begin
        taken++;
        total_taken++;
        t_take[key_of(int'(req_in.query), int'(req_in.chunk))] = now;
      end
      if (state == REFUSE) begin
        if (last_state == PICK) refuse(REFUSE_HINT);
        else if (last_state == WAIT) refuse(REFUSE_GONE);
        else if (last_state == REG) refuse(REFUSE_KILL);
        if (t_take.exists(key)) begin
          t_take.delete(key);
          t_phase.delete(key);
        end
      end
      if ((state == WAIT) && inj_go) mark(key, PHASE_HOLD, now);
      if ((state == REG) && reg_ack) mark(key, PHASE_REGISTER, now);
      if (rep_valid && rep_accepted) begin
        accepted++;
        total_accepted++;
        if (req.target == lane_id) total_within++;
        mark(key, PHASE_SEND, now);
      end
    end
    last_state = state;
  end

endmodule

bind tg_lane_split tg_tb_split_unit_probe u_split_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state),
    .req_valid   (split.req_valid),
    .req_ready   (split.req_ready),
    .req_in      (split.req),
    .req         (req),
    .inj_go      (inj_go),
    .reg_ack     (reg_ack),
    .rep_valid   (split.rep_valid),
    .rep_accepted(split.rep.accepted),
    .lane_id     (LANE_W'(LANE_ID))
);
