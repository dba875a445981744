// ============================================================================
// tg_cmd_record.sv : Completion record engine and ring producer index
// ============================================================================

module tg_cmd_record
  import tg_pkg::*;
#(
    parameter int SETTLE = 4
) (
    input logic clk,
    input logic rst_n,

    // Slots waiting for their record
    input  qstate_e [QUERIES-1:0]              slot_state,
    input  logic    [QUERIES-1:0]              record_done,
    input  logic    [QUERIES-1:0]              quiet,
    input  logic    [QUERIES-1:0][       15:0] slot_tag,
    input  logic    [QUERIES-1:0][       31:0] slot_index,
    input  status_e [QUERIES-1:0]              end_code,
    input  logic    [QUERIES-1:0][ ADDR_W-1:0] end_addr,
    input  logic    [QUERIES-1:0][COUNT_W-1:0] end_count,
    input  logic    [QUERIES-1:0][COUNT_W-1:0] q_cycles,
    input  logic    [QUERIES-1:0][COUNT_W-1:0] q_reads,
    input  logic    [QUERIES-1:0][       31:0] out_prod,
    output logic    [QUERIES-1:0]              record_finished,

    // Descriptor fault waiting for its record
    input  logic                   fault_pending,
    input  fault_e                 fault_code,
    input  logic            [15:0] fault_tag,
    input  logic            [31:0] fault_index,
    output logic                   fault_finished,

    // Completion ring
    input  logic [LINE_ADDR_W-1:0] cmpl_line,
    input  logic                   cmpl_full,
    output logic [           31:0] cmpl_prod,
    output logic                   cmpl_event,
    output logic                   fatal,

    // Record writes through the output unit
    output logic       rec_valid,
    input  logic       rec_ready,
    output record_wr_t rec,
    input  logic       rec_done_valid,
    input  logic       rec_done_err
);

  localparam int SETTLE_W = $clog2(SETTLE + 1);
  localparam logic [7:0] SLOT_NONE = 8'hFF;

  typedef enum logic [2:0] {
    R_IDLE,
    R_HOLD,
    R_BUILD,
    R_ROOM,
    R_SEND,
    R_DONE,
    R_SETTLE,
    R_STOP
  } record_e;

  // ==========================================================================
  // Completion records
  // ==========================================================================
  record_e                   record;
  logic       [SETTLE_W-1:0] record_settle;
  logic                      record_is_fault;
  logic       [   QID_W-1:0] record_slot;
  logic       [ QUERIES-1:0] record_want;
  logic       [   QID_W-1:0] record_pick;

  always_comb begin
    record_pick = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      record_want[q] = slot_state[q] == QS_RECORD && !record_done[q] && quiet[q];
      if (record_want[q]) begin
        record_pick = QID_W'(q);
      end
    end
  end

  assign fault_finished = record == R_DONE && rec_done_valid && !rec_done_err && record_is_fault;

  always_comb begin
    record_finished = '0;
    if (record == R_DONE && rec_done_valid && !rec_done_err && !record_is_fault) begin
      record_finished[record_slot] = 1'b1;
    end
  end

  record_e                record_next;
  logic    [SETTLE_W-1:0] record_settle_next;
  logic                   record_is_fault_next;
  logic    [   QID_W-1:0] record_slot_next;
  logic                   rec_valid_next;
  logic    [        31:0] cmpl_prod_next;
  logic                   cmpl_event_next;
  logic                   fatal_next;

  always_comb begin
    record_next          = record;
    record_is_fault_next = record_is_fault;
    record_slot_next     = record_slot;
    rec_valid_next       = rec_valid;
    cmpl_prod_next       = cmpl_prod;
    fatal_next           = fatal;

    cmpl_event_next      = 1'b0;
    unique case (record)
      R_IDLE: begin
        if (|record_want) begin
          record_is_fault_next = 1'b0;
          record_slot_next     = record_pick;
          record_next          = R_HOLD;
        end else if (fault_pending) begin
          record_is_fault_next = 1'b1;
          record_next          = R_HOLD;
        end
      end
      // The register unit's counters reach the record a few cycles after
      // the slot enters RECORD
      R_HOLD: begin
        if (record_settle == SETTLE_W'(SETTLE)) begin
          record_next = R_BUILD;
        end
      end
      R_BUILD: begin
        record_next = R_ROOM;
      end
      R_ROOM: begin
        if (!cmpl_full) begin
          rec_valid_next = 1'b1;
          record_next    = R_SEND;
        end
      end
      R_SEND: begin
        if (rec_ready) begin
          rec_valid_next = 1'b0;
          record_next    = R_DONE;
        end
      end
      R_DONE: begin
        if (rec_done_valid) begin
          if (rec_done_err) begin
            fatal_next  = 1'b1;
            record_next = R_STOP;
          end else begin
            cmpl_prod_next  = cmpl_prod + 32'd1;
            cmpl_event_next = 1'b1;
            record_next     = R_SETTLE;
          end
        end
      end
      R_SETTLE: begin
        if (record_settle == SETTLE_W'(SETTLE)) begin
          record_next = R_IDLE;
        end
      end
      R_STOP:  ;
      default: record_next = R_IDLE;
    endcase

    record_settle_next = (record == R_SETTLE || record == R_HOLD) ? record_settle + 1'b1 : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record          <= R_IDLE;
      record_settle   <= '0;
      record_is_fault <= 1'b0;
      record_slot     <= '0;
      rec_valid       <= 1'b0;
      cmpl_prod       <= '0;
      cmpl_event      <= 1'b0;
      fatal           <= 1'b0;
    end else begin
      record          <= record_next;
      record_settle   <= record_settle_next;
      record_is_fault <= record_is_fault_next;
      record_slot     <= record_slot_next;
      rec_valid       <= rec_valid_next;
      cmpl_prod       <= cmpl_prod_next;
      cmpl_event      <= cmpl_event_next;
      fatal           <= fatal_next;
    end
  end

  // Record contents
  always_ff @(posedge clk) begin
    if (record == R_BUILD) begin
      rec.line <= cmpl_line;
      rec.data <= '0;
      if (record_is_fault) begin
        rec.data[0+:16]   <= fault_tag;
        rec.data[16+:8]   <= SLOT_NONE;
        rec.data[24+:8]   <= 8'(ST_DESC_FAULT);
        rec.data[32+:8]   <= 8'(fault_code);
        rec.data[320+:32] <= fault_index;
      end else begin
        rec.data[0+:16]   <= slot_tag[record_slot];
        rec.data[16+:8]   <= 8'(record_slot);
        rec.data[24+:8]   <= 8'(end_code[record_slot]);
        rec.data[64+:64]  <= end_count[record_slot];
        rec.data[128+:64] <= q_cycles[record_slot];
        rec.data[192+:64] <= q_reads[record_slot];
        rec.data[256+:64] <= 64'(end_addr[record_slot]);
        rec.data[320+:32] <= slot_index[record_slot];
        rec.data[352+:32] <= out_prod[record_slot];
      end
    end
  end

endmodule
