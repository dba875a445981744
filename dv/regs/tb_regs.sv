// ============================================================================
// tb_regs.sv : Register unit testbench
// ============================================================================

module tb_regs;
  import tg_pkg::*;

  localparam int WATCHDOG = 200000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [           31:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [           31:0] rdata;
  logic [            1:0] rresp;
  logic                   irq;

  tg_csr_if csr ();
  tg_read_count_if read_count ();

  tg_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b010),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .csr           (csr.regs),
      .read_count    (read_count.regs),
      .irq           (irq)
  );

  // ==========================================================================
  // Register map, from the interface datasheet
  // ==========================================================================
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] BUILD0 = 12'h008;
  localparam logic [11:0] BUILD1 = 12'h00C;
  localparam logic [11:0] CTRL = 12'h010;
  localparam logic [11:0] STATUS = 12'h014;
  localparam logic [11:0] IRQ_STATUS = 12'h018;
  localparam logic [11:0] IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] DESC_BASE_LO = 12'h020;
  localparam logic [11:0] DESC_BASE_HI = 12'h024;
  localparam logic [11:0] DESC_SIZE = 12'h028;
  localparam logic [11:0] DESC_PROD = 12'h02C;
  localparam logic [11:0] DESC_CONS = 12'h030;
  localparam logic [11:0] CMPL_BASE_LO = 12'h040;
  localparam logic [11:0] CMPL_BASE_HI = 12'h044;
  localparam logic [11:0] CMPL_SIZE = 12'h048;
  localparam logic [11:0] CMPL_PROD = 12'h04C;
  localparam logic [11:0] CMPL_CONS = 12'h050;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  function automatic logic [11:0] lane_reg(int lane, int high);
    return 12'(12'h100 + 8 * lane + 4 * high);
  endfunction

  function automatic logic [11:0] slot_reg(int q, int offset);
    return 12'(12'h200 + 12'h40 * q + offset);
  endfunction

  localparam int Q_STATE = 'h00;
  localparam int Q_ABORT = 'h04;
  localparam int OUT_PROD = 'h08;
  localparam int OUT_CONS = 'h0C;
  localparam int CYCLES_LO = 'h10;
  localparam int CYCLES_HI = 'h14;
  localparam int READS_LO = 'h18;
  localparam int READS_HI = 'h1C;
  localparam int COUNT_LO = 'h20;
  localparam int COUNT_HI = 'h24;

  // ==========================================================================
  // Status inputs driven by the testbench
  // ==========================================================================
  qstate_e [QUERIES-1:0] q_state;
  logic    [  LANES-1:0] lane_busy;
  logic    [       31:0] desc_cons;

  assign csr.q_state   = q_state;
  assign csr.lane_busy = lane_busy;
  assign csr.desc_cons = desc_cons;

  // The other units are reset with this one
  task automatic inputs_reset();
    q_state             <= '{default: QS_FREE};
    lane_busy           <= '0;
    desc_cons           <= '0;
    csr.cmpl_prod       <= '0;
    csr.q_status        <= '{default: ST_OK};
    csr.q_tag           <= '0;
    csr.cmpl_event      <= 1'b0;
    csr.fatal           <= 1'b0;
    csr.out_prod        <= '0;
    csr.q_count         <= '0;
    csr.invalidate_busy <= 1'b0;
    read_count.valid    <= '0;
    read_count.count    <= '0;
  endtask

  // ==========================================================================
  // Reference counters
  // ==========================================================================
  logic    [  LANES-1:0][63:0] ref_lane;
  logic    [QUERIES-1:0][63:0] ref_cycles;
  logic    [QUERIES-1:0][63:0] ref_reads;
  qstate_e [QUERIES-1:0]       prev_state;
  int                          abort_seen      [QUERIES];
  int                          invalidate_seen;
  int                          errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_lane   <= '0;
      ref_cycles <= '0;
      ref_reads  <= '0;
      prev_state <= '{default: QS_FREE};
    end else begin
      for (int l = 0; l < LANES; l++) begin
        ref_lane[l] <= ref_lane[l] + 64'(lane_busy[l]);
      end

      for (int q = 0; q < QUERIES; q++) begin
        logic [63:0] reads;
        reads = ref_reads[q];
        prev_state[q] <= q_state[q];
        if (q_state[q] != QS_FREE && prev_state[q] == QS_FREE) begin
          ref_cycles[q] <= 64'd1;
          reads = '0;
        end else if (q_state[q] != QS_FREE && q_state[q] != QS_RECORD) begin
          // The query ends when it enters RECORD
          ref_cycles[q] <= ref_cycles[q] + 64'd1;
        end
        for (int p = 0; p < READ_PORTS; p++) begin
          if (read_count.valid[p] && read_count.count[p].query == QID_W'(q)) begin
            reads = reads + 64'(read_count.count[p].lines);
          end
        end
        ref_reads[q] <= reads;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        if (csr.abort[q]) abort_seen[q]++;
      end
      if (csr.invalidate) invalidate_seen++;
    end
  end

  // ==========================================================================
  // Host port
  // ==========================================================================
  int backpressure;

  task automatic idle_bus();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    awaddr  <= '0;
    araddr  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
  endtask

  // order 0: address first, 1: data first, 2: together
  task automatic write_order(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input int order, output logic [1:0] resp);
    fork
      begin
        if (order == 1) repeat (1 + $urandom_range(3)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        if (order == 0) repeat (1 + $urandom_range(3)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    do begin
      bready <= ($urandom_range(99) >= backpressure);
      @(posedge clk);
    end while (!(bvalid && bready));
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_order(addr, data, 4'hF, $urandom_range(2), resp);
    if (resp !== OKAY) begin
      errors++;
      $error("write 0x%03x answered %0d", addr, resp);
    end
  endtask

  task automatic read_resp(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    if (backpressure != 0) repeat ($urandom_range(2)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do begin
      rready <= ($urandom_range(99) >= backpressure);
      @(posedge clk);
    end while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_resp(addr, data, resp);
    if (resp !== OKAY || data !== expected) begin
      errors++;
      $error("%s: read 0x%03x gave 0x%08x resp %0d, expected 0x%08x", what, addr, data, resp,
             expected);
    end
  endtask

  task automatic expect_slverr(input logic [11:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_resp(addr, data, resp);
    if (resp !== SLVERR) begin
      errors++;
      $error("read of unmapped 0x%03x answered %0d", addr, resp);
    end
    write_order(addr, $urandom, 4'hF, $urandom_range(2), resp);
    if (resp !== SLVERR) begin
      errors++;
      $error("write of unmapped 0x%03x answered %0d", addr, resp);
    end
  endtask

  task automatic expect_counter(input logic [11:0] low_addr, input logic [63:0] expected,
                                input string what);
    expect_reg(low_addr, expected[31:0], {what, " low"});
    expect_reg(low_addr + 12'd4, expected[63:32], {what, " high"});
  endtask

  function automatic bit mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word <= 12'h030) return 1;
    if (word >= 12'h040 && word <= 12'h050) return 1;
    if (word >= 12'h100 && word < 12'h100 + 12'(8 * LANES)) return 1;
    if (word >= 12'h200 && word < 12'h300 && word[5:0] <= 6'h24) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic check_reset_values();
    expect_reg(ID, 32'h5447_5743, "ID");
    expect_reg(VERSION, 32'h0001_0000, "VERSION");
    expect_reg(BUILD0, {8'(LEVELS), 8'(BLOCK_IDS), 8'(CTX_PER_LANE), 8'(LANES)}, "BUILD0");
    expect_reg(BUILD1, {8'(RELATIONS), 4'(ATOMS), 4'(QUERIES), 16'(CACHE_KIB)}, "BUILD1");
    expect_reg(CTRL, 0, "CTRL");
    expect_reg(STATUS, 0, "STATUS");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(DESC_BASE_LO, 0, "DESC_BASE_LO");
    expect_reg(DESC_BASE_HI, 0, "DESC_BASE_HI");
    expect_reg(DESC_SIZE, 0, "DESC_SIZE");
    expect_reg(DESC_PROD, 0, "DESC_PROD");
    expect_reg(DESC_CONS, 0, "DESC_CONS");
    expect_reg(CMPL_BASE_LO, 0, "CMPL_BASE_LO");
    expect_reg(CMPL_BASE_HI, 0, "CMPL_BASE_HI");
    expect_reg(CMPL_SIZE, 0, "CMPL_SIZE");
    expect_reg(CMPL_PROD, 0, "CMPL_PROD");
    expect_reg(CMPL_CONS, 0, "CMPL_CONS");
    for (int l = 0; l < LANES; l++) begin
      expect_counter(lane_reg(l, 0), 0, $sformatf("lane %0d busy", l));
    end
    for (int q = 0; q < QUERIES; q++) begin
      expect_reg(slot_reg(q, Q_STATE), 0, "Q_STATE");
      expect_reg(slot_reg(q, Q_ABORT), 0, "Q_ABORT");
      expect_reg(slot_reg(q, OUT_PROD), 0, "OUT_PROD");
      expect_reg(slot_reg(q, OUT_CONS), 0, "OUT_CONS");
      expect_counter(slot_reg(q, CYCLES_LO), 0, "CYCLES");
      expect_counter(slot_reg(q, READS_LO), 0, "READS");
      expect_counter(slot_reg(q, COUNT_LO), 0, "COUNT");
    end
    if (irq !== 1'b0) begin
      errors++;
      $error("irq high after reset");
    end
    if (csr.enable !== 1'b0 || csr.abort !== '0 || csr.invalidate !== 1'b0) begin
      errors++;
      $error("settings not at reset values");
    end
  endtask

  // Every register is written with all ones, then with a random value under
  // random byte strobes, and read back.
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
  } rw_t;

  task automatic check_access();
    rw_t rw[$];
    logic [11:0] ro[$];
    rw.push_back('{CTRL, 32'h0000_0001});
    rw.push_back('{IRQ_ENABLE, 32'h0000_0003});
    rw.push_back('{DESC_BASE_LO, 32'hFFFF_FFC0});
    rw.push_back('{DESC_BASE_HI, 32'h0000_FFFF});
    rw.push_back('{DESC_SIZE, 32'h0000_001F});
    rw.push_back('{DESC_PROD, 32'hFFFF_FFFF});
    rw.push_back('{CMPL_BASE_LO, 32'hFFFF_FFC0});
    rw.push_back('{CMPL_BASE_HI, 32'h0000_FFFF});
    rw.push_back('{CMPL_SIZE, 32'h0000_001F});
    rw.push_back('{CMPL_CONS, 32'hFFFF_FFFF});
    for (int q = 0; q < QUERIES; q++) rw.push_back('{slot_reg(q, OUT_CONS), 32'hFFFF_FFFF});

    foreach (rw[i]) begin
      logic [31:0] value;
      logic [31:0] next;
      logic [ 3:0] strb;
      logic [ 1:0] resp;
      logic [31:0] byte_mask;
      write(rw[i].addr, 32'hFFFF_FFFF);
      expect_reg(rw[i].addr, rw[i].mask, "all ones");
      value = rw[i].mask;
      next = $urandom;
      strb = 4'($urandom);
      byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      write_order(rw[i].addr, next, strb, $urandom_range(2), resp);
      value = ((value & ~byte_mask) | (next & byte_mask)) & rw[i].mask;
      expect_reg(rw[i].addr, value, "byte strobes");
      write(rw[i].addr, 32'h0);
      expect_reg(rw[i].addr, 32'h0, "cleared");
    end

    // CTRL.INVALIDATE reads back as zero
    write(CTRL, 32'h0000_0002);
    expect_reg(CTRL, 32'h0, "INVALIDATE reads 0");
    repeat (8) @(posedge clk);

    // Read-only registers ignore writes and answer OKAY
    ro = '{ID, VERSION, BUILD0, BUILD1, STATUS, DESC_CONS, CMPL_PROD};
    foreach (ro[i]) begin
      logic [31:0] prior;
      logic [31:0] after;
      logic [ 1:0] resp;
      read_resp(ro[i], prior, resp);
      write(ro[i], ~prior);
      read_resp(ro[i], after, resp);
      if (after !== prior) begin
        errors++;
        $error("read-only 0x%03x changed by a write", ro[i]);
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      write(slot_reg(q, Q_STATE), 32'hFFFF_FFFF);
      write(slot_reg(q, OUT_PROD), 32'hFFFF_FFFF);
      write(slot_reg(q, CYCLES_LO), 32'hFFFF_FFFF);
      write(slot_reg(q, COUNT_HI), 32'hFFFF_FFFF);
      expect_reg(slot_reg(q, OUT_PROD), 0, "OUT_PROD after write");
      expect_counter(slot_reg(q, CYCLES_LO), 0, "CYCLES after write");
    end
    write(lane_reg(0, 0), 32'hFFFF_FFFF);
    expect_counter(lane_reg(0, 0), 0, "lane busy after write");

    // Unmapped addresses
    expect_slverr(12'h034);
    expect_slverr(12'h03C);
    expect_slverr(12'h054);
    expect_slverr(12'h0FC);
    expect_slverr(12'h100 + 12'(8 * LANES));
    expect_slverr(12'h1FC);
    expect_slverr(slot_reg(0, 'h28));
    expect_slverr(slot_reg(3, 'h3C));
    expect_slverr(12'h300);
    expect_slverr(12'hFFC);
    for (int i = 0; i < 40; i++) begin
      logic [11:0] addr;
      addr = 12'($urandom);
      if (!mapped(addr)) expect_slverr(addr);
    end
  endtask

  // Settings out follow the registers
  task automatic check_settings();
    write(DESC_BASE_LO, 32'h1234_5678);
    write(DESC_BASE_HI, 32'h0000_ABCD);
    write(DESC_SIZE, 32'd7);
    write(DESC_PROD, 32'd99);
    write(CMPL_BASE_LO, 32'h8765_4321);
    write(CMPL_BASE_HI, 32'h0000_1357);
    write(CMPL_SIZE, 32'd3);
    write(CMPL_CONS, 32'd5);
    write(CTRL, 32'd1);
    repeat (2) @(posedge clk);
    if (csr.desc_base !== 48'hABCD_1234_5640 || csr.desc_log2 !== 5'd7 || csr.desc_prod !== 32'd99
        || csr.cmpl_base !== 48'h1357_8765_4300 || csr.cmpl_log2 !== 5'd3 || csr.cmpl_cons !== 32'd5
        || csr.enable !== 1'b1) begin
      errors++;
      $error("settings out differ from the registers");
    end
    desc_cons     <= 32'd99;
    csr.cmpl_prod <= 32'd6;
    repeat (3) @(posedge clk);
    expect_reg(DESC_CONS, 32'd99, "DESC_CONS");
    expect_reg(CMPL_PROD, 32'd6, "CMPL_PROD");
  endtask

  // Interrupt status and enable
  task automatic check_irq();
    write(IRQ_ENABLE, 32'h0);
    @(posedge clk);
    csr.cmpl_event <= 1'b1;
    @(posedge clk);
    csr.cmpl_event <= 1'b0;
    repeat (3) @(posedge clk);
    expect_reg(IRQ_STATUS, 32'h1, "COMPLETION set");
    if (irq !== 1'b0) begin
      errors++;
      $error("irq high with the source disabled");
    end
    write(IRQ_ENABLE, 32'h1);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $error("irq low with COMPLETION enabled");
    end
    write(IRQ_STATUS, 32'h2);
    expect_reg(IRQ_STATUS, 32'h1, "W1C of the other bit");
    write(IRQ_STATUS, 32'h1);
    expect_reg(IRQ_STATUS, 32'h0, "W1C of COMPLETION");
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq high after W1C");
    end

    // FATAL is a level; the status bit is set once on its rise
    csr.fatal <= 1'b1;
    repeat (3) @(posedge clk);
    expect_reg(IRQ_STATUS, 32'h2, "FATAL set");
    expect_reg(STATUS, 32'h2, "STATUS.FATAL");
    write(IRQ_ENABLE, 32'h2);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $error("irq low with FATAL enabled");
    end
    write(IRQ_STATUS, 32'h2);
    expect_reg(IRQ_STATUS, 32'h0, "FATAL cleared while the level holds");
    csr.fatal <= 1'b0;

    // A set held over the W1C write wins
    csr.cmpl_event <= 1'b1;
    write(IRQ_STATUS, 32'h1);
    csr.cmpl_event <= 1'b0;
    @(posedge clk);
    expect_reg(IRQ_STATUS, 32'h1, "set beats W1C");
    write(IRQ_STATUS, 32'h3);

    // A read decoded in the cycle of the event sees the bit
    begin
      logic [31:0] data;
      logic [ 1:0] resp;
      fork
        read_resp(IRQ_STATUS, data, resp);
        begin
          do @(posedge clk); while (!(arvalid && arready));
          csr.cmpl_event <= 1'b1;
          @(posedge clk);
          csr.cmpl_event <= 1'b0;
        end
      join
      if (data[0] !== 1'b1) begin
        errors++;
        $error("IRQ_STATUS read in the event cycle gave 0x%08x", data);
      end
    end
    write(IRQ_STATUS, 32'h3);
    write(IRQ_ENABLE, 32'h0);
  endtask

  // High words are latched by the low word read
  task automatic check_latch();
    for (int q = 0; q < QUERIES; q++) begin
      logic [63:0] first;
      first = {$urandom, $urandom};
      csr.q_count[q] <= first;
      @(posedge clk);
      expect_reg(slot_reg(q, COUNT_LO), first[31:0], "COUNT low");
      csr.q_count[q] <= {$urandom, $urandom};
      expect_reg(slot_reg(q, COUNT_HI), first[63:32], "COUNT high latched");
      expect_reg(slot_reg(q, COUNT_HI), first[63:32], "COUNT high held");
      csr.out_prod[q] <= $urandom;
      @(posedge clk);
      @(posedge clk);
      expect_reg(slot_reg(q, OUT_PROD), csr.out_prod[q], "OUT_PROD");
      csr.q_tag[q] <= 16'($urandom);
      csr.q_status[q] <= status_e'($urandom_range(7));
      q_state[q] <= QS_FREE;
      @(posedge clk);
      expect_reg(slot_reg(q, Q_STATE), {csr.q_tag[q], 8'b0, csr.q_status[q], 4'(q_state[q])},
                 "Q_STATE");
    end
  endtask

  // Slot counters, OUT_CONS clear and read counts
  task automatic run_slots(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int q;
      q = $urandom_range(QUERIES - 1);
      write(slot_reg(q, OUT_CONS), $urandom);
      q_state[q] <= QS_LOAD;
      repeat (6) @(posedge clk);
      expect_reg(slot_reg(q, OUT_CONS), 0, "OUT_CONS cleared at start");
      write(slot_reg(q, OUT_CONS), $urandom | 1);
      expect_reg(slot_reg(q, OUT_CONS), 0, "OUT_CONS held while loading");
      q_state[q] <= QS_RUN;
      for (int c = 0; c < 50 + $urandom_range(200); c++) begin
        @(posedge clk);
        lane_busy <= LANES'($urandom);
        for (int p = 0; p < READ_PORTS; p++) begin
          read_count.valid[p] <= $urandom_range(1);
          read_count.count[p].query <= QID_W'($urandom_range(QUERIES - 1));
          read_count.count[p].lines <= 4'($urandom_range(8));
        end
        if ($urandom_range(30) == 0) q_state[q] <= qstate_e'(QS_DRAIN + $urandom_range(2));
      end
      @(posedge clk);
      lane_busy <= '0;
      read_count.valid <= '0;
      repeat (6) @(posedge clk);
      q_state[q] <= QS_FREE;
      repeat (6) @(posedge clk);
      for (int s = 0; s < QUERIES; s++) begin
        expect_counter(slot_reg(s, CYCLES_LO), ref_cycles[s], $sformatf("slot %0d cycles", s));
        expect_counter(slot_reg(s, READS_LO), ref_reads[s], $sformatf("slot %0d reads", s));
        if (csr.q_cycles[s] !== ref_cycles[s] || csr.q_reads[s] !== ref_reads[s]) begin
          errors++;
          $error("slot %0d counters out differ", s);
        end
      end
      for (int l = 0; l < LANES; l++) begin
        expect_counter(lane_reg(l, 0), ref_lane[l], $sformatf("lane %0d busy", l));
      end
    end
  endtask

  // Abort pulses follow the slot state
  task automatic check_abort();
    int prior[QUERIES];
    for (int q = 0; q < QUERIES; q++) begin
      prior = abort_seen;
      q_state[q] <= QS_FREE;
      write(slot_reg(q, Q_ABORT), 32'h1);
      q_state[q] <= QS_RUN;
      write(slot_reg(q, Q_ABORT), 32'h0);
      write(slot_reg(q, Q_ABORT), 32'h1);
      q_state[q] <= QS_DRAIN;
      write(slot_reg(q, Q_ABORT), 32'h1);
      q_state[q] <= QS_FLUSH;
      write(slot_reg(q, Q_ABORT), 32'h1);
      q_state[q] <= QS_LOAD;
      write(slot_reg(q, Q_ABORT), 32'h1);
      repeat (5) @(posedge clk);
      if (abort_seen[q] != prior[q] + 2) begin
        errors++;
        $error("slot %0d: %0d aborts while loading, expected 2", q, abort_seen[q] - prior[q]);
      end
      q_state[q] <= QS_RUN;
      repeat (5) @(posedge clk);
      if (abort_seen[q] != prior[q] + 3) begin
        errors++;
        $error("slot %0d: abort held over the load was not sent", q);
      end
      for (int s = 0; s < QUERIES; s++) begin
        if (s != q && abort_seen[s] != prior[s]) begin
          errors++;
          $error("abort of slot %0d reached slot %0d", q, s);
        end
      end
      q_state[q] <= QS_FREE;
    end
  endtask

  // INVALIDATE acts only while the block is idle
  task automatic check_invalidate();
    int prior;
    write(CTRL, 32'h1);
    write(DESC_PROD, desc_cons);
    prior = invalidate_seen;
    q_state[1] <= QS_RUN;
    write(CTRL, 32'h3);
    repeat (4) @(posedge clk);
    if (invalidate_seen != prior) begin
      errors++;
      $error("INVALIDATE acted on with a slot busy");
    end
    q_state[1] <= QS_FREE;
    write(DESC_PROD, desc_cons + 1);
    write(CTRL, 32'h3);
    repeat (4) @(posedge clk);
    if (invalidate_seen != prior) begin
      errors++;
      $error("INVALIDATE acted on with a descriptor waiting");
    end
    write(DESC_PROD, desc_cons);
    fork
      write(CTRL, 32'h3);
      begin
        // Fetch is held off from the pulse until the cache is done
        @(posedge csr.invalidate);
        @(posedge clk);
        csr.invalidate_busy <= 1'b1;
        for (int i = 0; i < 20; i++) begin
          @(posedge clk);
          if (csr.enable !== 1'b0) begin
            errors++;
            $error("enable high while invalidating");
          end
        end
        csr.invalidate_busy <= 1'b0;
      end
    join
    expect_reg(STATUS, 32'h0, "STATUS after invalidate");
    if (invalidate_seen != prior + 1) begin
      errors++;
      $error("INVALIDATE not acted on while idle");
    end
    repeat (4) @(posedge clk);
    if (csr.enable !== 1'b1) begin
      errors++;
      $error("enable not restored after invalidate");
    end
    expect_reg(CTRL, 32'h1, "CTRL after invalidate");
    write(CTRL, 32'h0);
  endtask

  // STATUS bits
  task automatic check_status();
    write(DESC_PROD, desc_cons);
    for (int q = 0; q < QUERIES; q++) begin
      q_state[q] <= QS_RUN;
      repeat (3) @(posedge clk);
      expect_reg(STATUS, 32'h1 | (32'h10 << q), "STATUS slot busy");
      q_state[q] <= QS_FREE;
    end
    write(DESC_PROD, desc_cons + 3);
    expect_reg(STATUS, 32'h1, "STATUS descriptor waiting");
    write(DESC_PROD, desc_cons);
    csr.invalidate_busy <= 1'b1;
    repeat (3) @(posedge clk);
    expect_reg(STATUS, 32'h4, "STATUS invalidating");
    csr.invalidate_busy <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // A read and a write in flight when reset arrives
  task automatic check_reset_in_traffic();
    fork
      begin
        logic [1:0] resp;
        write_order(DESC_PROD, 32'h55, 4'hF, 0, resp);
      end
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        read_resp(ID, data, resp);
      end
      begin
        repeat (2 + $urandom_range(3)) @(posedge clk);
      end
    join_any
    disable fork;
    rst_n <= 1'b0;
    idle_bus();
    inputs_reset();
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      if (rst_n === 1'b0 && (awready || wready || bvalid || arready || rvalid)) begin
        errors++;
        $error("handshake outputs active in reset");
      end
      // IRQ_ENABLE resets to zero, so the interrupt must fall with the reset
      if (i > 0 && rst_n === 1'b0 && irq !== 1'b0) begin
        errors++;
        $error("irq not low in reset");
      end
    end
    // Access in the first cycle after reset
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= ID;
    @(posedge clk);
    if (!arready) begin
      errors++;
      $error("AR not ready in the first cycle after reset");
    end
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    if (rdata !== 32'h5447_5743 || rresp !== OKAY) begin
      errors++;
      $error("first read after reset returned 0x%08x", rdata);
    end
    rready <= 1'b0;
    expect_reg(DESC_PROD, 0, "DESC_PROD after reset");
  endtask

  // First-cycle write after reset
  task automatic check_first_write();
    rst_n <= 1'b0;
    idle_bus();
    inputs_reset();
    repeat (3) @(posedge clk);
    rst_n   <= 1'b1;
    awvalid <= 1'b1;
    awaddr  <= CMPL_CONS;
    wvalid  <= 1'b1;
    wdata   <= 32'hCAFE_F00D;
    wstrb   <= 4'hF;
    @(posedge clk);
    if (!awready || !wready) begin
      errors++;
      $error("AW or W not ready in the first cycle after reset");
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    expect_reg(CMPL_CONS, 32'hCAFE_F00D, "first write after reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors          = 0;
    invalidate_seen = 0;
    foreach (abort_seen[q]) abort_seen[q] = 0;
    backpressure = 0;
    rst_n        = 1'b0;
    idle_bus();
    inputs_reset();

    // Reset with an access waiting in the first cycle after it
    repeat (5) @(posedge clk);
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= VERSION;
    @(posedge clk);
    if (!arready) begin
      errors++;
      $error("AR not ready in the first cycle after reset");
    end
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    if (rdata !== 32'h0001_0000) begin
      errors++;
      $error("first read after reset returned 0x%08x", rdata);
    end
    rready <= 1'b0;

    check_reset_values();
    backpressure = 40;
    check_access();
    check_settings();
    check_irq();
    check_latch();
    check_status();
    check_abort();
    check_invalidate();
    run_slots(12);
    check_reset_in_traffic();
    check_reset_values();
    check_first_write();
    backpressure = 70;
    run_slots(4);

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
