// ============================================================================
// tg_cmd.sv : Descriptor fetch, query slots and completion records
// ============================================================================

module tg_cmd
  import tg_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
          tg_csr_if.cmd                  csr,
          tg_cmd_rd_if.cmd               rd,
          tg_plan_if.cmd                 plan,
          tg_ctl_if.cmd                  ctl,
          tg_flush_if.cmd                flush,
    input logic            [QUERIES-1:0] drained,
    input logic            [QUERIES-1:0] quiet
);

  localparam int PLAN_LINES = 4 + (LEVELS + 1) / 2;
  localparam int PLAN_LOW_W = $clog2(PLAN_LINES) + 1;
  localparam int PLAN_HIGH_W = LINE_ADDR_W - PLAN_LOW_W;
  localparam int SETTLE = 4;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef enum logic [3:0] {
    F_IDLE,
    F_DESC_REQ,
    F_DESC_WAIT,
    F_DESC_CHECK,
    F_DESC_DECIDE,
    F_PLAN_REQ,
    F_PLAN_WAIT,
    F_PLAN_RUN,
    F_FAULT,
    F_SETTLE
  } fetch_e;

  // ==========================================================================
  // Ring positions
  // ==========================================================================
  logic [           31:0] desc_cons;
  logic [           31:0] cmpl_prod;
  logic [LINE_ADDR_W-1:0] desc_line;
  logic [LINE_ADDR_W-1:0] cmpl_line;
  logic                   desc_waiting;
  logic                   cmpl_full;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each ring uses one of the two occupancy outputs
  logic                   desc_full_unused;
  logic                   cmpl_differ_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cmd_ring u_desc_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (csr.desc_base),
      .size_log2(csr.desc_log2),
      .index    (desc_cons),
      .other    (csr.desc_prod),
      .line     (desc_line),
      .full     (desc_full_unused),
      .differ   (desc_waiting)
  );

  tg_cmd_ring u_cmpl_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (csr.cmpl_base),
      .size_log2(csr.cmpl_log2),
      .index    (cmpl_prod),
      .other    (csr.cmpl_cons),
      .line     (cmpl_line),
      .full     (cmpl_full),
      .differ   (cmpl_differ_unused)
  );

  // ==========================================================================
  // Query slot state
  // ==========================================================================
  qstate_e [QUERIES-1:0]              slot_state;
  logic    [QUERIES-1:0]              active;
  logic    [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic    [QUERIES-1:0][       15:0] slot_tag;
  status_e [QUERIES-1:0]              slot_status;
  logic    [QUERIES-1:0][       31:0] slot_index;
  logic    [QUERIES-1:0]              flush_issued;
  logic    [QUERIES-1:0]              record_done;
  status_e [QUERIES-1:0]              end_code;
  logic    [QUERIES-1:0][ ADDR_W-1:0] end_addr;
  logic    [QUERIES-1:0][COUNT_W-1:0] end_count;

  logic    [QUERIES-1:0]              slot_free;
  logic    [  QID_W-1:0]              free_slot;

  always_comb begin
    free_slot = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      slot_free[q] = slot_state[q] == QS_FREE;
      if (slot_free[q]) begin
        free_slot = QID_W'(q);
      end
    end
  end

  // ==========================================================================
  // Descriptor fields
  // ==========================================================================
  // Reserved descriptor bytes, unused flag bits and address bits above 47
  // are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_W-1:0] desc;
  logic              desc_err;

  logic [       7:0] d_opcode;
  logic [       7:0] d_form;
  logic [       7:0] d_flags;
  logic [       7:0] d_nvars;
  logic [       7:0] d_nrel;
  logic [       7:0] d_plan_lines;
  logic [      15:0] d_tag;
  logic [      63:0] d_limit;
  logic [      63:0] d_root_lo;
  logic [      63:0] d_root_hi;
  logic [      63:0] d_plan_addr;
  logic [      63:0] d_out_base;
  logic [       7:0] d_out_log2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign d_opcode     = desc[0+:8];
  assign d_form       = desc[8+:8];
  assign d_flags      = desc[16+:8];
  assign d_nvars      = desc[24+:8];
  assign d_nrel       = desc[32+:8];
  assign d_plan_lines = desc[40+:8];
  assign d_tag        = desc[48+:16];
  assign d_limit      = desc[64+:64];
  assign d_root_lo    = desc[128+:64];
  assign d_root_hi    = desc[192+:64];
  assign d_plan_addr  = desc[256+:64];
  assign d_out_base   = desc[320+:64];
  assign d_out_log2   = desc[384+:8];

  // Descriptor checks, one flag per fault code
  logic [15:0] check_flags;
  logic        hi_over;
  logic        lo_over;

  assign hi_over = d_root_hi[63:33] != '0 || (d_root_hi[32] && d_root_hi[31:0] != '0);
  assign lo_over = d_root_lo[63:33] != '0;

  always_comb begin
    check_flags = '0;
    check_flags[4'(FAULT_OPCODE)] = d_opcode != OP_JOIN;
    check_flags[4'(FAULT_FORM)] = d_form > 8'(FORM_GROUPED);
    check_flags[4'(FAULT_NVARS)] = d_nvars == 8'd0 || d_nvars > 8'(LEVELS);
    check_flags[4'(FAULT_NREL)] = d_nrel == 8'd0 || d_nrel > 8'(RELATIONS);
    check_flags[4'(FAULT_PLAN)] = d_plan_lines != 8'd4 + ((d_nvars + 8'd1) >> 1);
    // A ring of one line cannot hold a tuple cut across two lines, which the
    // output unit needs in order to drop output cleanly after a kill.
    check_flags[4'(FAULT_RING)] = d_form != 8'(FORM_COUNT) && (d_out_log2 > 8'd24 || d_out_log2 == 8'd0);
    check_flags[4'(FAULT_LIMIT)] = d_limit != '0 && d_form != 8'(FORM_TUPLES);
    check_flags[4'(FAULT_ALIGN)]    = d_plan_addr[5:0] != '0
                                  || (d_form != 8'(FORM_COUNT) && d_out_base[5:0] != '0);
    check_flags[4'(FAULT_RANGE)]    = d_flags[1] && (hi_over || lo_over || d_root_lo[32:0] > d_root_hi[32:0]);
  end

  logic   [15:0] desc_flags;
  fault_e        desc_fault;
  logic          plan_readable;

  always_comb begin
    desc_fault = FAULT_NONE;
    if (desc_err) begin
      desc_fault = FAULT_READ;
    end else begin
      for (int code = 15; code >= 1; code--) begin
        if (desc_flags[code]) begin
          desc_fault = fault_e'(code);
        end
      end
    end
  end

  assign plan_readable = !desc_err && desc_flags[4'(FAULT_PLAN):4'(FAULT_OPCODE)] == '0 && d_plan_addr[5:0] == '0;

  // Query record for the plan broadcast
  query_t qrec;

  always_comb begin
    qrec.form     = form_e'(d_form[1:0]);
    qrec.ordered  = d_flags[0] && (d_form != 8'(FORM_COUNT));
    qrec.nvars    = d_nvars[LEVEL_W-1:0];
    qrec.nrel     = d_nrel[3:0];
    qrec.limit    = d_limit;
    qrec.root_lo  = d_flags[1] ? d_root_lo[BOUND_W-1:0] : '0;
    qrec.root_hi  = d_flags[1] ? d_root_hi[BOUND_W-1:0] : 33'h1_0000_0000;
    qrec.out_base = d_out_base[ADDR_W-1:0];
    qrec.out_log2 = d_out_log2[4:0];
    qrec.tag      = d_tag;
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================
  // Responses are registered on entry, because each one fans out to a whole
  // line of the plan buffer
  logic        rsp_valid;
  cmd_rd_rsp_t rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= rd.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp <= rd.rsp;
  end

  // ==========================================================================
  // Fetch engine
  // ==========================================================================
  fetch_e                               fetch;
  logic   [   SETTLE_W-1:0]             fetch_settle;
  logic   [      QID_W-1:0]             load_slot;
  logic                                 load_taken;
  fault_e                               load_fault;
  logic   [LINE_ADDR_W-1:0]             plan_line;
  logic   [PLAN_HIGH_W-1:0]             plan_high_next;
  logic   [  CMD_TAG_W-1:0]             issued;
  logic   [  CMD_TAG_W-1:0]             received;
  logic                                 plan_err;
  logic   [ PLAN_LINES-1:0][LINE_W-1:0] plan_buf;
  logic                                 plan_start;
  logic                                 plan_done;
  fault_e                               plan_fault;
  logic                                 fault_pending;
  logic                                 fault_finished;
  fault_e                               fault_code;
  logic   [           15:0]             fault_tag;
  logic   [           31:0]             fault_index;
  logic                                 fatal;

  logic   [    QUERIES-1:0]             take;
  logic   [    QUERIES-1:0]             activate;
  logic   [    QUERIES-1:0]             release_slot;

  assign plan_start = fetch == F_PLAN_WAIT && received == CMD_TAG_W'(d_plan_lines);

  always_comb begin
    take         = '0;
    activate     = '0;
    release_slot = '0;
    if (fetch == F_DESC_DECIDE && plan_readable && desc_fault == FAULT_NONE) begin
      take[free_slot] = 1'b1;
    end
    if (fetch == F_PLAN_RUN && plan_done && load_taken) begin
      if (plan_fault == FAULT_NONE) begin
        activate[load_slot] = 1'b1;
      end else begin
        release_slot[load_slot] = 1'b1;
      end
    end
  end

  fetch_e                   fetch_next;
  logic   [   SETTLE_W-1:0] fetch_settle_next;
  logic   [      QID_W-1:0] load_slot_next;
  logic                     load_taken_next;
  fault_e                   load_fault_next;
  logic   [LINE_ADDR_W-1:0] plan_line_next;
  logic   [  CMD_TAG_W-1:0] issued_next;
  logic   [  CMD_TAG_W-1:0] received_next;
  logic                     plan_err_next;
  logic   [           31:0] desc_cons_next;
  logic                     desc_err_next;
  logic   [           15:0] desc_flags_next;
  logic                     fault_pending_next;
  fault_e                   fault_code_next;
  logic   [           15:0] fault_tag_next;
  logic   [           31:0] fault_index_next;

  always_comb begin
    fetch_next         = fetch;
    load_slot_next     = load_slot;
    load_taken_next    = load_taken;
    load_fault_next    = load_fault;
    plan_line_next     = plan_line;
    issued_next        = issued;
    received_next      = received;
    plan_err_next      = plan_err;
    desc_cons_next     = desc_cons;
    desc_err_next      = desc_err;
    desc_flags_next    = desc_flags;
    fault_pending_next = fault_pending;
    fault_code_next    = fault_code;
    fault_tag_next     = fault_tag;
    fault_index_next   = fault_index;

    unique case (fetch)
      F_IDLE: begin
        if (csr.enable && !csr.invalidate_busy && desc_waiting && |slot_free && !fatal) begin
          fetch_next = F_DESC_REQ;
        end
      end
      F_DESC_REQ: begin
        if (rd.req_ready) begin
          fetch_next = F_DESC_WAIT;
        end
      end
      F_DESC_WAIT: begin
        if (rsp_valid) begin
          desc_err_next = rsp.err;
          fetch_next    = F_DESC_CHECK;
        end
      end
      F_DESC_CHECK: begin
        desc_flags_next = check_flags;
        fetch_next      = F_DESC_DECIDE;
      end
      F_DESC_DECIDE: begin
        fault_tag_next   = desc_err ? '0 : d_tag;
        fault_index_next = desc_cons;
        desc_cons_next   = desc_cons + 32'd1;
        if (plan_readable) begin
          load_slot_next  = free_slot;
          load_taken_next = desc_fault == FAULT_NONE;
          load_fault_next = desc_fault;
          plan_line_next  = d_plan_addr[ADDR_W-1:6];
          issued_next     = '0;
          received_next   = '0;
          plan_err_next   = 1'b0;
          fetch_next      = F_PLAN_REQ;
        end else begin
          fault_code_next    = desc_fault;
          fault_pending_next = 1'b1;
          fetch_next         = F_FAULT;
        end
      end
      F_PLAN_REQ: begin
        if (rd.req_ready) begin
          issued_next                    = issued + 1'b1;
          plan_line_next[PLAN_LOW_W-1:0] = plan_line[PLAN_LOW_W-1:0] + 1'b1;
          if (&plan_line[PLAN_LOW_W-1:0]) begin
            plan_line_next[LINE_ADDR_W-1:PLAN_LOW_W] = plan_high_next;
          end
          if (issued == CMD_TAG_W'(d_plan_lines - 8'd1)) begin
            fetch_next = F_PLAN_WAIT;
          end
        end
      end
      F_PLAN_WAIT: begin
        if (plan_start) begin
          fetch_next = F_PLAN_RUN;
        end
      end
      F_PLAN_RUN: begin
        if (plan_done) begin
          if (plan_fault == FAULT_NONE) begin
            fetch_next = F_SETTLE;
          end else begin
            fault_code_next    = plan_fault;
            fault_pending_next = 1'b1;
            fetch_next         = F_FAULT;
          end
        end
      end
      F_FAULT: begin
        if (fault_finished) begin
          fault_pending_next = 1'b0;
          fetch_next         = F_SETTLE;
        end
      end
      F_SETTLE: begin
        if (fetch_settle == SETTLE_W'(SETTLE)) begin
          fetch_next = F_IDLE;
        end
      end
      default: fetch_next = F_IDLE;
    endcase

    fetch_settle_next = (fetch == F_SETTLE) ? fetch_settle + 1'b1 : '0;

    if ((fetch == F_PLAN_REQ || fetch == F_PLAN_WAIT) && rsp_valid) begin
      received_next = received + 1'b1;
      plan_err_next = plan_err || rsp.err;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch         <= F_IDLE;
      fetch_settle  <= '0;
      load_slot     <= '0;
      load_taken    <= 1'b0;
      load_fault    <= FAULT_NONE;
      plan_line     <= '0;
      issued        <= '0;
      received      <= '0;
      plan_err      <= 1'b0;
      desc_cons     <= '0;
      desc_err      <= 1'b0;
      desc_flags    <= '0;
      fault_pending <= 1'b0;
      fault_code    <= FAULT_NONE;
      fault_tag     <= '0;
      fault_index   <= '0;
    end else begin
      fetch         <= fetch_next;
      fetch_settle  <= fetch_settle_next;
      load_slot     <= load_slot_next;
      load_taken    <= load_taken_next;
      load_fault    <= load_fault_next;
      plan_line     <= plan_line_next;
      issued        <= issued_next;
      received      <= received_next;
      plan_err      <= plan_err_next;
      desc_cons     <= desc_cons_next;
      desc_err      <= desc_err_next;
      desc_flags    <= desc_flags_next;
      fault_pending <= fault_pending_next;
      fault_code    <= fault_code_next;
      fault_tag     <= fault_tag_next;
      fault_index   <= fault_index_next;
    end
  end

  // Plan line stepping
  // Only the low bits of the plan line count. A plan of at most PLAN_LINES
  // lines carries out of them at most once, so the upper bits then take the
  // base's upper bits plus one, which are formed while the descriptor is
  // checked and held until the next descriptor lands.
  always_ff @(posedge clk) begin
    plan_high_next <= d_plan_addr[ADDR_W-1:6+PLAN_LOW_W] + 1'b1;
  end

  // Line buffers carry no reset; they are qualified by the fetch state
  always_ff @(posedge clk) begin
    if (fetch == F_DESC_WAIT && rsp_valid) begin
      desc <= rsp.data;
    end
    if ((fetch == F_PLAN_REQ || fetch == F_PLAN_WAIT) && rsp_valid) begin
      plan_buf[rsp.tag] <= rsp.data;
    end
  end

  // Read requests
  always_comb begin
    rd.req_valid   = fetch == F_DESC_REQ || fetch == F_PLAN_REQ;
    rd.req.line    = (fetch == F_DESC_REQ) ? desc_line : plan_line;
    rd.req.query   = (fetch == F_PLAN_REQ && load_taken) ? load_slot : '0;
    rd.req.counted = fetch == F_PLAN_REQ && load_taken;
    rd.req.tag     = (fetch == F_PLAN_REQ) ? issued : '0;
  end

  // ==========================================================================
  // Plan checks and broadcast
  // ==========================================================================
  tg_cmd_plan #(
      .PLAN_LINES(PLAN_LINES)
  ) u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (plan_start),
      .slot      (load_slot),
      .qrec      (qrec),
      .desc_fault(load_fault),
      .plan_err  (plan_err),
      .lines     (plan_buf),
      .done      (plan_done),
      .fault     (plan_fault),
      .plan      (plan)
  );

  // ==========================================================================
  // Flush requests
  // ==========================================================================
  logic               flush_valid;
  logic [  QID_W-1:0] flush_query;
  logic [QUERIES-1:0] flush_want;
  logic [  QID_W-1:0] flush_pick;

  always_comb begin
    flush_pick = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      flush_want[q] = slot_state[q] == QS_FLUSH && !flush_issued[q];
      if (flush_want[q]) begin
        flush_pick = QID_W'(q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_valid <= 1'b0;
      flush_query <= '0;
    end else if (flush_valid) begin
      if (flush.flush_ready) begin
        flush_valid <= 1'b0;
      end
    end else if (|flush_want) begin
      flush_valid <= 1'b1;
      flush_query <= flush_pick;
    end
  end

  assign flush.flush_valid = flush_valid;
  assign flush.flush_query = flush_query;

  // ==========================================================================
  // Completion records
  // ==========================================================================
  logic [QUERIES-1:0] record_finished;
  logic               cmpl_event;

  tg_cmd_record #(
      .SETTLE(SETTLE)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_state     (slot_state),
      .record_done    (record_done),
      .quiet          (quiet),
      .slot_tag       (slot_tag),
      .slot_index     (slot_index),
      .end_code       (end_code),
      .end_addr       (end_addr),
      .end_count      (end_count),
      .q_cycles       (csr.q_cycles),
      .q_reads        (csr.q_reads),
      .out_prod       (csr.out_prod),
      .record_finished(record_finished),
      .fault_pending  (fault_pending),
      .fault_code     (fault_code),
      .fault_tag      (fault_tag),
      .fault_index    (fault_index),
      .fault_finished (fault_finished),
      .cmpl_line      (cmpl_line),
      .cmpl_full      (cmpl_full),
      .cmpl_prod      (cmpl_prod),
      .cmpl_event     (cmpl_event),
      .fatal          (fatal),
      .rec_valid      (flush.rec_valid),
      .rec_ready      (flush.rec_ready),
      .rec            (flush.rec),
      .rec_done_valid (flush.rec_done_valid),
      .rec_done_err   (flush.rec_done_err)
  );

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    logic    done_hit;
    status_e done_code;
    logic [ADDR_W-1:0] done_addr;

    assign done_hit = flush.done_valid && flush.done_query == QID_W'(q)
                      && slot_state[q] == QS_FLUSH && flush_issued[q];

    // An error caught when the search ended wins over the flush outcome. A
    // caught LIMIT is no error, so a later write error still wins over it,
    // unless the output unit saw the host abort first.
    always_comb begin
      done_code = ST_OK;
      done_addr = '0;
      if ((end_code[q] == ST_LIMIT) && flush.done.aborted) begin
        done_code = ST_ABORTED;
      end else if ((end_code[q] != ST_OK) && (end_code[q] != ST_LIMIT)) begin
        done_code = end_code[q];
        done_addr = end_addr[q];
      end else if (flush.done.write_err) begin
        done_code = ST_WRITE_ERROR;
        done_addr = flush.done.err_addr;
      end else if ((end_code[q] == ST_LIMIT) || flush.done.limit_hit) begin
        done_code = ST_LIMIT;
      end
    end

    qstate_e               slot_state_next;
    logic                  active_next;
    logic    [EPOCH_W-1:0] epoch_next;
    logic    [       15:0] slot_tag_next;
    status_e               slot_status_next;
    logic    [       31:0] slot_index_next;
    logic                  flush_issued_next;
    logic                  record_done_next;
    status_e               end_code_next;
    logic    [ ADDR_W-1:0] end_addr_next;
    logic    [COUNT_W-1:0] end_count_next;

    always_comb begin
      slot_state_next   = slot_state[q];
      active_next       = active[q];
      epoch_next        = epoch[q];
      slot_tag_next     = slot_tag[q];
      slot_status_next  = slot_status[q];
      slot_index_next   = slot_index[q];
      flush_issued_next = flush_issued[q];
      record_done_next  = record_done[q];
      end_code_next     = end_code[q];
      end_addr_next     = end_addr[q];
      end_count_next    = end_count[q];

      unique case (slot_state[q])
        QS_FREE: begin
          if (take[q]) begin
            slot_state_next = QS_LOAD;
            epoch_next      = epoch[q] + 1'b1;
            slot_index_next = desc_cons;
          end
        end
        // Q_STATE takes the new tag when the query runs, together with the
        // output unit's clear of OUT_PROD and COUNT
        QS_LOAD: begin
          if (activate[q]) begin
            slot_state_next  = QS_RUN;
            active_next      = 1'b1;
            slot_tag_next    = d_tag;
            slot_status_next = ST_OK;
          end else if (release_slot[q]) begin
            slot_state_next = QS_FREE;
          end
        end
        QS_RUN: begin
          if (drained[q]) begin
            slot_state_next   = QS_FLUSH;
            flush_issued_next = 1'b0;
            end_code_next     = ctl.err_code[q];
            end_addr_next     = ctl.err_addr[q];
          end else if (ctl.kill[q]) begin
            slot_state_next = QS_DRAIN;
          end
        end
        QS_DRAIN: begin
          if (quiet[q]) begin
            slot_state_next   = QS_FLUSH;
            flush_issued_next = 1'b0;
            end_code_next     = ctl.err_code[q];
            end_addr_next     = ctl.err_addr[q];
          end
        end
        QS_FLUSH: begin
          if (flush_valid && flush.flush_ready && flush_query == QID_W'(q)) begin
            flush_issued_next = 1'b1;
          end
          if (done_hit) begin
            slot_state_next  = QS_RECORD;
            record_done_next = 1'b0;
            end_code_next    = done_code;
            end_addr_next    = done_addr;
            end_count_next   = flush.done.count;
            slot_status_next = done_code;
          end
        end
        QS_RECORD: begin
          if (record_finished[q]) begin
            record_done_next = 1'b1;
          end
          if (record_done[q] && quiet[q]) begin
            slot_state_next = QS_FREE;
            active_next     = 1'b0;
          end
        end
        default: slot_state_next = QS_FREE;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state[q]   <= QS_FREE;
        active[q]       <= 1'b0;
        epoch[q]        <= '0;
        slot_tag[q]     <= '0;
        slot_status[q]  <= ST_OK;
        slot_index[q]   <= '0;
        flush_issued[q] <= 1'b0;
        record_done[q]  <= 1'b0;
        end_code[q]     <= ST_OK;
        end_addr[q]     <= '0;
        end_count[q]    <= '0;
      end else begin
        slot_state[q]   <= slot_state_next;
        active[q]       <= active_next;
        epoch[q]        <= epoch_next;
        slot_tag[q]     <= slot_tag_next;
        slot_status[q]  <= slot_status_next;
        slot_index[q]   <= slot_index_next;
        flush_issued[q] <= flush_issued_next;
        record_done[q]  <= record_done_next;
        end_code[q]     <= end_code_next;
        end_addr[q]     <= end_addr_next;
        end_count[q]    <= end_count_next;
      end
    end
  end

  // ==========================================================================
  // Status out
  // ==========================================================================
  assign csr.desc_cons  = desc_cons;
  assign csr.cmpl_prod  = cmpl_prod;
  assign csr.q_state    = slot_state;
  assign csr.q_status   = slot_status;
  assign csr.q_tag      = slot_tag;
  assign csr.cmpl_event = cmpl_event;
  assign csr.fatal      = fatal;
  assign ctl.active     = active;
  assign ctl.epoch      = epoch;

endmodule
