// ============================================================================
// tg_fifo.sv : Synchronous FIFO on flops or a 1R1W RAM
// ============================================================================

module tg_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear = 1'b0,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int FLOP_BITS = 4096;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;
  logic               ready_next;
  logic [  PTR_W-1:0] write_ptr;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ==========================================================================
  // Occupancy and input ready
  // ==========================================================================
  // A clear empties the FIFO at the next edge and drops a word pushed with it.
  // The ready and valid flags compare the present count and are only chosen
  // by push and pop, which keeps the pop off the count's adder.
  always_comb begin
    count_next = count;
    ready_next = (count != FULL);
    if (clear) begin
      count_next = '0;
      ready_next = 1'b1;
    end else if (push && !pop) begin
      count_next = count + 1'b1;
      ready_next = (count != FULL - 1'b1);
    end else if (pop && !push) begin
      count_next = count - 1'b1;
      ready_next = 1'b1;
    end
  end

  // Ready is a flop so that it stays low in reset and carries no path from
  // out_ready. A FIFO of depth one therefore moves a word every second cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      in_ready <= 1'b0;
    end else begin
      count    <= count_next;
      in_ready <= ready_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (clear) begin
      write_ptr <= '0;
    end else if (push) begin
      write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
    end
  end

  // ==========================================================================
  // Flop storage
  // ==========================================================================
  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem        [DEPTH];
    logic [PTR_W-1:0] read_ptr;
    logic             valid_next;

    always_comb begin
      valid_next = (count != '0);
      if (clear) begin
        valid_next = 1'b0;
      end else if (push && !pop) begin
        valid_next = 1'b1;
      end else if (pop && !push) begin
        valid_next = (count != COUNT_W'(1));
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        mem[write_ptr] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr  <= '0;
        out_valid <= 1'b0;
      end else begin
        if (clear) begin
          read_ptr <= '0;
        end else if (pop) begin
          read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
        out_valid <= valid_next;
      end
    end

    // A depth that is no power of two leaves pointer values past the last
    // row, so its read select names only the DEPTH rows.
    if ((1 << PTR_W) == DEPTH) begin : g_full_read
      assign out_data = mem[read_ptr];
    end else begin : g_row_read
      always_comb begin
        out_data = '0;
        for (int i = 0; i < DEPTH; i++) begin
          out_data = out_data | (mem[i] & {WIDTH{read_ptr == PTR_W'(i)}});
        end
      end
    end

    // ==========================================================================
    // RAM storage with a two-word output buffer
    // ==========================================================================
  end else begin : g_ram
    logic [  PTR_W-1:0]            read_ptr;
    logic [COUNT_W-1:0]            stored;
    logic                          read;
    logic                          read_pending;
    logic [  WIDTH-1:0]            read_data;
    logic [        1:0]            held;
    logic [        1:0]            held_next;
    logic                          slot;
    logic [        1:0][WIDTH-1:0] buffer;

    // A read is issued only if its word finds room in the buffer a cycle
    // later. The test looks at out_ready, so one word can leave every cycle
    // with two buffer words.
    assign held_next = held + 2'(read_pending) - 2'(pop);
    assign read      = (stored != '0) && (held_next <= 2'd1);
    assign slot      = 1'(held - 2'(pop));

    tg_ram_1r1w #(
        .WORDS(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (push),
        .waddr(write_ptr),
        .wdata(in_data),
        .re   (read),
        .raddr(read_ptr),
        .rdata(read_data)
    );

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        read_ptr     <= '0;
        stored       <= '0;
        read_pending <= 1'b0;
        held         <= '0;
      end else begin
        if (read) begin
          read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
        stored       <= stored + COUNT_W'(push) - COUNT_W'(read);
        read_pending <= read;
        held         <= held_next;
      end
    end

    // Buffer words, oldest first
    always_ff @(posedge clk) begin
      if (pop) begin
        buffer[0] <= buffer[1];
      end
      if (read_pending) begin
        buffer[slot] <= read_data;
      end
    end

    assign out_valid = (held != '0);
    assign out_data  = buffer[0];
  end

endmodule
