// ============================================================================
// tg_unpack_head.sv : Packed line header, lengths and block offsets
// ============================================================================

module tg_unpack_head
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                      clk,
    input  logic [     LINE_W-1:0]                    in_line,
    output logic [     LINE_W-1:0]                    line,
    output logic [            2:0]                    blocks,
    output logic [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] count,
    output logic [PACK_BLOCKS-1:0][ PACK_WIDTH_W-1:0] width,
    output logic [PACK_BLOCKS-1:0][PACK_OFFSET_W-1:0] ends,
    output logic                                      bad_header
);

  localparam int FIELD_STRIDE = PACK_COUNT_W + PACK_WIDTH_W;
  localparam int MAX_WIDTH = 32;

  // ==========================================================================
  // D1: header fields, header check, delta field lengths
  // ==========================================================================
  logic [     LINE_W-1:0]                    d1_line;
  logic [            2:0]                    d1_blocks;
  logic [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] d1_count;
  logic [PACK_BLOCKS-1:0][ PACK_WIDTH_W-1:0] d1_width;
  logic [PACK_BLOCKS-1:0][PACK_LENGTH_W-1:0] d1_length;
  logic                                      d1_bad;

  logic [            2:0]                    head_blocks;
  logic [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] head_count;
  logic [PACK_BLOCKS-1:0][ PACK_WIDTH_W-1:0] head_width;
  logic                                      head_bad;

  always_comb begin
    head_blocks = in_line[2:0];
    head_bad    = head_blocks == 3'd0 || head_blocks > 3'(PACK_BLOCKS);
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      head_count[j] = in_line[3+FIELD_STRIDE*j+:PACK_COUNT_W];
      head_width[j] = in_line[3+FIELD_STRIDE*j+PACK_COUNT_W+:PACK_WIDTH_W];
      if (3'(j) < head_blocks && head_width[j] > PACK_WIDTH_W'(MAX_WIDTH)) begin
        head_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    d1_line   <= in_line;
    d1_blocks <= head_blocks;
    d1_count  <= head_count;
    d1_width  <= head_width;
    d1_bad    <= head_bad;
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      d1_length[j] <= PACK_LENGTH_W'(head_count[j]) * PACK_LENGTH_W'(head_width[j]);
    end
  end

  // ==========================================================================
  // D2: block ends o(1) to o(4)
  // ==========================================================================
  // Widths above 32 are summed as written, so an end reaches 3951 and needs
  // all 12 bits for the fit check of a header with such a width.
  logic [PACK_BLOCKS-1:0][PACK_OFFSET_W-1:0] block_end;

  always_comb begin
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      block_end[j] = PACK_OFFSET_W'(PACK_HEADER_W + KEY_W * (j + 1));
      for (int i = 0; i <= j; i++) begin
        block_end[j] = block_end[j] + PACK_OFFSET_W'(d1_length[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    line       <= d1_line;
    blocks     <= d1_blocks;
    count      <= d1_count;
    width      <= d1_width;
    ends       <= block_end;
    bad_header <= d1_bad;
  end

endmodule
