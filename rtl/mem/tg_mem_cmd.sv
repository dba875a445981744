// ============================================================================
// tg_mem_cmd.sv : Command read landing slots and responses
// ============================================================================

module tg_mem_cmd
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot allocation
    output logic                 slot_free,
    output logic [CMD_TAG_W-1:0] slot,
    input  logic                 take,
    input  logic [CMD_TAG_W-1:0] take_tag,

    // Beats from the ports
    input logic  [READ_PORTS-1:0] wr_valid,
    input beat_t [READ_PORTS-1:0] wr_beat,

    // Responses
    output logic        rsp_valid,
    output cmd_rd_rsp_t rsp
);

  logic [CMD_READS-1:0]                free;
  logic [CMD_READS-1:0]                arrived;
  logic [CMD_READS-1:0][CMD_TAG_W-1:0] tag;
  logic [CMD_READS-1:0]                err;
  logic [CMD_READS-1:0][   LINE_W-1:0] line;
  logic [CMD_TAG_W-1:0]                send_ptr;
  logic                                send;
  logic [CMD_TAG_W-1:0]                send_slot;

  // ==========================================================================
  // Slot allocation
  // ==========================================================================
  always_comb begin
    slot = '0;
    for (int s = CMD_READS - 1; s >= 0; s--) begin
      if (free[s]) begin
        slot = CMD_TAG_W'(s);
      end
    end
  end

  assign slot_free = |free;

  // ==========================================================================
  // Landing slots
  // ==========================================================================
  // A slot is written by whichever port returns its line, so the eight slots
  // are flops with a write select per port rather than a RAM.
  always_ff @(posedge clk) begin
    if (take) begin
      tag[slot] <= take_tag;
    end
    for (int p = 0; p < READ_PORTS; p++) begin
      if (wr_valid[p]) begin
        line[wr_beat[p].dest.slot] <= wr_beat[p].data;
        err[wr_beat[p].dest.slot]  <= wr_beat[p].err;
      end
    end
  end

  // ==========================================================================
  // Response order
  // ==========================================================================
  always_comb begin
    send      = 1'b0;
    send_slot = '0;
    for (int i = CMD_READS - 1; i >= 0; i--) begin
      if (arrived[CMD_TAG_W'(send_ptr+CMD_TAG_W'(i))]) begin
        send      = 1'b1;
        send_slot = CMD_TAG_W'(send_ptr + CMD_TAG_W'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free      <= '1;
      arrived   <= '0;
      send_ptr  <= '0;
      rsp_valid <= 1'b0;
    end else begin
      for (int p = 0; p < READ_PORTS; p++) begin
        if (wr_valid[p]) begin
          arrived[wr_beat[p].dest.slot] <= 1'b1;
        end
      end
      if (send) begin
        arrived[send_slot] <= 1'b0;
        free[send_slot]    <= 1'b1;
        send_ptr           <= send_slot + 1'b1;
      end
      if (take) begin
        free[slot] <= 1'b0;
      end
      rsp_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      rsp <= '{tag: tag[send_slot], err: err[send_slot], data: line[send_slot]};
    end
  end

endmodule
