// ============================================================================
// tg_regs.sv : AXI4-Lite register file, doorbells and counters
// ============================================================================

module tg_regs
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

           tg_csr_if.regs        csr,
           tg_read_count_if.regs read_count,
    output logic                 irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_BUILD0 = 12'h008;
  localparam logic [11:0] A_BUILD1 = 12'h00C;
  localparam logic [11:0] A_CTRL = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] A_DESC_BASE_LO = 12'h020;
  localparam logic [11:0] A_DESC_BASE_HI = 12'h024;
  localparam logic [11:0] A_DESC_SIZE = 12'h028;
  localparam logic [11:0] A_DESC_PROD = 12'h02C;
  localparam logic [11:0] A_DESC_CONS = 12'h030;
  localparam logic [11:0] A_CMPL_BASE_LO = 12'h040;
  localparam logic [11:0] A_CMPL_BASE_HI = 12'h044;
  localparam logic [11:0] A_CMPL_SIZE = 12'h048;
  localparam logic [11:0] A_CMPL_PROD = 12'h04C;
  localparam logic [11:0] A_CMPL_CONS = 12'h050;

  localparam logic [3:0] PAGE_LANE = 4'h1;
  localparam logic [3:0] PAGE_SLOT = 4'h2;

  localparam logic [5:0] S_Q_STATE = 6'h00;
  localparam logic [5:0] S_Q_ABORT = 6'h04;
  localparam logic [5:0] S_OUT_PROD = 6'h08;
  localparam logic [5:0] S_OUT_CONS = 6'h0C;
  localparam logic [5:0] S_CYCLES_LO = 6'h10;
  localparam logic [5:0] S_CYCLES_HI = 6'h14;
  localparam logic [5:0] S_READS_LO = 6'h18;
  localparam logic [5:0] S_READS_HI = 6'h1C;
  localparam logic [5:0] S_COUNT_LO = 6'h20;
  localparam logic [5:0] S_COUNT_HI = 6'h24;

  localparam logic [31:0] ID_VALUE = 32'h5447_5743;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD0_VALUE = {8'(LEVELS), 8'(BLOCK_IDS), 8'(CTX_PER_LANE), 8'(LANES)};
  localparam logic [31:0] BUILD1_VALUE = {8'(RELATIONS), 4'(ATOMS), 4'(QUERIES), 16'(CACHE_KIB)};

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int INVAL_HOLD = 4;
  localparam int READ_INC_W = 6;

  typedef enum logic [2:0] {
    CNT_NONE,
    CNT_LANE,
    CNT_CYCLES,
    CNT_READS,
    CNT_COUNT
  } counter_e;

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic                                     ctrl_enable;
  logic    [                     1:0]       irq_status;
  logic    [                     1:0]       irq_enable;
  logic    [              ADDR_W-1:6]       desc_base;
  logic    [                     4:0]       desc_log2;
  logic    [                    31:0]       desc_prod;
  logic    [              ADDR_W-1:6]       cmpl_base;
  logic    [                     4:0]       cmpl_log2;
  logic    [                    31:0]       cmpl_cons;
  logic    [             QUERIES-1:0][31:0] out_cons;
  logic    [             QUERIES-1:0]       abort_pulse;
  logic    [             QUERIES-1:0]       abort_pending;
  logic                                     invalidate_pulse;
  logic    [$clog2(INVAL_HOLD+1)-1:0]       inval_hold;
  logic                                     invalidating;
  logic                                     fatal_seen;
  logic                                     desc_pending;
  qstate_e [             QUERIES-1:0]       state_seen;
  qstate_e [             QUERIES-1:0]       state_now;
  logic    [             QUERIES-1:0]       slot_busy;
  logic    [             QUERIES-1:0]       slot_start;
  logic    [             QUERIES-1:0]       slot_timed;

  logic    [               LANES-1:0][31:0] lane_latch;
  logic    [             QUERIES-1:0][31:0] cycles_latch;
  logic    [             QUERIES-1:0][31:0] reads_latch;
  logic    [             QUERIES-1:0][31:0] count_latch;

  logic    [               LANES-1:0][63:0] lane_value;
  logic    [             QUERIES-1:0][63:0] cycles_value;
  logic    [             QUERIES-1:0][63:0] reads_value;

  // The cycle count ends when the query enters RECORD, so the completion
  // record and CYCLES agree
  for (genvar q = 0; q < QUERIES; q++) begin : g_slot_state
    assign slot_busy[q]  = state_now[q] != QS_FREE;
    assign slot_timed[q] = slot_busy[q] && state_now[q] != QS_RECORD;
    assign slot_start[q] = slot_busy[q] && state_seen[q] == QS_FREE;
  end

  // ==========================================================================
  // Write channel
  // ==========================================================================
  logic                   aw_held;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic                   w_held;
  logic [           31:0] w_data;
  logic [            3:0] w_strb;
  logic                   b_pending;
  logic [            1:0] b_resp;
  logic                   wr_fire;

  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_bvalid  = rst_n && b_pending;
  assign s_axil_bresp   = b_resp;
  assign wr_fire        = aw_held && w_held && !b_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else begin
        aw_held <= aw_held && !wr_fire;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else begin
        w_held <= w_held && !wr_fire;
      end

      if (wr_fire) begin
        b_pending <= 1'b1;
      end else if (s_axil_bready) begin
        b_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Write decode
  logic       wr_mapped;
  logic       wr_lane_page;
  logic       wr_slot_page;
  logic [1:0] wr_slot;
  logic [5:0] wr_offset;

  assign wr_lane_page = aw_addr[11:8] == PAGE_LANE && 32'(aw_addr[7:3]) < LANES;
  assign wr_slot_page = aw_addr[11:8] == PAGE_SLOT && aw_addr[5:0] <= S_COUNT_HI + 6'd3;
  assign wr_slot      = aw_addr[7:6];
  assign wr_offset    = {aw_addr[5:2], 2'b00};

  always_comb begin
    unique case ({
      aw_addr[11:2], 2'b00
    })
      A_ID, A_VERSION, A_BUILD0, A_BUILD1, A_CTRL, A_STATUS, A_IRQ_STATUS, A_IRQ_ENABLE,
      A_DESC_BASE_LO, A_DESC_BASE_HI, A_DESC_SIZE, A_DESC_PROD, A_DESC_CONS,
      A_CMPL_BASE_LO, A_CMPL_BASE_HI, A_CMPL_SIZE, A_CMPL_PROD, A_CMPL_CONS:
      wr_mapped = 1'b1;
      default: wr_mapped = wr_lane_page || wr_slot_page;
    endcase
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      b_resp <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // ==========================================================================
  // Control and ring registers
  // ==========================================================================
  logic        wr_global;
  logic [31:0] wmask;
  logic        inval_request;
  logic        inval_allowed;

  assign wr_global = wr_fire && aw_addr[11:8] == 4'h0;
  assign wmask = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  assign inval_request = wr_global && {aw_addr[7:2], 2'b00} == A_CTRL[7:0] && w_strb[0]
                         && w_data[1];
  assign inval_allowed = !(|slot_busy) && !desc_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      irq_enable  <= '0;
      desc_base   <= '0;
      desc_log2   <= '0;
      desc_prod   <= '0;
      cmpl_base   <= '0;
      cmpl_log2   <= '0;
      cmpl_cons   <= '0;
    end else if (wr_global) begin
      unique case ({
        aw_addr[7:2], 2'b00
      })
        A_CTRL[7:0]: ctrl_enable <= w_strb[0] ? w_data[0] : ctrl_enable;
        A_IRQ_ENABLE[7:0]: irq_enable <= (irq_enable & ~wmask[1:0]) | (w_data[1:0] & wmask[1:0]);
        A_DESC_BASE_LO[7:0]:
        desc_base[31:6] <= (desc_base[31:6] & ~wmask[31:6]) | (w_data[31:6] & wmask[31:6]);
        A_DESC_BASE_HI[7:0]:
        desc_base[47:32] <= (desc_base[47:32] & ~wmask[15:0]) | (w_data[15:0] & wmask[15:0]);
        A_DESC_SIZE[7:0]: desc_log2 <= (desc_log2 & ~wmask[4:0]) | (w_data[4:0] & wmask[4:0]);
        A_DESC_PROD[7:0]: desc_prod <= (desc_prod & ~wmask) | (w_data & wmask);
        A_CMPL_BASE_LO[7:0]:
        cmpl_base[31:6] <= (cmpl_base[31:6] & ~wmask[31:6]) | (w_data[31:6] & wmask[31:6]);
        A_CMPL_BASE_HI[7:0]:
        cmpl_base[47:32] <= (cmpl_base[47:32] & ~wmask[15:0]) | (w_data[15:0] & wmask[15:0]);
        A_CMPL_SIZE[7:0]: cmpl_log2 <= (cmpl_log2 & ~wmask[4:0]) | (w_data[4:0] & wmask[4:0]);
        A_CMPL_CONS[7:0]: cmpl_cons <= (cmpl_cons & ~wmask) | (w_data & wmask);
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  logic [1:0] irq_set;
  logic [1:0] irq_clear;

  // A read in the cycle of the event already shows the bit, so that
  // IRQ_STATUS.COMPLETION appears together with the new CMPL_PROD
  assign irq_set = {csr.fatal && !fatal_seen, csr.cmpl_event};
  assign irq_clear = (wr_global && {aw_addr[7:2], 2'b00} == A_IRQ_STATUS[7:0])
                     ? w_data[1:0] & wmask[1:0] : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      fatal_seen <= 1'b0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      fatal_seen <= csr.fatal;
      irq        <= |(irq_status & irq_enable);
    end
  end

  // ==========================================================================
  // Invalidate
  // ==========================================================================
  // Descriptor fetch is held off from the pulse until the cache reports busy,
  // because the cache raises invalidate_busy a cycle or two after the pulse.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalidate_pulse <= 1'b0;
      inval_hold       <= '0;
      invalidating     <= 1'b0;
      desc_pending     <= 1'b0;
    end else begin
      invalidate_pulse <= inval_request && inval_allowed;
      if (inval_request && inval_allowed) begin
        inval_hold <= ($bits(inval_hold))'(INVAL_HOLD);
      end else if (inval_hold != '0) begin
        inval_hold <= inval_hold - 1'b1;
      end
      invalidating <= (inval_request && inval_allowed) || inval_hold != '0 || csr.invalidate_busy;
      desc_pending <= desc_prod != csr.desc_cons;
    end
  end

  // ==========================================================================
  // Query slots
  // ==========================================================================
  logic               wr_slot_fire;
  logic [QUERIES-1:0] abort_request;

  assign wr_slot_fire = wr_fire && wr_slot_page;

  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    logic running;
    logic loading;

    assign running = state_now[q] == QS_RUN || state_now[q] == QS_DRAIN;
    assign loading = state_now[q] == QS_LOAD;
    assign abort_request[q] = wr_slot_fire && wr_slot == 2'(q) && wr_offset == S_Q_ABORT
                              && w_strb[0] && w_data[0];

    // An abort written while the plan loads is held until the slot runs
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        abort_pulse[q]   <= 1'b0;
        abort_pending[q] <= 1'b0;
        out_cons[q]      <= '0;
        state_now[q]     <= QS_FREE;
        state_seen[q]    <= QS_FREE;
      end else begin
        abort_pulse[q]   <= running && (abort_request[q] || abort_pending[q]);
        abort_pending[q] <= loading && (abort_request[q] || abort_pending[q]);
        state_now[q]     <= csr.q_state[q];
        state_seen[q]    <= state_now[q];
        // OUT_CONS stays zero while the plan loads, so that a late host write
        // for the slot's previous query cannot reach the new one
        if (slot_start[q] || loading) begin
          out_cons[q] <= '0;
        end else if (wr_slot_fire && wr_slot == 2'(q) && wr_offset == S_OUT_CONS) begin
          out_cons[q] <= (out_cons[q] & ~wmask) | (w_data & wmask);
        end
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic        [     LANES-1:0]                 lane_busy_seen;
  logic        [READ_PORTS-1:0]                 rc_valid;
  read_count_t [READ_PORTS-1:0]                 rc_count;
  logic        [   QUERIES-1:0][READ_INC_W-1:0] reads_inc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_busy_seen <= '0;
      rc_valid       <= '0;
      reads_inc      <= '0;
    end else begin
      lane_busy_seen <= csr.lane_busy;
      rc_valid       <= read_count.valid;
      for (int q = 0; q < QUERIES; q++) begin
        logic [READ_INC_W-1:0] sum;
        sum = '0;
        for (int p = 0; p < READ_PORTS; p++) begin
          if (rc_valid[p] && rc_count[p].query == QID_W'(q)) begin
            sum = sum + READ_INC_W'(rc_count[p].lines);
          end
        end
        reads_inc[q] <= sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    rc_count <= read_count.count;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_counter
    tg_regs_counter #(
        .INC_W(1)
    ) u_busy (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(1'b0),
        .inc  (lane_busy_seen[lane]),
        .value(lane_value[lane])
    );
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_slot_counter
    tg_regs_counter #(
        .INC_W(1)
    ) u_cycles (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(slot_start[q]),
        .inc  (slot_timed[q]),
        .value(cycles_value[q])
    );

    tg_regs_counter #(
        .INC_W(READ_INC_W)
    ) u_reads (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(slot_start[q]),
        .inc  (reads_inc[q]),
        .value(reads_value[q])
    );
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================
  logic                   ar_held;
  // Byte addresses inside a word select the same register
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_ADDR_W-1:0] ar_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   r_pending;
  logic [           31:0] r_data;
  logic [            1:0] r_resp;
  logic                   rd_fire;

  assign s_axil_arready = rst_n && !ar_held && !r_pending;
  assign s_axil_rvalid  = rst_n && r_pending;
  assign s_axil_rdata   = r_data;
  assign s_axil_rresp   = r_resp;
  assign rd_fire        = ar_held && !r_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held   <= 1'b0;
      r_pending <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end else begin
        ar_held <= ar_held && !rd_fire;
      end

      if (rd_fire) begin
        r_pending <= 1'b1;
      end else if (s_axil_rready) begin
        r_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Read decode
  logic     [      31:0] rd_data;
  logic                  rd_mapped;
  counter_e              rd_counter;
  logic                  rd_low;
  logic     [LANE_W-1:0] rd_lane;
  logic     [       1:0] rd_slot;
  logic     [       5:0] rd_offset;
  logic     [      31:0] status_word;

  assign rd_lane = LANE_W'(ar_addr[7:3]);
  assign rd_slot = ar_addr[7:6];
  assign rd_offset = {ar_addr[5:2], 2'b00};
  assign status_word = {
    24'b0, slot_busy, 1'b0, invalidating, csr.fatal, desc_pending || |slot_busy
  };

  always_comb begin
    rd_data    = '0;
    rd_mapped  = 1'b1;
    rd_counter = CNT_NONE;
    rd_low     = 1'b0;
    unique case (ar_addr[11:8])
      4'h0: begin
        unique case ({
          ar_addr[7:2], 2'b00
        })
          A_ID[7:0]:           rd_data = ID_VALUE;
          A_VERSION[7:0]:      rd_data = VERSION_VALUE;
          A_BUILD0[7:0]:       rd_data = BUILD0_VALUE;
          A_BUILD1[7:0]:       rd_data = BUILD1_VALUE;
          A_CTRL[7:0]:         rd_data = {31'b0, ctrl_enable};
          A_STATUS[7:0]:       rd_data = status_word;
          A_IRQ_STATUS[7:0]:   rd_data = {30'b0, irq_status | irq_set};
          A_IRQ_ENABLE[7:0]:   rd_data = {30'b0, irq_enable};
          A_DESC_BASE_LO[7:0]: rd_data = {desc_base[31:6], 6'b0};
          A_DESC_BASE_HI[7:0]: rd_data = {16'b0, desc_base[47:32]};
          A_DESC_SIZE[7:0]:    rd_data = {27'b0, desc_log2};
          A_DESC_PROD[7:0]:    rd_data = desc_prod;
          A_DESC_CONS[7:0]:    rd_data = csr.desc_cons;
          A_CMPL_BASE_LO[7:0]: rd_data = {cmpl_base[31:6], 6'b0};
          A_CMPL_BASE_HI[7:0]: rd_data = {16'b0, cmpl_base[47:32]};
          A_CMPL_SIZE[7:0]:    rd_data = {27'b0, cmpl_log2};
          A_CMPL_PROD[7:0]:    rd_data = csr.cmpl_prod;
          A_CMPL_CONS[7:0]:    rd_data = cmpl_cons;
          default:             rd_mapped = 1'b0;
        endcase
      end
      PAGE_LANE: begin
        if (32'(ar_addr[7:3]) < LANES) begin
          rd_counter = CNT_LANE;
          rd_low     = !ar_addr[2];
          rd_data    = ar_addr[2] ? lane_latch[rd_lane] : lane_value[rd_lane][31:0];
        end else begin
          rd_mapped = 1'b0;
        end
      end
      PAGE_SLOT: begin
        unique case (rd_offset)
          S_Q_STATE: begin
            rd_data = {csr.q_tag[rd_slot], 8'b0, csr.q_status[rd_slot], 1'b0, csr.q_state[rd_slot]};
          end
          S_Q_ABORT:   rd_data = '0;
          S_OUT_PROD:  rd_data = csr.out_prod[rd_slot];
          S_OUT_CONS:  rd_data = out_cons[rd_slot];
          S_CYCLES_LO: begin
            rd_counter = CNT_CYCLES;
            rd_low     = 1'b1;
            rd_data    = cycles_value[rd_slot][31:0];
          end
          S_CYCLES_HI: rd_data = cycles_latch[rd_slot];
          S_READS_LO: begin
            rd_counter = CNT_READS;
            rd_low     = 1'b1;
            rd_data    = reads_value[rd_slot][31:0];
          end
          S_READS_HI:  rd_data = reads_latch[rd_slot];
          S_COUNT_LO: begin
            rd_counter = CNT_COUNT;
            rd_low     = 1'b1;
            rd_data    = csr.q_count[rd_slot][31:0];
          end
          S_COUNT_HI:  rd_data = count_latch[rd_slot];
          default:     rd_mapped = 1'b0;
        endcase
      end
      default: rd_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      r_data <= rd_mapped ? rd_data : 32'b0;
      r_resp <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // High word latches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_latch   <= '0;
      cycles_latch <= '0;
      reads_latch  <= '0;
      count_latch  <= '0;
    end else if (rd_fire && rd_low) begin
      unique case (rd_counter)
        CNT_LANE: lane_latch[rd_lane] <= lane_value[rd_lane][63:32];
        CNT_CYCLES: cycles_latch[rd_slot] <= cycles_value[rd_slot][63:32];
        CNT_READS: reads_latch[rd_slot] <= reads_value[rd_slot][63:32];
        CNT_COUNT: count_latch[rd_slot] <= csr.q_count[rd_slot][63:32];
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Settings out
  // ==========================================================================
  assign csr.enable     = ctrl_enable && !invalidating;
  assign csr.desc_base  = {desc_base, 6'b0};
  assign csr.desc_log2  = desc_log2;
  assign csr.desc_prod  = desc_prod;
  assign csr.cmpl_base  = {cmpl_base, 6'b0};
  assign csr.cmpl_log2  = cmpl_log2;
  assign csr.cmpl_cons  = cmpl_cons;
  assign csr.out_cons   = out_cons;
  assign csr.abort      = abort_pulse;
  assign csr.invalidate = invalidate_pulse;
  assign csr.q_cycles   = cycles_value;
  assign csr.q_reads    = reads_value;

  // Protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
