// ============================================================================
// tg_out_intake_formal.sv : Proof harness of the output intake queues
// ============================================================================

module tg_out_intake_formal
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic    [  LANES-1:0] lane_send,
    input result_t [  LANES-1:0] lane_result,
    input logic    [QUERIES-1:0] slot_pop_in,
    input logic    [  LANES-1:0] reg_ack,
    input logic                  track
);

  localparam int HELD_W = $clog2(RESULT_CREDITS + 1);
  localparam int INDEX_W = 8;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // ==========================================================================
  // Running queries
  // ==========================================================================
  // Every query runs unordered in tuple form with a fixed epoch, so no entry
  // is dropped and each must reach the packer. The epochs and tuple sizes have
  // no reset and hold their values.
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0][        2:0] nvars;

  always_ff @(posedge clk) begin
    epoch <= epoch;
    nvars <= nvars;
  end

  // ==========================================================================
  // Intake
  // ==========================================================================
  tg_result_if result[LANES] ();

  logic                              entry_valid;
  logic    [  QID_W-1:0]             entry_query;
  slot_t                             entry;
  logic    [QUERIES-1:0][RESV_W-1:0] reserved;
  logic    [QUERIES-1:0]             intake_empty;
  logic    [  LANES-1:0]             split_valid;
  result_t [  LANES-1:0]             split;
  logic    [  LANES-1:0]             lane_valid;
  logic    [  LANES-1:0]             lane_accept;
  result_t [  LANES-1:0]             lane_entry;
  logic    [  LANES-1:0]             lane_push;
  logic    [  LANES-1:0][ QID_W-1:0] lane_query;
  logic    [  LANES-1:0]             credit_valid;
  logic    [  LANES-1:0][ QID_W-1:0] credit_query;
  logic    [QUERIES-1:0]             slot_pop;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign result[l].valid       = lane_send[l];
    assign result[l].result      = lane_result[l];
    assign result[l].window_request = 1'b0;
    assign result[l].window_query   = '0;
    assign result[l].window_chunk   = '0;
    assign result[l].window_context = '0;
  end

  // The packer frees only slots that are charged
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      slot_pop[q] = slot_pop_in[q] && (reserved[q] != '0);
    end
  end

  tg_out_intake u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .result         (result),
      .active         ('1),
      .epoch          (epoch),
      .stop           ('0),
      .tuple_form     ('1),
      .group_form     ('0),
      .nvars          (nvars),
      .slot_pop       (slot_pop),
      .head_valid     ('0),
      .head_chunk     ('0),
      .hold           (1'b0),
      .store_valid    (),
      .store_lane     (),
      .store_entry    (),
      .insert_valid   (),
      .insert_entry   (),
      .head_stored    ('0),
      .drain_ready    ('0),
      .drain_pop      (),
      .drain_query    (),
      .drain_entry    ('0),
      .request_valid  (),
      .request_query  (),
      .request_chunk  (),
      .request_context(),
      .answer_valid   ('0),
      .answer_granted ('0),
      .answer_context ('0),
      .horizon_valid  (1'b0),
      .horizon_query  ('0),
      .horizon_chunk  ('0),
      .commit_valid   (),
      .commit_query   (),
      .commit_entry   (),
      .entry_valid    (entry_valid),
      .entry_query    (entry_query),
      .entry          (entry),
      .reserved       (reserved),
      .intake_empty   (intake_empty),
      .split_valid    (split_valid),
      .split          (split),
      .reg_ack        (reg_ack),
      .lane_valid     (lane_valid),
      .lane_accept    (lane_accept),
      .lane_entry     (lane_entry),
      .lane_push      (lane_push),
      .lane_query     (lane_query),
      .credit_valid   (credit_valid),
      .credit_query   (credit_query)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // A lane sends blocks, finishes and registrations of the current epoch,
  // holds an entry until it is taken, and keeps within its credits.
  logic    [LANES-1:0][QUERIES-1:0][HELD_W-1:0] held;
  logic    [LANES-1:0]                          last_wait;
  result_t [LANES-1:0]                          last_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= '0;
      last_wait <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        last_wait[l]   <= lane_send[l] && !lane_accept[l];
        last_result[l] <= lane_result[l];
        for (int q = 0; q < QUERIES; q++) begin
          held[l][q] <= held[l][q] +
              HELD_W'(lane_push[l] && (lane_query[l] == QID_W'(q)) &&
                      (lane_result[l].kind != RES_SPLIT)) -
              HELD_W'(credit_valid[l] && (credit_query[l] == QID_W'(q)));
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_send[l]) begin
          assume (lane_result[l].kind == RES_BLOCK || lane_result[l].kind == RES_FINISH ||
                  lane_result[l].kind == RES_SPLIT);
          assume (lane_result[l].epoch == epoch[lane_result[l].query]);
          assume (!lane_result[l].window);
          assume ((lane_result[l].kind == RES_SPLIT) ||
                  (held[l][lane_result[l].query] < HELD_W'(RESULT_CREDITS)));
        end
        if (last_wait[l]) begin
          assume (lane_send[l] && (lane_result[l] == last_result[l]));
        end
      end
    end
  end

  // ==========================================================================
  // One tracked entry of one lane and query
  // ==========================================================================
  // Entries of the tracked queue are numbered as they are taken and as they
  // reach the packer. The tracked one must arrive at its own number with
  // its own fields, so no entry is lost, repeated or passed.
  logic    [ LANE_W-1:0] mark_lane;
  logic    [  QID_W-1:0] mark_query;
  logic    [INDEX_W-1:0] taken;
  logic    [INDEX_W-1:0] arrived;
  logic                  watching;
  logic    [INDEX_W-1:0] mark_index;
  result_t               mark;
  logic                  take_mark;
  logic                  arrive;

  always_ff @(posedge clk) begin
    mark_lane  <= mark_lane;
    mark_query <= mark_query;
  end

  assign take_mark = lane_push[mark_lane] && (lane_query[mark_lane] == mark_query) &&
      (lane_result[mark_lane].kind != RES_SPLIT);

  // Entries of the query from other lanes are left out of the count
  assign arrive = entry_valid && (entry_query == mark_query);

  always_comb begin
    if (checking) begin
      assume (int'(mark_lane) < LANES);
      for (int l = 0; l < LANES; l++) begin
        if (l != mark_lane) begin
          assume (!(lane_send[l] && (lane_result[l].query == mark_query)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken    <= '0;
      arrived  <= '0;
      watching <= 1'b0;
    end else begin
      if (take_mark) begin
        taken <= taken + 1'b1;
        if (track && !watching) begin
          watching   <= 1'b1;
          mark_index <= taken;
          mark       <= lane_result[mark_lane];
        end
      end
      if (arrive) begin
        arrived <= arrived + 1'b1;
        if (watching && (arrived == mark_index)) begin
          watching <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (checking) begin
      assert (!arrive || (arrived < taken));
      if (arrive && watching && (arrived == mark_index)) begin
        assert (entry.kind == mark.kind);
        assert (entry.chunk == mark.chunk);
        assert (entry.count == mark.count);
        assert (entry.prefix == mark.prefix);
      end
      for (int q = 0; q < QUERIES; q++) begin
        assert (reserved[q] <= RESV_W'(SLOT_DEPTH));
      end
    end
  end

  // The tracked entry reaches the packer behind another entry of its queue
  always_comb begin
    if (checking) begin
      cover (arrive && watching && (arrived == mark_index) && (mark_index != '0));
    end
  end

endmodule
