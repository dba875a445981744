// ============================================================================
// tg_fifo_formal.sv : Proof harness of the FIFO and skid wrappers
// ============================================================================

module tg_fifo_formal #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    parameter  bit SKID    = 1'b0,
    localparam int SIZE    = SKID ? 2 : DEPTH,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int HELD_W  = $clog2(SIZE + 1) + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track
);

  // Longest wait from a stored word to out_valid, in the RAM form
  localparam int FILL_CYCLES = 3;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  if (SKID) begin : g_skid
    tg_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end else begin : g_fifo
    tg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // ==========================================================================
  // Occupancy and one tracked word
  // ==========================================================================
  // The tracked word is any one word, chosen by the free input track as it is
  // pushed. It must leave after exactly the words that were ahead of it, with
  // its own data, so no word is lost, repeated or passed.
  logic              push;
  logic              pop;
  logic [HELD_W-1:0] held;
  logic              watching;
  logic [HELD_W-1:0] ahead;
  logic [ WIDTH-1:0] mark;
  logic [       2:0] starved;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held     <= '0;
      watching <= 1'b0;
      ahead    <= '0;
    end else begin
      held <= held + HELD_W'(push) - HELD_W'(pop);
      if (watching && pop) begin
        if (ahead == '0) begin
          watching <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end else if (!watching && push && track) begin
        watching <= 1'b1;
        ahead    <= held - HELD_W'(pop);
        mark     <= in_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || out_valid || (held == '0)) begin
      starved <= '0;
    end else if (starved != 3'd7) begin
      starved <= starved + 3'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (checking) begin
      a_held_max : assert (held <= HELD_W'(SIZE));
      a_no_overflow : assert (!in_ready || (held < HELD_W'(SIZE)));
      a_no_underflow : assert (!out_valid || (held != '0));
      a_tracked_inside : assert (!watching || (ahead < held));
      a_tracked_data : assert (!(watching && pop && (ahead == '0)) || (out_data == mark));
      a_drains : assert (starved <= 3'(FILL_CYCLES));
      if (!SKID) begin
        a_count : assert (32'(count) == 32'(held));
      end
    end
  end

  // ==========================================================================
  // Invariants of the RAM form
  // ==========================================================================
  // The words in order are the two buffer words, the word in the RAM read
  // register and the words stored in the RAM from the read pointer on. The
  // tracked word sits where the words ahead of it place it.
  if (!SKID && (WIDTH * DEPTH > 4096)) begin : g_ram_form
    localparam int PTR_W = $clog2(DEPTH);
    localparam int TILE_W = ((WIDTH + 63) / 64) * 64;

    logic [ TILE_W-1:0] tile_word;
    logic [ TILE_W-1:0] tile_read;
    logic [  PTR_W-1:0] mark_addr;
    logic [        1:0] buffered;
    logic               pending;
    logic [COUNT_W-1:0] stored;

    assign buffered = g_fifo.u_dut.g_ram.held;
    assign pending = g_fifo.u_dut.g_ram.read_pending;
    assign stored = g_fifo.u_dut.g_ram.stored;
    assign mark_addr = PTR_W'((32'(g_fifo.u_dut.g_ram.read_ptr) + 32'(ahead) - 32'(buffered) -
                              32'(pending)) % DEPTH);

    for (genvar c = 0; c < TILE_W / 64; c++) begin : g_col
      assign tile_word[c*64+:64] =
          g_fifo.u_dut.g_ram.u_ram.g_macros.g_row[0].g_col[c].g_64x64.u_macro.mem[mark_addr];
      assign tile_read[c*64+:64] =
          g_fifo.u_dut.g_ram.u_ram.g_macros.g_row[0].g_col[c].g_64x64.u_macro.rdata_out;
    end

    always_comb begin
      if (checking) begin
        assert (32'(stored) + 32'(buffered) + 32'(pending) == 32'(held));
        assert (32'(buffered) + 32'(pending) <= 2);
        assert (32'(g_fifo.u_dut.write_ptr) == (32'(g_fifo.u_dut.g_ram.read_ptr) + 32'(stored)) % DEPTH);
        assert (!pending || (g_fifo.u_dut.g_ram.read_data == tile_read[WIDTH-1:0]));
        if (watching) begin
          if (32'(ahead) < 32'(buffered)) begin
            assert (g_fifo.u_dut.g_ram.buffer[ahead[0]] == mark);
          end else if ((32'(ahead) == 32'(buffered)) && pending) begin
            assert (g_fifo.u_dut.g_ram.read_data == mark);
          end else begin
            assert (tile_word[WIDTH-1:0] == mark);
          end
        end
      end
    end
  end

  // Output held until taken, quiet in the second reset cycle, and empty
  // with room after a clear
  logic             last_wait;
  logic             last_reset;
  logic             last_clear;
  logic [WIDTH-1:0] last_data;

  always_ff @(posedge clk) begin
    last_wait  <= rst_n && !clear && out_valid && !out_ready;
    last_reset <= !rst_n;
    last_clear <= rst_n && clear;
    last_data  <= out_data;
  end

  always_comb begin
    if (started) begin
      if (last_wait && rst_n && !clear) begin
        a_valid_held : assert (out_valid);
        a_data_held : assert (out_data == last_data);
      end
      if (last_reset && !rst_n) begin
        a_quiet_reset : assert (!in_ready && !out_valid);
      end
      if (last_clear && rst_n) begin
        a_clear_empties : assert (in_ready && !out_valid);
      end
    end
  end

endmodule
