// ============================================================================
// tg_out_room.sv : Output ring room and tuple phase per query
// ============================================================================

module tg_out_room
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [QUERIES-1:0]             active,
    input  logic [QUERIES-1:0]             start,
    input  logic [QUERIES-1:0]             ring_form,
    input  logic [QUERIES-1:0][       2:0] nvars,
    input  logic [QUERIES-1:0][       4:0] out_log2,
    input  logic [QUERIES-1:0][      31:0] out_cons,
    input  logic [QUERIES-1:0][      31:0] lines_made,
    input  logic [QUERIES-1:0]             sent,
    output logic [QUERIES-1:0]             room_ok,
    output logic [QUERIES-1:0]             room_two,
    output logic [QUERIES-1:0]             need_two,
    output logic [QUERIES-1:0]             stalled
);

  // ==========================================================================
  // Ring space
  // ==========================================================================
  // Both subtracts are split into 16-bit halves over four registered stages,
  // so room is known five cycles late and the lines sent in the last four
  // cycles are taken off again. Room reads zero until a new query's count has
  // passed every stage.
  logic [QUERIES-1:0][31:0] cons;
  logic [QUERIES-1:0][16:0] used_low;
  logic [QUERIES-1:0][15:0] made_high;
  logic [QUERIES-1:0][15:0] cons_high;
  logic [QUERIES-1:0][31:0] used;
  logic [QUERIES-1:0][16:0] left_low;
  logic [QUERIES-1:0][15:0] used_high;
  logic [QUERIES-1:0][32:0] ring_size;
  logic [QUERIES-1:0][ 2:0] room;
  logic [QUERIES-1:0][ 2:0] start_age;
  logic [QUERIES-1:0][ 3:0] sent_age;
  logic [QUERIES-1:0][ 2:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons      <= '0;
      used_low  <= '0;
      made_high <= '0;
      cons_high <= '0;
      used      <= '0;
      left_low  <= '0;
      used_high <= '0;
      ring_size <= '0;
      room      <= '0;
      start_age <= '0;
      sent_age  <= '0;
    end else begin
      cons <= out_cons;
      for (int q = 0; q < QUERIES; q++) begin
        logic [16:0] left_high;
        ring_size[q] <= 33'd1 << out_log2[q];
        start_age[q] <= {start_age[q][1:0], start[q]};
        sent_age[q]  <= {sent_age[q][2:0], sent[q]};

        // Lines packed less OUT_CONS
        used_low[q]  <= {1'b0, lines_made[q][15:0]} - {1'b0, cons[q][15:0]};
        made_high[q] <= lines_made[q][31:16];
        cons_high[q] <= cons[q][31:16];
        used[q]      <= {made_high[q] - cons_high[q] - 16'(used_low[q][16]), used_low[q][15:0]};

        // Ring size less used, saturated
        left_low[q]  <= {1'b0, ring_size[q][15:0]} - {1'b0, used[q][15:0]};
        used_high[q] <= used[q][31:16];
        left_high = ring_size[q][32:16] - {1'b0, used_high[q]} - 17'(left_low[q][16]);
        if (start[q] || (start_age[q] != '0) || left_high[16]) begin
          room[q] <= 3'd0;
        end else if ((left_high[15:0] != '0) || (left_low[q][15:3] != '0)) begin
          room[q] <= 3'd7;
        end else begin
          room[q] <= left_low[q][2:0];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      in_flight[q] = 3'(sent_age[q][0]) + 3'(sent_age[q][1]) + 3'(sent_age[q][2]) +
          3'(sent_age[q][3]);
      room_ok[q] = room[q] > in_flight[q];
      room_two[q] = room[q] > (in_flight[q] + 3'd1);
    end
  end

  // ==========================================================================
  // Tuple phase at line ends
  // ==========================================================================
  // A line that ends inside a tuple is sent only while the ring also has room
  // for the line after it. That line then always finds room, so a query killed
  // with its ring full can still finish the cut tuple and never leaves one
  // half written. A one-line ring cannot hold both and takes the line alone.
  logic [QUERIES-1:0][2:0] line_phase;
  logic [QUERIES-1:0]      cut_next;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      cut_next[q] = (line_step(nvars[q], line_phase[q]) != '0);
      need_two[q] = cut_next[q] && (out_log2[q] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_phase <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          line_phase[q] <= '0;
        end else if (sent[q]) begin
          line_phase[q] <= line_step(nvars[q], line_phase[q]);
        end
      end
    end
  end

  // Ring stall in tuple and grouped form
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        stalled[q] <= active[q] && ring_form[q] &&
            ((room[q] == '0) || (need_two[q] && (room[q] == 3'd1)));
      end
    end
  end

endmodule
