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

  localparam int HIGH_W = LINE_ADDR_W - 32;

  // Slot offset and occupancy
  logic [31:0] offset;
  logic [31:0] distance;
  logic [31:0] size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset   <= '0;
      distance <= '0;
      size     <= 32'd1;
    end else begin
      offset   <= index & ~(32'hFFFF_FFFF << size_log2);
      distance <= index - other;
      size     <= 32'd1 << size_log2;
    end
  end

  // Low half of the line address
  logic [32:0] low_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_sum <= '0;
      full    <= 1'b0;
      differ  <= 1'b0;
    end else begin
      low_sum <= {1'b0, base[37:6]} + {1'b0, offset};
      full    <= distance == size;
      differ  <= distance != '0;
    end
  end

  // High half takes the carry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
    end else begin
      line <= {base[ADDR_W-1:38] + HIGH_W'(low_sum[32]), low_sum[31:0]};
    end
  end

endmodule
