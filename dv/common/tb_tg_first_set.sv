// ============================================================================
// tb_tg_first_set.sv : Random and walking test of the first-set picker
// ============================================================================

module tb_tg_first_set #(
    parameter int WIDTH  = 64,
    parameter int GROUP  = 8,
    parameter int ROUNDS = 20000
);

  localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [  WIDTH-1:0] set;
  logic               found;
  logic [  WIDTH-1:0] hot;
  logic [INDEX_W-1:0] index;
  int                 errors;
  int                 checks;

  tg_first_set #(
      .WIDTH(WIDTH),
      .GROUP(GROUP)
  ) u_dut (
      .set  (set),
      .found(found),
      .hot  (hot),
      .index(index)
  );

  // ==========================================================================
  // Reference pick
  // ==========================================================================
  task automatic check();
    int lowest;
    lowest = -1;
    for (int i = 0; i < WIDTH; i++) begin
      if (set[i] && lowest < 0) begin
        lowest = i;
      end
    end
    #1;
    checks++;
    if (found != (lowest >= 0)) begin
      errors++;
      $error("set %b: found %b", set, found);
    end else if (lowest < 0 && (hot != '0 || index != '0)) begin
      errors++;
      $error("set %b: hot %b and index %0d with nothing set", set, hot, index);
    end else if (lowest >= 0 && (hot != (WIDTH'(1) << lowest) || int'(index) != lowest)) begin
      errors++;
      $error("set %b: hot %b index %0d, expected bit %0d", set, hot, index, lowest);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Walking ones and walking ones above a solid upper part, then random sets
  // thinned so that the low groups are often clear.
  initial begin
    errors = 0;
    checks = 0;
    set    = '0;
    check();
    for (int i = 0; i < WIDTH; i++) begin
      set = WIDTH'(1) << i;
      check();
      set = ~((WIDTH'(1) << i) - WIDTH'(1));
      check();
    end
    for (int r = 0; r < ROUNDS; r++) begin
      logic [WIDTH-1:0] bits;
      int               clear_below;
      for (int i = 0; i < WIDTH; i++) begin
        bits[i] = ($urandom_range(7) == 0);
      end
      clear_below = $urandom_range(WIDTH);
      for (int i = 0; i < WIDTH; i++) begin
        if (i < clear_below) begin
          bits[i] = 1'b0;
        end
      end
      set = bits;
      check();
    end
    if (errors == 0) begin
      $display("%0d sets of %0d bits checked", checks, WIDTH);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
