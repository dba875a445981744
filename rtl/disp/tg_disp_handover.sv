// ============================================================================
// tg_disp_handover.sv : Split item and beats into one target lane
// ============================================================================

module tg_disp_handover
  import tg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [       LANES-1:0] want,
    input  logic        [       LANES-1:0] donor_valid,
    input  split_beat_t [       LANES-1:0] donor_beat,
    input  work_t       [       LANES-1:0] donor_item,
    input  logic        [     QUERIES-1:0] stop,
    input  logic                           item_busy,
    input  logic                           item_taken,
    input  logic                           item_dropped,
    output logic                           place,
    output logic                           discard,
    output work_t                          place_item,
    output logic        [       LANES-1:0] pull,
    output logic                           open,
    output logic        [       QID_W-1:0] busy_query,
    output logic                           beat_valid,
    input  logic                           beat_ready,
    output logic                           beat_last,
    output logic        [SPLIT_BEAT_W-1:0] beat_data
);

  typedef enum logic [2:0] {
    HO_IDLE  = 3'd0,
    HO_CLAIM = 3'd1,
    HO_ITEM  = 3'd2,
    HO_BEATS = 3'd3,
    HO_TAIL  = 3'd4,
    HO_SINK  = 3'd5
  } handover_state_e;

  handover_state_e              state;
  logic            [LANE_W-1:0] donor;
  logic            [LANE_W-1:0] last_donor;

  // ==========================================================================
  // Donor choice
  // ==========================================================================
  // Round robin from the lane after the last donor served
  logic            [ LANES-1:0] want_after;
  logic                         donor_found;
  logic            [LANE_W-1:0] donor_pick;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      want_after[l] = want[l] && (LANE_W'(l) > last_donor);
    end
    donor_found = |want;
    donor_pick  = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (want[l]) begin
        donor_pick = LANE_W'(l);
      end
    end
    for (int l = LANES - 1; l >= 0; l--) begin
      if (want_after[l]) begin
        donor_pick = LANE_W'(l);
      end
    end
  end

  // ==========================================================================
  // Beat path
  // ==========================================================================
  logic                  in_valid;
  logic                  in_ready;
  logic                  in_last;
  logic                  out_valid;
  logic [SPLIT_BEAT_W:0] out_data;

  assign in_valid = (state == HO_BEATS) && donor_valid[donor];
  assign in_last  = donor_beat[donor].last;

  always_comb begin
    pull        = '0;
    pull[donor] = ((state == HO_BEATS) && in_ready) || (state == HO_SINK);
  end

  tg_skid #(
      .WIDTH(SPLIT_BEAT_W + 1)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_last, donor_beat[donor].data}),
      .out_valid(out_valid),
      .out_ready(beat_ready),
      .out_data (out_data)
  );

  assign beat_valid = out_valid;
  assign beat_last  = out_data[SPLIT_BEAT_W];
  assign beat_data  = out_data[SPLIT_BEAT_W-1:0];

  // ==========================================================================
  // Hand-over steps
  // ==========================================================================
  assign open       = (state == HO_IDLE);
  assign place      = (state == HO_CLAIM) && !item_busy && !stop[busy_query];
  assign discard    = (state == HO_CLAIM) && !item_busy && stop[busy_query];
  assign place_item = donor_item[donor];

  handover_state_e state_next;
  logic [LANE_W-1:0] donor_next;
  logic [LANE_W-1:0] last_donor_next;
  logic [QID_W-1:0] busy_query_next;

  always_comb begin
    state_next      = state;
    donor_next      = donor;
    last_donor_next = last_donor;
    busy_query_next = busy_query;

    unique case (state)
      HO_IDLE: begin
        if (donor_found) begin
          state_next      = HO_CLAIM;
          donor_next      = donor_pick;
          last_donor_next = donor_pick;
          busy_query_next = donor_item[donor_pick].query;
        end
      end

      // A root item already in the register goes first. The item of a
      // query killed by now is never placed, and its beats are dropped.
      HO_CLAIM: begin
        if (place) begin
          state_next = HO_ITEM;
        end else if (discard) begin
          state_next = HO_SINK;
        end
      end

      HO_ITEM: begin
        if (item_taken) begin
          state_next = HO_BEATS;
        end else if (item_dropped) begin
          state_next = HO_SINK;
        end
      end

      HO_BEATS: begin
        if (in_valid && in_ready && in_last) begin
          state_next = HO_TAIL;
        end
      end

      HO_TAIL: begin
        if (beat_valid && beat_ready && beat_last) begin
          state_next = HO_IDLE;
        end
      end

      // Beats of a withdrawn or discarded item are taken and dropped
      HO_SINK: begin
        if (donor_valid[donor] && in_last) begin
          state_next = HO_IDLE;
        end
      end

      default: state_next = HO_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= HO_IDLE;
      donor      <= '0;
      last_donor <= '0;
      busy_query <= '0;
    end else begin
      state      <= state_next;
      donor      <= donor_next;
      last_donor <= last_donor_next;
      busy_query <= busy_query_next;
    end
  end

endmodule
