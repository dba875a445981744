// ============================================================================
// tg_tb_split_disp_probe.sv : Split hand-out of the dispatcher
// ============================================================================

module tg_tb_split_disp_probe
  import tg_pkg::*;
  import tg_tb_split_pkg::*;
#(
    parameter int LEFT_W = 1,
    parameter int LIVE_W = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [QUERIES-1:0]               active,
    input logic [QUERIES-1:0][         2:0] cursor,
    input logic [QUERIES-1:0][LEFT_W-1:0]   left,
    input logic [QUERIES-1:0][LIVE_W-1:0]   live,
    input logic [QUERIES-1:0]               donor_ok,
    input logic                             lane_found,
    input logic                             split_issue,
    input logic                             split_issue_r
);

  // Cursor state of a query handing out work, as the dispatcher encodes it
  localparam logic [2:0] CURSOR_RUN = 3'd5;

  always @(posedge clk) begin
    if (enabled && started && rst_n) begin
      logic phase;
      logic donor;
      phase = 1'b0;
      donor = 1'b0;
      for (int q = 0; q < QUERIES; q++) begin
        if (active[q] && (cursor[q] == CURSOR_RUN) && (left[q] == '0) && (live[q] != '0)) begin
          phase = 1'b1;
          donor = donor || donor_ok[q];
        end
      end
      split_phase  += longint'(phase);
      no_donor     += longint'(phase && !donor);
      no_target    += longint'(phase && donor && !lane_found);
      back_to_back += longint'(phase && split_issue_r);
      issued       += longint'(split_issue);
    end
  end

endmodule

bind tg_disp tg_tb_split_disp_probe #(
    .LEFT_W(LEFT_W),
    .LIVE_W(LIVE_W)
) u_split_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active),
    .cursor       (cur_state),
    .left         (cur_left),
    .live         (live),
    .donor_ok     (donor_ok),
    .lane_found   (lane_found),
    .split_issue  (split_issue),
    .split_issue_r(split_issue_r)
);
