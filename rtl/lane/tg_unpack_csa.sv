// ============================================================================
// tg_unpack_csa.sv : Carry-save reduction of operands to two words
// ============================================================================

module tg_unpack_csa #(
    parameter int OPERANDS = 3,
    parameter int WIDTH    = 37
) (
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand,
    output logic [   WIDTH-1:0]            sum,
    output logic [   WIDTH-1:0]            carry
);

  // Operands left after a level of 3:2 compressors
  function automatic int reduced(input int count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int left_after(input int levels);
    int count;
    count = OPERANDS;
    for (int l = 0; l < levels; l++) begin
      count = reduced(count);
    end
    return count;
  endfunction

  function automatic int level_count();
    int count;
    int levels;
    count  = OPERANDS;
    levels = 0;
    while (count > 2) begin
      count  = reduced(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int DEPTH = level_count();

  // Entries past each level's operand count are tied to zero and unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEPTH:0][OPERANDS-1:0][WIDTH-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign level[0] = operand;

  // ==========================================================================
  // Compressor levels
  // ==========================================================================
  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    localparam int COUNT = left_after(l);
    localparam int GROUPS = COUNT / 3;
    localparam int NEXT = left_after(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = level[l][3*g];
      assign b = level[l][3*g+1];
      assign c = level[l][3*g+2];
      assign level[l+1][2*g] = a ^ b ^ c;
      assign level[l+1][2*g+1] = {
        (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0])
                                  | (b[WIDTH-2:0] & c[WIDTH-2:0]),
        1'b0
      };
    end

    for (genvar r = 0; r < COUNT % 3; r++) begin : g_rest
      assign level[l+1][2*GROUPS+r] = level[l][3*GROUPS+r];
    end

    for (genvar u = NEXT; u < OPERANDS; u++) begin : g_unused
      assign level[l+1][u] = '0;
    end
  end

  // ==========================================================================
  // Result pair
  // ==========================================================================
  assign sum = level[DEPTH][0];

  if (OPERANDS > 1) begin : g_carry
    assign carry = level[DEPTH][1];
  end else begin : g_single
    assign carry = '0;
  end

endmodule
