// ============================================================================
// tb_seek.sv : Galloping seek and block compare testbench
// ============================================================================

module tb_seek;
  import tg_pkg::*;
  import tg_lane_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LATENCY = 3;
  localparam int RING = 8;
  localparam int POOL = 8;
  localparam int MAX_STEPS = 120;
  localparam int MAX_ERRORS = 20;
  localparam int DECADES = 7;
  localparam int BUBBLE_PCT = 4;
  localparam longint WATCHDOG = 3_000_000;
  localparam longint POS_SPACE = 64'sd1 << POS_W;
  localparam longint KEY_SPACE = 64'sd1 << KEY_W;
  localparam longint KEY_MAX = KEY_SPACE - 1;
  localparam longint TARGET_MAX = (64'sd1 << BOUND_W) - 1;
  localparam longint BIG_LIST = 64'sd1 << 21;
  localparam longint SWEEP_GAP_MAX = 64'sd1 << 20;
  localparam longint LAST_BLOCK = (POS_SPACE - 2) >> SLOT_W;

  typedef enum int {
    START_CHECK,
    START_GALLOP,
    START_JUMP,
    START_BINARY
  } start_e;

  typedef enum int {
    SEARCH_IDLE,
    SEARCH_READY,
    SEARCH_BUSY
  } search_state_e;

  // Keys are a function of the position, so a list of 2^21 IDs needs no
  // array. Positions outside [first, end_pos) hold foreign keys, some of them
  // equal to the lure value to catch invalid slots that take part.
  typedef struct {
    longint          first;
    longint          from_pos;
    longint          end_pos;
    longint          base;
    longint          stride;
    longint unsigned seed;
    bit              top_last;
    logic [31:0]     lure;
  } list_t;

  typedef struct {
    search_state_e state;
    int            id;
    list_t         list;
    longint        target;
    start_e        start;
    bit            sweep;
    longint        expect_pos;
    seek_in_t      op;
    int            steps;
    int            reads;
  } search_t;

  typedef struct {
    longint gap;
    int     slot;
    start_e start;
  } sweep_t;

  typedef struct {
    bit        valid;
    int        slot;
    seek_in_t  op;
    seek_out_t expected;
  } seek_record_t;

  typedef struct {
    bit         valid;
    isect_in_t  op;
    isect_out_t expected;
  } isect_record_t;

  // ==========================================================================
  // Clock, reset and the units
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;

  logic                    seek_in_valid;
  seek_in_t                seek_in;
  logic       [LINE_W-1:0] seek_line_a;
  logic       [LINE_W-1:0] seek_line_b;
  logic                    seek_out_valid;
  seek_out_t               seek_out;

  logic                    isect_in_valid;
  isect_in_t               isect_in;
  logic       [LINE_W-1:0] isect_line;
  logic                    isect_out_valid;
  isect_out_t              isect_out;

  logic       [ POS_W-1:0] from_pipe       [LATENCY];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tg_seek u_seek (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seek_in_valid),
      .in       (seek_in),
      .line_a   (seek_line_a),
      .line_b   (seek_line_b),
      .dec_a    ('0),
      .dec_b    ('0),
      .out_valid(seek_out_valid),
      .out      (seek_out)
  );

  tg_isect u_isect (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (isect_in_valid),
      .in       (isect_in),
      .line     (isect_line),
      .dec      ('0),
      .out_valid(isect_out_valid),
      .out      (isect_out)
  );

  // The checker wants the iterator position of the result in the output
  // cycle, which the testbench delays alongside the unit.
  always_ff @(posedge clk) begin
    from_pipe[0] <= seek_in.from_pos;
    for (int i = 1; i < LATENCY; i++) begin
      from_pipe[i] <= from_pipe[i-1];
    end
  end

  tg_seek_chk u_seek_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_valid   (seek_out_valid),
      .out         (seek_out),
      .out_from_pos(from_pipe[LATENCY-1])
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  int            errors;
  longint        cycle;
  search_t       search             [   POOL];
  sweep_t        sweep_queue        [      $];
  int            random_left;
  int            searches_started;
  int            searches_done;
  int            found_count;
  int            end_count;
  int            start_count        [      4];
  int            phase_count        [      3];
  longint        seek_ops;
  longint        isect_ops;
  longint        isect_matches;
  longint        isect_list_ends;
  longint        cancelled_ops;
  int            resets_done;
  longint        reset_cycle        [      2];
  int            reset_left;
  int            max_steps_seen;
  bit            stop_issue;
  int            top_pct;
  int            seek_after_reset;
  int            isect_after_reset;
  int            keys_a_other;
  int            sweep_per_octave;

  seek_record_t  seek_ring          [   RING];
  isect_record_t isect_ring         [   RING];
  bit            reset_ring         [   RING];
  seek_record_t  seek_pending;
  isect_record_t isect_pending;

  int            decade_searches    [DECADES];
  int            decade_worst_gallop[DECADES];
  longint        decade_gap_gallop  [DECADES];
  int            decade_worst_check [DECADES];
  longint        decade_gap_check   [DECADES];
  int            decade_least_slack [DECADES];

  // ==========================================================================
  // Errors
  // ==========================================================================
  function automatic void fail(string message);
    $error("%s", message);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  // ==========================================================================
  // Random numbers and keys
  // ==========================================================================
  function automatic longint unsigned random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint pick(longint low, longint high);
    longint unsigned range;
    if (high <= low) return low;
    range = longint'(high - low) + 1;
    return low + longint'(random64() % range);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned x;
    x = value;
    x = x ^ (x >> 30);
    x = x * 64'hbf58476d1ce4e5b9;
    x = x ^ (x >> 27);
    x = x * 64'h94d049bb133111eb;
    x = x ^ (x >> 31);
    return x;
  endfunction

  function automatic longint key_at(list_t list, longint pos);
    longint unsigned hash;
    if (pos < list.first || pos >= list.end_pos) begin
      hash = mix(longint'(pos) ^ list.seed ^ 64'h5bd1e995_0000_0000);
      case (hash[3:0])
        4'd0:    return KEY_MAX;
        4'd1:    return 0;
        4'd2:    return longint'(list.lure);
        4'd3:    return longint'(list.lure) + 1 > KEY_MAX ? 0 : longint'(list.lure) + 1;
        default: return longint'(hash[63:32]);
      endcase
    end
    if (list.top_last && pos == list.end_pos - 1) return KEY_MAX;
    hash = mix(longint'(pos) ^ list.seed);
    return list.base + (pos - list.first) * list.stride +
        (list.stride > 1 ? longint'(hash % longint'(list.stride)) : 0);
  endfunction

  // First position of [from_pos, end_pos) whose key is at or above the target
  function automatic longint first_at_or_above(list_t list, longint target);
    longint low, high, middle;
    low  = list.from_pos;
    high = list.end_pos;
    while (low < high) begin
      middle = low + (high - low) / 2;
      if (key_at(list, middle) >= target) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // Spread the keys over the 32-bit space with a random stride and base
  function automatic void set_keys(ref list_t list);
    longint count, stride_max;
    count = list.end_pos - list.first;
    stride_max = KEY_SPACE / count;
    if (stride_max < 1) stride_max = 1;
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: list.stride = 1;
      3, 4, 5, 6: list.stride = pick(1, stride_max < 16 ? stride_max : 16);
      default: list.stride = pick(1, stride_max);
    endcase
    list.base = chance(20) ? 0 : pick(0, KEY_SPACE - count * list.stride);
    list.top_last = chance(25);
    list.seed = random64();
    list.lure = 32'h0;
  endfunction

  function automatic logic [LINE_W-1:0] list_line(list_t list, longint block);
    logic [LINE_W-1:0] line;
    longint start;
    start = (block >> LINE_SHIFT) * LINE_IDS;
    for (int s = 0; s < LINE_IDS; s++) begin
      line[32*s+:32] = KEY_W'(key_at(list, start + longint'(s)));
    end
    return line;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int s = 0; s < LINE_IDS; s++) begin
      line[32*s+:32] = $urandom();
    end
    return line;
  endfunction

  // ==========================================================================
  // Seek reference model
  // ==========================================================================
  // Rows of the step table, counted as cover points
  localparam int RULE_CHECK_FOUND = 0;
  localparam int RULE_CHECK_END = 1;
  localparam int RULE_CHECK_NEXT = 2;
  localparam int RULE_GALLOP_A = 3;
  localparam int RULE_GALLOP_B = 6;
  localparam int RULE_GALLOP_END_PAIR = 9;
  localparam int RULE_GALLOP_END = 10;
  localparam int RULE_GALLOP_NEXT = 11;
  localparam int RULE_BINARY_UP = 12;
  localparam int RULE_BINARY_DOWN = 14;
  localparam int RULE_BINARY_FOUND = 16;
  localparam int RULES = 17;

  localparam string RULE_NAME[RULES] = '{
      "check, found",
      "check, end",
      "check, gallop",
      "gallop probe_a, found inside",
      "gallop probe_a, found at first position",
      "gallop probe_a, binary",
      "gallop probe_b, found inside",
      "gallop probe_b, found at first position",
      "gallop probe_b, binary",
      "gallop, end after a pair",
      "gallop, end after a single probe",
      "gallop, next step",
      "binary up, found at next block",
      "binary up, next",
      "binary down, found at next block",
      "binary down, next",
      "binary, found inside"
  };

  int rule_count[RULES];

  function automatic longint power4(int step);
    return step >= 20 ? POS_SPACE : 64'sd1 << (2 * step);
  endfunction

  function automatic longint min64(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic void block_keys(input logic [LINE_W-1:0] line, input longint block,
                                     output logic [BLOCK_IDS-1:0][KEY_W-1:0] keys);
    int sub;
    sub = int'(block % longint'(BLOCKS_LINE));
    for (int i = 0; i < BLOCK_IDS; i++) begin
      keys[i] = line[32*(sub*BLOCK_IDS+i)+:32];
    end
  endfunction

  function automatic void block_masks(
      input logic [BLOCK_IDS-1:0][KEY_W-1:0] keys, input longint block, input longint lower,
      input longint end_pos, input longint target, output logic [BLOCK_IDS-1:0] valid,
      output logic [BLOCK_IDS-1:0] ge);
    longint pos;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      pos      = block * longint'(BLOCK_IDS) + longint'(i);
      valid[i] = pos >= lower && pos < end_pos;
      ge[i]    = valid[i] && longint'(keys[i]) >= target;
    end
  endfunction

  function automatic int lowest(logic [BLOCK_IDS-1:0] mask);
    for (int i = 0; i < BLOCK_IDS; i++) begin
      if (mask[i]) return i;
    end
    return -1;
  endfunction

  function automatic void set_found(ref seek_out_t out, input longint block,
                                    input logic [BLOCK_IDS-1:0][KEY_W-1:0] keys,
                                    input logic [BLOCK_IDS-1:0] valid, input int slot);
    out.result      = SEEK_FOUND;
    out.pos         = POS_W'(block * BLOCK_IDS + slot);
    out.prior_valid = slot > lowest(valid);
    out.prior_key   = out.prior_valid ? keys[slot-1] : '0;
  endfunction

  function automatic void set_binary(ref seek_out_t out, input longint low, input longint span);
    out.result       = SEEK_NEXT;
    out.next.phase   = SEEK_BINARY;
    out.next.lo      = BLK_W'(low);
    out.next.span    = BLK_W'(span);
    out.next.probe_a = BLK_W'(low + span / 2);
    out.next.pair    = 1'b0;
  endfunction

  function automatic void set_gallop(ref seek_out_t out, input longint origin, input int step,
                                     input longint last);
    out.result       = SEEK_NEXT;
    out.next.phase   = SEEK_GALLOP;
    out.next.step    = STEP_W'(step);
    out.next.origin  = BLK_W'(origin);
    out.next.probe_a = BLK_W'(min64(origin + power4(step), last));
    out.next.probe_b = BLK_W'(min64(origin + 2 * power4(step), last));
    out.next.pair    = origin + power4(step) < last;
  endfunction

  // Decide on block X above the known-low block W: found inside X, found at
  // its first position, or binary search
  function automatic int decide(ref seek_out_t out, input longint x, input longint w,
                                input logic [BLOCK_IDS-1:0][KEY_W-1:0] keys,
                                input logic [BLOCK_IDS-1:0] valid, input logic [BLOCK_IDS-1:0] ge);
    if (!ge[lowest(valid)]) begin
      set_found(out, x, keys, valid, lowest(ge));
      return 0;
    end else if (x - w == 1) begin
      set_found(out, x, keys, valid, lowest(valid));
      return 1;
    end
    set_binary(out, w, x - w);
    return 2;
  endfunction

  function automatic int narrow(ref seek_out_t out, input longint low, input longint span);
    if (span == 1) begin
      out.result      = SEEK_FOUND;
      out.pos         = POS_W'((low + 1) * BLOCK_IDS);
      out.prior_valid = 1'b0;
      return 0;
    end
    set_binary(out, low, span);
    return 1;
  endfunction

  function automatic seek_out_t model_seek(seek_in_t op, logic [LINE_W-1:0] line_a,
                                           logic [LINE_W-1:0] line_b);
    seek_out_t                            out;
    logic      [BLOCK_IDS-1:0][KEY_W-1:0] keys_b;
    logic      [BLOCK_IDS-1:0]            valid_b;
    logic      [BLOCK_IDS-1:0]            ge_b;
    longint last, probe_a, probe_b, origin, lower, span, low;
    longint end_pos, target;
    int step, rule;

    out     = '0;
    end_pos = longint'(op.end_pos);
    target  = longint'(op.target);
    last    = (end_pos - 1) >> SLOT_W;
    probe_a = longint'(op.state.probe_a);
    probe_b = longint'(op.state.probe_b);
    origin  = longint'(op.state.origin);
    step    = int'(op.state.step);
    lower   = op.state.phase == SEEK_CHECK ? longint'(op.from_pos) : probe_a * BLOCK_IDS;

    block_keys(line_a, probe_a, out.keys_a);
    block_masks(out.keys_a, probe_a, lower, end_pos, target, out.valid_a, out.ge_a);
    block_keys(line_b, probe_b, keys_b);
    block_masks(keys_b, probe_b, probe_b * BLOCK_IDS, end_pos, target, valid_b, ge_b);

    case (op.state.phase)
      SEEK_CHECK: begin
        if (|out.ge_a) begin
          set_found(out, probe_a, out.keys_a, out.valid_a, lowest(out.ge_a));
          rule = RULE_CHECK_FOUND;
        end else if (probe_a == last) begin
          out.result = SEEK_END;
          out.pos    = op.end_pos;
          rule       = RULE_CHECK_END;
        end else begin
          set_gallop(out, probe_a, 0, last);
          rule = RULE_CHECK_NEXT;
        end
      end

      SEEK_GALLOP: begin
        if (|out.ge_a) begin
          rule = RULE_GALLOP_A + decide(
              out,
              probe_a,
              step == 0 ? origin : origin + power4(
                  step
              ) / 2,
              out.keys_a,
              out.valid_a,
              out.ge_a
          );
        end else if (op.state.pair && |ge_b) begin
          rule = RULE_GALLOP_B + decide(out, probe_b, probe_a, keys_b, valid_b, ge_b);
        end else if ((op.state.pair ? probe_b : probe_a) == last) begin
          out.result = SEEK_END;
          out.pos    = op.end_pos;
          rule       = op.state.pair ? RULE_GALLOP_END_PAIR : RULE_GALLOP_END;
        end else begin
          set_gallop(out, origin, step + 1, last);
          rule = RULE_GALLOP_NEXT;
        end
      end

      default: begin
        span = longint'(op.state.span);
        low  = longint'(op.state.lo);
        if (!(|out.ge_a)) begin
          rule = RULE_BINARY_UP + narrow(out, probe_a, span - span / 2);
        end else if (out.ge_a[0]) begin
          rule = RULE_BINARY_DOWN + narrow(out, low, span / 2);
        end else begin
          set_found(out, probe_a, out.keys_a, out.valid_a, lowest(out.ge_a));
          rule = RULE_BINARY_FOUND;
        end
      end
    endcase
    rule_count[rule]++;
    return out;
  endfunction

  // ==========================================================================
  // Block compare reference model
  // ==========================================================================
  function automatic isect_out_t model_isect(isect_in_t op, logic [LINE_W-1:0] line);
    isect_out_t                            out;
    logic       [BLOCK_IDS-1:0][KEY_W-1:0] keys;
    logic       [BLOCK_IDS-1:0]            valid;
    longint block, pos;
    int last_slot;

    out   = '0;
    block = longint'(op.block);
    block_keys(line, block, keys);
    last_slot = -1;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      pos      = block * longint'(BLOCK_IDS) + longint'(i);
      valid[i] = pos >= longint'(op.from_pos) && pos < longint'(op.end_pos);
      if (valid[i]) last_slot = i;
    end
    out.list_end = ((longint'(op.end_pos) - 1) >> SLOT_W) == block;
    out.last_key = keys[last_slot];
    for (int i = 0; i < BLOCK_IDS; i++) begin
      for (int j = 0; j < BLOCK_IDS; j++) begin
        if (op.unres[i] && valid[j] && keys[j] == op.cand[i]) out.match[i] = 1'b1;
      end
      out.resolved[i] = op.unres[i] && (out.list_end || op.cand[i] <= out.last_key);
      if (op.unres[i] && !out.resolved[i] && !out.next_valid) begin
        out.next_valid = 1'b1;
        out.next_key   = op.cand[i];
      end
    end
    return out;
  endfunction

  // ==========================================================================
  // Seek searches
  // ==========================================================================
  function automatic string state_text(seek_in_t op);
    return $sformatf(
        "phase %s step %0d origin %0d lo %0d span %0d probe_a %0d probe_b %0d pair %0d",
        op.state.phase.name(),
        op.state.step,
        op.state.origin,
        op.state.lo,
        op.state.span,
        op.state.probe_a,
        op.state.probe_b,
        op.state.pair
    );
  endfunction

  function automatic string search_text(int slot);
    return $sformatf(
        "search %0d (start %s, list from %0d end %0d first %0d stride %0d, target %0h)",
        search[slot].id,
        search[slot].start.name(),
        search[slot].list.from_pos,
        search[slot].list.end_pos,
        search[slot].list.first,
        search[slot].list.stride,
        search[slot].target
    );
  endfunction

  // Fields outside the phase's rules get random values, which the unit must
  // ignore.
  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int i = 0; i < 32; i++) bits[32*i+:32] = $urandom();
    return bits;
  endfunction

  function automatic seek_in_t first_op(list_t list, longint target);
    seek_in_t op;
    op           = random_bits() [$bits(seek_in_t)-1:0];
    op.is_packed = 1'b0;
    op.target    = BOUND_W'(target);
    op.from_pos = POS_W'(list.from_pos);
    op.end_pos  = POS_W'(list.end_pos);
    return op;
  endfunction

  function automatic void start_search(int slot, list_t list, longint target, bit sweep,
                                       start_e start, int step, longint low, longint span);
    seek_in_t op;
    longint origin, last;
    origin = list.from_pos >> SLOT_W;
    last   = (list.end_pos - 1) >> SLOT_W;
    op     = first_op(list, target);
    case (start)
      START_CHECK: begin
        op.state.phase   = SEEK_CHECK;
        op.state.probe_a = BLK_W'(origin);
        op.state.pair    = 1'b0;
      end
      START_GALLOP, START_JUMP: begin
        op.state.phase   = SEEK_GALLOP;
        op.state.step    = STEP_W'(step);
        op.state.origin  = BLK_W'(origin);
        op.state.probe_a = BLK_W'(min64(origin + power4(step), last));
        op.state.probe_b = BLK_W'(min64(origin + 2 * power4(step), last));
        op.state.pair    = origin + power4(step) < last;
      end
      default: begin
        op.state.phase   = SEEK_BINARY;
        op.state.lo      = BLK_W'(low);
        op.state.span    = BLK_W'(span);
        op.state.probe_a = BLK_W'(low + span / 2);
        op.state.pair    = 1'b0;
      end
    endcase
    search[slot].state      = SEARCH_READY;
    search[slot].id         = searches_started;
    search[slot].list       = list;
    search[slot].target     = target;
    search[slot].start      = start;
    search[slot].sweep      = sweep;
    search[slot].expect_pos = first_at_or_above(list, target);
    search[slot].op         = op;
    search[slot].steps      = 0;
    search[slot].reads      = 0;
    searches_started++;
    start_count[int'(start)]++;
  endfunction

  function automatic longint random_from(longint length);
    if (chance(top_pct)) return POS_SPACE - 1 - length - pick(0, 40);
    case ($urandom_range(
        9, 0
    ))
      0, 1:    return pick(0, 40);
      2, 3:    return pick(0, 64'sd1 << 20) * longint'(LINE_IDS) + pick(0, longint'(LINE_IDS) - 1);
      default: return pick(0, (64'sd1 << 36) - 1);
    endcase
  endfunction

  function automatic void finish_list(ref list_t list);
    list.first = chance(30) ? list.from_pos : list.from_pos - pick(0, 40);
    if (list.first < 0) list.first = 0;
    set_keys(list);
  endfunction

  // A target in (key(p-1), key(p)], so that p is the first position at or
  // above it
  function automatic longint target_for(list_t list, longint pos, bit between);
    longint key, prior;
    key = key_at(list, pos);
    if (!between || pos <= list.from_pos) return key;
    prior = key_at(list, pos - 1);
    return pick(prior + 1, key);
  endfunction

  function automatic void new_sweep_search(int slot, sweep_t spec);
    list_t list;
    longint extra, found;
    case ($urandom_range(
        3, 0
    ))
      0:       extra = 0;
      1:       extra = pick(1, 40);
      default: extra = pick(1, spec.gap + 16);
    endcase
    list.from_pos = chance(top_pct) ? POS_SPACE - 1 - spec.gap - extra - pick(1, 8) * LINE_IDS :
        pick(0, 64'sd1 << 30) * LINE_IDS;
    list.from_pos = (list.from_pos & ~(longint'(LINE_IDS) - 1)) + longint'(spec.slot);
    list.end_pos = list.from_pos + spec.gap + 1 + extra;
    finish_list(list);
    found     = list.from_pos + spec.gap;
    list.lure = KEY_W'(target_for(list, found, 1'b0));
    start_search(slot, list, target_for(list, found, chance(50)), 1'b1, spec.start, 0, 0, 0);
  endfunction

  function automatic void new_random_search(int slot);
    list_t list;
    longint length, target, found, origin, last, place, low, span, span_low;
    int step_max, choice;
    start_e start;

    low  = 0;
    span = 0;
    case ($urandom_range(
        19, 0
    ))
      0, 1, 2, 3, 4: length = pick(1, 4);
      5, 6, 7, 8, 9, 10: length = pick(1, 40);
      11, 12, 13, 14, 15, 16, 17: length = pick(1, 600);
      18: length = pick(1, 20000);
      default: length = pick(1, BIG_LIST);
    endcase
    list.from_pos = random_from(length);
    list.end_pos  = list.from_pos + length;
    finish_list(list);

    case ($urandom_range(
        9, 0
    ))
      0: target = key_at(list, list.from_pos) == 0 ? 0 : pick(0, key_at(list, list.from_pos) - 1);
      1, 2: target = key_at(list, pick(list.from_pos, list.end_pos - 1));
      3, 4: target = target_for(list, pick(list.from_pos, list.end_pos - 1), 1'b1);
      5: target = pick(key_at(list, list.end_pos - 1) + 1, key_at(list, list.end_pos - 1) + 3);
      6: target = chance(50) ? KEY_SPACE : pick(KEY_SPACE, TARGET_MAX);
      7: target = 0;
      default:
      target = target_for(
          list,
          pick(
              list.from_pos, min64(list.end_pos - 1, list.from_pos + 3 * BLOCK_IDS)
          ),
          chance(
              50)
      );
    endcase
    list.lure = KEY_W'(target > KEY_MAX ? KEY_MAX : target);

    // Starts that the rules of each phase allow
    found = first_at_or_above(list, target);
    origin = list.from_pos >> SLOT_W;
    last = (list.end_pos - 1) >> SLOT_W;
    place = found == list.end_pos ? last + 1 : found >> SLOT_W;
    step_max = 0;
    while (step_max < 12 && origin + power4(
        step_max + 1
    ) / 2 < last && origin + power4(
        step_max + 1
    ) / 2 < place) begin
      step_max++;
    end

    start  = START_CHECK;
    choice = $urandom_range(3, 0);
    if (choice == 1 && origin < last && place > origin) start = START_GALLOP;
    if (choice == 2 && step_max > 0) start = START_JUMP;
    if (choice == 3 && found < list.end_pos && place > origin) begin
      low = pick(origin, place - 1);
      span_low = (found + longint'(BLOCK_IDS) - 1) / longint'(BLOCK_IDS) - low;
      if (span_low < 2) span_low = 2;
      if (span_low <= last - low) begin
        span  = pick(span_low, last - low);
        start = START_BINARY;
      end
    end
    start_search(slot, list, target, 1'b0, start, start == START_JUMP ? $urandom_range(step_max, 1
                 ) : 0, low, span);
  endfunction

  function automatic void refill(int slot);
    int index;
    search[slot].state = SEARCH_IDLE;
    if (sweep_queue.size() > 0 && (random_left == 0 || chance(60))) begin
      index = $urandom_range(sweep_queue.size() - 1, 0);
      new_sweep_search(slot, sweep_queue[index]);
      sweep_queue.delete(index);
    end else if (random_left > 0) begin
      random_left--;
      new_random_search(slot);
    end
  endfunction

  function automatic int read_bound(longint gap);
    int k;
    k = 0;
    while ((longint'(16) << k) < gap) k++;
    return 2 * k + 2;
  endfunction

  function automatic int decade_of(longint gap);
    int d;
    longint top;
    d   = 0;
    top = 10;
    while (gap >= top && d < DECADES - 1) begin
      d++;
      top = top * 10;
    end
    return d;
  endfunction

  // Whole search done: final position, iterator order and line reads
  function automatic void close_search(int slot, seek_out_t result);
    longint gap, pos;
    int bound, d;
    bit counted;

    searches_done++;
    if (search[slot].steps > max_steps_seen) max_steps_seen = search[slot].steps;
    pos = longint'(result.pos);
    if (result.result == SEEK_END) begin
      end_count++;
      if (search[slot].expect_pos != search[slot].list.end_pos) begin
        fail($sformatf(
             "%s ended, first position at or above the target is %0d",
             search_text(
                 slot
             ),
             search[slot].expect_pos
             ));
      end
      return;
    end
    found_count++;
    if (pos != search[slot].expect_pos) begin
      fail($sformatf(
           "%s found %0d, expected %s %0d",
           search_text(
               slot
           ),
           pos,
           search[slot].expect_pos == search[slot].list.end_pos ? "end at" : "position",
           search[slot].expect_pos
           ));
    end
    if (pos < search[slot].list.from_pos) begin
      fail($sformatf("%s found %0d, below its iterator", search_text(slot), pos));
    end

    counted = search[slot].start == START_CHECK || search[slot].start == START_GALLOP;
    if (!counted) return;
    gap   = pos - search[slot].list.from_pos;
    bound = read_bound(gap) + (search[slot].start == START_CHECK ? 1 : 0);
    d     = decade_of(gap);
    decade_searches[d]++;
    if (search[slot].start == START_GALLOP && search[slot].reads > decade_worst_gallop[d]) begin
      decade_worst_gallop[d] = search[slot].reads;
      decade_gap_gallop[d]   = gap;
    end
    if (search[slot].start == START_CHECK && search[slot].reads > decade_worst_check[d]) begin
      decade_worst_check[d] = search[slot].reads;
      decade_gap_check[d]   = gap;
    end
    if (bound - search[slot].reads < decade_least_slack[d]) begin
      decade_least_slack[d] = bound - search[slot].reads;
    end
    if (BLOCK_IDS == 16 && search[slot].reads > bound) begin
      fail($sformatf(
           "%s gap %0d took %0d line reads, bound %0d",
           search_text(
               slot
           ),
           gap,
           search[slot].reads,
           bound
           ));
    end
  endfunction

  // ==========================================================================
  // Seek result check
  // ==========================================================================
  function automatic void check_seek(seek_record_t record);
    seek_out_t expected, seen;
    string where;
    expected = record.expected;
    seen = seek_out;
    where = $sformatf(
        "%s step %0d, %s:",
        search_text(
            record.slot
        ),
        search[record.slot].steps,
        state_text(
            record.op
        )
    );

    if (seen.result !== expected.result) begin
      fail($sformatf("%s result %s, expected %s", where, seen.result.name(), expected.result.name()
           ));
    end else begin
      case (expected.result)
        SEEK_FOUND: begin
          if (seen.pos !== expected.pos) begin
            fail($sformatf("%s found %0d, expected %0d", where, seen.pos, expected.pos));
          end
          if (seen.prior_valid !== expected.prior_valid) begin
            fail($sformatf(
                 "%s prior_valid %0b, expected %0b", where, seen.prior_valid, expected.prior_valid
                 ));
          end else if (expected.prior_valid && seen.prior_key !== expected.prior_key) begin
            fail($sformatf(
                 "%s prior_key %0h, expected %0h", where, seen.prior_key, expected.prior_key));
          end
          if (seen.pos < record.op.from_pos) begin
            fail($sformatf("%s found %0d below from_pos", where, seen.pos));
          end
        end
        SEEK_END: begin
          if (seen.pos !== expected.pos) begin
            fail($sformatf("%s end pos %0d, expected %0d", where, seen.pos, expected.pos));
          end
          if (seen.prior_valid !== 1'b0) fail($sformatf("%s prior_valid set at end", where));
        end
        default: begin
          if (seen.prior_valid !== 1'b0) fail($sformatf("%s prior_valid set on next", where));
          if (seen.next.phase !== expected.next.phase ||
              seen.next.probe_a !== expected.next.probe_a ||
              seen.next.pair !== expected.next.pair ||
              (expected.next.phase == SEEK_GALLOP &&
               (seen.next.step !== expected.next.step ||
                seen.next.origin !== expected.next.origin ||
                seen.next.probe_b !== expected.next.probe_b)) ||
              (expected.next.phase == SEEK_BINARY &&
               (seen.next.lo !== expected.next.lo || seen.next.span !== expected.next.span))) begin
            fail($sformatf(
                 "%s next %s, expected next %s",
                 where,
                 state_text(
                     '{state: seen.next, default: '0}
                 ),
                 state_text(
                     '{state: expected.next, default: '0}
                 )
                 ));
          end
        end
      endcase
    end

    if (seen.valid_a !== expected.valid_a) begin
      fail($sformatf("%s valid_a %b, expected %b", where, seen.valid_a, expected.valid_a));
    end
    if (seen.ge_a !== expected.ge_a) begin
      fail($sformatf("%s ge_a %b, expected %b", where, seen.ge_a, expected.ge_a));
    end
    for (int i = 0; i < BLOCK_IDS; i++) begin
      if (expected.valid_a[i] && seen.keys_a[i] !== expected.keys_a[i]) begin
        fail($sformatf(
             "%s keys_a[%0d] %0h, expected %0h", where, i, seen.keys_a[i], expected.keys_a[i]));
      end
    end

    // Keys at invalid slots are free, so they are only counted
    for (int i = 0; i < BLOCK_IDS; i++) begin
      if (!expected.valid_a[i] && seen.keys_a[i] !== expected.keys_a[i]) begin
        keys_a_other++;
        break;
      end
    end
  endfunction

  // Result of one step: check it, then carry the search on from the model
  function automatic void seek_result(seek_record_t record, bit seen_valid);
    int slot;
    slot = record.slot;
    if (seen_valid) check_seek(record);
    search[slot].steps++;
    search[slot].reads += record.op.state.pair ? 2 : 1;
    phase_count[int'(record.op.state.phase)]++;
    if (record.expected.result == SEEK_NEXT) begin
      if (search[slot].steps >= MAX_STEPS) begin
        fail($sformatf("%s still running after %0d steps", search_text(slot), MAX_STEPS));
        refill(slot);
        return;
      end
      search[slot].op.state = record.expected.next;
      search[slot].op.state.step = record.expected.next.phase == SEEK_GALLOP ?
          record.expected.next.step : STEP_W'($urandom());
      if (record.expected.next.phase == SEEK_BINARY) begin
        search[slot].op.state.origin  = BLK_W'(random64());
        search[slot].op.state.probe_b = BLK_W'(random64());
      end else begin
        search[slot].op.state.lo   = BLK_W'(random64());
        search[slot].op.state.span = BLK_W'(random64());
      end
      search[slot].state = SEARCH_READY;
    end else begin
      close_search(slot, record.expected);
      refill(slot);
    end
  endfunction

  // ==========================================================================
  // Block compare stimulus and check
  // ==========================================================================
  function automatic void sorted_keys(int count, output longint keys[BLOCK_IDS]);
    longint step_max, total, base;
    case ($urandom_range(
        3, 0
    ))
      0, 1:    step_max = 3;
      2:       step_max = 64'sd1 << 20;
      default: step_max = KEY_MAX / longint'(BLOCK_IDS);
    endcase
    keys[0] = 0;
    for (int i = 1; i < count; i++) keys[i] = keys[i-1] + pick(1, step_max);
    total = keys[count-1];
    case ($urandom_range(
        3, 0
    ))
      0:       base = 0;
      1:       base = KEY_MAX - total;
      default: base = pick(0, KEY_MAX - total);
    endcase
    for (int i = 0; i < count; i++) keys[i] = keys[i] + base;
  endfunction

  function automatic void make_isect(output isect_in_t op, output logic [LINE_W-1:0] line);
    longint block, start, keys[BLOCK_IDS], low_key, high_key, value;
    int first_slot, last_slot, end_mode, sub, count, k;
    logic [31:0] cand[$];

    case ($urandom_range(
        9, 0
    ))
      0:       block = 0;
      1:       block = LAST_BLOCK - pick(0, 3);
      2, 3:    block = pick(0, 64);
      default: block = pick(0, LAST_BLOCK);
    endcase
    start      = block * BLOCK_IDS;
    // Window: from_pos below or inside the block, end_pos inside, at the
    // block end, or beyond it
    first_slot = chance(40) ? 0 : $urandom_range(BLOCK_IDS - 1, 0);
    end_mode   = $urandom_range(9, 0);
    last_slot  = end_mode < 6 ? BLOCK_IDS - 1 : $urandom_range(BLOCK_IDS - 1, first_slot);

    // end_pos has POS_W bits, so the last valid position is at most 2^40 - 2
    if (start + longint'(last_slot) + 1 > POS_SPACE - 1) last_slot = int'(POS_SPACE - 2 - start);
    if (first_slot > last_slot) first_slot = last_slot;
    op          = '0;
    op.is_packed = 1'b0;
    op.block    = BLK_W'(block);
    op.from_pos = POS_W'(start + first_slot);
    op.end_pos  = POS_W'(start + longint'(last_slot) + 1);
    if (first_slot == 0 && chance(50)) begin
      value = start - pick(1, 100);
      op.from_pos = POS_W'(value < 0 ? 0 : value);
    end
    if (end_mode < 5 && last_slot == BLOCK_IDS - 1) begin
      value = start + longint'(BLOCK_IDS) + pick(0, 100);
      op.end_pos = POS_W'(value > POS_SPACE - 1 ? POS_SPACE - 1 : value);
    end

    // List keys at the valid slots
    count = last_slot - first_slot + 1;
    sorted_keys(count, keys);
    low_key  = keys[0];
    high_key = keys[count-1];

    // Candidates near the list keys, at the edges, or anywhere
    for (int i = 0; i < BLOCK_IDS; i++) begin
      k = $urandom_range(count - 1, 0);
      case ($urandom_range(
          9, 0
      ))
        0, 1, 2, 3: value = keys[k];
        4: value = keys[k] == KEY_MAX ? keys[k] - 1 : keys[k] + 1;
        5: value = keys[k] == 0 ? 0 : keys[k] - 1;
        6: value = chance(50) ? 0 : KEY_MAX;
        7, 8:
        value =
            pick(low_key < 8 ? 0 : low_key - 8, high_key > KEY_MAX - 8 ? KEY_MAX : high_key + 8);
        default: value = longint'($urandom());
      endcase
      cand.push_back(KEY_W'(value));
    end
    if (!chance(10)) cand.sort();
    for (int i = 0; i < BLOCK_IDS; i++) op.cand[i] = cand[i];
    case ($urandom_range(
        9, 0
    ))
      0, 1:    op.unres = '1;
      2:       op.unres = '0;
      default: op.unres = BLOCK_IDS'($urandom());
    endcase

    // Foreign keys elsewhere in the line, often equal to a candidate
    sub = int'(block % longint'(BLOCKS_LINE));
    for (int s = 0; s < LINE_IDS; s++) begin
      case ($urandom_range(
          3, 0
      ))
        0, 1:    line[32*s+:32] = cand[$urandom_range(BLOCK_IDS-1, 0)];
        2:       line[32*s+:32] = chance(50) ? 32'h0 : 32'hffff_ffff;
        default: line[32*s+:32] = $urandom();
      endcase
    end
    for (int i = first_slot; i <= last_slot; i++) begin
      line[32*(sub*BLOCK_IDS+i)+:32] = KEY_W'(keys[i-first_slot]);
    end
  endfunction

  function automatic void check_isect(isect_record_t record);
    isect_out_t expected, seen;
    string where;
    expected = record.expected;
    seen = isect_out;
    where = $sformatf(
        "isect block %0d from %0d end %0d unres %b:",
        record.op.block,
        record.op.from_pos,
        record.op.end_pos,
        record.op.unres
    );
    if (seen.match !== expected.match) begin
      fail($sformatf("%s match %b, expected %b", where, seen.match, expected.match));
    end
    if (seen.resolved !== expected.resolved) begin
      fail($sformatf("%s resolved %b, expected %b", where, seen.resolved, expected.resolved));
    end
    if (seen.next_valid !== expected.next_valid) begin
      fail($sformatf("%s next_valid %0b, expected %0b", where, seen.next_valid, expected.next_valid
           ));
    end else if (expected.next_valid && seen.next_key !== expected.next_key) begin
      fail($sformatf("%s next_key %0h, expected %0h", where, seen.next_key, expected.next_key));
    end
    if (seen.list_end !== expected.list_end) begin
      fail($sformatf("%s list_end %0b, expected %0b", where, seen.list_end, expected.list_end));
    end
    if (seen.last_key !== expected.last_key) begin
      fail($sformatf("%s last_key %0h, expected %0h", where, seen.last_key, expected.last_key));
    end
  endfunction

  // ==========================================================================
  // One clock edge
  // ==========================================================================
  function automatic seek_record_t no_seek();
    seek_record_t record;
    record.valid    = 1'b0;
    record.slot     = 0;
    record.op       = '0;
    record.expected = '0;
    return record;
  endfunction

  function automatic bit reset_at(longint edge_index);
    return edge_index < 0 ? 1'b1 : reset_ring[int'(edge_index%longint'(RING))];
  endfunction

  task automatic edge_step();
    int index, old, slot, ready[$];
    bit live, next_reset, first_after_reset;
    seek_record_t               seek_done;
    isect_record_t              isect_done;
    seek_in_t                   op;
    logic          [LINE_W-1:0] line;

    // What the units sample at this edge
    index             = int'(cycle % longint'(RING));
    reset_ring[index] = !rst_n;
    seek_ring[index]  = seek_pending;
    isect_ring[index] = isect_pending;

    // Outputs of the operations presented three edges ago
    if (cycle >= 1) begin
      old = int'((cycle - longint'(LATENCY) + longint'(RING)) % longint'(RING));
      live = !reset_at(cycle - 3) && !reset_at(cycle - 2) && !reset_at(cycle - 1);
      seek_done = cycle >= longint'(LATENCY) ? seek_ring[old] : no_seek();
      isect_done = cycle >= longint'(LATENCY) ? isect_ring[old] : '{valid: 1'b0, default: '0};
      if (seek_out_valid !== (seek_done.valid && live)) begin
        fail($sformatf(
             "cycle %0d: seek out_valid %0b, expected %0b",
             cycle,
             seek_out_valid,
             seek_done.valid && live
             ));
      end
      if (isect_out_valid !== (isect_done.valid && live)) begin
        fail($sformatf(
             "cycle %0d: isect out_valid %0b, expected %0b",
             cycle,
             isect_out_valid,
             isect_done.valid && live
             ));
      end
      if (seek_done.valid && live) begin
        seek_result(seek_done, seek_out_valid === 1'b1);
      end else if (seek_done.valid) begin
        cancelled_ops++;
        search[seek_done.slot].state = SEARCH_READY;
      end
      if (isect_done.valid && live && isect_out_valid === 1'b1) begin
        check_isect(isect_done);
      end
    end

    // Reset in mid-stream
    next_reset = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      next_reset = reset_left > 0;
    end else if (resets_done < 2 && cycle == reset_cycle[resets_done]) begin
      reset_left = $urandom_range(5, 1);
      next_reset = 1'b1;
      resets_done++;
    end
    rst_n <= !next_reset;
    first_after_reset = !rst_n && !next_reset;

    // Next seek step, from any search whose last step has come back
    seek_pending = no_seek();
    for (int i = 0; i < POOL; i++) begin
      if (search[i].state == SEARCH_READY) ready.push_back(i);
    end
    if (!next_reset && ready.size() > 0 && !chance(BUBBLE_PCT)) begin
      slot = ready[$urandom_range(ready.size() - 1, 0)];
      op   = search[slot].op;
      seek_pending.valid = 1'b1;
      seek_pending.slot  = slot;
      seek_pending.op    = op;
      seek_line_a <= list_line(search[slot].list, longint'(op.state.probe_a));
      line = op.state.pair ? list_line(search[slot].list, longint'(op.state.probe_b)) :
          random_line();
      seek_line_b <= line;
      seek_pending.expected =
          model_seek(op, list_line(search[slot].list, longint'(op.state.probe_a)), line);
      search[slot].state = SEARCH_BUSY;
      seek_ops++;
      if (first_after_reset) seek_after_reset++;
      seek_in_valid <= 1'b1;
      seek_in       <= op;
    end else begin
      seek_in_valid <= 1'b0;
      seek_in       <= first_op(search[0].list, random64());
      seek_line_a   <= random_line();
      seek_line_b   <= random_line();
    end

    // Next block compare
    isect_pending = '{valid: 1'b0, default: '0};
    if (!next_reset && !stop_issue && !chance(BUBBLE_PCT)) begin
      make_isect(isect_pending.op, line);
      isect_pending.valid = 1'b1;
      isect_pending.expected = model_isect(isect_pending.op, line);
      isect_ops++;
      if (first_after_reset) isect_after_reset++;
      if (isect_pending.expected.list_end) isect_list_ends++;
      if (|isect_pending.expected.match) isect_matches++;
      isect_in_valid <= 1'b1;
      isect_in       <= isect_pending.op;
      isect_line     <= line;
    end else begin
      isect_in_valid <= 1'b0;
      isect_in       <= random_bits() [$bits(isect_in_t)-1:0];
      isect_line     <= random_line();
    end
  endtask

  // ==========================================================================
  // Gap sweep
  // ==========================================================================
  // A gallop start needs every key of the iterator's block below the target
  function automatic void add_gap(longint gap);
    int block_left;
    for (int slot = 0; slot < LINE_IDS; slot++) begin
      block_left = BLOCK_IDS - slot % BLOCK_IDS;
      sweep_queue.push_back('{gap: gap, slot: slot, start: START_CHECK});
      if (gap >= longint'(block_left)) begin
        sweep_queue.push_back('{gap: gap, slot: slot, start: START_GALLOP});
      end
    end
  endfunction

  function automatic void build_sweep();
    for (longint gap = 1; gap <= 300; gap++) add_gap(gap);
    for (int k = 9; k <= 20; k++) begin
      add_gap((64'sd1 << k) - 1);
      add_gap(64'sd1 << k);
      if (k < 20) begin
        add_gap((64'sd1 << k) + 1);
        for (int i = 0; i < sweep_per_octave; i++) begin
          add_gap(pick((64'sd1 << k) + 2, (64'sd1 << (k + 1)) - 2));
        end
      end
    end
    for (int d = 1; d < DECADES; d++) begin
      add_gap(longint'(10) ** d - 1);
      add_gap(longint'(10) ** d);
    end
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  function automatic void report();
    longint low, high;
    $display("Seek line reads per gap decade, BLOCK_IDS = %0d%s", BLOCK_IDS,
             BLOCK_IDS == 16 ? "" : " (bound reported, not checked)");
    $display(
        "  gap range            searches  gallop start (gap)     check start (gap)      least slack");
    low  = 0;
    high = 9;
    for (int d = 0; d < DECADES; d++) begin
      if (d == DECADES - 1) high = BIG_LIST;
      $display("  %8d - %8d   %8d  %4d (%8d)        %4d (%8d)        %4d", low, high,
               decade_searches[d], decade_worst_gallop[d], decade_gap_gallop[d],
               decade_worst_check[d], decade_gap_check[d], decade_least_slack[d]);
      low  = high + 1;
      high = low * 10 - 1;
    end
    $display(
        "Seek: %0d searches (%0d found, %0d ended), starts check %0d gallop %0d jump %0d binary %0d",
        searches_done, found_count, end_count, start_count[START_CHECK], start_count[START_GALLOP],
        start_count[START_JUMP], start_count[START_BINARY]);
    $display("Seek: %0d steps (check %0d, gallop %0d, binary %0d), longest search %0d steps",
             seek_ops, phase_count[SEEK_CHECK], phase_count[SEEK_GALLOP], phase_count[SEEK_BINARY],
             max_steps_seen);
    for (int r = 0; r < RULES; r++) begin
      $display("  %8d  %s", rule_count[r], RULE_NAME[r]);
      if (rule_count[r] == 0) fail($sformatf("step rule '%s' never exercised", RULE_NAME[r]));
    end
    $display("Block compare: %0d operations, %0d with a match, %0d at list end", isect_ops,
             isect_matches, isect_list_ends);
    $display("%0d cycles, seek issue rate %0d%%, %0d resets, %0d operations cancelled by reset",
             cycle, seek_ops * 100 / cycle, resets_done, cancelled_ops);
    $display("Steps whose keys_a differ from the line at an invalid slot: %0d", keys_a_other);
    $display("Operations in the first cycle after a reset: %0d seek, %0d block compare",
             seek_after_reset, isect_after_reset);
    if (seek_after_reset == 0 || isect_after_reset == 0) begin
      fail("no operation was presented in the first cycle after a reset");
    end
  endfunction

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  int random_searches;

  initial begin
    if (!$value$plusargs("SEARCHES=%d", random_searches)) random_searches = 3000;
    if (!$value$plusargs("TOP_PCT=%d", top_pct)) top_pct = 0;
    if (!$value$plusargs("OCTAVE=%d", sweep_per_octave)) sweep_per_octave = 6;
    errors = 0;
    cycle = 0;
    random_left = random_searches;
    for (int d = 0; d < DECADES; d++) decade_least_slack[d] = 1000;
    build_sweep();
    reset_cycle[0] = pick(2000, 4000);
    reset_cycle[1] = pick(15000, 20000);
    for (int i = 0; i < POOL; i++) refill(i);

    rst_n          = 1'b0;
    seek_in_valid  = 1'b0;
    isect_in_valid = 1'b0;
    seek_in        = '0;
    isect_in       = '0;
    seek_line_a    = '0;
    seek_line_b    = '0;
    isect_line     = '0;
    seek_pending   = no_seek();
    isect_pending  = '{valid: 1'b0, default: '0};
    reset_left     = 5;

    forever begin
      @(posedge clk);
      edge_step();
      cycle++;
      if (searches_done > 0 && searches_done == searches_started && sweep_queue.size() == 0 &&
          random_left == 0) begin
        break;
      end
      if (cycle > WATCHDOG) begin
        $fatal(1, "watchdog: %0d cycles, %0d of %0d searches done", cycle, searches_done,
               searches_started);
      end
    end

    // Drain the block compares in flight
    stop_issue = 1'b1;
    repeat (LATENCY + 1) begin
      @(posedge clk);
      edge_step();
      cycle++;
    end

    report();
    if (resets_done != 2) fail($sformatf("only %0d of 2 resets ran", resets_done));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
