// ============================================================================
// tg_disp_cursor.sv : Root cursor of one query slot
// ============================================================================

module tg_disp_cursor
  import tg_pkg::*;
#(
    parameter int CHUNK_SHIFT = 10,
    parameter int LEFT_W      = 12
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic                active,
    input  logic                stop,
    input  logic [BOUND_W-1:0]  root_lo,
    input  logic [BOUND_W-1:0]  root_hi,
    input  logic                handout,
    output logic [        2:0]  state,
    output logic                run,
    output logic [BOUND_W-1:0]  lo,
    output logic [BOUND_W-1:0]  next,
    output logic [ LEFT_W-1:0]  left,
    output logic [CHUNK_W-1:0]  chunk,
    output logic                last
);

  localparam int LOG_W = $clog2(BOUND_W + 1);

  typedef enum logic [2:0] {
    CUR_IDLE = 3'd0,
    CUR_SIZE = 3'd1,
    CUR_LOG  = 3'd2,
    CUR_STEP = 3'd3,
    CUR_CEIL = 3'd4,
    CUR_RUN  = 3'd5,
    CUR_DIFF = 3'd6
  } cursor_state_e;

  cursor_state_e               cur_state;
  logic          [BOUND_W-1:0] after;
  logic          [BOUND_W-1:0] size;
  logic                        borrow;
  logic          [  LOG_W-1:0] log2;
  logic          [BOUND_W-1:0] step;
  logic          [BOUND_W-1:0] mask;
  logic                        round;

  function automatic logic [LOG_W-1:0] leading_one(input logic [BOUND_W-1:0] value);
    logic [LOG_W-1:0] index;
    index = '0;
    for (int b = 0; b < BOUND_W; b++) begin
      if (value[b]) begin
        index = LOG_W'(b);
      end
    end
    return index;
  endfunction

  // A ripple over all 33 bits misses the clock, so the sums are split at
  // bit 17. The step is a power of two: either the low bits add and the
  // upper bits take the carry, or the low bits stay and the upper bits add,
  // and both upper results are formed beside the low sum.
  localparam int LOW_W = 17;
  localparam int HIGH_W = BOUND_W - LOW_W;

  function automatic logic [BOUND_W-1:0] step_add(input logic [BOUND_W-1:0] value,
                                                  input logic [BOUND_W-1:0] amount);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_add;
    logic [HIGH_W-1:0] high_inc;
    low      = {1'b0, value[LOW_W-1:0]} + {1'b0, amount[LOW_W-1:0]};
    high_add = value[BOUND_W-1:LOW_W] + amount[BOUND_W-1:LOW_W];
    high_inc = value[BOUND_W-1:LOW_W] + HIGH_W'(1);
    if (amount[BOUND_W-1:LOW_W] != '0) begin
      return {high_add, value[LOW_W-1:0]};
    end
    return {low[LOW_W] ? high_inc : value[BOUND_W-1:LOW_W], low[LOW_W-1:0]};
  endfunction

  // Both chunk-end updates take this one sum of flops, so the add has no
  // select in front of it.
  assign last  = (left == LEFT_W'(1));
  assign after = step_add(next, step);
  assign state = cur_state;
  assign run   = (cur_state == CUR_RUN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_state <= CUR_IDLE;
      lo        <= '0;
      next      <= '0;
      size      <= '0;
      borrow    <= '0;
      log2      <= '0;
      step      <= '0;
      mask      <= '0;
      round     <= '0;
      left      <= '0;
      chunk     <= '0;
    end else if (start) begin
      cur_state <= CUR_DIFF;
      lo        <= root_lo;
      chunk     <= '0;
      left      <= '0;
      {borrow, size[LOW_W-1:0]} <= {1'b0, root_hi[LOW_W-1:0]} - {1'b0, root_lo[LOW_W-1:0]};
    end else if (!active) begin
      cur_state <= CUR_IDLE;
      left      <= '0;
    end else begin
      unique case (cur_state)
        // Upper half of the range size, and zero for an empty range
        CUR_DIFF: begin
          logic [HIGH_W:0] high;
          high = {1'b0, root_hi[BOUND_W-1:LOW_W]} - {1'b0, root_lo[BOUND_W-1:LOW_W]}
               - (HIGH_W + 1)'(borrow);
          cur_state <= CUR_SIZE;
          if (high[HIGH_W]) begin
            size <= '0;
          end else begin
            size[BOUND_W-1:LOW_W] <= high[HIGH_W-1:0];
          end
        end

        CUR_SIZE: begin
          cur_state <= CUR_LOG;
          if (leading_one(size) > LOG_W'(CHUNK_SHIFT)) begin
            log2 <= leading_one(size) - LOG_W'(CHUNK_SHIFT);
          end else begin
            log2 <= '0;
          end
        end

        CUR_LOG: begin
          cur_state <= CUR_STEP;
          step      <= BOUND_W'(1) << log2;
          mask      <= ~({BOUND_W{1'b1}} << log2);
          next      <= lo;
        end

        // Round the chunk count up, and place the end of the first chunk
        CUR_STEP: begin
          cur_state <= CUR_CEIL;
          left      <= LEFT_W'(size >> log2);
          round     <= |(size & mask);
          next      <= after;
        end

        // A part chunk at the end counts as one more
        CUR_CEIL: begin
          cur_state <= CUR_RUN;
          left      <= left + LEFT_W'(round);
        end

        CUR_RUN: begin
          if (stop) begin
            left <= '0;
          end else if (handout) begin
            lo    <= next;
            next  <= after;
            left  <= left - LEFT_W'(1);
            chunk <= chunk + CHUNK_W'(1);
          end
        end

        default: ;
      endcase
    end
  end

endmodule
