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

  // The step is zero or a power of two and the mask holds the bits below
  // it, so the sum flips the bits from the step up to the first zero of the
  // key above it. Each carry is a prefix AND in log2(BOUND_W) levels,
  // because an adder built as a ripple chain misses the clock.
  function automatic logic [BOUND_W-1:0] prefix_and(input logic [BOUND_W-1:0] value);
    logic [BOUND_W-1:0] result;
    result = value;
    for (int span = 1; span < BOUND_W; span = span * 2) begin
      for (int b = BOUND_W - 1; b >= span; b--) begin
        result[b] = result[b] & result[b-span];
      end
    end
    return result;
  endfunction

  function automatic logic [BOUND_W-1:0] prefix_or(input logic [BOUND_W-1:0] value);
    logic [BOUND_W-1:0] result;
    result = value;
    for (int span = 1; span < BOUND_W; span = span * 2) begin
      for (int b = BOUND_W - 1; b >= span; b--) begin
        result[b] = result[b] | result[b-span];
      end
    end
    return result;
  endfunction

  logic [BOUND_W-1:0] ones_below;
  logic [BOUND_W-1:0] carry;

  // Both chunk-end updates take this one sum of flops, so the add has no
  // select in front of it.
  assign ones_below = prefix_and({next[BOUND_W-2:0] | mask[BOUND_W-2:0], 1'b1});
  assign carry      = prefix_or(step) & ones_below;
  assign after      = next ^ carry;
  assign last       = (left == LEFT_W'(1));
  assign state      = cur_state;
  assign run        = (cur_state == CUR_RUN);

  // The range size is formed in halves split at bit 17 over two cycles,
  // because a ripple over all 33 bits misses the clock.
  localparam int LOW_W = 17;
  localparam int HIGH_W = BOUND_W - LOW_W;

  logic [HIGH_W:0] high_diff;

  assign high_diff = {1'b0, root_hi[BOUND_W-1:LOW_W]} - {1'b0, root_lo[BOUND_W-1:LOW_W]}
                   - (HIGH_W + 1)'(borrow);

  cursor_state_e               cur_state_next;
  logic          [BOUND_W-1:0] lo_next;
  logic          [BOUND_W-1:0] next_value;
  logic          [BOUND_W-1:0] size_next;
  logic                        borrow_next;
  logic          [  LOG_W-1:0] log2_next;
  logic          [BOUND_W-1:0] step_next;
  logic          [BOUND_W-1:0] mask_next;
  logic                        round_next;
  logic          [ LEFT_W-1:0] left_next;
  logic          [CHUNK_W-1:0] chunk_next;

  always_comb begin
    cur_state_next = cur_state;
    lo_next        = lo;
    next_value     = next;
    size_next      = size;
    borrow_next    = borrow;
    log2_next      = log2;
    step_next      = step;
    mask_next      = mask;
    round_next     = round;
    left_next      = left;
    chunk_next     = chunk;

    if (start) begin
      cur_state_next = CUR_DIFF;
      lo_next = root_lo;
      chunk_next = '0;
      left_next = '0;
      {borrow_next, size_next[LOW_W-1:0]} = {1'b0, root_hi[LOW_W-1:0]} - {1'b0, root_lo[LOW_W-1:0]};
    end else if (!active) begin
      cur_state_next = CUR_IDLE;
      left_next      = '0;
    end else begin
      unique case (cur_state)
        // Upper half of the range size, and zero for an empty range
        CUR_DIFF: begin
          cur_state_next = CUR_SIZE;
          if (high_diff[HIGH_W]) begin
            size_next = '0;
          end else begin
            size_next[BOUND_W-1:LOW_W] = high_diff[HIGH_W-1:0];
          end
        end

        CUR_SIZE: begin
          cur_state_next = CUR_LOG;
          if (leading_one(size) > LOG_W'(CHUNK_SHIFT)) begin
            log2_next = leading_one(size) - LOG_W'(CHUNK_SHIFT);
          end else begin
            log2_next = '0;
          end
        end

        CUR_LOG: begin
          cur_state_next = CUR_STEP;
          step_next      = BOUND_W'(1) << log2;
          mask_next      = ~({BOUND_W{1'b1}} << log2);
          next_value     = lo;
        end

        // Round the chunk count up, and place the end of the first chunk
        CUR_STEP: begin
          cur_state_next = CUR_CEIL;
          left_next      = LEFT_W'(size >> log2);
          round_next     = |(size & mask);
          next_value     = after;
        end

        // A part chunk at the end counts as one more
        CUR_CEIL: begin
          cur_state_next = CUR_RUN;
          left_next      = left + LEFT_W'(round);
        end

        CUR_RUN: begin
          if (stop) begin
            left_next = '0;
          end else if (handout) begin
            lo_next    = next;
            next_value = after;
            left_next  = left - LEFT_W'(1);
            chunk_next = chunk + CHUNK_W'(1);
          end
        end

        default: ;
      endcase
    end
  end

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
    end else begin
      cur_state <= cur_state_next;
      lo        <= lo_next;
      next      <= next_value;
      size      <= size_next;
      borrow    <= borrow_next;
      log2      <= log2_next;
      step      <= step_next;
      mask      <= mask_next;
      round     <= round_next;
      left      <= left_next;
      chunk     <= chunk_next;
    end
  end

endmodule
