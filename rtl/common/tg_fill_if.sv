// ============================================================================
// tg_fill_if.sv : Cache misses out to memory and fills back
// ============================================================================

interface tg_fill_if
  import tg_pkg::*;
();
  logic  [READ_PORTS-1:0] miss_valid;
  logic  [READ_PORTS-1:0] miss_ready;
  miss_t [READ_PORTS-1:0] miss;
  logic  [READ_PORTS-1:0] fill_valid;
  logic  [READ_PORTS-1:0] fill_ready;
  fill_t [READ_PORTS-1:0] fill;

  modport cache (output miss_valid, miss, fill_ready, input  miss_ready, fill_valid, fill);
  modport mem   (input  miss_valid, miss, fill_ready, output miss_ready, fill_valid, fill);
  modport mon   (input  miss_valid, miss, miss_ready, fill_valid, fill, fill_ready);
endinterface
