// ============================================================================
// tg_unpack_fields.sv : Fit check, block shifts and field extraction
// ============================================================================

module tg_unpack_fields
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                                              clk,
    input  logic         [     LINE_W-1:0]                    line,
    input  logic         [            2:0]                    blocks,
    input  logic         [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] count,
    input  logic         [PACK_BLOCKS-1:0][ PACK_WIDTH_W-1:0] width,
    input  logic         [PACK_BLOCKS-1:0][PACK_OFFSET_W-1:0] ends,
    input  logic                                              bad_header,
    output logic         [PACK_BLOCKS-1:0][        KEY_W-1:0] out_first,
    output pack_deltas_t [PACK_BLOCKS-1:0]                    out_deltas,
    output logic         [PACK_BLOCKS-1:0][ PACK_COUNT_W-1:0] out_count,
    output logic         [            2:0]                    out_blocks,
    output logic                                              out_bad_header
);

  localparam int SHIFT_W = $clog2(LINE_W);
  localparam int MAX_WIDTH = 32;

  // ==========================================================================
  // D3: fit check and block shifts
  // ==========================================================================
  logic [PACK_OFFSET_W-1:0]             line_end;
  logic                                 fit_bad;
  logic [  PACK_BLOCKS-1:0][LINE_W-1:0] moved;

  always_comb begin
    unique case (blocks)
      3'd1:    line_end = ends[0];
      3'd2:    line_end = ends[1];
      3'd3:    line_end = ends[2];
      default: line_end = ends[3];
    endcase
    fit_bad = line_end > PACK_OFFSET_W'(LINE_W);
  end

  // A block that starts past bit 511 is never named by a line that passes
  // the checks, so only the low nine bits of its offset move it.
  always_comb begin
    moved[0] = line >> PACK_HEADER_W;
    for (int j = 1; j < PACK_BLOCKS; j++) begin
      moved[j] = line >> ends[j-1][SHIFT_W-1:0];
    end
  end

  logic [PACK_BLOCKS-1:0][      LINE_W-1:0] d3_moved;
  logic [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0] d3_count;
  logic [PACK_BLOCKS-1:0][PACK_WIDTH_W-1:0] d3_width;
  logic [            2:0]                   d3_blocks;
  logic                                     d3_bad;

  always_ff @(posedge clk) begin
    d3_moved  <= moved;
    d3_count  <= count;
    d3_width  <= width;
    d3_blocks <= blocks;
    d3_bad    <= bad_header || fit_bad;
  end

  // ==========================================================================
  // D4: first keys and deltas
  // ==========================================================================
  // Each delta is an AND-OR select over the 33 widths. Blocks past B and
  // deltas past a block's count are zero, so the adder trees need no select.
  logic         [PACK_BLOCKS-1:0][       KEY_W-1:0] first;
  pack_deltas_t [PACK_BLOCKS-1:0]                   deltas;
  logic         [PACK_BLOCKS-1:0][PACK_COUNT_W-1:0] named_count;

  always_comb begin
    for (int j = 0; j < PACK_BLOCKS; j++) begin
      logic named;
      named          = 3'(j) < d3_blocks;
      first[j]       = named ? d3_moved[j][KEY_W-1:0] : '0;
      named_count[j] = named ? d3_count[j] : '0;
      for (int i = 1; i < PACK_IDS; i++) begin
        logic [KEY_W-1:0] field;
        field = '0;
        for (int w = 1; w <= MAX_WIDTH; w++) begin
          field = field | ({KEY_W{d3_width[j] == PACK_WIDTH_W'(w)}}
                           & d3_moved[j][KEY_W+(i-1)*w+:KEY_W] & KEY_W'((64'd1 << w) - 64'd1));
        end
        deltas[j][i] = (named && PACK_COUNT_W'(i) <= d3_count[j]) ? field : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_first      <= first;
    out_deltas     <= deltas;
    out_count      <= named_count;
    out_blocks     <= d3_blocks;
    out_bad_header <= d3_bad;
  end

endmodule
