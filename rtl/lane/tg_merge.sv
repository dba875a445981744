// ============================================================================
// tg_merge.sv : Leaf merge of two streamed lists
// ============================================================================

module tg_merge
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [QUERIES-1:0] kill,

    // Hand-off at the write-back of a leaf entry, confirmed a cycle later
    output logic         busy,
    input  logic         offer_valid,
    input  merge_start_t offer,
    input  logic         go_valid,
    input  logic         go,

    // Streams: 0 carries the driver's list, 1 the other atom's
           tg_stream_if.lane              stream,

    // Result blocks and counts of the owning context
    output logic                          res_valid,
    output result_t                       res,
    input  logic                          res_take,
    output logic                          cnt_valid,
    output logic             [ KEY_W-1:0] cnt_inc,
    input  logic                          cnt_take,
    output logic             [ CTX_W-1:0] owner,
    output logic             [ QID_W-1:0] owner_query,

    // Return of the context
    output logic                          ret_valid,
    output merge_ret_t                    ret,
    input  logic                          ret_take,
    output logic             [1:0][POS_W-1:0] ret_pos,
    output logic                          ret_done,
    input  logic                          mret_used,
    input  logic                          owner_idle
);

  localparam int LINES_W = POS_W - 4;
  localparam int PEND_W = 16;
  localparam int OUT_CNT_W = $clog2(MERGE_OUT + 1);
  localparam int LINE_CNT_W = $clog2(LINE_IDS + 1);

  typedef enum logic [3:0] {
    M_IDLE,
    M_STAGED,
    M_PREP,
    M_OPEN0,
    M_OPEN1,
    M_RUN,
    M_DRAIN,
    M_CLOSE,
    M_RET,
    M_HOLD
  } merge_state_e;

  typedef logic [LINE_IDS-1:0][KEY_W-1:0] line_keys_t;

  typedef struct packed {
    line_keys_t           keys;
    logic [LINE_IDS-1:0]  valid;
    logic [KEY_W-1:0]     first_key;
    logic [KEY_W-1:0]     last_key;
    logic [POS_W-1:0]     pos;
    logic [LINE_ADDR_W-1:0] line;
    logic                 err;
    logic                 disorder;
  } line_t;

  function automatic logic [LINE_CNT_W-1:0] ones(input logic [LINE_IDS-1:0] mask);
    logic [LINE_CNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < LINE_IDS; i++) total += LINE_CNT_W'(mask[i]);
    return total;
  endfunction

  merge_state_e              state;
  merge_start_t              st;
  logic                      stop_done;
  mret_kind_e                stop_kind;
  status_e                   stop_code;
  logic [ADDR_W-1:0]         stop_addr;
  logic                      killed;

  // ==========================================================================
  // Stream geometry
  // ==========================================================================
  logic [1:0][LINE_ADDR_W-1:0] first_line;
  logic [1:0][LINES_W-1:0]     total;
  logic [1:0][LINES_W-1:0]     popped;
  logic [1:0][LINES_W-1:0]     left;
  logic [1:0][POS_W-1:0]       in_pos;
  logic [1:0][LINE_ADDR_W-1:0] in_line;

  always_ff @(posedge clk) begin
    if (state == M_PREP) begin
      for (int s = 0; s < 2; s++) begin
        first_line[s] <= st.base[s] + LINE_ADDR_W'(st.pos[s][POS_W-1:4]);
        total[s]      <= st.end_pos[s][POS_W-1:4] - st.pos[s][POS_W-1:4]
                       + LINES_W'(st.end_pos[s][3:0] != 4'd0);
      end
    end
  end

  // ==========================================================================
  // Line intake, a two-line queue per stream
  // ==========================================================================
  line_t [1:0] nxt;
  line_t [1:0] cur;
  logic  [1:0] nxt_valid;
  logic  [1:0] cur_valid;
  logic  [1:0] move;
  logic  [1:0] take;
  logic        running;

  assign running = (state == M_RUN);

  for (genvar s = 0; s < 2; s++) begin : g_intake
    logic                 is_first;
    logic                 is_last;
    logic [3:0]           low;
    logic [3:0]           high;
    line_keys_t           keys;
    logic [LINE_IDS-1:0]  valid;
    logic [LINE_IDS-2:0]  rising;
    line_t                in_rec;
    logic                 in_ready;
    // The queue holds two lines, which its ready flop already tells.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0]           queued;
    /* verilator lint_on UNUSEDSIGNAL */

    // Ready comes from flops only, so no compare of the merge reaches tg_mem.
    assign take[s] = stream.data_valid[s] && stream.data_ready[s];
    assign stream.data_ready[s] = running && in_ready && (popped[s] != total[s]);

    always_comb begin
      is_first = (popped[s] == '0);
      is_last  = (popped[s] == total[s] - LINES_W'(1));
      low      = is_first ? st.pos[s][3:0] : 4'd0;
      high     = is_last ? 4'(st.end_pos[s][3:0] - 4'd1) : 4'd15;
      keys     = line_keys_t'(stream.data[s]);
      for (int i = 0; i < LINE_IDS; i++) begin
        valid[i] = (4'(i) >= low) && (4'(i) <= high);
      end
      for (int i = 0; i < LINE_IDS - 1; i++) begin
        rising[i] = !(valid[i] && valid[i+1]) || (keys[i] < keys[i+1]);
      end
    end

    always_comb begin
      in_rec.keys      = keys;
      in_rec.valid     = valid;
      in_rec.first_key = keys[low];
      in_rec.last_key  = keys[high];
      in_rec.pos       = in_pos[s];
      in_rec.line      = in_line[s];
      in_rec.err       = stream.data_err[s];
      in_rec.disorder  = !(&rising);
    end

    tg_fifo #(
        .WIDTH($bits(line_t)),
        .DEPTH(2)
    ) u_intake (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (!running),
        .in_valid (take[s]),
        .in_ready (in_ready),
        .in_data  (in_rec),
        .out_valid(nxt_valid[s]),
        .out_ready(move[s]),
        .out_data (nxt[s]),
        .count    (queued)
    );

    always_ff @(posedge clk) begin
      if (take[s]) begin
        popped[s]  <= popped[s] + LINES_W'(1);
        in_pos[s]  <= {in_pos[s][POS_W-1:4] + LINES_W'(1), 4'd0};
        in_line[s] <= in_line[s] + LINE_ADDR_W'(1);
      end
      if (state == M_OPEN0) begin
        popped[s]  <= '0;
        in_pos[s]  <= st.pos[s];
        in_line[s] <= first_line[s];
      end
    end
  end

  // ==========================================================================
  // Advance: one pair of lines per cycle
  // ==========================================================================
  logic       a_le_b;
  logic       b_le_a;
  logic [1:0] adv;
  logic [1:0] at_end;
  logic [1:0] ready;
  logic       room;
  logic       step;
  logic       finish;
  logic       diverge;
  logic       bad_line;
  logic [1:0] after_bad;
  logic [OUT_CNT_W-1:0] out_count;
  logic [2:0]           in_flight;
  logic [PEND_W-1:0]    pending;

  always_comb begin
    a_le_b = (cur[0].last_key <= cur[1].last_key);
    b_le_a = (cur[1].last_key <= cur[0].last_key);
    adv    = {b_le_a, a_le_b};
    for (int s = 0; s < 2; s++) begin
      at_end[s] = (left[s] == '0);
      ready[s]  = !adv[s] || at_end[s] || nxt_valid[s];
    end
    room     = st.tuples ? ((OUT_CNT_W'(in_flight) + out_count) < OUT_CNT_W'(MERGE_OUT))
                         : !pending[PEND_W-1];
    bad_line = (nxt_valid[0] && (nxt[0].err || nxt[0].disorder))
            || (nxt_valid[1] && (nxt[1].err || nxt[1].disorder)) || (|after_bad);
    step     = running && !killed && !bad_line && (&cur_valid) && (&ready) && room;
    finish   = (adv[0] && at_end[0]) || (adv[1] && at_end[1]);
    for (int s = 0; s < 2; s++) begin
      move[s] = running && !killed && !bad_line && nxt_valid[s]
             && (!cur_valid[s] || (step && adv[s] && !finish && !(diverge && adv[0])));
    end
  end

  // A list whose remainder is more than SEEK_RATIO times the driver's goes
  // back to the seek path. The ratio is judged on the counts of the cycle
  // before, which only moves the hand-back by a line.
  always_ff @(posedge clk) begin
    diverge <= ({4'd0, left[1]} + (LINES_W + 4)'(1)) > ({left[0], 4'd0});
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (move[s]) left[s] <= left[s] - LINES_W'(1);
      if (state == M_OPEN0) left[s] <= total[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= '0;
      after_bad <= '0;
    end else if (!running) begin
      cur_valid <= '0;
      after_bad <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (move[s]) begin
          cur_valid[s] <= 1'b1;
          after_bad[s] <= cur_valid[s] && (nxt[s].first_key <= cur[s].last_key);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (move[s]) cur[s] <= nxt[s];
    end
  end

  // ==========================================================================
  // Compare, three stages
  // ==========================================================================
  logic                               c1_valid;
  line_keys_t                         c1_keys;
  logic [LINE_IDS-1:0]                c1_valid_a;
  logic [LINE_IDS-1:0][LINE_IDS-1:0]  c1_eq;
  logic [LINE_IDS-1:0]                c1_pass;
  logic                               c2_valid;
  line_keys_t                         c2_keys;
  logic [LINE_IDS-1:0]                c2_mask;
  logic                               c3_valid;
  line_keys_t                         c3_keys;
  logic [LINE_IDS-1:0]                c3_mask;
  logic [LINE_CNT_W-1:0]               c3_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
    end else begin
      c1_valid <= step;
      c2_valid <= c1_valid && !killed;
      c3_valid <= c2_valid && !killed;
    end
  end

  assign in_flight = 3'(c1_valid) + 3'(c2_valid) + 3'(c3_valid);

  always_ff @(posedge clk) begin
    c1_keys    <= cur[0].keys;
    c1_valid_a <= cur[0].valid;
    for (int i = 0; i < LINE_IDS; i++) begin
      logic ne_hit;
      for (int j = 0; j < LINE_IDS; j++) begin
        c1_eq[i][j] <= cur[1].valid[j] && (cur[0].keys[i] == cur[1].keys[j]);
      end
      ne_hit = 1'b0;
      for (int d = 0; d < LEVELS - 1; d++) begin
        ne_hit |= st.ne_mask[d] && (LEVEL_W'(d) < st.depth) && (cur[0].keys[i] == st.prefix[d]);
      end
      c1_pass[i] <= ({1'b0, cur[0].keys[i]} >= st.lb) && ({1'b0, cur[0].keys[i]} < st.ub) && !ne_hit;
    end
  end

  always_ff @(posedge clk) begin
    c2_keys <= c1_keys;
    for (int i = 0; i < LINE_IDS; i++) c2_mask[i] <= c1_valid_a[i] && c1_pass[i] && (|c1_eq[i]);
  end

  always_ff @(posedge clk) begin
    c3_keys  <= c2_keys;
    c3_mask  <= c2_mask;
    c3_count <= ones(c2_mask);
  end

  // ==========================================================================
  // Output: result blocks in tuple form, counts in count form
  // ==========================================================================
  logic                          out_push;
  logic                          out_clear;
  // A result block of the four-key build cannot hold a line, and the engine
  // is never offered work there, so only its first keys are wired.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_IDS-1:0]           out_mask;
  line_keys_t                    out_keys;
  /* verilator lint_on UNUSEDSIGNAL */
  // The queue depth bounds what is issued, so its input ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results are kept while the merge runs or drains towards a resume. An
  // error or a kill drops whatever is still in the pipe.
  logic keep_out;

  assign keep_out  = !killed && ((state == M_RUN)
                  || ((state == M_DRAIN) && (stop_kind == MRET_RESUME)));
  assign out_push  = c3_valid && st.tuples && (c3_mask != '0) && keep_out;
  assign out_clear = (state == M_IDLE) || (state == M_CLOSE) || killed;

  tg_fifo #(
      .WIDTH($bits(line_keys_t) + LINE_IDS),
      .DEPTH(MERGE_OUT)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (out_clear),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  ({c3_keys, c3_mask}),
      .out_valid(res_valid),
      .out_ready(res_take),
      .out_data ({out_keys, out_mask}),
      .count    (out_count)
  );

  always_comb begin
    res        = '0;
    res.kind   = RES_BLOCK;
    res.depth  = st.depth;
    res.prefix = st.prefix;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      res.keys[i] = out_keys[i];
      res.mask[i] = out_mask[i];
    end
  end

  logic [PEND_W-1:0] pending_add;

  assign pending_add = (c3_valid && !st.tuples && keep_out) ? PEND_W'(c3_count) : '0;
  assign cnt_valid   = (pending != '0) && !killed;
  assign cnt_inc     = KEY_W'(pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if ((state == M_IDLE) || (state == M_CLOSE) || killed) begin
      pending <= '0;
    end else begin
      pending <= (cnt_take ? '0 : pending) + pending_add;
    end
  end

  assign owner       = st.ctx;
  assign owner_query = st.query;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic drained;

  assign drained = (in_flight == '0) && (out_count == '0) && (pending == '0);
  assign busy    = (state != M_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed <= 1'b0;
    end else begin
      killed <= (state != M_IDLE) && (state != M_STAGED) && (state != M_HOLD) && kill[st.query];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= M_IDLE;
      stream.open_valid <= 1'b0;
      stream.close      <= '0;
    end else begin
      stream.close <= '0;
      unique case (state)
        M_IDLE: begin
          if (offer_valid) state <= M_STAGED;
        end

        M_STAGED: begin
          if (go_valid) state <= go ? M_PREP : M_IDLE;
        end

        M_PREP: state <= M_OPEN0;

        M_OPEN0: begin
          stream.open_valid <= 1'b1;
          if (stream.open_valid && stream.open_ready) begin
            stream.open_valid <= 1'b0;
            state             <= M_OPEN1;
          end
        end

        M_OPEN1: begin
          stream.open_valid <= 1'b1;
          if (stream.open_valid && stream.open_ready) begin
            stream.open_valid <= 1'b0;
            state             <= M_RUN;
          end
        end

        M_RUN: begin
          if (killed || bad_line) begin
            state <= M_DRAIN;
          end else if (step && (finish || (diverge && adv[0]))) begin
            stop_done <= finish;
            state     <= M_DRAIN;
          end
        end

        M_DRAIN: begin
          if (killed || (stop_kind == MRET_ERROR) || drained) begin
            stream.close <= '1;
            state        <= M_CLOSE;
          end
        end

        M_CLOSE: state <= M_RET;

        M_RET: begin
          if (ret_take) state <= (ret.kind == MRET_RESUME) ? M_HOLD : M_IDLE;
        end

        M_HOLD: begin
          if (mret_used || owner_idle) state <= M_IDLE;
        end

        default: state <= M_IDLE;
      endcase
      if ((state == M_OPEN0 || state == M_OPEN1) && killed) begin
        stream.open_valid <= 1'b0;
        stream.close      <= '1;
        state             <= M_CLOSE;
      end
    end
  end

  // Why the merge stops, a kill ahead of an error ahead of the end
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if ((state == M_RUN) && step && (finish || (diverge && adv[0]))) stop_kind <= MRET_RESUME;
      if ((state == M_RUN) && bad_line) stop_kind <= MRET_ERROR;
      if (killed && ((state == M_OPEN0) || (state == M_OPEN1) || (state == M_RUN)
                     || (state == M_DRAIN))) begin
        stop_kind <= MRET_KILLED;
      end
    end
  end

  always_comb begin
    stream.open        = '0;
    stream.open.query  = st.query;
    stream.open.stream = STREAM_W'(state == M_OPEN1);
    stream.open.line   = (state == M_OPEN1) ? first_line[1] : first_line[0];
    stream.open.lines  = POS_W'((state == M_OPEN1) ? total[1] : total[0]);
  end

  // Staged start and the positions handed back
  always_ff @(posedge clk) begin
    if ((state == M_IDLE) && offer_valid) st <= offer;
  end

  // The error is taken from the first bad line, a memory error ahead of its
  // order, and the positions from the pair that stopped the merge.
  always_ff @(posedge clk) begin
    if (running && !killed && bad_line) begin
      if (nxt_valid[0] && nxt[0].err) begin
        stop_code <= ST_MEM_ERROR;
        stop_addr <= {nxt[0].line, 6'b0};
      end else if (nxt_valid[1] && nxt[1].err) begin
        stop_code <= ST_MEM_ERROR;
        stop_addr <= {nxt[1].line, 6'b0};
      end else if (after_bad[0] || (nxt_valid[0] && nxt[0].disorder)) begin
        stop_code <= ST_LIST_ORDER;
        stop_addr <= {after_bad[0] ? cur[0].line : nxt[0].line, 6'b0};
      end else begin
        stop_code <= ST_LIST_ORDER;
        stop_addr <= {after_bad[1] ? cur[1].line : nxt[1].line, 6'b0};
      end
    end
    if (step) begin
      ret_pos[0] <= nxt[0].pos;
      ret_pos[1] <= (adv[1] && !at_end[1]) ? nxt[1].pos : cur[1].pos;
    end
  end

  assign ret_valid = (state == M_RET);
  assign ret_done  = stop_done;

  always_comb begin
    ret      = '0;
    ret.ctx  = st.ctx;
    ret.kind = stop_kind;
    ret.code = stop_code;
    ret.addr = stop_addr;
  end

endmodule
