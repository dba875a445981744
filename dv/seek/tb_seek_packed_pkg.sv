// ============================================================================
// tb_seek_packed_pkg.sv : Packed list encoder and line decoder
// ============================================================================

package tb_seek_packed_pkg;
  import tg_pkg::*;
  import tg_lane_pkg::*;

  // ==========================================================================
  // Line layout
  // ==========================================================================
  localparam int HEADER_BITS = 43;
  localparam int LINE_BITS = 512;
  localparam int BLOCKS_MAX = 4;
  localparam int BLOCK_KEYS = 16;
  localparam int COMPARE_KEYS = 4;
  localparam longint KEY_LIMIT = 64'sd1 << 32;

  typedef logic [LINE_BITS-1:0] line_t;

  // Key steps of a list: 1 or 2 (four blocks of 16 in every line), up to
  // 2^7, up to 2^12 with short runs up to 2^28 (lines of one to four
  // blocks), up to 2^7 with three steps above 2^29 (lines of 14 or 15 IDs),
  // and up to 2^7 ending in 0xFFFFFFFF
  typedef enum int {
    PROFILE_DENSE,
    PROFILE_NARROW,
    PROFILE_WIDE,
    PROFILE_HUGE,
    PROFILE_TOP
  } profile_e;

  localparam int PROFILES = 5;

  // Fields and keys of one line, as the decoder reads them. Keys are 64 bits
  // wide so that a sum above 0xFFFFFFFF stays visible.
  typedef struct {
    int     blocks;
    int     count[BLOCKS_MAX];
    int     width[BLOCKS_MAX];
    int     offset[BLOCKS_MAX+1];
    longint keys[BLOCKS_MAX][BLOCK_KEYS];
    longint last[BLOCKS_MAX];
    bit     bad_header;
    bit     bad_key;
    bit     bad_order;
  } fields_t;

  // Smallest width that holds every delta key[i] - key[i-1] - 1
  function automatic int delta_width(longint step_max);
    int width;
    width = 0;
    while (width < 32 && (step_max - 1) >= (64'sd1 << width)) width++;
    return width;
  endfunction

  function automatic void put_field(ref line_t line, input int bit_pos, input int width,
                                    input longint value);
    for (int i = 0; i < width; i++) line[bit_pos+i] = value[i];
  endfunction

  function automatic longint get_field(line_t line, int bit_pos, int width);
    longint value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      if (bit_pos + i < LINE_BITS) value[i] = line[bit_pos+i];
    end
    return value;
  endfunction

  // ==========================================================================
  // Decoder
  // ==========================================================================
  function automatic fields_t parse(line_t line);
    fields_t fields;
    int      bit_pos;
    longint  sum;

    fields.blocks = int'(line[2:0]);
    fields.bad_header = fields.blocks == 0 || fields.blocks > BLOCKS_MAX;
    fields.bad_key = 1'b0;
    fields.bad_order = 1'b0;
    fields.offset[0] = HEADER_BITS;
    for (int j = 0; j < BLOCKS_MAX; j++) begin
      fields.count[j] = int'(get_field(line, 3 + 10 * j, 4)) + 1;
      fields.width[j] = int'(get_field(line, 7 + 10 * j, 6));
      if (j < fields.blocks && fields.width[j] > 32) fields.bad_header = 1'b1;
      if (j >= fields.blocks) begin
        fields.count[j] = 0;
        fields.width[j] = 0;
      end
      fields.offset[j+1] = fields.offset[j] + (j < fields.blocks ?
          32 + (fields.count[j] - 1) * fields.width[j] : 0);
    end
    if (fields.offset[BLOCKS_MAX] > LINE_BITS) fields.bad_header = 1'b1;

    for (int j = 0; j < BLOCKS_MAX; j++) begin
      for (int i = 0; i < BLOCK_KEYS; i++) fields.keys[j][i] = 0;
      fields.last[j] = 0;
      if (fields.bad_header || j >= fields.blocks) continue;
      bit_pos = fields.offset[j];
      sum = get_field(line, bit_pos, 32);
      fields.keys[j][0] = sum;
      for (int i = 1; i < fields.count[j]; i++) begin
        sum = sum + get_field(line, bit_pos + 32 + (i - 1) * fields.width[j], fields.width[j]) + 1;
        fields.keys[j][i] = sum;
      end
      fields.last[j] = sum;
      if (sum >= KEY_LIMIT) fields.bad_key = 1'b1;
      if (j > 0 && fields.keys[j][0] <= fields.last[j-1]) fields.bad_order = 1'b1;
    end
    return fields;
  endfunction

  // Block (and with 4-ID compare blocks, compare block) handed on for a
  // request, as the decode pipeline chooses it
  function automatic void choose(fields_t fields, unpack_req_t request, output int block,
                                 output int sub);
    int subs, lower;
    longint key;
    if (!request.by_target) begin
      block = int'(request.lower_block);
      sub   = BLOCK_IDS == 4 ? int'(request.lower_sub) : 0;
      return;
    end
    block = fields.blocks - 1;
    sub   = BLOCK_IDS == 4 ? (fields.count[block] - 1) / COMPARE_KEYS : 0;
    for (int j = 0; j < fields.blocks; j++) begin
      if (request.lower_valid && j < int'(request.lower_block)) continue;
      subs = BLOCK_IDS == 4 ? (fields.count[j] + COMPARE_KEYS - 1) / COMPARE_KEYS : 1;
      lower = BLOCK_IDS == 4 && request.lower_valid && j == int'(request.lower_block) ?
          int'(request.lower_sub) : 0;
      for (int c = lower; c < subs; c++) begin
        key = BLOCK_IDS == 4 ?
            fields.keys[j][COMPARE_KEYS*c+COMPARE_KEYS-1 < fields.count[j] ?
            COMPARE_KEYS*c+COMPARE_KEYS-1 : fields.count[j]-1] : fields.last[j];
        if (key >= longint'(request.target)) begin
          block = j;
          sub   = c;
          return;
        end
      end
    end
  endfunction

  // Image of the block handed on and its fields. prev_last has no block
  // before block 0 to come from, so it is left random there.
  function automatic void decode(input line_t line, input unpack_req_t request, output line_t image,
                                 output unpack_t dec);
    fields_t fields;
    int block, sub;

    fields = parse(line);
    image  = '0;
    dec    = '0;
    dec.bad_header = fields.bad_header;
    if (fields.bad_header) begin
      dec.valid      = 16'($urandom());
      dec.line_first = $urandom();
      dec.line_last  = $urandom();
      return;
    end
    choose(fields, request, block, sub);
    for (int i = 0; i < fields.count[block]; i++) begin
      image[32*i+:32] = fields.keys[block][i][31:0];
      dec.valid[i]    = 1'b1;
    end
    dec.line_first = fields.keys[0][0][31:0];
    dec.line_last  = fields.last[fields.blocks-1][31:0];
    dec.prev_last  = block > 0 ? fields.last[block-1][31:0] : $urandom();
    dec.block      = 2'(block);
    dec.sub        = 2'(sub);
    dec.count      = 5'(fields.count[block]);
    dec.blocks     = 3'(fields.blocks);
    dec.last_block = block == fields.blocks - 1;
    dec.bad_key    = fields.bad_key;
    dec.bad_order  = fields.bad_order;
  endfunction

  // ==========================================================================
  // Packed list
  // ==========================================================================
  // The keys of one list and its lines, as the encoder builds them.
  // line_start[i] is the index of the first ID of line i, and
  // line_start[lines] the number of IDs.
  class packed_list;
    int unsigned keys      [];
    int          line_start[$ ];
    line_t       lines     [$ ];

    function longint key(int index);
      return longint'(keys[index]);
    endfunction

    function int size();
      return keys.size();
    endfunction

    function int line_count();
      return lines.size();
    endfunction

    // Smallest width for the deltas of count IDs from index first
    function int block_width(int first, int count);
      longint step_max, step;
      step_max = 1;
      for (int i = 1; i < count; i++) begin
        step = key(first + i) - key(first + i - 1);
        if (step > step_max) step_max = step;
      end
      return delta_width(step_max);
    endfunction

    // Greedy encoder: blocks of 16 IDs, shortened to the most IDs that fit
    // when the line has no room, and a line closed after four blocks
    function void encode();
      int first, blocks, bit_pos, take, width, fit_take, fit_width;
      bit    close;
      line_t line;

      line_start.delete();
      lines.delete();
      first = 0;
      while (first < size()) begin
        line_start.push_back(first);
        line    = '0;
        blocks  = 0;
        bit_pos = HEADER_BITS;
        close   = 1'b0;
        while (!close && blocks < BLOCKS_MAX && first < size()) begin
          take  = size() - first < BLOCK_KEYS ? size() - first : BLOCK_KEYS;
          width = block_width(first, take);
          if (bit_pos + 32 + (take - 1) * width > LINE_BITS) begin
            fit_take  = 0;
            fit_width = 0;
            for (int count = take - 1; count >= 1 && fit_take == 0; count--) begin
              width = block_width(first, count);
              if (bit_pos + 32 + (count - 1) * width <= LINE_BITS) begin
                fit_take  = count;
                fit_width = width;
              end
            end
            close = 1'b1;
            if (fit_take == 0) break;
            take  = fit_take;
            width = fit_width;
          end

          put_field(line, 3 + 10 * blocks, 4, longint'(take - 1));
          put_field(line, 7 + 10 * blocks, 6, longint'(width));
          put_field(line, bit_pos, 32, key(first));
          for (int i = 1; i < take; i++) begin
            put_field(line, bit_pos + 32 + (i - 1) * width, width, key(first + i) - key(
                      first + i - 1) - 1);
          end
          bit_pos += 32 + (take - 1) * width;
          first += take;
          blocks++;
        end
        line[2:0] = 3'(blocks);
        lines.push_back(line);
      end
      line_start.push_back(size());
    endfunction

    // Keys in runs of 16 to 2,048 IDs, each run with its own largest step.
    // A run may take a 64th of the key space left, and beyond that its
    // step is cut to an even share of it, so the list always fits below
    // 2^32. Every profile but DENSE can give lines with short blocks.
    function void build(profile_e profile, int count);
      longint value, room, step_max, step;
      int run_left, huge_left;

      keys = new[count];
      value = $urandom_range(3, 0) == 0 ? 0 : longint'($urandom_range(1 << 16, 0));
      run_left = 0;
      step_max = 1;
      huge_left = profile == PROFILE_HUGE ? 3 : 0;
      for (int i = 0; i < count; i++) begin
        if (run_left == 0) begin
          run_left = $urandom_range(2048, 16);
          case (profile)
            PROFILE_DENSE: step_max = longint'($urandom_range(2, 1));
            PROFILE_WIDE:  step_max = 64'sd1 << $urandom_range(12, 0);
            default:       step_max = 64'sd1 << $urandom_range(7, 0);
          endcase
          if (profile == PROFILE_WIDE && $urandom_range(7, 0) == 0) begin
            run_left = $urandom_range(64, 16);
            step_max = 64'sd1 << $urandom_range(28, 13);
          end
        end
        run_left--;
        room = (KEY_LIMIT - 1 - value) / longint'(count - i + 1);
        if (step_max > room && step_max * run_left > (KEY_LIMIT - 1 - value) / 64) begin
          step_max = room < 1 ? 1 : room;
        end
        step = $urandom_range(3, 0) == 0 ? step_max : 1 + longint'($urandom()) % step_max;
        if (huge_left > 0 && i > 0 && $urandom_range(count / 4, 0) == 0) begin
          step = (64'sd1 << 29) + longint'($urandom_range(1 << 29, 1));
          if (value + step + longint'(count - i) * 4 < KEY_LIMIT) huge_left--;
          else step = 1;
        end
        if (i > 0) value = value + step;
        keys[i] = value[31:0];
      end

      // 0xFFFFFFFF after a small key, a step that needs w = 32
      if (profile == PROFILE_TOP && count > 1 && keys[count-2] < 32'h7fff_ffff) begin
        keys[count-1] = 32'hffff_ffff;
      end
      encode();
    endfunction

    // Line of an ID, by a search of the line starts
    function int line_of(int index);
      int low, high, middle;
      low  = 0;
      high = line_count() - 1;
      while (low < high) begin
        middle = (low + high + 1) / 2;
        if (line_start[middle] <= index) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    // Position of an ID relative to the list's first line: line x 64 +
    // block x 16 + slot
    function longint place(int index);
      int line_index, rest, count;
      line_index = line_of(index);
      rest = index - line_start[line_index];
      for (int j = 0; j < BLOCKS_MAX; j++) begin
        count = int'(lines[line_index][3+10*j+:4]) + 1;
        if (rest < count) return longint'(line_index) * 64 + longint'(16 * j + rest);
        rest -= count;
      end
      return -1;
    endfunction

    function int line_ids(int line_index);
      return line_start[line_index+1] - line_start[line_index];
    endfunction

    // Every line decoded block by block gives the list back, and no line
    // holds a fault. Returns the number of mismatches.
    function int check_lines();
      fields_t fields;
      int index, faults;
      faults = 0;
      index  = 0;
      for (int line_index = 0; line_index < line_count(); line_index++) begin
        fields = parse(lines[line_index]);
        if (fields.bad_header || fields.bad_key || fields.bad_order ||
            index != line_start[line_index]) begin
          faults++;
          continue;
        end
        for (int j = 0; j < fields.blocks; j++) begin
          for (int i = 0; i < fields.count[j]; i++) begin
            if (index >= size() || fields.keys[j][i] != key(index)) faults++;
            index++;
          end
        end
      end
      if (index != size()) faults++;
      return faults;
    endfunction

    // First ID of [low, high) whose key is at or above the target, or high
    function int first_at_or_above(int low, int high, longint target);
      int middle;
      while (low < high) begin
        middle = low + (high - low) / 2;
        if (key(middle) >= target) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction
  endclass

  // ==========================================================================
  // Worked example lines of the line layout
  // ==========================================================================
  // Returns the number of lines that do not encode to the given bits.
  function automatic int check_examples();
    packed_list list;
    line_t      expected;
    int         faults;

    faults = 0;
    list = new();

    list.keys = new[2];
    list.keys[0] = 5;
    list.keys[1] = 32'hffff_ffff;
    list.encode();
    expected = '0;
    expected[111:0] = 112'h07_ff_ff_ff_c8_00_00_00_28_00_00_00_10_09;
    if (list.line_count() != 1 || list.lines[0] !== expected) faults++;

    list.keys = new[40];
    for (int i = 0; i < 40; i++) list.keys[i] = 1000 + i;
    list.encode();
    expected = '0;
    expected[42:0] = 43'h381e07b;
    expected[74:43] = 1000;
    expected[106:75] = 1016;
    expected[138:107] = 1032;
    if (list.line_count() != 1 || list.lines[0] !== expected) faults++;

    list.keys = new[64];
    for (int i = 0; i < 64; i++) list.keys[i] = 2 * i;
    list.encode();
    expected = '0;
    expected[2:0] = 4;
    for (int j = 0; j < 4; j++) begin
      expected[3+10*j+:4]   = 15;
      expected[7+10*j+:6]   = 1;
      expected[43+47*j+:32] = 32 * j;
      expected[75+47*j+:15] = '1;
    end
    if (list.line_count() != 1 || list.lines[0] !== expected) faults++;
    return faults;
  endfunction

endpackage
