// ============================================================================
// tb_cmd.sv : Command and error unit testbench
// ============================================================================

module tb_cmd;
  import tg_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int PLAN_MAX = 7;
  localparam logic [32:0] KEY_SPAN = 33'h1_0000_0000;
  localparam logic [7:0] SLOT_NONE = 8'hFF;
  localparam int FAULT_CODES = 17;
  localparam int FORMAT_OFFSET = 29;
  localparam logic [63:0] PACKED_E_LIMIT = 64'h4_0000_0000;
  // Format 1 is accepted with E below the packed line limit
  localparam bit PACKED_ACCEPTED = 1'b1;

  // ==========================================================================
  // Clock, reset and the units
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tg_csr_if csr ();
  tg_cmd_rd_if rd ();
  tg_plan_if plan ();
  tg_ctl_if ctl ();
  tg_flush_if flush ();
  tg_err_if lane_err[LANES] ();
  tg_err_if out_err ();

  logic [QUERIES-1:0] drained;
  logic [QUERIES-1:0] quiet;

  tg_cmd u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr.cmd),
      .rd     (rd.cmd),
      .plan   (plan.cmd),
      .ctl    (ctl.cmd),
      .flush  (flush.cmd),
      .drained(drained),
      .quiet  (quiet)
  );

  tg_err u_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .csr     (csr.err),
      .ctl     (ctl.err),
      .lane_err(lane_err),
      .out_err (out_err.err)
  );

  // Error sources
  logic       [LANES:0] ev_valid;
  err_event_t [LANES:0] ev;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_err
    assign lane_err[lane].valid = ev_valid[lane];
    assign lane_err[lane].ev    = ev[lane];
  end
  assign out_err.valid = ev_valid[LANES];
  assign out_err.ev    = ev[LANES];

  // ==========================================================================
  // Descriptor and plan images
  // ==========================================================================
  typedef enum int {
    SC_NORMAL,
    SC_ERROR,
    SC_ABORT,
    SC_ERROR_ABORT,
    SC_TWO_ERRORS,
    SC_LATE_ABORT,
    SC_OUT_ERROR,
    SC_LIMIT_ABORT
  } scenario_e;

  typedef struct {
    logic [511:0]               desc;
    logic [PLAN_MAX-1:0][511:0] plan;
    bit                         desc_err;
    bit [PLAN_MAX-1:0]          plan_err;
    fault_e                     fault;
    scenario_e                  scenario;
    int                         hold;
    logic [63:0]                count;
    bit                         limit_hit;
    bit                         aborted;
    bit                         write_err;
    logic [ADDR_W-1:0]          write_addr;
    status_e                    status;
    logic [ADDR_W-1:0]          err_addr;
    logic [63:0]                cycles;
    logic [63:0]                reads;
    logic [31:0]                out_lines;
    int                         slot;
    bit                         done;
  } desc_t;

  // One flag per fault code
  typedef bit [FAULT_CODES-1:0] checks_t;

  desc_t descs [int];
  int    errors;
  int    records;

  function automatic logic [63:0] get_bytes(logic [511:0] line, int offset, int bytes);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < bytes; b++) value[8*b+:8] = line[8*(offset+b)+:8];
    return value;
  endfunction

  function automatic void put_bytes(ref logic [511:0] line, input int offset, input int bytes,
                                    input logic [63:0] value);
    for (int b = 0; b < bytes; b++) line[8*(offset+b)+:8] = value[8*b+:8];
  endfunction

  // Plan byte offset p sits in line p / 64
  function automatic logic [63:0] plan_get(desc_t d, int offset, int bytes);
    return get_bytes(d.plan[offset/64], offset % 64, bytes);
  endfunction

  function automatic void plan_put(ref desc_t d, input int offset, input int bytes,
                                   input logic [63:0] value);
    logic [511:0] line;
    line = d.plan[offset/64];
    put_bytes(line, offset % 64, bytes, value);
    d.plan[offset/64] = line;
  endfunction

  function automatic int field(desc_t d, int offset);
    return int'(get_bytes(d.desc, offset, 1));
  endfunction

  function automatic logic [63:0] aligned_addr();
    return {16'b0, 16'($urandom), $urandom} & 64'h0000_FFFF_FFFF_FFC0;
  endfunction

  // ==========================================================================
  // Descriptor checks, from the datasheet's fault table
  // ==========================================================================
  function automatic checks_t desc_checks(desc_t d);
    checks_t c;
    int form, nvars, nrel;
    logic [63:0] lo, hi;
    form = field(d, 1);
    nvars = field(d, 3);
    nrel = field(d, 4);
    lo = get_bytes(d.desc, 16, 8);
    hi = get_bytes(d.desc, 24, 8);
    c = '0;
    c[1] = field(d, 0) != 1;
    c[2] = form > 2;
    c[3] = nvars < 1 || nvars > 6;
    c[4] = nrel < 1 || nrel > 8;
    c[5] = field(d, 5) != 4 + (nvars + 1) / 2;
    c[9] = form != 1 && (field(d, 48) > 24 || field(d, 48) == 0);
    c[10] = get_bytes(d.desc, 8, 8) != 0 && form != 0;
    c[11] = get_bytes(d.desc, 32, 8) % 64 != 0 || (form != 1 && get_bytes(d.desc, 40, 8) % 64 != 0);
    c[12] = field(d, 2) % 4 >= 2 && !(lo <= hi && hi <= 64'h1_0000_0000);
    return c;
  endfunction

  function automatic checks_t plan_checks(desc_t d);
    checks_t c;
    int nvars, nrel;
    int opens[8];
    nvars = field(d, 3);
    nrel  = field(d, 4);
    c     = '0;
    foreach (opens[s]) opens[s] = 0;
    for (int r = 0; r < nrel; r++) begin
      logic [63:0] format, lines;
      if (plan_get(d, 32 * r, 8) % 64 != 0 || plan_get(d, 32 * r + 8, 8) % 64 != 0) c[11] = 1;
      format = plan_get(d, 32 * r + FORMAT_OFFSET, 1);
      lines  = plan_get(d, 32 * r + 24, 5);
      if (format > 1 || (format == 1 && (!PACKED_ACCEPTED || lines >= PACKED_E_LIMIT))) c[16] = 1;
    end
    for (int v = 0; v < nvars; v++) begin
      int base, natoms, masks;
      base   = 256 + 32 * v;
      natoms = int'(plan_get(d, base, 1));
      masks  = int'(plan_get(d, base + 1, 1) | plan_get(d, base + 2, 1) | plan_get(d, base + 3, 1));
      if (v == 0 ? natoms != 0 : (natoms < 1 || natoms > 4)) c[8] = 1;
      for (int i = 0; i < 4 && i < natoms; i++) begin
        int atom;
        atom = int'(plan_get(d, base + 4 + i, 1));
        if ((atom & 7) >= nrel) c[6] = 1;
        if (((atom >> 4) & 7) >= v) c[7] = 1;
        opens[(atom>>4)&7]++;
      end
      if ((masks >> v) != 0) c[14] = 1;
      if (plan_get(d, base + 8, 1) % 2 == 1 && plan_get(d, base + 16, 8) % 64 != 0) c[11] = 1;
    end
    foreach (opens[s]) if (opens[s] > 4) c[15] = 1;
    return c;
  endfunction

  function automatic fault_e lowest(checks_t c);
    for (int code = 1; code < FAULT_CODES; code++) if (c[code]) return fault_e'(code);
    return FAULT_NONE;
  endfunction

  // The plan is read only when checks 1 to 5 pass and its address is
  // aligned, and its checks are made only when every line read is good.
  function automatic bit plan_read(desc_t d);
    checks_t c;
    c = desc_checks(d);
    return !d.desc_err && c[5:1] == 0 && get_bytes(d.desc, 32, 8) % 64 == 0;
  endfunction

  function automatic fault_e expected_fault(desc_t d);
    checks_t c;
    if (d.desc_err) return FAULT_READ;
    c = desc_checks(d);
    if (!plan_read(d)) return lowest(c);
    if (d.plan_err != 0) c[13] = 1;
    else c |= plan_checks(d);
    return lowest(c);
  endfunction

  function automatic bit takes_slot(desc_t d);
    return !d.desc_err && lowest(desc_checks(d)) == FAULT_NONE;
  endfunction

  // ==========================================================================
  // Expected plan records
  // ==========================================================================
  function automatic logic [32:0] bound(logic [63:0] value);
    return value > 64'h1_0000_0000 ? KEY_SPAN : value[32:0];
  endfunction

  function automatic void expected_plan(desc_t d, int slot, ref plan_wr_t records[$]);
    plan_wr_t w;
    int nvars, nrel;
    logic [32:0] lo, hi;
    nvars = field(d, 3);
    nrel  = field(d, 4);
    records.delete();
    lo = (field(d, 2) & 2) != 0 ? get_bytes(d.desc, 16, 8) : 0;
    hi = (field(d, 2) & 2) != 0 ? get_bytes(d.desc, 24, 8) : KEY_SPAN;
    for (int v = 1; v < nvars; v++) begin
      int natoms;
      natoms = int'(plan_get(d, 256 + 32 * v, 1));
      for (int i = 0; i < natoms; i++) begin
        int atom;
        atom = int'(plan_get(d, 256 + 32 * v + 4 + i, 1));
        if (((atom >> 4) & 7) == 0) begin
          logic [32:0] n;
          n = bound(plan_get(d, 32 * (atom & 7) + 16, 8));
          if (n < hi) hi = n;
        end
      end
    end
    if (hi < lo) hi = lo;

    w               = '0;
    w.kind          = PLAN_QUERY;
    w.query         = QID_W'(slot);
    w.qrec.form     = form_e'(field(d, 1));
    w.qrec.ordered  = (field(d, 2) % 2) && (field(d, 1) != 1);
    w.qrec.nvars    = 3'(nvars);
    w.qrec.nrel     = 4'(nrel);
    w.qrec.limit    = get_bytes(d.desc, 8, 8);
    w.qrec.root_lo  = lo;
    w.qrec.root_hi  = hi;
    w.qrec.out_base = get_bytes(d.desc, 40, 8);
    w.qrec.out_log2 = 5'(field(d, 48));
    w.qrec.tag      = 16'(get_bytes(d.desc, 6, 2));
    records.push_back(w);
    for (int r = 0; r < nrel; r++) begin
      w                = '0;
      w.kind           = PLAN_REL;
      w.query          = QID_W'(slot);
      w.index          = 3'(r);
      w.rrec.off_base  = plan_get(d, 32 * r, 8);
      w.rrec.nbr_base  = plan_get(d, 32 * r + 8, 8);
      w.rrec.n         = bound(plan_get(d, 32 * r + 16, 8));
      w.rrec.e         = plan_get(d, 32 * r + 24, 5);
      w.rrec.is_packed = plan_get(d, 32 * r + FORMAT_OFFSET, 1) == 1;
      records.push_back(w);
    end
    for (int v = 0; v < nvars; v++) begin
      int base;
      base           = 256 + 32 * v;
      w              = '0;
      w.kind         = PLAN_VAR;
      w.query        = QID_W'(slot);
      w.index        = 3'(v);
      w.vrec.natoms  = 3'(plan_get(d, base, 1));
      w.vrec.gt_mask = 6'(plan_get(d, base + 1, 1));
      w.vrec.lt_mask = 6'(plan_get(d, base + 2, 1));
      w.vrec.ne_mask = 6'(plan_get(d, base + 3, 1));
      for (int i = 0; i < ATOMS; i++) begin
        w.vrec.atoms[i].rel = 3'(plan_get(d, base + 4 + i, 1));
        w.vrec.atoms[i].src = 3'(plan_get(d, base + 4 + i, 1) >> 4);
      end
      w.vrec.has_label  = plan_get(d, base + 8, 1) % 2;
      w.vrec.label_base = plan_get(d, base + 16, 8);
      w.vrec.label_n    = bound(plan_get(d, base + 24, 8));
      records.push_back(w);
    end
  endfunction

  // ==========================================================================
  // Descriptor generator
  // ==========================================================================
  function automatic desc_t make_valid(int min_vars);
    desc_t d;
    int nvars, nrel, form;
    int opens[8];
    d.desc     = '0;
    d.plan     = '0;
    d.desc_err = 0;
    d.plan_err = '0;
    d.done     = 0;
    d.slot     = -1;
    nvars      = $urandom_range(6, min_vars);
    nrel       = $urandom_range(8, 1);
    form       = $urandom_range(1);
    put_bytes(d.desc, 0, 1, 1);
    put_bytes(d.desc, 1, 1, 64'(form));
    put_bytes(d.desc, 2, 1, 64'($urandom_range(3)));
    put_bytes(d.desc, 3, 1, 64'(nvars));
    put_bytes(d.desc, 4, 1, 64'(nrel));
    put_bytes(d.desc, 5, 1, 64'(4 + (nvars + 1) / 2));
    put_bytes(d.desc, 6, 2, 64'($urandom));
    put_bytes(d.desc, 8, 8, (form == 0 && $urandom_range(3) == 0) ? 64'($urandom_range(1000, 1)) : 64'd0);
    begin
      logic [63:0] lo, hi;
      hi = $urandom_range(3) == 0 ? 64'h1_0000_0000 : 64'($urandom);
      lo = $urandom_range(3) == 0 ? hi : 64'($urandom) % (hi + 1);
      put_bytes(d.desc, 16, 8, lo);
      put_bytes(d.desc, 24, 8, hi);
    end
    put_bytes(d.desc, 32, 8, 64'h0);
    put_bytes(d.desc, 40, 8, form == 1 && $urandom_range(1
              ) ? {$urandom, $urandom} : aligned_addr());
    put_bytes(d.desc, 48, 1, 64'($urandom_range(24, 1)));
    for (int b = 49; b < 64; b++)
    put_bytes(d.desc, b, 1, $urandom_range(1) ? 64'($urandom) : 64'd0);

    for (int r = 0; r < 8; r++) begin
      logic [63:0] n;
      unique case ($urandom_range(
          3
      ))
        0: n = 64'($urandom_range(64));
        1: n = 64'h1_0000_0000 + 64'($urandom_range(2));
        2: n = {$urandom, $urandom};
        default: n = 64'($urandom);
      endcase
      plan_put(d, 32 * r, 8, aligned_addr());
      plan_put(d, 32 * r + 8, 8, aligned_addr());
      plan_put(d, 32 * r + 16, 8, n);
      plan_put(d, 32 * r + 24, 8, {24'b0, $urandom, 8'($urandom)});
    end
    foreach (opens[s]) opens[s] = 0;
    for (int v = 0; v < 6; v++) begin
      int base, natoms;
      base   = 256 + 32 * v;
      natoms = v == 0 ? 0 : $urandom_range(4, 1);
      plan_put(d, base, 1, 64'(natoms));
      for (int i = 0; i < 4; i++) begin
        int rel, src;
        rel = $urandom_range(nrel - 1);
        src = v == 0 ? 0 : $urandom_range(v - 1);
        // Keep every source at four atoms or fewer
        if (v > 0 && i < natoms) begin
          while (opens[src] >= 4) src = (src + 1) % v;
          opens[src]++;
        end
        plan_put(d, base + 4 + i, 1, 64'(rel | (src << 4)));
      end
      for (int m = 0; m < 3; m++) plan_put(d, base + 1 + m, 1, 64'($urandom) & ((64'd1 << v) - 1));
      plan_put(d, base + 8, 1, 64'($urandom_range(1)));
      plan_put(d, base + 16, 8, aligned_addr());
      plan_put(d, base + 24, 8, $urandom_range(3) == 0 ? 64'h2_0000_0000 : 64'($urandom));
    end
    return d;
  endfunction

  // One fault code, planted on a valid descriptor. Checks with lower codes
  // stay clean, so the planted code is the one expected.
  function automatic desc_t make_fault(int code);
    desc_t d;
    d = make_valid(code == 15 ? 3 : 2);
    plant_fault(d, code);
    return d;
  endfunction

  function automatic void plant_fault(ref desc_t d, input int code);
    int nvars, nrel;
    nvars = field(d, 3);
    nrel  = field(d, 4);
    unique case (code)
      1: put_bytes(d.desc, 0, 1, 64'($urandom_range(255, 2)));
      2: put_bytes(d.desc, 1, 1, 64'($urandom_range(255, 3)));
      3: put_bytes(d.desc, 3, 1, $urandom_range(1) ? 64'd0 : 64'($urandom_range(255, 7)));
      4: put_bytes(d.desc, 4, 1, $urandom_range(1) ? 64'd0 : 64'($urandom_range(255, 9)));
      5: put_bytes(d.desc, 5, 1, 64'(4 + (nvars + 1) / 2 + $urandom_range(3, 1)));
      6: begin
        if (nrel == 8) begin
          nrel = 7;
          put_bytes(d.desc, 4, 1, 7);
          for (int v = 1; v < 6; v++) begin
            for (int i = 0; i < 4; i++) begin
              int atom;
              atom = int'(plan_get(d, 256 + 32 * v + 4 + i, 1));
              if ((atom & 7) == 7) plan_put(d, 256 + 32 * v + 4 + i, 1, 64'(atom & 8'hF0));
            end
          end
        end
        plan_put(d, 256 + 32 * 1 + 4, 1, 64'($urandom_range(7, nrel)));
      end
      7: plan_put(d, 256 + 32 * (nvars - 1) + 4, 1, 64'($urandom_range(7, nvars - 1) << 4));
      8: begin
        // A count on variable 0 would also fail ATOM_SRC, which is lower
        plan_put(d, 256 + 32 * $urandom_range(nvars - 1, 1), 1, $urandom_range(1
                 ) ? 64'd0 : 64'($urandom_range(255, 5)));
        // Atoms that the larger count brings in name variable 0
        for (int v = 0; v < 6; v++) begin
          for (int i = 0; i < 4; i++) plan_put(d, 256 + 32 * v + 4 + i, 1, 0);
        end
        for (int v = 1; v < nvars; v++) begin
          if (plan_get(d, 256 + 32 * v, 1) >= 1 && plan_get(d, 256 + 32 * v, 1) <= 4) begin
            plan_put(d, 256 + 32 * v, 1, 1);
          end
          plan_put(d, 256 + 32 * v + 4, 1, 64'(v - 1) << 4);
        end
      end
      9: begin
        put_bytes(d.desc, 1, 1, 64'd0);
        put_bytes(d.desc, 8, 8, 0);
        put_bytes(d.desc, 48, 1, 64'($urandom_range(255, 25)));
      end
      10: begin
        put_bytes(d.desc, 1, 1, 64'd1);
        put_bytes(d.desc, 8, 8, 64'($urandom_range(1000, 1)));
      end
      11: begin
        unique case ($urandom_range(
            3
        ))
          0: put_bytes(d.desc, 32, 8, get_bytes(d.desc, 32, 8) | 64'($urandom_range(63, 1)));
          1: begin
            put_bytes(d.desc, 1, 1, 0);
            put_bytes(d.desc, 40, 8, get_bytes(d.desc, 40, 8) | 64'($urandom_range(63, 1)));
          end
          2:
          plan_put(d, 32 * $urandom_range(nrel - 1) + 8 * $urandom_range(1), 1, 64'($urandom_range(
                   63, 1)));
          default: begin
            plan_put(d, 256 + 32 * 1 + 8, 1, 1);
            plan_put(d, 256 + 32 * 1 + 16, 1, 64'($urandom_range(63, 1)));
          end
        endcase
      end
      12: begin
        put_bytes(d.desc, 2, 1, 2);
        if ($urandom_range(1)) begin
          put_bytes(d.desc, 16, 8, 64'h1_0000_0000);
          put_bytes(d.desc, 24, 8, 64'h1_0000_0001 + 64'($urandom_range(5)));
        end else begin
          put_bytes(d.desc, 16, 8, 64'd100 + 64'($urandom_range(5, 1)));
          put_bytes(d.desc, 24, 8, 64'd100);
        end
      end
      13: begin
        if ($urandom_range(1)) d.desc_err = 1;
        else d.plan_err[$urandom_range(4+(nvars+1)/2-1)] = 1;
      end
      14: begin
        int v;
        v = $urandom_range(nvars - 1);
        plan_put(d, 256 + 32 * v + 1 + $urandom_range(2), 1, 64'(1 << $urandom_range(7, v)));
      end
      16: begin
        int r;
        r = $urandom_range(nrel - 1);
        unique case ($urandom_range(
            2
        ))
          0: plan_put(d, 32 * r + FORMAT_OFFSET, 1, 64'($urandom_range(255, 2)));
          // A packed relation is a fault only while packed lists are refused
          // or its line count reaches the limit
          1: begin
            plan_put(d, 32 * r + FORMAT_OFFSET, 1, 64'd1);
            if (PACKED_ACCEPTED) plan_put(d, 32 * r + 24, 5, PACKED_E_LIMIT + 64'({$urandom} % 32'h3_0000));
          end
          default: begin
            plan_put(d, 32 * r + FORMAT_OFFSET, 1, 64'd1);
            plan_put(d, 32 * r + 24, 5, PACKED_E_LIMIT + 64'({$urandom} % 32'h3_0000));
          end
        endcase
      end
      15: begin
        plan_put(d, 256 + 32 * 1, 1, 4);
        plan_put(d, 256 + 32 * 2, 1, 64'($urandom_range(4, 1)));
        for (int i = 0; i < 4; i++) plan_put(d, 256 + 32 * 1 + 4 + i, 1, 0);
        for (int i = 0; i < 4; i++) plan_put(d, 256 + 32 * 2 + 4 + i, 1, 0);
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Memory agent for descriptor and plan reads
  // ==========================================================================
  logic [511:0] memory    [longint];
  bit           bad_line  [longint];
  int           ready_pct;

  typedef struct {
    longint               line;
    logic [CMD_TAG_W-1:0] tag;
    int                   due;
  } pending_t;

  pending_t pending[$];
  int       now;

  always @(posedge clk) now <= now + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        pending.push_back('{longint'(rd.req.line), rd.req.tag, now + $urandom_range(30, 1)});
        if (rd.req.counted !== (q_state_is_load(rd.req.query))) begin
          errors++;
          $error("read of line 0x%0x counted %0b for slot %0d", rd.req.line, rd.req.counted,
                 rd.req.query);
        end
      end
      rd.req_ready <= $urandom_range(99) < ready_pct;
      rd.rsp_valid <= 1'b0;
      if (pending.size() > 0) begin
        int pick;
        pick = $urandom_range(pending.size() - 1);
        if (pending[pick].due <= now) begin
          rd.rsp_valid <= 1'b1;
          rd.rsp.tag <= pending[pick].tag;
          rd.rsp.err <= bad_line.exists(pending[pick].line);
          rd.rsp.data <= memory.exists(
              pending[pick].line
          ) ? memory[pending[pick].line] : {16{$urandom}};
          pending.delete(pick);
        end
      end
    end
  end

  function automatic bit q_state_is_load(logic [QID_W-1:0] slot);
    return csr.q_state[slot] == QS_LOAD && u_cmd.load_taken;
  endfunction

  // ==========================================================================
  // Host
  // ==========================================================================
  logic   [ADDR_W-1:0] desc_base;
  logic   [ADDR_W-1:0] cmpl_base;
  int                  desc_log2;
  int                  cmpl_log2;
  int                  produced;
  int                  consumed;
  bit                  host_stall;
  longint              plan_next;

  task automatic host_config(int desc_size_log2, int cmpl_size_log2);
    desc_base = aligned_addr();
    cmpl_base = aligned_addr();
    desc_log2 = desc_size_log2;
    cmpl_log2 = cmpl_size_log2;
    produced  = 0;
    consumed  = 0;
    plan_next = longint'(aligned_addr()) >> 6;
    csr.enable    <= 1'b1;
    csr.desc_base <= desc_base;
    csr.desc_log2 <= 5'(desc_log2);
    csr.desc_prod <= '0;
    csr.cmpl_base <= cmpl_base;
    csr.cmpl_log2 <= 5'(cmpl_log2);
    csr.cmpl_cons <= '0;
  endtask

  // Places the descriptor and its plan in memory and rings the doorbell
  task automatic host_submit(desc_t d);
    longint line;
    int     index;
    while (produced - int'(csr.desc_cons) >= (1 << desc_log2)) @(posedge clk);
    index = produced;
    plan_next += 8;
    put_bytes(d.desc, 32, 8, (get_bytes(d.desc, 32, 8) & 64'h3F) | 64'(plan_next << 6));
    for (int i = 0; i < PLAN_MAX; i++) begin
      memory[plan_next+i] = d.plan[i];
      if (d.plan_err[i]) bad_line[plan_next+i] = 1;
      else bad_line.delete(plan_next + i);
    end
    line = (longint'(desc_base) >> 6) + (index % (1 << desc_log2));
    memory[line] = d.desc;
    if (d.desc_err) bad_line[line] = 1;
    else bad_line.delete(line);
    d.fault      = expected_fault(d);
    d.count      = {$urandom, $urandom};
    d.limit_hit  = field(d, 1) == 0 && $urandom_range(3) == 0;
    d.write_err  = $urandom_range(7) == 0;
    d.write_addr = d.write_err ? {16'($urandom), $urandom & ~32'h3F} : '0;
    d.aborted    = 1'b0;
    d.cycles     = {$urandom, $urandom};
    d.reads      = {$urandom, $urandom};
    d.out_lines  = $urandom;
    d.err_addr   = '0;
    descs[index] = d;
    produced++;
    @(posedge clk);
    csr.desc_prod <= 32'(produced);
  endtask

  // Completion records are read from the ring as CMPL_PROD moves
  logic [511:0] cmpl_mem[longint];

  always @(posedge clk) begin
    if (rst_n && consumed < int'(csr.cmpl_prod) && !host_stall && $urandom_range(3) == 0) begin
      longint line;
      line = (longint'(cmpl_base) >> 6) + (consumed % (1 << cmpl_log2));
      check_record(cmpl_mem[line]);
      consumed++;
      csr.cmpl_cons <= 32'(consumed);
    end
  end

  task automatic check_record(logic [511:0] rec);
    int    index;
    desc_t d;
    index = int'(get_bytes(rec, 40, 4));
    if (!descs.exists(index)) begin
      errors++;
      $error("completion record for unknown descriptor %0d", index);
      return;
    end
    d = descs[index];
    if (d.done) begin
      errors++;
      $error("second completion record for descriptor %0d", index);
    end
    descs[index].done = 1;
    records++;
    if (get_bytes(rec, 0, 2) != (d.desc_err ? 0 : get_bytes(d.desc, 6, 2))) begin
      errors++;
      $error("descriptor %0d: record tag 0x%0x", index, get_bytes(rec, 0, 2));
    end
    if (d.fault != FAULT_NONE) begin
      if (get_bytes(
              rec, 2, 1
          ) != SLOT_NONE || get_bytes(
              rec, 3, 1
          ) != ST_DESC_FAULT || get_bytes(
              rec, 4, 1
          ) != d.fault || get_bytes(
              rec, 8, 8
          ) != 0 || get_bytes(
              rec, 16, 8
          ) != 0 || get_bytes(
              rec, 24, 8
          ) != 0 || get_bytes(
              rec, 32, 8
          ) != 0 || get_bytes(
              rec, 44, 4
          ) != 0) begin
        errors++;
        $error("descriptor %0d: fault record slot %0d status %0d fault %0d, expected fault %0d",
               index, get_bytes(rec, 2, 1), get_bytes(rec, 3, 1), get_bytes(rec, 4, 1), d.fault);
      end
    end else begin
      if (get_bytes(
              rec, 2, 1
          ) != d.slot || get_bytes(
              rec, 3, 1
          ) != d.status || get_bytes(
              rec, 4, 1
          ) != 0 || get_bytes(
              rec, 8, 8
          ) != d.count || get_bytes(
              rec, 16, 8
          ) != d.cycles || get_bytes(
              rec, 24, 8
          ) != d.reads || get_bytes(
              rec, 32, 8
          ) != 64'(d.err_addr) || get_bytes(
              rec, 44, 4
          ) != d.out_lines) begin
        errors++;
        $error(
            "descriptor %0d: record slot %0d status %0d count 0x%0x addr 0x%0x, expected slot %0d status %0d count 0x%0x addr 0x%0x",
            index, get_bytes(rec, 2, 1), get_bytes(rec, 3, 1), get_bytes(rec, 8, 8), get_bytes(
            rec, 32, 8), d.slot, d.status, d.count, d.err_addr);
      end
    end
    if (get_bytes(rec, 5, 3) != 0 || rec[511:384] != 0) begin
      errors++;
      $error("descriptor %0d: reserved record bytes not zero", index);
    end
  endtask

  // ==========================================================================
  // Plan broadcast monitor and slot bookkeeping
  // ==========================================================================
  plan_wr_t        seen_plan  [QUERIES] [$];
  int              slot_desc  [QUERIES];
  qstate_e         last_state [QUERIES];
  logic     [15:0] held_tag   [QUERIES];
  status_e         held_status[QUERIES];
  logic     [15:0] last_tag   [QUERIES];
  status_e         last_status[QUERIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (seen_plan[q]) seen_plan[q].delete();
      foreach (last_state[q]) last_state[q] <= QS_FREE;
    end else begin
      if (plan.valid) seen_plan[plan.wr.query].push_back(plan.wr);
      for (int q = 0; q < QUERIES; q++) begin
        last_state[q]  <= csr.q_state[q];
        last_tag[q]    <= csr.q_tag[q];
        last_status[q] <= csr.q_status[q];
        // Q_STATE keeps the previous query's tag and status while loading
        if (csr.q_state[q] != QS_FREE && last_state[q] == QS_FREE) begin
          held_tag[q]    <= last_tag[q];
          held_status[q] <= last_status[q];
        end
        if ((csr.q_state[q] == QS_LOAD || csr.q_state[q] == QS_FREE) && last_state[q] == QS_LOAD
            && (csr.q_tag[q] != held_tag[q] || csr.q_status[q] != held_status[q])) begin
          errors++;
          $error("slot %0d changed its Q_STATE tag or status before running", q);
        end
        // Slot taken: it must be the lowest free one
        if (csr.q_state[q] == QS_LOAD && last_state[q] == QS_FREE) begin
          int index;
          index = int'(csr.desc_cons) - 1;
          slot_desc[q] = index;
          seen_plan[q].delete();
          for (int s = 0; s < q; s++) begin
            if (last_state[s] == QS_FREE) begin
              errors++;
              $error("slot %0d taken while slot %0d was free", q, s);
            end
          end
          if (!descs.exists(index) || !takes_slot(descs[index])) begin
            errors++;
            $error("descriptor %0d took slot %0d", index, q);
          end else begin
            descs[index].slot = q;
          end
        end
        // Slot activated: the plan broadcast must match
        if (csr.q_state[q] == QS_RUN && last_state[q] == QS_LOAD) begin
          plan_wr_t expected[$];
          desc_t    d;
          if (csr.q_tag[q] != 16'(get_bytes(
                  descs[slot_desc[q]].desc, 6, 2
              )) || csr.q_status[q] != ST_OK) begin
            errors++;
            $error("slot %0d runs with Q_STATE tag 0x%04x status %0d", q, csr.q_tag[q],
                   csr.q_status[q]);
          end
          d = descs[slot_desc[q]];
          if (d.fault != FAULT_NONE) begin
            errors++;
            $error("descriptor %0d with fault %0d was started", slot_desc[q], d.fault);
          end
          expected_plan(d, q, expected);
          if (expected.size() != seen_plan[q].size()) begin
            errors++;
            $error("slot %0d: %0d plan records, expected %0d", q, seen_plan[q].size(),
                   expected.size());
          end else begin
            foreach (expected[i]) begin
              if (expected[i] !== seen_plan[q][i]) begin
                errors++;
                $error("slot %0d: plan record %0d differs\n  got      %p\n  expected %p", q, i,
                       seen_plan[q][i], expected[i]);
              end
            end
          end
          start_query(q, slot_desc[q]);
        end
        if (csr.q_state[q] == QS_FREE && last_state[q] == QS_LOAD && descs.exists(
                slot_desc[q]
            ) && descs[slot_desc[q]].fault == FAULT_NONE) begin
          errors++;
          $error("slot %0d released without starting descriptor %0d", q, slot_desc[q]);
        end
      end
    end
  end

  // ==========================================================================
  // Dispatcher and lane stand-in
  // ==========================================================================
  logic [QUERIES-1:0] hold_drain;
  int                 generation;
  int                 late_abort [QUERIES];

  // One stand-in process per slot takes each started query
  bit                 start_req  [QUERIES];
  int                 start_index[QUERIES];

  task automatic start_query(int q, int index);
    start_req[q]   = 1;
    start_index[q] = index;
  endtask

  for (genvar g = 0; g < QUERIES; g++) begin : g_stand_in
    initial begin
      start_req[g] = 0;
      forever begin
        @(posedge clk);
        if (start_req[g]) begin
          start_req[g] = 0;
          run_query(g, start_index[g], descs[start_index[g]].scenario, descs[start_index[g]].hold);
        end
      end
    end
  end

  task automatic pulse_event(int source, int q, status_e code, logic [ADDR_W-1:0] addr);
    ev_valid[source] <= 1'b1;
    ev[source]       <= '{QID_W'(q), code, addr};
  endtask

  function automatic status_e random_error();
    status_e codes[4] = '{ST_MEM_ERROR, ST_WRITE_ERROR, ST_LIST_ORDER, ST_BOUNDS};
    return codes[$urandom_range(3)];
  endfunction

  task automatic run_query(int q, int index, scenario_e scenario, int hold);
    status_e              code;
    logic    [ADDR_W-1:0] addr;
    int                   lane;
    int                   born;
    born = generation;
    csr.q_cycles[q] <= descs[index].cycles;
    csr.q_reads[q]  <= descs[index].reads;
    csr.out_prod[q] <= descs[index].out_lines;
    quiet[q]        <= 1'b0;
    code = random_error();
    addr = {16'($urandom), $urandom};
    lane = $urandom_range(LANES - 1);
    repeat ($urandom_range(hold, 1)) @(posedge clk);
    while (hold_drain[q]) @(posedge clk);
    if (born != generation) return;

    // Expected outcome
    unique case (scenario)
      SC_ERROR, SC_ERROR_ABORT, SC_TWO_ERRORS: begin
        descs[index].status   = code;
        descs[index].err_addr = addr;
      end
      SC_OUT_ERROR: begin
        descs[index].status   = ST_WRITE_ERROR;
        descs[index].err_addr = addr;
      end
      SC_ABORT: begin
        descs[index].status   = ST_ABORTED;
        descs[index].err_addr = '0;
      end
      // The output unit reports whether the host aborted the query after
      // its limit before any write error, and then the abort decides the
      // status. A write error otherwise wins over the LIMIT.
      SC_LIMIT_ABORT: begin
        descs[index].limit_hit = 1'b1;
        descs[index].aborted   = $urandom_range(1);
        descs[index].status    = descs[index].aborted ? ST_ABORTED
                                 : descs[index].write_err ? ST_WRITE_ERROR : ST_LIMIT;
        descs[index].err_addr  = (descs[index].status == ST_WRITE_ERROR) ?
                                 descs[index].write_addr : '0;
      end
      default: begin
        descs[index].status = descs[index].write_err ? ST_WRITE_ERROR
                              : descs[index].limit_hit ? ST_LIMIT : ST_OK;
        descs[index].err_addr = descs[index].write_err ? descs[index].write_addr : '0;
      end
    endcase

    unique case (scenario)
      SC_ERROR:     pulse_event(lane, q, code, addr);
      SC_OUT_ERROR: pulse_event(LANES, q, ST_WRITE_ERROR, addr);
      SC_LIMIT_ABORT: pulse_event(LANES, q, ST_LIMIT, '0);
      SC_ABORT:     csr.abort[q] <= 1'b1;
      SC_ERROR_ABORT: begin
        pulse_event(lane, q, code, addr);
        csr.abort[q] <= 1'b1;
      end
      SC_TWO_ERRORS: begin
        pulse_event(lane, q, code, addr);
        @(posedge clk);
        if (born != generation) return;
        ev_valid <= '0;
        pulse_event((lane + 1) % (LANES + 1), q, ST_BOUNDS, ~addr);
      end
      default:      drained[q] <= 1'b1;
    endcase
    @(posedge clk);
    if (born != generation) return;
    ev_valid     <= '0;
    csr.abort[q] <= 1'b0;
    if (scenario == SC_LATE_ABORT) late_abort[q] = 1;

    // Units go quiet some time after the end
    repeat ($urandom_range(40)) @(posedge clk);
    if (born != generation) return;
    quiet[q] <= 1'b1;
    while (ctl.active[q]) @(posedge clk);
    if (born != generation) return;
    drained[q] <= 1'b0;
  endtask

  // Abort after the search has ended is ignored
  always @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (rst_n && late_abort[q] == 1 && csr.q_state[q] == QS_FLUSH) begin
        late_abort[q] = 2;
        csr.abort[q] <= 1'b1;
      end else if (late_abort[q] == 2) begin
        late_abort[q] = 0;
        csr.abort[q] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Output unit stand-in
  // ==========================================================================
  typedef struct {
    int q;
    int due;
  } flush_t;

  flush_t flushes     [$];
  int     record_due;
  bit     record_busy;
  bit     record_fail;
  int     flush_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      flushes.delete();
      record_busy          <= 1'b0;
      flush.flush_ready    <= 1'b0;
      flush.done_valid     <= 1'b0;
      flush.rec_ready      <= 1'b0;
      flush.rec_done_valid <= 1'b0;
      flush.rec_done_err   <= 1'b0;
    end else begin
      if (flush.flush_valid && flush.flush_ready) begin
        flushes.push_back('{int'(flush.flush_query), now + $urandom_range(20)});
      end
      flush.flush_ready <= $urandom_range(99) < flush_pct;
      flush.done_valid  <= 1'b0;
      if (flushes.size() > 0 && flushes[0].due <= now) begin
        desc_t d;
        d = descs[slot_desc[flushes[0].q]];
        flush.done_valid     <= 1'b1;
        flush.done_query     <= QID_W'(flushes[0].q);
        flush.done.count     <= d.count;
        flush.done.limit_hit <= d.limit_hit;
        flush.done.aborted   <= d.aborted;
        flush.done.write_err <= d.write_err;
        flush.done.err_addr  <= d.write_addr;
        flushes.pop_front();
      end

      flush.rec_done_valid <= 1'b0;
      flush.rec_done_err   <= 1'b0;
      if (flush.rec_valid && flush.rec_ready) begin
        cmpl_mem[longint'(flush.rec.line)] = flush.rec.data;
        record_busy <= 1'b1;
        record_due  <= now + $urandom_range(30, 2);
        if (flush.rec.line != (longint'(cmpl_base) >> 6) + (int'(csr.cmpl_prod) % (1 << cmpl_log2))) begin
          errors++;
          $error("record written to line 0x%0x", flush.rec.line);
        end
      end
      flush.rec_ready <= !record_busy && !(flush.rec_valid && flush.rec_ready) && $urandom_range(
          99
      ) < flush_pct;
      if (record_busy && record_due <= now) begin
        record_busy          <= 1'b0;
        flush.rec_done_valid <= 1'b1;
        flush.rec_done_err   <= record_fail;
      end
    end
  end

  // Error events for free slots change nothing, which the error unit's
  // checker sees as a kill without an active query
  bit noise;

  always @(posedge clk) begin
    if (rst_n && noise && $urandom_range(20) == 0) begin
      int q;
      q = $urandom_range(QUERIES - 1);
      if (csr.q_state[q] == QS_FREE) begin
        pulse_event($urandom_range(LANES), q, random_error(), {16'($urandom), $urandom});
      end
    end else if (noise) begin
      ev_valid <= '0;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic reset_all(int cycles);
    rst_n      <= 1'b0;
    ev_valid   <= '0;
    ev         <= '0;
    drained    <= '0;
    quiet      <= '1;
    hold_drain <= '0;
    host_stall  = 0;
    record_fail = 0;
    csr.enable          <= 1'b0;
    csr.invalidate_busy <= 1'b0;
    csr.abort           <= '0;
    csr.out_prod        <= '0;
    csr.q_cycles        <= '0;
    csr.q_reads         <= '0;
    csr.desc_prod       <= '0;
    csr.cmpl_cons       <= '0;
    foreach (late_abort[q]) late_abort[q] = 0;
    foreach (start_req[q]) start_req[q] = 0;
    generation++;
    repeat (cycles) @(posedge clk);
    descs.delete();
    memory.delete();
    bad_line.delete();
    cmpl_mem.delete();
    rst_n <= 1'b1;
  endtask

  task automatic wait_all_done(int limit);
    int waited;
    waited = 0;
    while (records < produced && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (records != produced) begin
      errors++;
      $error(
          "%0d of %0d completion records seen; states %p, active %b, drained %b, quiet %b, consumed %0d",
          records, produced, csr.q_state, ctl.active, drained, quiet, consumed);
    end
    $display("%0d descriptors, %0d completion records", produced, records);
    repeat (20) @(posedge clk);
    for (int q = 0; q < QUERIES; q++) begin
      if (csr.q_state[q] != QS_FREE) begin
        errors++;
        $error("slot %0d not free at the end", q);
      end
    end
  endtask

  function automatic scenario_e pick_scenario();
    return scenario_e'($urandom_range(SC_LIMIT_ABORT));
  endfunction

  task automatic submit(desc_t d, scenario_e scenario, int hold);
    d.scenario = scenario;
    d.hold     = hold;
    host_submit(d);
  endtask

  // Every fault code, alone and in random pairs
  task automatic phase_faults();
    records = 0;
    noise   = 1;
    host_config(3, 3);
    for (int round = 0; round < 3; round++) begin
      for (int code = 1; code < FAULT_CODES; code++) begin
        desc_t d;
        d = make_fault(code);
        submit(d, SC_NORMAL, 20);
        if (descs[produced-1].fault != fault_e'(code)) begin
          errors++;
          $error("testbench built fault %0d, checks give %0d", code, descs[produced-1].fault);
        end
        if ($urandom_range(2) == 0) submit(make_valid(1), SC_NORMAL, 30);
      end
    end
    // Pairs of faults, the higher code planted first
    for (int low = 1; low < FAULT_CODES - 1; low++) begin
      for (int high = low + 1; high < FAULT_CODES; high++) begin
        desc_t d;
        if (low == 3 || high == 15 && low < 6) continue;
        d = make_valid(3);
        plant_fault(d, high);
        plant_fault(d, low);
        submit(d, SC_NORMAL, 5);
      end
    end
    for (int i = 0; i < 30; i++) begin
      desc_t d;
      d = make_fault($urandom_range(FAULT_CODES - 1, 1));
      d = merge_fault(d, make_fault($urandom_range(FAULT_CODES - 1, 1)));
      submit(d, SC_NORMAL, 20);
    end
    wait_all_done(100000);
    noise = 0;
  endtask

  // Every format value, and E at the packed line limit
  task automatic phase_formats();
    records = 0;
    host_config(3, 3);
    for (int format = 0; format < 256; format++) begin
      desc_t d;
      int    r;
      bit    fits;
      d = make_valid(1);
      r = $urandom_range(field(d, 4) - 1);
      plan_put(d, 32 * r + FORMAT_OFFSET, 1, 64'(format));
      fits = plan_get(d, 32 * r + 24, 5) < PACKED_E_LIMIT;
      submit(d, SC_NORMAL, 5);
      if (format < 2 || format == 255) begin
        if (descs[produced-1].fault
            != ((format == 0 || (format == 1 && PACKED_ACCEPTED && fits)) ? FAULT_NONE
                                                                          : FAULT_FORMAT)) begin
          errors++;
          $error("format %0d: checks give fault %0d", format, descs[produced-1].fault);
        end
      end
    end
    for (int format = 0; format < 2; format++) begin
      for (int over = 0; over < 2; over++) begin
        desc_t d;
        int r;
        d = make_valid(1);
        r = $urandom_range(field(d, 4) - 1);
        plan_put(d, 32 * r + FORMAT_OFFSET, 1, 64'(format));
        plan_put(d, 32 * r + 24, 5, over == 1 ? PACKED_E_LIMIT : PACKED_E_LIMIT - 1);
        submit(d, SC_NORMAL, 5);
      end
    end
    begin
      desc_t d;
      d = make_valid(1);
      plan_put(d, 24, 5, 64'hFF_FFFF_FFFF);
      submit(d, SC_NORMAL, 5);
    end
    wait_all_done(200000);
  endtask

  // The second descriptor's faulty fields on the first
  function automatic desc_t merge_fault(desc_t a, desc_t b);
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      if ($urandom_range(7) == 0)
        put_bytes(a.desc, byte_index, 1, get_bytes(b.desc, byte_index, 1));
    end
    for (int i = 0; i < PLAN_MAX; i++) if ($urandom_range(3) == 0) a.plan[i] = b.plan[i];
    a.desc_err |= b.desc_err;
    a.plan_err |= b.plan_err;
    return a;
  endfunction

  // Random queries with every end scenario, several slots busy at once
  task automatic phase_queries(int count, int hold);
    records = 0;
    host_config($urandom_range(4), $urandom_range(4, 1));
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(5) == 0) begin
        submit(make_fault($urandom_range(FAULT_CODES - 1, 1)), SC_NORMAL, hold);
      end
      else submit(make_valid(1), pick_scenario(), hold);
    end
    wait_all_done(200000);
  endtask

  // A query in each of the four slots before any ends
  task automatic phase_four_slots();
    records = 0;
    host_config(2, 3);
    hold_drain = '1;
    for (int i = 0; i < QUERIES; i++) submit(make_valid(1), SC_NORMAL, 5);
    fork
      begin
        int waited;
        waited = 0;
        while (csr.q_state != {QUERIES{QS_RUN}} && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (waited == 20000) begin
          errors++;
          $error("the four slots were never running together");
        end
      end
    join
    // A fifth descriptor waits for a slot
    submit(make_valid(1), SC_NORMAL, 5);
    repeat (500) @(posedge clk);
    if (int'(csr.desc_cons) != QUERIES) begin
      errors++;
      $error("descriptor fetched with every slot busy");
    end
    hold_drain = '0;
    wait_all_done(50000);
  endtask

  // The completion ring holds two records and the host stops reading it
  task automatic phase_ring_full();
    records = 0;
    host_config(3, 1);
    host_stall = 1;
    for (int i = 0; i < 6; i++) submit(make_valid(1), SC_NORMAL, 10);
    repeat (3000) @(posedge clk);
    if (int'(csr.cmpl_prod) != 2) begin
      errors++;
      $error("%0d records written into a ring of two", csr.cmpl_prod);
    end
    if (csr.q_state == '0) begin
      errors++;
      $error("no query waiting on the full completion ring");
    end
    host_stall = 0;
    wait_all_done(50000);
  endtask

  // Reset with queries in flight, then a clean run
  task automatic phase_reset_in_traffic();
    records = 0;
    host_config(3, 2);
    fork
      for (int i = 0; i < 8; i++) submit(make_valid(1), pick_scenario(), 200);
      repeat ($urandom_range(1500, 300)) @(posedge clk);
    join_any
    disable fork;
    reset_all(3);
    @(posedge clk);
    if (csr.q_state != '0 || ctl.active != '0 || csr.desc_cons != 0 || csr.cmpl_prod != 0) begin
      errors++;
      $error("state not cleared by reset");
    end
    phase_queries(6, 50);
  endtask

  // No descriptor is fetched while the cache is being cleared
  task automatic phase_invalidate();
    records = 0;
    host_config(2, 2);
    csr.invalidate_busy <= 1'b1;
    submit(make_valid(1), SC_NORMAL, 5);
    repeat (600) @(posedge clk);
    if (csr.desc_cons != 0 || rd.req_valid) begin
      errors++;
      $error("descriptor fetched while the cache was being cleared");
    end
    csr.invalidate_busy <= 1'b0;
    wait_all_done(20000);
  endtask

  // A completion record write error is fatal
  task automatic phase_fatal();
    int prod;
    records = 0;
    host_config(3, 3);
    submit(make_valid(1), SC_NORMAL, 10);
    wait_all_done(20000);
    record_fail = 1;
    submit(make_valid(1), SC_NORMAL, 10);
    while (!csr.fatal) @(posedge clk);
    prod = int'(csr.cmpl_prod);
    record_fail = 0;
    submit(make_valid(1), SC_NORMAL, 10);
    repeat (2000) @(posedge clk);
    if (prod != 1 || int'(csr.cmpl_prod) != 1 || int'(csr.desc_cons) != 2) begin
      errors++;
      $error("after fatal: CMPL_PROD %0d, DESC_CONS %0d", csr.cmpl_prod, csr.desc_cons);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors     = 0;
    records    = 0;
    generation = 0;
    noise      = 0;
    now        = 0;
    ready_pct  = 70;
    flush_pct  = 60;
    quiet      = '1;
    ev_valid   = '0;
    reset_all(5);
    @(posedge clk);

    phase_faults();
    reset_all(3);
    phase_formats();
    reset_all(3);
    phase_queries(40, 60);
    reset_all(3);
    ready_pct = 100;
    flush_pct = 100;
    phase_queries(20, 5);
    ready_pct = 50;
    flush_pct = 40;
    reset_all(3);
    phase_four_slots();
    reset_all(3);
    phase_ring_full();
    reset_all(3);
    phase_reset_in_traffic();
    reset_all(3);
    phase_invalidate();
    reset_all(3);
    phase_fatal();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
