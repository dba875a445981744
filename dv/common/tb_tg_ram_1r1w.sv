// ============================================================================
// tb_tg_ram_1r1w.sv : Random test of the 1R1W RAM wrapper
// ============================================================================

module tb_tg_ram_1r1w #(
    parameter int WORDS  = 32,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int WATCHDOG = CYCLES + 1000;

  logic              clk;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [WORDS];
  logic              written      [WORDS];
  logic [ WIDTH-1:0] expected;
  logic              expect_known;
  logic              read_done;
  int                errors;
  int                checks;
  int                collisions;

  tg_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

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
  // A read of the address written in the same cycle must return the old word,
  // so the expected word is taken before the model takes the write.
  initial begin
    errors       = 0;
    checks       = 0;
    collisions   = 0;
    read_done    = 1'b0;
    expect_known = 1'b0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    for (int i = 0; i < WORDS; i++) begin
      written[i] = 1'b0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (read_done && expect_known) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $error("cycle %0d: read %h, expected %h", cycle, rdata, expected);
        end
      end
      if (re) begin
        read_done = 1'b1;
      end

      we    = ($urandom_range(9) < 6);
      re    = ($urandom_range(9) < 6);
      waddr = ADDR_W'($urandom_range(WORDS - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(WORDS - 1));
      wdata = random_word();
      if (re) begin
        expected     = model[raddr];
        expect_known = written[raddr];
        if (we && raddr == waddr && written[raddr]) begin
          collisions++;
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    if (checks < CYCLES / 10 || collisions < CYCLES / 100) begin
      errors++;
      $error("only %0d checks and %0d collisions", checks, collisions);
    end
    if (errors == 0) begin
      $display("%0d checks, %0d same-address reads", checks, collisions);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
