// ============================================================================
// tg_tb_split_step_probe.sv : Split decisions at the donor's write-back
// ============================================================================

module tg_tb_split_step_probe
  import tg_pkg::*;
  import tg_lane_pkg::*;
  import tg_tb_split_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  p5_valid,
    input step_t                 p5,
    input frame_t                p5_fr,
    input scratch_t              p5_sc,
    input logic     [LEVELS-1:0] scan_work,
    input logic     [LEVELS-1:0] scan_drive,
    input logic                  split_ok,
    input logic                  sum_valid,
    input logic     [ CTX_W-1:0] sum_ctx
);

  logic [CTX_PER_LANE-1:0] refused_since_write = '0;

  // The refusal causes repeat the decision of the split write-back. A block
  // still being resolved with two or more open candidates is counted apart,
  // because a cut inside that block would give the recipient work.
  always @(posedge clk) begin
    if (enabled && started && rst_n && p5_valid && (p5.op == OP_SPLIT) && !split_ok) begin
      int sd;
      sd = 0;
      for (int k = LEVELS - 1; k >= 0; k--) if (scan_work[k]) sd = k;
      if (scan_work == '0) begin
        refuse(REFUSE_NO_WORK);
        if ($countones(p5_fr.mask & p5_fr.unres) >= 2) begin
          open_refused++;
          total_open++;
        end
      end else if ((sd == int'(p5.depth)) && scan_drive[sd] && (p5.pend == OP_SEEK)
                   && p5_sc.driver) begin
        refuse(REFUSE_GALLOP);
      end else if ((sd == int'(p5.depth)) && (p5.pend == OP_MRET)) begin
        refuse(REFUSE_MERGE);
      end
    end
  end

  // Split hint check. A refused SPLIT clears its donor's work hint until the
  // donor's next frame write, which the summary takes from sum_valid. A
  // second refusal for no work with no write between means that the split
  // unit chose the donor from a stale hint. A write in the cycle of the
  // first refusal counts as between, because it reaches the summary after
  // the clear.
  always @(posedge clk) begin
    if (!rst_n) begin
      refused_since_write = '0;
    end else begin
      if (p5_valid && (p5.op == OP_SPLIT) && !split_ok && (scan_work == '0)) begin
        hint_refusals++;
        if (refused_since_write[p5.ctx]) begin
          hint_repeats++;
          $error("split hint: context %0d of %m refused for no work twice with no frame write between",
                 p5.ctx);
        end
        refused_since_write[p5.ctx] = 1'b1;
      end
      if (sum_valid) refused_since_write[sum_ctx] = 1'b0;
    end
  end

endmodule

bind tg_step tg_tb_split_step_probe u_split_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .p5_valid  (p5_valid),
    .p5        (p5),
    .p5_fr     (p5_fr),
    .p5_sc     (p5_sc),
    .scan_work (scan.work),
    .scan_drive(scan.drive),
    .split_ok  (hand_wb.split_ok),
    .sum_valid (sum_valid),
    .sum_ctx   (sum_ctx)
);
