// ============================================================================
// tb_tg_ram_1p.sv : Random test of the one-port RAM wrapper
// ============================================================================

module tb_tg_ram_1p #(
    parameter int WORDS  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 20000
);

  localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int WATCHDOG = CYCLES + 1000;

  logic              clk;
  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [WORDS];
  logic              written      [WORDS];
  logic [ WIDTH-1:0] expected;
  logic              expect_known;
  logic              read_done;
  int                errors;
  int                checks;

  tg_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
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
  // Inputs change on the falling edge. A read is checked on the next falling
  // edge, and the read data must then hold through idle cycles and writes.
  initial begin
    errors       = 0;
    checks       = 0;
    read_done    = 1'b0;
    expect_known = 1'b0;
    ce           = 1'b0;
    we           = 1'b0;
    addr         = '0;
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
      if (ce && !we) begin
        read_done = 1'b1;
      end

      ce    = ($urandom_range(9) < 7);
      we    = $urandom_range(1);
      addr  = ADDR_W'($urandom_range(WORDS - 1));
      wdata = random_word();
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (ce) begin
        expected     = model[addr];
        expect_known = written[addr];
      end
    end

    if (checks < CYCLES / 10) begin
      errors++;
      $error("only %0d reads checked", checks);
    end
    if (errors == 0) begin
      $display("%0d reads checked", checks);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
