// ============================================================================
// tg_cmd_chk.sv : Command unit handshake and slot assertions
// ============================================================================

module tg_cmd_chk
  import tg_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input cmd_rd_req_t                             req,
    input logic                                    rsp_valid,
    input logic        [CMD_TAG_W-1:0]             rsp_tag,
    input logic                                    plan_valid,
    input logic        [    QID_W-1:0]             plan_query,
    input logic                                    flush_valid,
    input logic                                    flush_ready,
    input logic        [    QID_W-1:0]             flush_query,
    input logic                                    done_valid,
    input logic        [    QID_W-1:0]             done_query,
    input flush_rsp_t                              done,
    input status_e     [  QUERIES-1:0]             end_code,
    input logic        [  QUERIES-1:0][ADDR_W-1:0] end_addr,
    input logic                                    rec_valid,
    input logic                                    rec_ready,
    input record_wr_t                              rec,
    input logic                                    rec_done_valid,
    input logic        [  QUERIES-1:0]             active,
    input qstate_e     [  QUERIES-1:0]             q_state,
    input logic        [  QUERIES-1:0]             quiet,
    input logic        [         31:0]             cmpl_prod,
    input logic        [         31:0]             cmpl_cons,
    input logic        [          4:0]             cmpl_log2,
    input logic                                    cmpl_event,
    input logic                                    fatal
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================
  logic [CMD_READS-1:0] tag_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      for (int t = 0; t < CMD_READS; t++) begin
        if (req_valid && req_ready && req.tag == CMD_TAG_W'(t)) begin
          tag_busy[t] <= 1'b1;
        end else if (rsp_valid && rsp_tag == CMD_TAG_W'(t)) begin
          tag_busy[t] <= 1'b0;
        end
      end
    end
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("read request dropped or changed before ready");

  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !tag_busy[req.tag])
  else $error("read request reuses an outstanding tag");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> tag_busy[rsp_tag])
  else $error("read response for a tag not outstanding");

  a_req_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req.counted |-> q_state[req.query] == QS_LOAD)
  else $error("counted read for a slot that is not loading");

  // ==========================================================================
  // Plan broadcast and slots
  // ==========================================================================
  a_plan_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_valid |-> q_state[plan_query] == QS_LOAD && !active[plan_query])
  else $error("plan record for a slot that is not loading");

  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    a_active_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      active[q] == (q_state[q] inside {QS_RUN, QS_DRAIN, QS_FLUSH, QS_RECORD}))
    else $error("active of slot %0d disagrees with its state", q);

    a_state_step :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        q_state[q] != $past(
        q_state[q]
    ) |-> ($past(
        q_state[q]
    ) == QS_FREE && q_state[q] == QS_LOAD) || ($past(
        q_state[q]
    ) == QS_LOAD && q_state[q] == QS_RUN) || ($past(
        q_state[q]
    ) == QS_LOAD && q_state[q] == QS_FREE) || ($past(
        q_state[q]
    ) == QS_RUN && q_state[q] == QS_DRAIN) || ($past(
        q_state[q]
    ) == QS_RUN && q_state[q] == QS_FLUSH) || ($past(
        q_state[q]
    ) == QS_DRAIN && q_state[q] == QS_FLUSH) || ($past(
        q_state[q]
    ) == QS_FLUSH && q_state[q] == QS_RECORD) || ($past(
        q_state[q]
    ) == QS_RECORD && q_state[q] == QS_FREE))
    else $error("illegal state step of slot %0d", q);

    a_free_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) $past(
        q_state[q]
    ) == QS_RECORD && q_state[q] == QS_FREE |-> $past(
        quiet[q]
    ))
    else $error("slot %0d freed before it was quiet", q);
  end

  // ==========================================================================
  // Flush and record ports
  // ==========================================================================
  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
    flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_query
  ))
  else $error("flush request dropped or changed before ready");

  a_flush_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid |-> q_state[flush_query] == QS_FLUSH)
  else $error("flush request for a slot that is not flushing");

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> q_state[done_query] == QS_FLUSH)
  else $error("flush done for a slot that is not flushing");

  // A LIMIT caught at the end of the search is no error, so a write error
  // reported by the flush answer must still decide the status and address.
  for (genvar q = 0; q < QUERIES; q++) begin : g_write_err
    a_write_err_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
      done_valid && (done_query == QID_W'(q)) && (q_state[q] == QS_FLUSH) && done.write_err &&
      (end_code[q] inside {ST_OK, ST_LIMIT}) && !((end_code[q] == ST_LIMIT) && done.aborted) |=>
      (end_code[q] == ST_WRITE_ERROR) && (end_addr[q] == $past(
        done.err_addr
    )))
    else $error("write error of slot %0d lost or at the wrong address", q);
  end

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ))
  else $error("record dropped or changed before ready");

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> cmpl_prod - cmpl_cons < (32'd1 << cmpl_log2))
  else $error("record written into a full completion ring");

  a_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) cmpl_prod != $past(
      cmpl_prod
  ) |-> cmpl_prod == $past(
      cmpl_prod
  ) + 32'd1 && cmpl_event)
  else $error("completion producer moved without a record");

  a_event_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
      cmpl_event |-> $past(rec_done_valid))
  else $error("completion event without a written record");

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) fatal |=> fatal)
  else $error("fatal status cleared without reset");

endmodule
