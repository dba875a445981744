// ============================================================================
// tb_unpack.sv : decode pipeline against a testbench decoder
// ============================================================================

`timescale 1ns / 1ps

module tb_unpack;
  import tg_pkg::*;
  import tg_lane_pkg::*;

  localparam int STAGES = 9;
  localparam longint KEY_MAX = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n;
  always #0.87 clk = ~clk;

  logic                     in_valid;
  logic        [ CTX_W-1:0] in_ctx;
  logic                     in_half;
  logic        [LINE_W-1:0] in_line;
  unpack_req_t              in_req;
  logic                     out_valid;
  logic        [ CTX_W-1:0] out_ctx;
  logic                     out_half;
  logic        [LINE_W-1:0] out_line;
  unpack_t                  out_dec;

  tg_unpack dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ctx   (in_ctx),
      .in_half  (in_half),
      .in_line  (in_line),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_ctx  (out_ctx),
      .out_half (out_half),
      .out_line (out_line),
      .out_dec  (out_dec)
  );

  // the unit checker is bound by the lane checker list

  // ==========================================================================
  // Line builder
  // ==========================================================================
  // A line is given by its header fields, taken as written, and the keys of
  // each block, from which the deltas are formed in the header's widths.
  typedef struct {
    int     blocks;
    int     count[4];
    int     width[4];
    longint first[4];
    longint delta[4][16];
  } line_spec_t;

  function automatic void put(ref logic [LINE_W-1:0] line, input int bit_offset, input int width,
                              input longint value);
    for (int i = 0; i < width; i++) if (bit_offset + i < LINE_W) line[bit_offset+i] = value[i];
  endfunction

  function automatic logic [LINE_W-1:0] build_line(line_spec_t spec, bit noise);
    logic [LINE_W-1:0] line = '0;
    int                offset = 43;
    put(line, 0, 3, spec.blocks);
    for (int j = 0; j < 4; j++) begin
      put(line, 3 + 10 * j, 4, spec.count[j] - 1);
      put(line, 7 + 10 * j, 6, spec.width[j]);
    end
    for (int j = 0; j < 4 && j < spec.blocks; j++) begin
      put(line, offset, 32, spec.first[j]);
      for (int i = 1; i < spec.count[j]; i++)
      put(line, offset + 32 + (i - 1) * spec.width[j], spec.width[j], spec.delta[j][i]);
      offset += 32 + (spec.count[j] - 1) * spec.width[j];
    end
    // bits past the blocks are ignored by the decoder
    if (noise) for (int b = offset; b < LINE_W; b++) line[b] = 1'($urandom);
    return line;
  endfunction

  // ==========================================================================
  // Testbench decoder
  // ==========================================================================
  typedef struct {
    bit                bad_header;
    bit                bad_key;
    bit                bad_order;
    int                blocks;
    longint            keys[4][16];
    int                count[4];
    longint            last[4];
    int                block;
    int                sub;
    bit                check_choice;
    logic [31:0]       line_first;
    logic [31:0]       line_last;
    logic [31:0]       prev_last;
    int                out_count;
    logic [LINE_W-1:0] image;
  } expect_t;

  function automatic longint field(logic [LINE_W-1:0] line, int bit_offset, int width);
    longint value = 0;
    for (int i = width - 1; i >= 0; i--) value = value << 1 | longint'(line[bit_offset+i]);
    return value;
  endfunction

  function automatic expect_t decode(logic [LINE_W-1:0] line, unpack_req_t req);
    expect_t e = '{default: 0};
    int width[4], start[4];
    int offset = 43;
    int low;
    e.blocks = int'(field(line, 0, 3));
    if (e.blocks == 0 || e.blocks > 4) e.bad_header = 1;
    for (int j = 0; j < 4; j++) begin
      e.count[j] = int'(field(line, 3 + 10 * j, 4)) + 1;
      width[j]   = int'(field(line, 7 + 10 * j, 6));
    end
    for (int j = 0; j < e.blocks && j < 4; j++) begin
      if (width[j] > 32) e.bad_header = 1;
      start[j] = offset;
      offset += 32 + (e.count[j] - 1) * width[j];
    end
    if (offset > 512) e.bad_header = 1;
    if (e.bad_header) return e;

    for (int j = 0; j < e.blocks; j++) begin
      e.keys[j][0] = field(line, start[j], 32);
      for (int i = 1; i < e.count[j]; i++)
      e.keys[j][i] = e.keys[j][i-1] + field(line, start[j] + 32 + (i - 1) * width[j], width[j]) + 1;
      e.last[j] = e.keys[j][e.count[j]-1];
      if (e.last[j] > KEY_MAX) e.bad_key = 1;
      if (j > 0 && e.keys[j][0] <= e.last[j-1]) e.bad_order = 1;
    end
    e.line_first = e.keys[0][0][31:0];
    e.line_last = e.last[e.blocks-1][31:0];

    // block choice
    low = req.lower_valid ? int'(req.lower_block) : 0;
    if (req.by_target) begin
      e.block = e.blocks - 1;
      for (int j = e.blocks - 1; j >= low; j--) if (e.last[j] >= longint'(req.target)) e.block = j;
      if (low > e.blocks - 1) e.block = e.blocks - 1;
    end else e.block = low;
    e.check_choice = 1;

    if (e.block >= e.blocks) begin
      e.out_count = 0;
      e.image     = '0;
      return e;
    end
    e.out_count = e.count[e.block];
    e.prev_last = e.block == 0 ? 32'h0 : e.last[e.block-1][31:0];
    e.image     = '0;
    for (int s = 0; s < e.out_count; s++) e.image[32*s+:32] = e.keys[e.block][s][31:0];

    // compare block of the block4 build
    if (BLOCK_IDS == 4) begin
      if (!req.by_target) e.sub = req.lower_valid ? int'(req.lower_sub) : 0;
      else begin
        int clo = req.lower_valid && e.block == int'(req.lower_block) ? int'(req.lower_sub) : 0;
        e.sub = -1;
        for (int c = 3; c >= clo; c--) begin
          int top = 4 * c + 3 < e.out_count ? 4 * c + 3 : e.out_count - 1;
          if (4 * c < e.out_count && e.keys[e.block][top] >= longint'(req.target)) e.sub = c;
        end
        if (e.sub < 0) e.sub = clo > (e.out_count - 1) / 4 ? clo : (e.out_count - 1) / 4;
      end
    end
    return e;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    expect_t          e;
    logic [CTX_W-1:0] ctx;
    logic             half;
    longint           due;
    string            what;
  } pending_t;

  pending_t pending         [$];
  longint   cycle = 0;
  int       errors = 0;
  int       checked = 0;
  int       reset_until = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("%s", text);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) pending.delete();
    else if (out_valid) begin
      if (pending.size() == 0)
        fail($sformatf("cycle %0d: out_valid with no line in flight", cycle));
      else compare(pending.pop_front());
    end
    if (rst_n && pending.size() > 0 && cycle > pending[0].due)
      fail($sformatf(
           "cycle %0d: %s due at cycle %0d not seen", cycle, pending[0].what, pending[0].due));
    if (!rst_n && out_valid) fail($sformatf("cycle %0d: out_valid in reset", cycle));
    if (cycle < reset_until && out_valid)
      fail($sformatf("cycle %0d: out_valid within nine cycles of reset", cycle));
  end

  function automatic void compare(pending_t p);
    expect_t e = p.e;
    string   what = p.what;
    checked++;
    if (cycle != p.due) fail($sformatf("%s: out at cycle %0d, expected %0d", what, cycle, p.due));
    if (out_ctx !== p.ctx || out_half !== p.half)
      fail($sformatf(
           "%s: context %0d half %0d, expected %0d %0d", what, out_ctx, out_half, p.ctx, p.half));
    if (out_dec.bad_header !== e.bad_header)
      fail($sformatf("%s: bad_header %0b, expected %0b", what, out_dec.bad_header, e.bad_header));
    if (e.bad_header) return;
    if (out_dec.bad_key !== e.bad_key)
      fail($sformatf("%s: bad_key %0b, expected %0b", what, out_dec.bad_key, e.bad_key));
    if (out_dec.bad_order !== e.bad_order)
      fail($sformatf("%s: bad_order %0b, expected %0b", what, out_dec.bad_order, e.bad_order));
    if (out_dec.blocks !== 3'(e.blocks))
      fail($sformatf("%s: blocks %0d, expected %0d", what, out_dec.blocks, e.blocks));
    if (out_dec.line_first !== e.line_first)
      fail($sformatf(
           "%s: line_first 0x%08x, expected 0x%08x", what, out_dec.line_first, e.line_first));
    if (out_dec.line_last !== e.line_last)
      fail($sformatf("%s: line_last 0x%08x, expected 0x%08x", what, out_dec.line_last, e.line_last
           ));
    if (!e.check_choice) return;
    if (out_dec.block !== 2'(e.block))
      fail($sformatf("%s: block %0d, expected %0d", what, out_dec.block, e.block));
    if (out_dec.sub !== 2'(e.sub))
      fail($sformatf("%s: sub %0d, expected %0d", what, out_dec.sub, e.sub));
    if (out_dec.count !== 5'(e.out_count))
      fail($sformatf("%s: count %0d, expected %0d", what, out_dec.count, e.out_count));
    if (out_dec.valid !== 16'((32'h1 << e.out_count) - 1))
      fail($sformatf("%s: valid 0x%04x, expected count %0d", what, out_dec.valid, e.out_count));
    if (e.out_count == 0) return;
    if (out_dec.last_block !== (e.block == e.blocks - 1))
      fail($sformatf(
           "%s: last_block %0b with block %0d of %0d", what, out_dec.last_block, e.block, e.blocks
           ));
    if (out_dec.prev_last !== e.prev_last)
      fail($sformatf("%s: prev_last 0x%08x, expected 0x%08x", what, out_dec.prev_last, e.prev_last
           ));
    if (out_line !== e.image)
      for (int s = 0; s < 16; s++)
      if (out_line[32*s+:32] !== e.image[32*s+:32]) begin
        fail($sformatf(
             "%s: slot %0d holds 0x%08x, expected 0x%08x",
             what,
             s,
             out_line[32*s+:32],
             e.image[32*s+:32]
             ));
        break;
      end
  endfunction

  // ==========================================================================
  // Cover points
  // ==========================================================================
  int cover_blocks, cover_width, cover_by_target, cover_choice;

  covergroup line_cg with function sample (
      int blocks, int width, bit by_target, int choice, bit bad
  );
    coverpoint blocks {bins b[] = {[0 : 7]};}
    coverpoint width {
      bins zero = {0}; bins mid = {[1 : 31]}; bins full = {32}; bins over = {[33 : 63]};
    }
    coverpoint by_target;
    coverpoint choice {bins c[] = {[0 : 3]};}
    coverpoint bad;
    target_choice: cross by_target, choice;
  endgroup

  line_cg cg = new();

  // ==========================================================================
  // Driver
  // ==========================================================================
  task automatic send(logic [LINE_W-1:0] line, unpack_req_t req, string what);
    pending_t p;
    int       gap;
    p.e    = decode(line, req);
    p.ctx  = CTX_W'($urandom);
    p.half = 1'($urandom);
    // cycle still holds the count of the edge before the one that takes the line
    p.due  = cycle + STAGES + 1;
    p.what = what;
    in_valid <= 1'b1;
    in_ctx   <= p.ctx;
    in_half  <= p.half;
    in_line  <= line;
    in_req   <= req;
    pending.push_back(p);
    cg.sample(p.e.blocks, int'(field(line, 7 + 10 * (p.e.block < 4 ? p.e.block : 0), 6)),
              req.by_target, p.e.block, p.e.bad_header | p.e.bad_key | p.e.bad_order);
    @(posedge clk);

    // Idle values are driven only before a gap. In Verilator a line was lost
    // when they and the next line's values were assigned in one time step.
    gap = $urandom_range(3) == 0 ? $urandom_range(3) : 0;
    if (gap > 0) begin
      idle();
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic idle();
    in_valid <= 1'b0;
    in_line  <= {16{32'hDEAD_BEEF}};
    in_req   <= unpack_req_t'($bits(unpack_req_t)'({$urandom, $urandom}));
  endtask

  // Requests over one line: by position at every block, and by target at
  // targets around every block's first and last keys.
  task automatic send_requests(logic [LINE_W-1:0] line, string what, int tries = 6);
    expect_t     e = decode(line, '0);
    unpack_req_t req;
    for (int t = 0; t < tries; t++) begin
      req             = '0;
      req.is_packed   = 1'b1;
      req.by_target   = t % 3 != 0;
      req.lower_valid = 1'($urandom);
      req.lower_block = 2'($urandom_range(e.blocks >= 1 && e.blocks <= 4 ? e.blocks - 1 : 3));
      req.lower_sub   = 2'($urandom);
      if (!e.bad_header && e.blocks >= 1) begin
        int j = $urandom_range(e.blocks - 1);
        int s = $urandom_range(e.count[j] - 1);
        longint pick[6] = '{
            e.keys[j][s],
            e.last[j],
            e.last[j] + 1,
            e.keys[j][0],
            0,
            64'h1_0000_0000
        };
        longint target = pick[$urandom_range(5)];
        req.target = target > 64'h1_0000_0000 ? 33'h1_0000_0000 : 33'(target);
      end else req.target = 33'($urandom);
      send(line, req, $sformatf("%s, %s", what, req.by_target ? "by target" : "by position"));
    end
  endtask

  // ==========================================================================
  // Line generators
  // ==========================================================================
  function automatic longint random_delta(int width);
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return width == 0 ? 0 : (longint'(1) << width) - 1;
      default:
      return width == 0 ? 0 : longint'({$urandom, $urandom}) & ((longint'(1) << width) - 1);
    endcase
  endfunction

  // A well formed line with the given counts and widths. Deltas are halved
  // until the last key fits 32 bits, so the widths stay as given.
  function automatic line_spec_t good_line(int blocks, int count[4], int width[4]);
    line_spec_t spec;
    longint     span;
    int         shift = 0;
    spec.blocks = blocks;
    spec.count  = count;
    spec.width  = width;
    for (int j = 0; j < 4; j++)
    for (int i = 0; i < 16; i++) spec.delta[j][i] = random_delta(width[j]);
    do begin
      span = 0;
      for (int j = 0; j < blocks; j++) begin
        if (j > 0) span += 1 + (spec.delta[j][0] >> shift) % 1000;
        for (int i = 1; i < count[j]; i++) span += 1 + (spec.delta[j][i] >> shift);
      end
      if (span > KEY_MAX) shift++;
    end while (span > KEY_MAX);
    for (int j = 0; j < 4; j++) for (int i = 1; i < 16; i++) spec.delta[j][i] >>= shift;
    spec.first[0] = longint'($urandom) % (KEY_MAX - span + 1);
    if ($urandom_range(7) == 0) spec.first[0] = KEY_MAX - span;
    for (int j = 0; j < blocks; j++) begin
      longint key = spec.first[j];
      for (int i = 1; i < count[j]; i++) key += spec.delta[j][i] + 1;
      if (j + 1 < 4) spec.first[j+1] = key + 1 + (spec.delta[j+1][0] >> shift) % 1000;
    end
    for (int j = blocks; j < 4; j++) begin
      spec.count[j] = 1;
      spec.width[j] = 0;
    end
    return spec;
  endfunction

  // Largest count of B blocks at width w that fits the line.
  function automatic int fitting_count(int blocks, int width);
    for (int n = 16; n > 1; n--) if (43 + blocks * (32 + (n - 1) * width) <= 512) return n;
    return 1;
  endfunction

  task automatic sweep_widths();
    int count[4], width[4];
    for (int blocks = 1; blocks <= 4; blocks++)
      for (int w = 0; w <= 32; w++)
        for (int round = 0; round < 3; round++) begin
          line_spec_t spec;
          for (int j = 0; j < 4; j++) begin
            count[j] = round == 0 ? fitting_count(blocks, w) :
                $urandom_range(fitting_count(blocks, w), 1);
            width[j] = w;
          end
          spec = good_line(blocks, count, width);
          send_requests(build_line(spec, 1'b0), $sformatf(
                        "B %0d, w %0d, round %0d", blocks, w, round), 4);
        end
  endtask

  task automatic random_lines(int lines);
    int count[4], width[4];
    repeat (lines) begin
      int blocks = $urandom_range(4, 1);
      int offset = 43;
      line_spec_t spec;
      for (int j = 0; j < 4; j++) begin
        width[j] = $urandom_range(32);
        count[j] = $urandom_range(16, 1);
        while (j < blocks && offset + 32 + (count[j] - 1) * width[j] > 512 - 32 * (blocks - 1 - j)) begin
          if (count[j] > 1) count[j]--;
          else width[j] = 0;
        end
        if (j < blocks) offset += 32 + (count[j] - 1) * width[j];
      end
      spec = good_line(blocks, count, width);
      send_requests(build_line(spec, $urandom_range(1)), "random line", 3);
    end
  endtask

  // Headers that must raise bad_header.
  task automatic malformed_headers();
    int count[4] = '{4, 4, 4, 4};
    int width[4] = '{3, 3, 3, 3};
    line_spec_t spec = good_line(4, count, width);
    logic [LINE_W-1:0] line;

    foreach (count[i]) count[i] = 2;
    for (int blocks = 0; blocks < 8; blocks++) begin
      if (blocks >= 1 && blocks <= 4) continue;
      spec.blocks = blocks;
      send_requests(build_line(spec, 1'b1), $sformatf("header with %0d blocks", blocks), 2);
    end

    // a width above 32 in a named block, and ignored beyond B
    for (int w = 33; w < 64; w++)
      for (int j = 0; j < 4; j++) begin
        spec = good_line(4, count, width);
        spec.width[j] = w;
        line = build_line(spec, 1'b0);
        put(line, 0, 3, j + 1);
        send_requests(line, $sformatf("width %0d in block %0d of %0d", w, j, j + 1), 1);
        if (j < 3) begin
          put(line, 0, 3, j);
          if (j > 0) send_requests(line, $sformatf("width %0d beyond B = %0d", w, j), 1);
        end
      end

    // blocks whose end lies past bit 512, among them a true end of 1024
    for (int end_bit = 505; end_bit <= 3951; end_bit += (end_bit < 1100 ? 1 : 37)) overrun(end_bit);
    overrun(1024);
    overrun(2048);
    overrun(3951);

    // 16 IDs at w = 27, one ID, and 16 IDs at w = 32 end at bit 1024
    spec        = '{default: 0};
    spec.blocks = 3;
    spec.count  = '{16, 1, 16, 1};
    spec.width  = '{27, 0, 32, 0};
    spec.first  = '{10, 5000, 6000, 0};
    send_requests(build_line(spec, 1'b0), "review case ending at bit 1024", 3);
  endtask

  // A header of B blocks whose blocks end at bit end_bit, found by search.
  task automatic overrun(int end_bit);
    int         found = 0;
    line_spec_t spec;
    for (int blocks = 1; blocks <= 4 && !found; blocks++) begin
      int rest = end_bit - 43 - 32 * blocks;
      int max_w = end_bit > 2091 ? 63 : 32;
      if (rest < 0 || rest > blocks * 15 * max_w) continue;
      spec = '{default: 0};
      spec.blocks = blocks;
      for (int j = 0; j < blocks; j++) begin
        int share = j == blocks - 1 ? rest : (rest + blocks - j - 1) / (blocks - j);
        int best_n = 1, best_w = 0;
        if (share > 15 * max_w) share = 15 * max_w;
        for (int n = 2; n <= 16; n++)
        for (int w = 0; w <= max_w; w++)
        if ((n - 1) * w <= share && (n - 1) * w > (best_n - 1) * best_w) begin
          best_n = n;
          best_w = w;
        end
        spec.count[j] = best_n;
        spec.width[j] = best_w;
        spec.first[j] = 100 * j;
        rest -= (best_n - 1) * best_w;
      end
      for (int j = blocks; j < 4; j++) spec.count[j] = 1;
      if (rest == 0) found = 1;
    end
    if (!found) return;
    send_requests(build_line(spec, 1'b1), $sformatf("blocks ending at bit %0d", end_bit), 1);
  endtask

  // A block whose last key passes 0xFFFFFFFF, in each block of lines of one
  // to four blocks.
  task automatic key_overflow();
    int count[4] = '{2, 2, 2, 2};
    int width[4] = '{32, 32, 32, 32};
    for (int blocks = 1; blocks <= 4; blocks++)
      for (int j = 0; j < blocks; j++)
        for (int round = 0; round < 3; round++) begin
          line_spec_t spec = good_line(blocks, count, width);
          longint     key;
          for (int k = 0; k < blocks; k++) begin
            spec.first[k] = 16 * k;
            spec.delta[k][1] = 3;
          end
          spec.first[j]    = KEY_MAX - $urandom_range(5);
          spec.delta[j][1] = KEY_MAX - $urandom_range(3);
          key = spec.first[j] + spec.delta[j][1] + 1;
          send_requests(build_line(spec, 1'b0), $sformatf(
                        "block %0d of %0d ends at 0x%0x", j, blocks, key), 2);
        end
    // one above, in a full block of sixteen at w = 32
    begin
      int c16[4] = '{16, 1, 1, 1};
      int w28[4] = '{28, 0, 0, 0};
      line_spec_t spec = good_line(1, c16, w28);
      spec.first[0] = KEY_MAX - 15 * (longint'(1) << 28) + 1;
      for (int i = 1; i < 16; i++) spec.delta[0][i] = (longint'(1) << 28) - 1;
      send_requests(build_line(spec, 1'b0), "sixteen keys ending at 2^32", 2);
    end
  endtask

  // A block whose first key is not above the last key of the block before.
  task automatic block_order();
    int count[4] = '{3, 3, 3, 3};
    int width[4] = '{4, 4, 4, 4};
    for (int blocks = 2; blocks <= 4; blocks++)
      for (int j = 1; j < blocks; j++)
        for (int gap = -2; gap <= 1; gap++) begin
          line_spec_t spec = good_line(blocks, count, width);
          for (int k = 0; k < blocks; k++) begin
            spec.first[k] = 1000 * (k + 1);
            for (int i = 1; i < 3; i++) spec.delta[k][i] = 9;
          end
          spec.first[j] = spec.first[j-1] + 20 + gap;
          send_requests(build_line(spec, 1'b0), $sformatf(
                        "block %0d of %0d starts %0d from the last key before", j, blocks, gap), 2);
        end
  endtask

  // The worked example lines of the line layout.
  task automatic examples();
    logic [LINE_W-1:0] line = '0;
    logic [7:0] first[14] = '{
        8'h09,
        8'h10,
        8'h00,
        8'h00,
        8'h00,
        8'h28,
        8'h00,
        8'h00,
        8'h00,
        8'hC8,
        8'hFF,
        8'hFF,
        8'hFF,
        8'h07
    };
    foreach (first[b]) line[8*b+:8] = first[b];
    send_requests(line, "example {5, 0xFFFFFFFF}", 3);
    line = '0;
    put(line, 0, 43, 64'h381E07B);
    put(line, 43, 32, 1000);
    put(line, 75, 32, 1016);
    put(line, 107, 32, 1032);
    send_requests(line, "example 1000 to 1039", 3);
  endtask

  // A reset with lines in flight: none of them may come out.
  task automatic reset_in_flight();
    int count[4] = '{16, 16, 16, 16};
    int width[4] = '{1, 1, 1, 1};
    unpack_req_t req = '0;
    line_spec_t spec = good_line(4, count, width);
    for (int i = 0; i < 5; i++) begin
      in_valid <= 1'b1;
      in_line  <= build_line(spec, 1'b0);
      in_req   <= req;
      @(posedge clk);
    end
    rst_n    <= 1'b0;
    in_valid <= 1'b1;
    repeat (3) @(posedge clk);
    in_valid <= 1'b0;
    pending.delete();
    rst_n <= 1'b1;
    reset_until = int'(cycle) + STAGES + 1;
    repeat (STAGES + 4) @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int lines = 3000;
    void'($value$plusargs("LINES=%d", lines));
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_ctx   = '0;
    in_half  = 1'b0;
    in_line  = '0;
    in_req   = '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    reset_until = int'(cycle) + STAGES + 2;
    @(posedge clk);

    examples();
    sweep_widths();
    malformed_headers();
    key_overflow();
    block_order();
    reset_in_flight();
    random_lines(lines);

    idle();
    repeat (STAGES + 4) @(posedge clk);
    if (pending.size() != 0) fail($sformatf("%0d lines never came out", pending.size()));
    $display("%0d lines checked", checked);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2_000_000;
    $error("watchdog: decode testbench still running");
    $finish;
  end

endmodule
