// ============================================================================
// tg_ram_chk.sv : RAM port address range
// ============================================================================

module tg_ram_chk #(
    parameter  int WORDS  = 256,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic              clk,
    input logic              enable,
    input logic [ADDR_W-1:0] addr
);

  // The RAM has no reset, so an unknown enable before the first reset is let
  // pass. Once it is known and set, the address must be known and in range.
  a_addr_known :
  assert property (@(posedge clk) enable === 1'b1 |-> !$isunknown(addr))
  else $error("%m: unknown address");

  a_addr_range :
  assert property (@(posedge clk) enable === 1'b1 |-> 32'(addr) < WORDS)
  else $error("%m: address %0d past %0d words", addr, WORDS);

endmodule
