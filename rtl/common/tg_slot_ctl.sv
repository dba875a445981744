// ============================================================================
// tg_slot_ctl.sv : Registered query slot controls and start events
// ============================================================================

module tg_slot_ctl
  import tg_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  tg_ctl_if.unit                            ctl,
  output logic [QUERIES-1:0]                active,
  output logic [QUERIES-1:0][EPOCH_W-1:0]   epoch,
  output logic [QUERIES-1:0]                start,
  output logic [QUERIES-1:0]                killed
);

  // Slot controls are registered on entry, so a start or a kill acts one
  // cycle after it is raised. A new epoch in an active slot is a start too.
  logic [QUERIES-1:0]              active_d;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch_d;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      start[q] = active[q] && (!active_d[q] || (epoch[q] != epoch_d[q]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= '0;
      epoch    <= '0;
      active_d <= '0;
      epoch_d  <= '0;
      killed   <= '0;
    end else begin
      active   <= ctl.active;
      epoch    <= ctl.epoch;
      active_d <= active;
      epoch_d  <= epoch;
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          killed[q] <= 1'b0;
        end else if (ctl.kill[q] && active[q]) begin
          killed[q] <= 1'b1;
        end
      end
    end
  end

endmodule
