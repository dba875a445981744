// ============================================================================
// tg_lane_port.sv : Lane boundary registers and port buffers
// ============================================================================

module tg_lane_port
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports of the lane
    tg_ctl_if.unit    ctl,
    tg_plan_if.unit   plan,
    tg_work_if.lane   work,
    tg_line_if.lane   line,
    tg_stream_if.lane stream,
    tg_result_if.lane result,

    // Registered slot controls and kill copies
    output logic [QUERIES-1:0]              active,
    output logic [QUERIES-1:0][EPOCH_W-1:0] epoch,
    output logic [QUERIES-1:0]              kill_ctx,
    output logic [QUERIES-1:0]              kill_split,
    output logic [QUERIES-1:0]              kill_merge,

    // Inside of the lane
    tg_plan_if.cmd    plan_in,
    tg_work_if.disp   work_in,
    tg_line_if.cache  line_in,
    tg_stream_if.mem  stream_in,
    tg_result_if.out  result_in
);

  // ==========================================================================
  // Slot controls and kill
  // ==========================================================================
  // The kill copies carry keep, so synthesis does not join them and no copy
  // drives the loads of more than one consumer.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= '0;
      kill_ctx   <= '0;
      kill_split <= '0;
      kill_merge <= '0;
    end else begin
      active     <= ctl.active;
      kill_ctx   <= ctl.kill;
      kill_split <= ctl.kill;
      kill_merge <= ctl.kill;
    end
  end

  always_ff @(posedge clk) begin
    epoch <= ctl.epoch;
  end

  // ==========================================================================
  // Plan records
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_in.valid <= 1'b0;
    end else begin
      plan_in.valid <= plan.valid;
    end
  end

  always_ff @(posedge clk) begin
    plan_in.wr <= plan.wr;
  end

  // ==========================================================================
  // Credits, head, window answers and registration
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_in.credit_valid  <= 1'b0;
      result_in.reg_ack       <= 1'b0;
      result_in.head_valid    <= '0;
      result_in.window_answer <= 1'b0;
      result_in.horizon_valid <= 1'b0;
    end else begin
      result_in.credit_valid  <= result.credit_valid;
      result_in.reg_ack       <= result.reg_ack;
      result_in.head_valid    <= result.head_valid;
      result_in.window_answer <= result.window_answer;
      result_in.horizon_valid <= result.horizon_valid;
    end
  end

  always_ff @(posedge clk) begin
    result_in.credit_query          <= result.credit_query;
    result_in.head_chunk            <= result.head_chunk;
    result_in.window_granted        <= result.window_granted;
    result_in.window_answer_context <= result.window_answer_context;
    result_in.horizon_query         <= result.horizon_query;
    result_in.horizon_chunk         <= result.horizon_chunk;
  end

  // The result queue's output register and the window request register
  // drive the port, and the ready goes only to that queue.
  assign result.valid          = result_in.valid;
  assign result.result         = result_in.result;
  assign result.window_request = result_in.window_request;
  assign result.window_query   = result_in.window_query;
  assign result.window_chunk   = result_in.window_chunk;
  assign result.window_context = result_in.window_context;
  assign result_in.ready       = result.ready;

  // ==========================================================================
  // Line requests and responses
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_in.rsp_valid <= 1'b0;
    end else begin
      line_in.rsp_valid <= line.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    line_in.rsp <= line.rsp;
  end

  // The skid's output register is the REQ stage.
  tg_skid #(
      .WIDTH($bits(line_req_t))
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (line_in.req_valid),
      .in_ready (line_in.req_ready),
      .in_data  (line_in.req),
      .out_valid(line.req_valid),
      .out_ready(line.req_ready),
      .out_data (line.req)
  );

  // ==========================================================================
  // Work items and hand-over beats
  // ==========================================================================
  // The item port ends at the intake register of tg_ctx.
  assign work_in.item_valid = work.item_valid;
  assign work_in.item       = work.item;
  assign work.item_ready    = work_in.item_ready;
  assign work.idle          = work_in.idle;
  assign work.busy          = work_in.busy;
  assign work.holding       = work_in.holding;

  tg_skid #(
      .WIDTH(1 + SPLIT_BEAT_W)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (work.beat_valid),
      .in_ready (work.beat_ready),
      .in_data  ({work.beat_last, work.beat_data}),
      .out_valid(work_in.beat_valid),
      .out_ready(work_in.beat_ready),
      .out_data ({work_in.beat_last, work_in.beat_data})
  );

  // ==========================================================================
  // Stream lines
  // ==========================================================================
  assign stream.open_valid = stream_in.open_valid;
  assign stream.open       = stream_in.open;
  assign stream.close      = stream_in.close;
  assign stream_in.open_ready = stream.open_ready;

  // A stream buffer is emptied when its stream closes, and takes no line
  // while the stream is closed or in the cycle of its close, so no line of
  // an old stream reaches the next merge.
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic            opened;
    logic            in_valid;
    logic            in_ready;
    logic [LINE_W:0] out_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        opened <= 1'b0;
      end else if (stream_in.close[s]) begin
        opened <= 1'b0;
      end else if (stream_in.open_valid && stream.open_ready
                   && (stream_in.open.stream == STREAM_W'(s))) begin
        opened <= 1'b1;
      end
    end

    assign in_valid             = stream.data_valid[s] && opened && !stream_in.close[s];
    assign stream.data_ready[s] = in_ready && opened && !stream_in.close[s];

    tg_skid #(
        .WIDTH(LINE_W + 1)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (stream_in.close[s]),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  ({stream.data_err[s], stream.data[s]}),
        .out_valid(stream_in.data_valid[s]),
        .out_ready(stream_in.data_ready[s]),
        .out_data (out_data)
    );

    assign stream_in.data_err[s] = out_data[LINE_W];
    assign stream_in.data[s]     = out_data[LINE_W-1:0];
  end

endmodule
