// ============================================================================
// tg_ram_1r1w.sv : One-read one-write RAM on flops or register files
// ============================================================================

module tg_ram_1r1w #(
    parameter  int WORDS  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // A read of the address written in the same cycle returns the old word, on
  // flops and on the register file macros alike. Read data holds until the
  // next read.

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam int FLOP_BITS = 4096;

  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;

  function automatic int macro_words(int kind);
    case (kind)
      KIND_128X64: return 128;
      default:     return 64;
    endcase
  endfunction

  localparam int MACRO_WIDTH = 64;

  // Footprint in square microns with the 2 um placement halo on every side
  function automatic int macro_footprint(int kind);
    case (kind)
      KIND_128X64: return 465;
      default:     return 396;
    endcase
  endfunction

  function automatic int cheapest_kind(int words);
    int best_kind;
    int best_cost;
    int cost;
    best_kind = 0;
    best_cost = 0;
    for (int kind = KIND_128X64; kind <= KIND_64X64; kind++) begin
      cost = ((words + macro_words(kind) - 1) / macro_words(kind)) * macro_footprint(kind);
      if (kind == KIND_128X64 || cost < best_cost) begin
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
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

    // ==========================================================================
    // Register file tiles
    // ==========================================================================
  end else begin : g_macros
    localparam int KIND = cheapest_kind(WORDS);
    localparam int MACRO_WORDS = macro_words(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_W = COLS * MACRO_WIDTH;
    localparam int SELECT_ROWS = 1 << ROW_W;

    logic [MACRO_ADDR_W-1:0]             macro_waddr;
    logic [MACRO_ADDR_W-1:0]             macro_raddr;
    logic [       ROW_W-1:0]             write_row;
    logic [       ROW_W-1:0]             read_row;
    logic [       ROW_W-1:0]             read_row_q;
    logic [      TILE_W-1:0]             tile_wdata;
    logic [ SELECT_ROWS-1:0][TILE_W-1:0] tile_rdata;

    assign macro_waddr = MACRO_ADDR_W'(waddr);
    assign macro_raddr = MACRO_ADDR_W'(raddr);
    assign tile_wdata  = TILE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;
      assign row_we = we && (write_row == ROW_W'(r));
      assign row_re = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = WIDTH'(tile_rdata[read_row_q]);
  end

endmodule
