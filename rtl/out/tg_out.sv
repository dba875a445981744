// ============================================================================
// tg_out.sv : Output unit, from result intake to ring writes
// ============================================================================

module tg_out
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
           tg_plan_if.unit                             plan,
           tg_ctl_if.unit                              ctl,
           tg_result_if.out                            result   [LANES],
           tg_finish_if.out                            finish,
           tg_flush_if.out                             flush,
           tg_csr_if.out                               csr,
           tg_err_if.src                               err,
    output logic            [QUERIES-1:0]              stalled,
    output logic            [QUERIES-1:0]              quiet,
    output logic            [QUERIES-1:0][CHUNK_W-1:0] root_base,

    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [    LINE_W-1:0] m_axi_wdata,
    output logic [LINE_BYTES-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  // ==========================================================================
  // Plan copy and slot events
  // ==========================================================================
  // Plan query records are registered on entry, so the enables of the copy
  // come from one flop. The copy is written two cycles after the broadcast,
  // still ahead of the slot start that reads it.
  query_t [QUERIES-1:0] qry;
  logic                 plan_valid;
  logic   [  QID_W-1:0] plan_query;
  query_t               plan_qrec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
    end else begin
      plan_valid <= plan.valid && (plan.wr.kind == PLAN_QUERY);
    end
  end

  always_ff @(posedge clk) begin
    plan_query <= plan.wr.query;
    plan_qrec  <= plan.wr.qrec;
  end

  always_ff @(posedge clk) begin
    if (plan_valid) begin
      qry[plan_query] <= plan_qrec;
    end
  end

  // Slot controls are registered on entry, so a start or a kill acts one
  // cycle after it is raised.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              stop;
  logic [QUERIES-1:0]              tuple_form;
  logic [QUERIES-1:0]              count_form;
  logic [QUERIES-1:0]              group_form;
  logic [QUERIES-1:0]              ring_form;
  logic [QUERIES-1:0]              ordered;
  logic [QUERIES-1:0]              aborted;
  logic [QUERIES-1:0][        2:0] nvars;
  logic [QUERIES-1:0][COUNT_W-1:0] limit;
  logic [QUERIES-1:0]              limit_hit;
  logic [QUERIES-1:0]              write_err;
  logic [QUERIES-1:0][ ADDR_W-1:0] out_base;
  logic [QUERIES-1:0][        4:0] out_log2;

  // A query that met its limit keeps every tuple up to the limit after its
  // kill, and the packer writes them out before the flush, unless the host
  // aborts it or one of its lines fails as well.
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      stop[q]     = killed[q] && (!limit_hit[q] || aborted[q] || write_err[q]);
      out_base[q] = qry[q].out_base;
      out_log2[q] = qry[q].out_log2;
    end
  end

  // The decoded plan fields are registered, a cycle behind the plan copy and
  // still well ahead of the slot start, because they fan out to every query's
  // packer step.
  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      tuple_form[q] <= (qry[q].form == FORM_TUPLES);
      count_form[q] <= (qry[q].form == FORM_COUNT);
      group_form[q] <= (qry[q].form == FORM_GROUPED);
      ring_form[q]  <= (qry[q].form != FORM_COUNT);
      ordered[q]    <= qry[q].ordered;
      nvars[q]      <= (qry[q].form == FORM_GROUPED) ? 3'(RECORD_WORDS) : qry[q].nvars;
      limit[q]      <= (qry[q].form == FORM_TUPLES) ? qry[q].limit : '0;
    end
  end

  // The write unit's counters restart a cycle after the slot start, which
  // takes the start decode off their input paths. No line of the new query
  // can be written before then, because its ring room reads zero.
  logic [QUERIES-1:0] start_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_late <= '0;
      aborted    <= '0;
    end else begin
      start_late <= start;
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          aborted[q] <= 1'b0;
        end else if (csr.abort[q] && active[q]) begin
          aborted[q] <= 1'b1;
        end
      end
    end
  end

  tg_slot_ctl u_slot_ctl (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (ctl),
      .active(active),
      .epoch (epoch),
      .start (start),
      .killed(killed)
  );

  // ==========================================================================
  // Intake
  // ==========================================================================
  logic                                                 intake_valid;
  logic    [    QID_W-1:0]                              intake_query;
  slot_t                                                intake_entry;
  logic                                                 entry_valid;
  logic    [    QID_W-1:0]                              entry_query;
  slot_t                                                entry;
  logic    [    LANES-1:0]                              split_valid;
  result_t [    LANES-1:0]                              split_entry;
  logic    [    LANES-1:0]                              reg_ack;
  logic    [  QUERIES-1:0][    RESV_W-1:0]              reserved;
  logic    [  QUERIES-1:0]                              intake_empty;
  logic    [  QUERIES-1:0]                              slot_pop;
  // Intake transfers, watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic    [    LANES-1:0]                              lane_valid;
  logic    [    LANES-1:0]                              lane_accept;
  result_t [    LANES-1:0]                              lane_entry;
  logic    [    LANES-1:0]                              lane_push;
  logic    [    LANES-1:0][     QID_W-1:0]              lane_query;
  logic    [    LANES-1:0]                              credit_valid;
  logic    [    LANES-1:0][     QID_W-1:0]              credit_query;
  // verilator lint_on UNUSEDSIGNAL

  // Ordered mode between the intake, the order list and the window
  logic                                                 hold;
  logic                                                 store_valid;
  logic    [   LANE_W-1:0]                              store_lane;
  result_t                                              store_entry;
  logic                                                 insert_valid;
  // verilator lint_off UNUSEDSIGNAL
  result_t                                              insert_entry;
  result_t                                              commit_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                 insert_live;
  logic    [  QUERIES-1:0]                              head_valid;
  logic    [  QUERIES-1:0][   CHUNK_W-1:0]              head_chunk;
  logic    [  QUERIES-1:0][    NODE_W-1:0]              head_node;
  logic    [  QUERIES-1:0]                              head_load;
  logic    [  QUERIES-1:0]                              head_stored;
  logic    [  QUERIES-1:0]                              drain_ready;
  logic                                                 drain_pop;
  logic    [    QID_W-1:0]                              drain_query;
  result_t                                              drain_entry;
  logic    [  QUERIES-1:0]                              window_empty;
  logic    [  QUERIES-1:0][NODE_COUNT-1:0]              admitted;
  logic    [  QUERIES-1:0]                              admit_room;
  logic                                                 horizon_valid;
  logic    [    QID_W-1:0]                              horizon_query;
  logic    [  CHUNK_W-1:0]                              horizon_chunk;
  logic    [    LANES-1:0]                              request_valid;
  logic    [    LANES-1:0][     QID_W-1:0]              request_query;
  logic    [    LANES-1:0][   CHUNK_W-1:0]              request_chunk;
  logic    [    LANES-1:0][     CTX_W-1:0]              request_context;
  logic    [    LANES-1:0]                              answer_valid;
  logic    [    LANES-1:0]                              answer_granted;
  logic    [    LANES-1:0][     CTX_W-1:0]              answer_context;
  logic    [  QUERIES-1:0][ WIN_CNT_W-1:0]              window_held;
  logic    [  QUERIES-1:0]                              window_releasing;
  logic    [  QUERIES-1:0]                              grant_busy;
  logic                                                 commit_valid;
  logic    [    QID_W-1:0]                              commit_query;
  logic    [  QUERIES-1:0]                              run_stall;
  logic    [  QUERIES-1:0]                              ring_stall;
  // verilator lint_off UNUSEDSIGNAL
  logic                                                 order_busy;
  logic    [    LANES-1:0][   QUERIES-1:0][GRANT_W-1:0] window_unused;
  logic    [  QUERIES-1:0][ WIN_CNT_W-1:0]              window_reserved;
  logic    [WIN_CNT_W+1:0]                              window_total;
  // verilator lint_on UNUSEDSIGNAL

  tg_out_intake u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .result         (result),
      .active         (active),
      .epoch          (epoch),
      .stop           (killed),
      .tuple_form     (tuple_form),
      .group_form     (group_form),
      .nvars          (nvars),
      .slot_pop       (slot_pop),
      .head_valid     (head_valid),
      .head_chunk     (head_chunk),
      .hold           (hold),
      .store_valid    (store_valid),
      .store_lane     (store_lane),
      .store_entry    (store_entry),
      .insert_valid   (insert_valid),
      .insert_entry   (insert_entry),
      .head_stored    (head_stored),
      .drain_ready    (drain_ready),
      .drain_pop      (drain_pop),
      .drain_query    (drain_query),
      .drain_entry    (drain_entry),
      .request_valid  (request_valid),
      .request_query  (request_query),
      .request_chunk  (request_chunk),
      .request_context(request_context),
      .answer_valid   (answer_valid),
      .answer_granted (answer_granted),
      .answer_context (answer_context),
      .horizon_valid  (horizon_valid),
      .horizon_query  (horizon_query),
      .horizon_chunk  (horizon_chunk),
      .commit_valid   (commit_valid),
      .commit_query   (commit_query),
      .commit_entry   (commit_entry),
      .entry_valid    (intake_valid),
      .entry_query    (intake_query),
      .entry          (intake_entry),
      .reserved       (reserved),
      .intake_empty   (intake_empty),
      .split_valid    (split_valid),
      .split          (split_entry),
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
  // Chunk order and reorder window
  // ==========================================================================
  assign insert_live = insert_valid && active[insert_entry.query] &&
      !killed[insert_entry.query] && ordered[insert_entry.query] &&
      (insert_entry.epoch == epoch[insert_entry.query]);

  tg_out_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .active       (active),
      .killed       (killed),
      .ordered      (ordered),
      .epoch        (epoch),
      .admit_room   (admit_room),
      .append_valid (finish.append_valid),
      .append       (finish.append),
      .insert_valid (insert_live),
      .insert_query (insert_entry.query),
      .insert_epoch (insert_entry.epoch),
      .insert_donor (insert_entry.chunk),
      .insert_chunk (insert_entry.new_chunk),
      .insert_full  (hold),
      .remove_valid (commit_valid && (commit_entry.kind == RES_FINISH) && ordered[commit_query]),
      .remove_query (commit_query),
      .head_valid   (head_valid),
      .head_chunk   (head_chunk),
      .head_node    (head_node),
      .head_load    (head_load),
      .run_stall    (run_stall),
      .root_base    (root_base),
      .busy         (order_busy),
      .admitted     (admitted),
      .horizon_valid(horizon_valid),
      .horizon_query(horizon_query),
      .horizon_chunk(horizon_chunk)
  );

  tg_out_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .active     (active),
      .killed     (killed),
      .ordered    (ordered),
      .epoch      (epoch),
      .store_valid(store_valid),
      .store_entry(store_entry),
      .head_valid (head_valid),
      .head_node  (head_node),
      .head_load  (head_load),
      .drain_ready(drain_ready),
      .head_stored(head_stored),
      .drain_pop  (drain_pop),
      .drain_query(drain_query),
      .drain_entry(drain_entry),
      .held       (window_held),
      .releasing  (window_releasing)
  );

  tg_out_grant u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .active         (active),
      .killed         (killed),
      .ordered        (ordered),
      .epoch          (epoch),
      .request_valid  (request_valid),
      .request_query  (request_query),
      .request_chunk  (request_chunk),
      .request_context(request_context),
      .answer_valid   (answer_valid),
      .answer_granted (answer_granted),
      .answer_context (answer_context),
      .admitted       (admitted),
      .head_valid     (head_valid),
      .head_node      (head_node),
      .store_valid    (store_valid),
      .store_lane     (store_lane),
      .store_query    (store_entry.query),
      .store_epoch    (store_entry.epoch),
      .held           (window_held),
      .unused         (window_unused),
      .reserved       (window_reserved),
      .total          (window_total),
      .admit_room     (admit_room),
      .busy           (grant_busy)
  );

  // A slot is quiet for the window once it holds no word, its kill walk
  // has passed every word and no request of it is open
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      window_empty[q] = (window_held[q] == '0) && !window_releasing[q] && !grant_busy[q];
    end
  end


  // ==========================================================================
  // Registration, group slots and LIMIT
  // ==========================================================================
  logic                                      write_err_valid;
  err_event_t                                write_err_ev;
  // verilator lint_off UNUSEDSIGNAL
  logic       [QUERIES-1:0][GROUP_SLOTS-1:0] group_busy;
  // verilator lint_on UNUSEDSIGNAL

  tg_out_group u_group (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .epoch           (epoch),
      .start           (start),
      .killed          (killed),
      .tuple_form      (tuple_form),
      .nvars           (nvars),
      .limit           (limit),
      .split_valid     (split_valid),
      .split           (split_entry),
      .reg_ack         (reg_ack),
      .in_valid        (intake_valid),
      .in_query        (intake_query),
      .in              (intake_entry),
      .out_valid       (entry_valid),
      .out_query       (entry_query),
      .out             (entry),
      .group_free_valid(finish.group_free_valid),
      .group_free      (finish.group_free),
      .limit_hit       (limit_hit),
      .group_busy      (group_busy),
      .write_err_valid (write_err_valid),
      .write_err_ev    (write_err_ev),
      .err_valid       (err.valid),
      .err_ev          (err.ev)
  );

  // ==========================================================================
  // Packer slots, one queue per query
  // ==========================================================================
  logic  [QUERIES-1:0] slot_valid;
  slot_t [QUERIES-1:0] slot_head;

  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    // verilator lint_off UNUSEDSIGNAL
    logic                            slot_in_ready;
    logic [$clog2(SLOT_DEPTH+1)-1:0] slot_count;
    // verilator lint_on UNUSEDSIGNAL

    tg_fifo #(
        .WIDTH($bits(slot_t)),
        .DEPTH(SLOT_DEPTH)
    ) u_slot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (entry_valid && (entry_query == QID_W'(q))),
        .in_ready (slot_in_ready),
        .in_data  (entry),
        .out_valid(slot_valid[q]),
        .out_ready(slot_pop[q]),
        .out_data (slot_head[q]),
        .count    (slot_count)
    );
  end

  // ==========================================================================
  // Ring room and tuple phase
  // ==========================================================================
  logic [QUERIES-1:0][31:0] lines_made;
  logic [QUERIES-1:0]       sent;
  logic [QUERIES-1:0]       room_ok;
  logic [QUERIES-1:0]       room_two;
  logic [QUERIES-1:0]       need_two;

  tg_out_room u_room (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (active),
      .start     (start),
      .ring_form (ring_form),
      .nvars     (nvars),
      .out_log2  (out_log2),
      .out_cons  (csr.out_cons),
      .lines_made(lines_made),
      .sent      (sent),
      .room_ok   (room_ok),
      .room_two  (room_two),
      .need_two  (need_two),
      .stalled   (ring_stall)
  );

  assign stalled = ring_stall | run_stall;

  // ==========================================================================
  // Packer
  // ==========================================================================
  logic [QUERIES-1:0] flush_want;
  logic [QUERIES-1:0] flush_line_done;
  logic [QUERIES-1:0] queues_empty;
  logic               line_room;
  logic               line_reserve;
  // Packer steps, watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic [QUERIES-1:0] block_free;
  logic               op_flush;
  // verilator lint_on UNUSEDSIGNAL
  logic               op_finish;
  logic               flush_emit;
  logic [  QID_W-1:0] merge_query;
  logic [CHUNK_W-1:0] finish_chunk;
  logic [COUNT_W-1:0] finish_count;
  logic               move_line;
  logic               move_flush;
  logic [  QID_W-1:0] move_query;
  logic [       31:0] move_index;
  logic [        3:0] move_fill;
  logic [ LINE_W-1:0] line_data;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      queues_empty[q] = intake_empty[q] && window_empty[q] && (reserved[q] == '0);
    end
  end

  tg_out_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .stop           (stop),
      .killed         (killed),
      .nvars          (nvars),
      .slot_valid     (slot_valid),
      .slot_head      (slot_head),
      .slot_pop       (slot_pop),
      .room_ok        (room_ok),
      .room_two       (room_two),
      .need_two       (need_two),
      .line_room      (line_room),
      .block_free     (block_free),
      .sent           (sent),
      .lines_made     (lines_made),
      .flush_want     (flush_want),
      .queues_empty   (queues_empty),
      .done_valid     (flush.done_valid),
      .done_query     (flush.done_query),
      .flush_line_done(flush_line_done),
      .op_flush       (op_flush),
      .flush_emit     (flush_emit),
      .op_finish      (op_finish),
      .merge_query    (merge_query),
      .finish_chunk   (finish_chunk),
      .finish_count   (finish_count),
      .line_reserve   (line_reserve),
      .move_line      (move_line),
      .move_flush     (move_flush),
      .move_query     (move_query),
      .move_index     (move_index),
      .move_fill      (move_fill),
      .line_data      (line_data)
  );
  // ==========================================================================
  // Chunk finishes, counts, flush answers and query status
  // ==========================================================================
  logic [QUERIES-1:0]              write_idle;
  logic [QUERIES-1:0][       31:0] lines_written;
  logic [QUERIES-1:0][COUNT_W-1:0] tuples_written;
  logic [QUERIES-1:0][ ADDR_W-1:0] write_err_addr;

  tg_out_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_late     (start_late),
      .count_form     (count_form),
      .limit_hit      (limit_hit),
      .aborted        (aborted),
      .finish_valid   (op_finish),
      .finish_query   (merge_query),
      .finish_chunk   (finish_chunk),
      .finish_count   (finish_count),
      .flush_emit     (flush_emit),
      .flush_line_done(flush_line_done),
      .intake_empty   (intake_empty & window_empty),
      .reserved       (reserved),
      .write_idle     (write_idle),
      .lines_written  (lines_written),
      .tuples_written (tuples_written),
      .write_err      (write_err),
      .write_err_addr (write_err_addr),
      .finish         (finish),
      .flush          (flush),
      .csr            (csr),
      .flush_want     (flush_want),
      .quiet          (quiet)
  );

  // ==========================================================================
  // Write port
  // ==========================================================================
  tg_out_write u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_late),
      .nvars         (nvars),
      .out_base      (out_base),
      .out_log2      (out_log2),
      .line_room     (line_room),
      .line_reserve  (line_reserve),
      .reserve_query (merge_query),
      .line_valid    (move_line),
      .line_query    (move_query),
      .line_index    (move_index),
      .line_data     (line_data),
      .line_words    (5'(move_fill)),
      .line_last     (move_flush),
      .rec_valid     (flush.rec_valid),
      .rec_ready     (flush.rec_ready),
      .rec           (flush.rec),
      .rec_done_valid(flush.rec_done_valid),
      .rec_done_err  (flush.rec_done_err),
      .idle          (write_idle),
      .lines_written (lines_written),
      .tuples_written(tuples_written),
      .write_err     (write_err),
      .write_err_addr(write_err_addr),
      .err_valid     (write_err_valid),
      .err_ev        (write_err_ev),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // ==========================================================================
  // Checker taps
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic                           tap_flush_valid;
  logic                           tap_flush_ready;
  logic       [  QID_W-1:0]       tap_flush_query;
  logic                           tap_rec_valid;
  logic                           tap_rec_ready;
  record_wr_t                     tap_rec;
  logic                           tap_finish_valid;
  logic                           tap_done_valid;
  logic       [  QID_W-1:0]       tap_done_query;
  flush_rsp_t                     tap_done;
  logic       [QUERIES-1:0][31:0] tap_out_cons;
  // verilator lint_on UNUSEDSIGNAL

  assign tap_flush_valid  = flush.flush_valid;
  assign tap_flush_ready  = flush.flush_ready;
  assign tap_flush_query  = flush.flush_query;
  assign tap_rec_valid    = flush.rec_valid;
  assign tap_rec_ready    = flush.rec_ready;
  assign tap_rec          = flush.rec;
  assign tap_finish_valid = finish.valid;
  assign tap_done_valid   = flush.done_valid;
  assign tap_done_query   = flush.done_query;
  assign tap_done         = flush.done;
  assign tap_out_cons     = csr.out_cons;

endmodule
