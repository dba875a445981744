// ============================================================================
// tb_regs_counter.sv : Split 64-bit counter testbench
// ============================================================================

module tb_regs_counter;

  localparam int WATCHDOG = 20000;
  localparam int INC_W = 32;

  logic             clk;
  logic             rst_n;
  logic             clear;
  logic [INC_W-1:0] inc;
  logic [     63:0] value;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tg_regs_counter #(
      .INC_W(INC_W)
  ) u_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .inc  (inc),
      .value(value)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // The value out is the total as of the previous cycle
  logic [63:0] total;
  logic [63:0] expected;
  int          errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      total    <= '0;
      expected <= '0;
    end else begin
      total    <= clear ? 64'(inc) : total + 64'(inc);
      expected <= clear ? '0 : total;
      if (value !== expected && $past(rst_n) && $past(rst_n, 2)) begin
        errors++;
        $error("counter 0x%016x, expected 0x%016x", value, expected);
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    clear  = 1'b0;
    inc    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < 4000; i++) begin
      @(posedge clk);
      unique case ($urandom_range(
          9
      ))
        0:       inc <= '0;
        1:       inc <= 32'hFFFF_FFFF;
        2:       inc <= 32'h8000_0000 + 32'($urandom_range(255));
        default: inc <= $urandom;
      endcase
      clear <= $urandom_range(499) == 0;
      if (i == 2000) begin
        rst_n <= 1'b0;
      end else if (i == 2003) begin
        rst_n <= 1'b1;
      end
    end
    @(posedge clk);
    if (u_counter.high == '0) begin
      errors++;
      $error("the high half never counted");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
