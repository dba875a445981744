// ============================================================================
// tg_cmd_plan.sv : Plan checks, root range clip and plan broadcast
// ============================================================================

module tg_cmd_plan
  import tg_pkg::*;
#(
    parameter int PLAN_LINES = 7
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic          [     QID_W-1:0]             slot,
    input  query_t                                     qrec,
    input  fault_e                                     desc_fault,
    input  logic                                       plan_err,
    input  logic          [PLAN_LINES-1:0][LINE_W-1:0] lines,
    output logic                                       done,
    output fault_e                                     fault,
           tg_plan_if.cmd                              plan
);

  localparam int REC_W = 256;
  localparam int VAR_LINE0 = 4;
  localparam int VAR_LINES = PLAN_LINES - VAR_LINE0;
  localparam logic [32:0] KEY_SPAN = 33'h1_0000_0000;
  localparam int FORMAT_BYTE = 232;
  localparam int PACKED_E_W = 34;

  typedef enum logic [2:0] {
    P_IDLE,
    P_VARS,
    P_RELS,
    P_FIX,
    P_DECIDE,
    P_SEND
  } phase_e;

  // ==========================================================================
  // Record fields
  // ==========================================================================
  function automatic logic [REC_W-1:0] rel_record(input logic [PLAN_LINES-1:0][LINE_W-1:0] buffer,
                                                  input logic [REL_W-1:0] index);
    return buffer[index[REL_W-1:1]][index[0]*REC_W+:REC_W];
  endfunction

  function automatic logic [REC_W-1:0] var_record(input logic [PLAN_LINES-1:0][LINE_W-1:0] buffer,
                                                  input logic [LEVEL_W-1:0] index);
    logic [LINE_W-1:0] line;
    // Variables 6 and 7 do not exist and read the last line, which keeps the
    // select inside the buffer
    line = buffer[PLAN_LINES-1];
    for (int k = 0; k < VAR_LINES; k++) begin
      if (32'(index[LEVEL_W-1:1]) == k) line = buffer[VAR_LINE0+k];
    end
    return line[index[0]*REC_W+:REC_W];
  endfunction

  // Values of 2^32 and above all mean "every key"
  function automatic logic [BOUND_W-1:0] clamp_bound(input logic [63:0] value);
    return (value[63:32] != '0) ? KEY_SPAN : {1'b0, value[31:0]};
  endfunction

  // Reserved record bytes and address bits above 47 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rel_t rel_fields(input logic [REC_W-1:0] record);
    rel_t rel;
    rel.off_base  = record[ADDR_W-1:0];
    rel.nbr_base  = record[64+:ADDR_W];
    rel.n         = clamp_bound(record[128+:64]);
    rel.e         = record[192+:POS_W];
    rel.is_packed = record[FORMAT_BYTE+:8] == 8'd1;
    return rel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic var_t var_fields(input logic [REC_W-1:0] record);
    var_t vrec;
    vrec.natoms = record[2:0];
    for (int i = 0; i < ATOMS; i++) begin
      vrec.atoms[i].rel = record[32+8*i+:REL_W];
      vrec.atoms[i].src = record[36+8*i+:LEVEL_W];
    end
    vrec.gt_mask    = record[8+:LEVELS];
    vrec.lt_mask    = record[16+:LEVELS];
    vrec.ne_mask    = record[24+:LEVELS];
    vrec.has_label  = record[64];
    vrec.label_base = record[128+:ADDR_W];
    vrec.label_n    = clamp_bound(record[192+:64]);
    return vrec;
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  phase_e                      phase;
  logic   [  LEVEL_W-1:0]      index;
  logic   [          3:0]      send_step;
  logic                        bad_rel;
  logic                        bad_src;
  logic                        bad_count;
  logic                        bad_align;
  logic                        bad_mask;
  logic                        bad_format;
  logic   [          7:0][4:0] opens;
  logic   [RELATIONS-1:0]      root_rels;
  logic   [  BOUND_W-1:0]      root_lo;
  logic   [  BOUND_W-1:0]      root_hi;
  fault_e                      plan_fault;
  logic                        opens_over;

  // Current variable
  logic   [    REC_W-1:0]      var_rec;
  logic   [          7:0]      var_natoms;
  logic   [          7:0]      var_masks;
  logic   [          7:0]      var_below;
  logic   [          3:0]      atom_used;
  logic                        var_bad_count;
  logic                        var_bad_rel;
  logic                        var_bad_src;
  logic   [          7:0][2:0] var_opens;
  logic   [          7:0]      var_root_rels;

  assign var_rec    = var_record(lines, index);
  assign var_natoms = var_rec[7:0];
  assign var_masks  = var_rec[15:8] | var_rec[23:16] | var_rec[31:24];
  assign var_below  = ~(8'hFF << index);

  always_comb begin
    var_bad_count = (index == '0) ? var_natoms != 8'd0 : (var_natoms == 8'd0 || var_natoms > 8'(ATOMS));
    var_bad_rel = 1'b0;
    var_bad_src = 1'b0;
    var_opens = '0;
    var_root_rels = '0;
    for (int i = 0; i < ATOMS; i++) begin
      atom_used[i] = var_natoms > 8'(i);
      if (atom_used[i]) begin
        var_bad_rel = var_bad_rel || 4'(var_rec[32+8*i+:3]) >= qrec.nrel;
        var_bad_src = var_bad_src || var_rec[36+8*i+:3] >= index;
        var_opens[var_rec[36+8*i+:3]] = var_opens[var_rec[36+8*i+:3]] + 3'd1;
        if (var_rec[36+8*i+:3] == 3'd0) begin
          var_root_rels[var_rec[32+8*i+:3]] = 1'b1;
        end
      end
    end
  end

  // Current relation
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the base alignment bits and N are checked here
  logic [  REC_W-1:0] rel_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BOUND_W-1:0] rel_n;
  logic [        7:0] rel_format;
  logic               rel_bad_format;

  assign rel_rec = rel_record(lines, index);
  assign rel_n = clamp_bound(rel_rec[128+:64]);
  assign rel_format = rel_rec[FORMAT_BYTE+:8];

  // Format byte and the line count of a packed relation
  assign rel_bad_format = rel_format > 8'd1
                          || (rel_format == 8'd1 && (!PACKED_LISTS || rel_rec[192+PACKED_E_W+:POS_W-PACKED_E_W] != '0));

  // Lowest code of the plan checks
  always_comb begin
    plan_fault = FAULT_NONE;
    if (plan_err) begin
      plan_fault = FAULT_READ;
    end else if (bad_rel) begin
      plan_fault = FAULT_ATOM_REL;
    end else if (bad_src) begin
      plan_fault = FAULT_ATOM_SRC;
    end else if (bad_count) begin
      plan_fault = FAULT_ATOM_COUNT;
    end else if (bad_align) begin
      plan_fault = FAULT_ALIGN;
    end else if (bad_mask) begin
      plan_fault = FAULT_MASK;
    end else if (opens_over) begin
      plan_fault = FAULT_OPENS;
    end else if (bad_format) begin
      plan_fault = FAULT_FORMAT;
    end
  end

  always_comb begin
    opens_over = 1'b0;
    for (int s = 0; s < 8; s++) begin
      opens_over = opens_over || opens[s] > 5'(MAX_OPENS);
    end
  end

  phase_e               phase_next;
  logic   [LEVEL_W-1:0] index_next;
  logic   [        3:0] send_step_next;
  logic                 done_next;
  fault_e               fault_next;

  always_comb begin
    phase_next     = phase;
    index_next     = index;
    send_step_next = send_step;
    fault_next     = fault;

    done_next      = 1'b0;
    unique case (phase)
      P_IDLE: begin
        if (start) begin
          phase_next = plan_err ? P_DECIDE : P_VARS;
          index_next = '0;
        end
      end
      P_VARS: begin
        if (index == qrec.nvars - 3'd1) begin
          phase_next = P_RELS;
          index_next = '0;
        end else begin
          index_next = index + 3'd1;
        end
      end
      P_RELS: begin
        if (4'(index) == qrec.nrel - 4'd1) begin
          phase_next = P_FIX;
        end else begin
          index_next = index + 3'd1;
        end
      end
      P_FIX: begin
        phase_next = P_DECIDE;
      end
      P_DECIDE: begin
        // Descriptor faults reaching here are codes 9 and up, so the
        // lower code of the two is the one reported
        if (desc_fault != FAULT_NONE && (plan_fault == FAULT_NONE || desc_fault < plan_fault)) begin
          fault_next = desc_fault;
        end else begin
          fault_next = plan_fault;
        end
        if (desc_fault != FAULT_NONE || plan_fault != FAULT_NONE) begin
          phase_next = P_IDLE;
          done_next  = 1'b1;
        end else begin
          phase_next     = P_SEND;
          send_step_next = '0;
        end
      end
      P_SEND: begin
        if (send_step == 4'd1 + qrec.nrel + 4'(qrec.nvars) - 4'd1) begin
          phase_next = P_IDLE;
          done_next  = 1'b1;
        end
        send_step_next = send_step + 4'd1;
      end
      default: phase_next = P_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase     <= P_IDLE;
      index     <= '0;
      send_step <= '0;
      done      <= 1'b0;
      fault     <= FAULT_NONE;
    end else begin
      phase     <= phase_next;
      index     <= index_next;
      send_step <= send_step_next;
      done      <= done_next;
      fault     <= fault_next;
    end
  end

  // ==========================================================================
  // Check accumulators
  // ==========================================================================
  logic bad_rel_next;
  logic bad_src_next;
  logic bad_count_next;
  logic bad_align_next;
  logic bad_mask_next;
  logic bad_format_next;
  logic [7:0][4:0] opens_next;
  logic [RELATIONS-1:0] root_rels_next;
  logic [BOUND_W-1:0] root_lo_next;
  logic [BOUND_W-1:0] root_hi_next;

  always_comb begin
    bad_rel_next    = bad_rel;
    bad_src_next    = bad_src;
    bad_count_next  = bad_count;
    bad_align_next  = bad_align;
    bad_mask_next   = bad_mask;
    bad_format_next = bad_format;
    opens_next      = opens;
    root_rels_next  = root_rels;
    root_lo_next    = root_lo;
    root_hi_next    = root_hi;

    if (phase == P_IDLE && start) begin
      bad_rel_next    = 1'b0;
      bad_src_next    = 1'b0;
      bad_count_next  = 1'b0;
      bad_align_next  = 1'b0;
      bad_mask_next   = 1'b0;
      bad_format_next = 1'b0;
      opens_next      = '0;
      root_rels_next  = '0;
      root_lo_next    = qrec.root_lo;
      root_hi_next    = qrec.root_hi;
    end else if (phase == P_VARS) begin
      bad_count_next = bad_count || var_bad_count;
      bad_rel_next   = bad_rel || var_bad_rel;
      bad_src_next   = bad_src || var_bad_src;
      bad_mask_next  = bad_mask || (var_masks & ~var_below) != '0;
      bad_align_next = bad_align || (var_rec[64] && var_rec[128+:6] != '0);
      root_rels_next = root_rels | var_root_rels;
      for (int s = 0; s < 8; s++) begin
        opens_next[s] = opens[s] + 5'(var_opens[s]);
      end
    end else if (phase == P_RELS) begin
      bad_align_next  = bad_align || rel_rec[5:0] != '0 || rel_rec[64+:6] != '0;
      bad_format_next = bad_format || rel_bad_format;
      if (root_rels[index] && rel_n < root_hi) begin
        root_hi_next = rel_n;
      end
    end else if (phase == P_FIX) begin
      if (root_hi < root_lo) begin
        root_hi_next = root_lo;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_rel    <= 1'b0;
      bad_src    <= 1'b0;
      bad_count  <= 1'b0;
      bad_align  <= 1'b0;
      bad_mask   <= 1'b0;
      bad_format <= 1'b0;
      opens      <= '0;
      root_rels  <= '0;
      root_lo    <= '0;
      root_hi    <= '0;
    end else begin
      bad_rel    <= bad_rel_next;
      bad_src    <= bad_src_next;
      bad_count  <= bad_count_next;
      bad_align  <= bad_align_next;
      bad_mask   <= bad_mask_next;
      bad_format <= bad_format_next;
      opens      <= opens_next;
      root_rels  <= root_rels_next;
      root_lo    <= root_lo_next;
      root_hi    <= root_hi_next;
    end
  end

  // ==========================================================================
  // Broadcast
  // ==========================================================================
  logic [3:0] rel_step;
  logic [2:0] var_step;

  assign rel_step = send_step - 4'd1;
  assign var_step = 3'(send_step - 4'd1 - qrec.nrel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan.valid <= 1'b0;
    end else begin
      plan.valid <= phase == P_SEND;
    end
  end

  always_ff @(posedge clk) begin
    plan.wr       <= '0;
    plan.wr.query <= slot;
    if (send_step == '0) begin
      plan.wr.kind         <= PLAN_QUERY;
      plan.wr.qrec         <= qrec;
      plan.wr.qrec.root_lo <= root_lo;
      plan.wr.qrec.root_hi <= root_hi;
    end else if (rel_step < qrec.nrel) begin
      plan.wr.kind  <= PLAN_REL;
      plan.wr.index <= rel_step[2:0];
      plan.wr.rrec  <= rel_fields(rel_record(lines, rel_step[REL_W-1:0]));
    end else begin
      plan.wr.kind  <= PLAN_VAR;
      plan.wr.index <= var_step;
      plan.wr.vrec  <= var_fields(var_record(lines, var_step));
    end
  end

endmodule
