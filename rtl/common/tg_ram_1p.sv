// ============================================================================
// tg_ram_1p.sv : One-port RAM on flops or SRAM macros
// ============================================================================

module tg_ram_1p #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam int FLOP_BITS = 4096;

  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_128X64 = 2;
  localparam int KIND_256X32 = 3;

  function automatic int macro_words(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_128X64:  return 128;
      default:      return 256;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_128X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  // Footprint in square microns with the 2 um placement halo on every side,
  // so that a few large macros win over many small ones of the same area.
  function automatic int macro_footprint(int kind);
    case (kind)
      KIND_256X256: return 3278;
      KIND_64X256:  return 1892;
      KIND_128X64:  return 530;
      default:      return 569;
    endcase
  endfunction

  function automatic int cheapest_kind(int words, int width);
    int best_kind;
    int best_cost;
    int cost;
    best_kind = 0;
    best_cost = 0;
    for (int kind = KIND_256X256; kind <= KIND_256X32; kind++) begin
      cost = ((words + macro_words(kind) - 1) / macro_words(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind)) * macro_footprint(kind);
      if (kind == KIND_256X256 || cost < best_cost) begin
        best_kind = kind;
        best_cost = cost;
      end
    end
    return best_kind;
  endfunction

  // ==========================================================================
  // Flop array
  // ==========================================================================
  if (WORDS * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

    // ==========================================================================
    // Macro tiles
    // ==========================================================================
  end else begin : g_macros
    localparam int KIND = cheapest_kind(WORDS, WIDTH);
    localparam int MACRO_WORDS = macro_words(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_W = COLS * MACRO_WIDTH;
    localparam int SELECT_ROWS = 1 << ROW_W;

    logic [MACRO_ADDR_W-1:0]             macro_addr;
    logic [       ROW_W-1:0]             row;
    logic [       ROW_W-1:0]             read_row;
    logic [      TILE_W-1:0]             tile_wdata;
    logic [ SELECT_ROWS-1:0][TILE_W-1:0] tile_rdata;

    assign macro_addr = MACRO_ADDR_W'(addr);
    assign tile_wdata = TILE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // The top column of a narrow word still writes whole macro words, which
    // is harmless because no other word shares them.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;
      assign row_ce = ce && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Rows past the last read as zero, so the select never passes the end
    for (genvar r = ROWS; r < SELECT_ROWS; r++) begin : g_pad
      assign tile_rdata[r] = '0;
    end

    // Read row select, held like the macro outputs until the next read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_row <= row;
      end
    end

    assign rdata = WIDTH'(tile_rdata[read_row]);
  end

endmodule
