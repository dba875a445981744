// ============================================================================
// tg_first_set.sv : Lowest set bit, one-hot and as an index
// ============================================================================

module tg_first_set #(
    parameter  int WIDTH   = 64,
    parameter  int GROUP   = 8,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] set,
    output logic               found,
    output logic [  WIDTH-1:0] hot,
    output logic [INDEX_W-1:0] index
);

  // The pick is made in two levels of at most GROUP inputs each, so its
  // depth stays at two short priority stages from 32 to 64 bits. A width
  // that is not a whole number of groups is padded with clear bits.
  localparam int SIZE    = (WIDTH < GROUP) ? WIDTH : GROUP;
  localparam int GROUPS  = (WIDTH + SIZE - 1) / SIZE;
  localparam int PADDED  = GROUPS * SIZE;
  localparam int INNER_W = (SIZE > 1) ? $clog2(SIZE) : 1;
  localparam int OUTER_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [PADDED-1:0]              bits;
  logic [GROUPS-1:0]              any;
  logic [GROUPS-1:0][  SIZE-1:0]  first;
  logic [GROUPS-1:0][INNER_W-1:0] inner;
  logic [GROUPS-1:0]              group_hot;
  logic [INNER_W-1:0]             inner_pick;
  logic [OUTER_W-1:0]             outer_pick;
  logic [PADDED-1:0]              hot_padded;

  assign bits = PADDED'(set);

  if (GROUPS > 1 && (SIZE & (SIZE - 1)) != 0) begin : g_group_check
    $error("tg_first_set: GROUP must be a power of two when WIDTH exceeds it");
  end

  // ==========================================================================
  // First level, within each group
  // ==========================================================================
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      any[g]   = (bits[g*SIZE+:SIZE] != '0);
      inner[g] = '0;
      for (int i = 0; i < SIZE; i++) begin
        first[g][i] = bits[g*SIZE+i];
        for (int j = 0; j < i; j++) begin
          first[g][i] = first[g][i] && !bits[g*SIZE+j];
        end
        if (first[g][i]) begin
          inner[g] = inner[g] | INNER_W'(i);
        end
      end
    end
  end

  // ==========================================================================
  // Second level, across the groups
  // ==========================================================================
  always_comb begin
    inner_pick = '0;
    outer_pick = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_hot[g] = any[g];
      for (int h = 0; h < g; h++) begin
        group_hot[g] = group_hot[g] && !any[h];
      end
      hot_padded[g*SIZE+:SIZE] = group_hot[g] ? first[g] : '0;
      if (group_hot[g]) begin
        inner_pick = inner_pick | inner[g];
        outer_pick = outer_pick | OUTER_W'(g);
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  assign found = (any != '0);
  assign hot   = hot_padded[WIDTH-1:0];

  if (PADDED > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^hot_padded[PADDED-1:WIDTH];
  end

  if (GROUPS > 1 && SIZE > 1) begin : g_two_level
    assign index = INDEX_W'({outer_pick, inner_pick});
  end else if (GROUPS > 1) begin : g_outer_only
    logic unused_inner;
    assign unused_inner = ^inner_pick;
    assign index        = INDEX_W'(outer_pick);
  end else begin : g_inner_only
    logic unused_outer;
    assign unused_outer = ^outer_pick;
    assign index        = INDEX_W'(inner_pick);
  end

endmodule
