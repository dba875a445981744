// ============================================================================
// tb_tg_fifo.sv : Random test of the FIFO and the skid buffer
// ============================================================================

module tb_tg_fifo #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter bit SKID   = 1'b0,
    parameter int CYCLES = 30000
);

  localparam int CAPACITY = SKID ? 2 : DEPTH;
  localparam bit FLOPS = SKID || WIDTH * DEPTH <= 4096;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;
  localparam int WARMUP_CYCLES = 8;
  localparam int WATCHDOG = CYCLES + 1000;

  logic               clk;
  logic               rst_n;
  logic               clear;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] queue            [$];
  logic [  WIDTH-1:0] expected;
  int                 errors;
  int                 pushes;
  int                 pops;
  int                 resets;
  int                 clears;
  int                 in_rate;
  int                 out_rate;
  int                 reset_left;
  int                 full_rate_cycles;
  int                 full_rate_pops;
  int                 phase_start;
  bit                 phase_reset;
  bit                 pushed;

  // ==========================================================================
  // Design under test
  // ==========================================================================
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG);
    $finish;
  end

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  // Every output of the design comes from a flop, so the transfer of the next
  // rising edge is known once the inputs are set on the falling edge.
  initial begin
    errors           = 0;
    pushes           = 0;
    pops             = 0;
    resets           = 0;
    clears           = 0;
    clear            = 1'b0;
    full_rate_cycles = 0;
    full_rate_pops   = 0;
    reset_left       = 3;
    in_rate          = 100;
    out_rate         = 100;
    phase_start      = 0;
    phase_reset      = 1'b0;
    pushed           = 1'b0;
    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_data          = '0;
    out_ready        = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // State left by the last edge
      if (!rst_n) begin
        if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
          errors++;
          $error("cycle %0d: ready %b or valid %b in reset", cycle, in_ready, out_valid);
        end
      end else begin
        if (!SKID && count !== COUNT_W'(queue.size())) begin
          errors++;
          $error("cycle %0d: count %0d, expected %0d", cycle, count, queue.size());
        end
        if (in_ready !== (queue.size() < CAPACITY)) begin
          errors++;
          $error("cycle %0d: in_ready %b with %0d words held", cycle, in_ready, queue.size());
        end
        if (FLOPS && out_valid !== (queue.size() != 0)) begin
          errors++;
          $error("cycle %0d: out_valid %b with %0d words held", cycle, out_valid, queue.size());
        end
      end

      // Traffic phase
      if (cycle - phase_start == PHASE_CYCLES) begin
        phase_start = cycle;
        phase_reset = 1'b0;
        case ($urandom_range(
            4
        ))
          0: begin
            in_rate  = 100;
            out_rate = 100;
          end
          1: begin
            in_rate  = 90;
            out_rate = 30;
          end
          2: begin
            in_rate  = 30;
            out_rate = 90;
          end
          3: begin
            in_rate  = 50;
            out_rate = 50;
          end
          default: begin
            in_rate  = 95;
            out_rate = 70;
          end
        endcase
      end

      // Reset under traffic
      if (reset_left == 0 && cycle > 20 && $urandom_range(999) == 0) begin
        reset_left = 1 + $urandom_range(2);
      end
      if (reset_left > 0) begin
        if (rst_n) begin
          resets++;
        end
        reset_left--;
        rst_n       = 1'b0;
        phase_reset = 1'b1;
      end else begin
        rst_n = 1'b1;
      end

      // Clear, which drops every word held and one pushed with it
      clear = rst_n && ($urandom_range(299) == 0);
      if (clear) begin
        clears++;
        phase_reset = 1'b1;
      end

      // Source holds its word until it is taken, and drops it in reset
      if (!rst_n) begin
        in_valid = 1'b0;
      end else if (!in_valid || pushed) begin
        in_valid = ($urandom_range(99) < in_rate);
        in_data  = random_word();
      end
      out_ready = ($urandom_range(99) < out_rate);

      // Transfers at the next rising edge
      pushed = 1'b0;
      if (!rst_n) begin
        queue.delete();
      end else begin
        if (out_valid && out_ready) begin
          pops++;
          if (queue.size() == 0) begin
            errors++;
            $error("cycle %0d: output valid while empty", cycle);
          end else begin
            expected = queue.pop_front();
            if (out_data !== expected) begin
              errors++;
              $error("cycle %0d: out %h, expected %h", cycle, out_data, expected);
            end
          end
        end
        if (in_valid && in_ready) begin
          pushes++;
          pushed = 1'b1;
          if (!clear) begin
            queue.push_back(in_data);
          end
        end
        if (clear) begin
          queue.delete();
        end
      end

      // Full rate once the pipe is full
      if (in_rate == 100 && out_rate == 100 && !phase_reset &&
          cycle - phase_start >= WARMUP_CYCLES) begin
        full_rate_cycles++;
        if (out_valid && out_ready) begin
          full_rate_pops++;
        end
      end
    end

    // A depth of one moves a word every second cycle, because ready is a flop
    if (CAPACITY > 1 && full_rate_pops != full_rate_cycles) begin
      errors++;
      $error("%0d words in %0d cycles at full rate", full_rate_pops, full_rate_cycles);
    end
    if (pops < CYCLES / 4 || resets < 3 || clears < 3) begin
      errors++;
      $error("only %0d words out, %0d resets and %0d clears", pops, resets, clears);
    end
    if (errors == 0) begin
      $display("%0d in, %0d out, %0d resets, %0d clears, %0d full-rate cycles", pushes, pops,
               resets, clears, full_rate_cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
