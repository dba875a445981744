// ============================================================================
// tg_err_lane.sv : List order checker on the lane line path
// ============================================================================

module tg_err_lane
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic    [LINE_W-1:0] line,
    input  logic    [ BLK_W-1:0] block,
    input  logic    [ POS_W-1:0] from_pos,
    input  logic    [ POS_W-1:0] end_pos,
    input  logic                 last_valid,
    input  logic    [ KEY_W-1:0] last_key,
    input  logic                 is_packed,
    // Only the fault flags and the line's first key are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  unpack_t              dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 line_after,
    // first line of a pair
    input  logic                 pair,
    // Only its last key and, with BLOCK_IDS = 4, its line index are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [LINE_W-1:0] pair_line,
    input  logic    [ BLK_W-1:0] pair_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ KEY_W-1:0] pair_line_last,
    output logic                 out_valid,
    output logic                 bad
);

  typedef logic [BLOCK_IDS-1:0][KEY_W-1:0] block_t;

  // ==========================================================================
  // Stage 1: valid positions, neighbor compares
  // ==========================================================================
  block_t             keys;
  logic   [POS_W-1:0] last_pos;
  logic               at_end;
  logic               at_from;

  always_comb begin
    for (int i = 0; i < BLOCK_IDS; i++) begin
      keys[i] = line[KEY_W*((int'(block[SUB_W-1:0])&(BLOCKS_LINE-1))*BLOCK_IDS+i)+:KEY_W];
    end
    last_pos = end_pos - POS_W'(1);
    at_end   = (block == last_pos[POS_W-1:SLOT_W]);
    at_from  = (block == from_pos[POS_W-1:SLOT_W]);
  end

  logic                   s1_valid;
  block_t                 s1_keys;
  logic   [BLOCK_IDS-1:0] s1_live;
  logic   [BLOCK_IDS-2:0] s1_rising;
  logic   [   SLOT_W-1:0] s1_first;
  logic                   s1_last_valid;
  logic   [    KEY_W-1:0] s1_last_key;
  logic                   s1_packed;
  logic                   s1_packed_fault;
  logic                   s1_packed_behind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_keys       <= keys;
    s1_first      <= at_from ? from_pos[SLOT_W-1:0] : '0;
    s1_last_valid <= last_valid;
    s1_last_key   <= last_key;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      s1_live[i] <= (!at_end || (SLOT_W'(i) <= last_pos[SLOT_W-1:0]))
                 && (!at_from || (SLOT_W'(i) >= from_pos[SLOT_W-1:0]));
    end
    for (int i = 0; i < BLOCK_IDS - 1; i++) begin
      s1_rising[i] <= (keys[i] < keys[i+1]);
    end
  end

  // Pair keys, registered before their compare. The second probe of a pair
  // lies beyond the position's block, so slot 0 of its line and of its block
  // are positions of the list. Packed probes are distinct lines.
  logic             same_line;
  logic [KEY_W-1:0] before_block;
  logic             s1_pair;
  logic             s1_same_line;
  logic [KEY_W-1:0] s1_line_first;
  logic [KEY_W-1:0] s1_line_before;
  logic [KEY_W-1:0] s1_block_before;

  always_comb begin
    same_line    = 1'b0;
    before_block = '0;
    if (BLOCKS_LINE > 1) begin
      same_line    = !is_packed && (block[BLK_W-1:SUB_W] == pair_block[BLK_W-1:SUB_W]);
      before_block = line[KEY_W*((int'(block[SUB_W-1:0])*BLOCK_IDS+LINE_IDS-1)&(LINE_IDS-1))+:KEY_W];
    end
  end

  always_ff @(posedge clk) begin
    s1_pair         <= pair;
    s1_same_line    <= same_line;
    s1_line_first   <= is_packed ? dec.line_first : line[KEY_W-1:0];
    s1_line_before  <= is_packed ? pair_line_last : pair_line[LINE_W-1-:KEY_W];
    s1_block_before <= before_block;
  end

  // A packed block rises by construction and an overflow shows as bad_key,
  // so a packed line is judged by its decode faults and its first key alone.
  always_ff @(posedge clk) begin
    s1_packed        <= is_packed;
    s1_packed_fault  <= dec.bad_header || dec.bad_key || dec.bad_order;
    s1_packed_behind <= line_after && last_valid && (dec.line_first <= last_key);
  end

  // ==========================================================================
  // Stage 2: order inside the block and against the last key
  // ==========================================================================
  logic s2_valid;
  logic s2_inside_ok;
  logic s2_after_ok;
  logic s2_packed_ok;
  logic s2_pair_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_inside_ok <= s1_packed || &(~(s1_live[BLOCK_IDS-2:0] & s1_live[BLOCK_IDS-1:1]) | s1_rising);
    s2_after_ok  <= s1_packed || !s1_last_valid || (s1_keys[s1_first] > s1_last_key);
    s2_packed_ok <= !s1_packed || !(s1_packed_fault || s1_packed_behind);
    s2_pair_ok   <= !s1_pair || (s1_same_line ? (s1_keys[0] > s1_block_before)
                                              : (s1_line_first > s1_line_before));
  end

  // ==========================================================================
  // Stage 3: verdict
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      bad       <= 1'b0;
    end else begin
      out_valid <= s2_valid;
      bad       <= s2_valid && !(s2_inside_ok && s2_after_ok && s2_packed_ok && s2_pair_ok);
    end
  end

endmodule
