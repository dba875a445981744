// ============================================================================
// tg_cmd_ring.sv : Ring slot address and occupancy
// ============================================================================

module tg_cmd_ring
  import tg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Ring bases are line aligned
    input  logic [     ADDR_W-1:0] base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            4:0] size_log2,
    input  logic [           31:0] index,
    input  logic [           31:0] other,
    output logic [LINE_ADDR_W-1:0] line,
    output logic                   full,
    output logic                   differ
);

  // A ring holds at most 2^16 entries, so the slot offset has 16 bits
  localparam int OFFSET_W = 16;
  localparam int HIGH_W = LINE_ADDR_W - OFFSET_W;

  // Register settings on entry, because they come from another unit
  logic [ADDR_W-1:6] base_q;
  logic [       4:0] size_log2_q;
  logic [      31:0] other_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q      <= '0;
      size_log2_q <= '0;
      other_q     <= '0;
    end else begin
      base_q      <= base[ADDR_W-1:6];
      size_log2_q <= size_log2;
      other_q     <= other;
    end
  end

  // Slot offset and occupancy
  logic [OFFSET_W-1:0] offset;
  // The producer runs at most 2^16 ahead of the consumer, so 17 bits of
  // their distance decide fullness
  logic [  OFFSET_W:0] distance;
  logic [  OFFSET_W:0] size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset   <= '0;
      distance <= '0;
      size     <= 17'd1;
    end else begin
      offset   <= index[OFFSET_W-1:0] & ~(16'hFFFF << size_log2_q);
      distance <= index[OFFSET_W:0] - other_q[OFFSET_W:0];
      size     <= 17'd1 << size_log2_q;
    end
  end

  // Low part of the line address
  logic [OFFSET_W:0] low_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_sum <= '0;
      full    <= 1'b0;
      differ  <= 1'b0;
    end else begin
      low_sum <= {1'b0, base_q[OFFSET_W+5:6]} + {1'b0, offset};
      full    <= distance == size;
      differ  <= index != other_q;
    end
  end

  // High part takes the carry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
    end else begin
      line <= {base_q[ADDR_W-1:OFFSET_W+6] + HIGH_W'(low_sum[OFFSET_W]), low_sum[OFFSET_W-1:0]};
    end
  end

endmodule
