// ============================================================================
// tg_tb_axi_mem.sv : AXI4 memory model over the shared image
// ============================================================================

module tg_tb_axi_mem
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read ports
    input  logic [READ_PORTS-1:0]               arvalid,
    output logic [READ_PORTS-1:0]               arready,
    input  logic [READ_PORTS-1:0][AXI_ID_W-1:0] arid,
    input  logic [READ_PORTS-1:0][  ADDR_W-1:0] araddr,
    input  logic [READ_PORTS-1:0][         7:0] arlen,
    input  logic [READ_PORTS-1:0][         2:0] arsize,
    input  logic [READ_PORTS-1:0][         1:0] arburst,
    output logic [READ_PORTS-1:0]               rvalid,
    input  logic [READ_PORTS-1:0]               rready,
    output logic [READ_PORTS-1:0][AXI_ID_W-1:0] rid,
    output logic [READ_PORTS-1:0][  LINE_W-1:0] rdata,
    output logic [READ_PORTS-1:0][         1:0] rresp,
    output logic [READ_PORTS-1:0]               rlast,

    // write port
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [    LINE_W-1:0] wdata,
    input  logic [LINE_BYTES-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,

    // completed writes, one cycle pulse
    output logic                  wr_done,
    output logic [  AXI_ID_W-1:0] wr_id,
    output logic [    ADDR_W-1:0] wr_addr,
    output logic [    LINE_W-1:0] wr_data,
    output logic [LINE_BYTES-1:0] wr_strb,
    output logic [           1:0] wr_resp
);

  import "DPI-C" function void tg_mem_read_line(
    input longint addr,
    output bit [LINE_W-1:0] data
  );
  import "DPI-C" function void tg_mem_write_line(
    input longint addr,
    input bit [LINE_W-1:0] data,
    input bit [LINE_BYTES-1:0] strb
  );

  localparam int MAX_OUTSTANDING = 64;
  localparam int MAX_RANGES = 16;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned       latency_min = 120;
  int unsigned       latency_max = 200;
  bit                backpressure = 1;
  int unsigned       ready_percent = 70;
  bit [READ_PORTS-1:0] ar_hold = '0;
  int unsigned       r_batch = 0;

  // error ranges [low, high) with their response
  longint            range_low          [MAX_RANGES];
  longint            range_high         [MAX_RANGES];
  logic        [1:0] range_resp         [MAX_RANGES];
  bit                range_write        [MAX_RANGES];
  int                range_count = 0;

  // slow ranges [low, high), whose bursts are answered no earlier than
  // their extra cycles after the AR
  longint            slow_low           [MAX_RANGES];
  longint            slow_high          [MAX_RANGES];
  int unsigned       slow_cycles        [MAX_RANGES];
  int                slow_count = 0;

  // statistics
  longint            cycle;
  longint            beats_total;
  longint            ar_total;
  longint            burst_total;
  longint            first_ar_cycle;
  longint            last_beat_cycle;
  int                errors;

  initial begin
    int unsigned value;
    if ($value$plusargs("LATENCY=%d", value)) begin
      latency_min = value;
      latency_max = value;
    end
    if ($value$plusargs("LAT_MIN=%d", value)) latency_min = value;
    if ($value$plusargs("LAT_MAX=%d", value)) latency_max = value;
    if ($test$plusargs("NO_BACKPRESSURE")) backpressure = 0;
    if ($value$plusargs("R_BATCH=%d", value)) r_batch = value;
    errors = 0;
    clear_stats();
  end

  function automatic void add_error_range(longint low, longint high, logic [1:0] resp,
                                          bit on_write);
    range_low[range_count]   = low;
    range_high[range_count]  = high;
    range_resp[range_count]  = resp;
    range_write[range_count] = on_write;
    range_count++;
  endfunction

  function automatic void clear_error_ranges();
    range_count = 0;
    slow_count  = 0;
  endfunction

  function automatic void add_slow_range(longint low, longint high, int unsigned cycles);
    slow_low[slow_count]    = low;
    slow_high[slow_count]   = high;
    slow_cycles[slow_count] = cycles;
    slow_count++;
  endfunction

  function automatic longint due_for(longint addr, int beats, longint due);
    for (int i = 0; i < slow_count; i++)
    if (addr + 64 * beats > slow_low[i] && addr < slow_high[i] && cycle + slow_cycles[i] > due)
      due = cycle + slow_cycles[i];
    return due;
  endfunction

  function automatic void clear_stats();
    beats_total     = 0;
    ar_total        = 0;
    burst_total     = 0;
    first_ar_cycle  = -1;
    last_beat_cycle = -1;
  endfunction

  function automatic logic [1:0] resp_for(longint addr, bit on_write);
    for (int i = 0; i < range_count; i++)
    if (range_write[i] == on_write && addr + 64 > range_low[i] && addr < range_high[i])
      return range_resp[i];
    return RESP_OKAY;
  endfunction

  function automatic bit draw_ready();
    return !backpressure || ($urandom_range(99) < ready_percent);
  endfunction

  // With r_batch set, no new beat starts in every other run of r_batch cycles
  function automatic bit r_open();
    return r_batch == 0 || (cycle / r_batch) % 2 == 1;
  endfunction

  function automatic void protocol_error(string text);
    errors++;
    $error("axi memory: %s", text);
  endfunction

  // ==========================================================================
  // Read ports
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint              addr;
    int                  beats;
    int                  sent;
    longint              due;
  } burst_t;

  burst_t bursts [READ_PORTS] [$];
  int     current[READ_PORTS];

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
    always @(posedge clk) begin
      if (!rst_n) begin
        bursts[p].delete();
        current[p] = -1;
        arready[p] <= 1'b0;
        rvalid[p]  <= 1'b0;
        rid[p]     <= '0;
        rdata[p]   <= '0;
        rresp[p]   <= '0;
        rlast[p]   <= 1'b0;
      end else begin
        // address handshake
        if (arvalid[p] && arready[p]) begin
          burst_t burst;
          automatic longint addr = longint'(araddr[p]);
          if (arlen[p] > 7) protocol_error($sformatf("port %0d ARLEN %0d above 7", p, arlen[p]));
          if (arsize[p] != 3'd6) protocol_error($sformatf("port %0d ARSIZE %0d", p, arsize[p]));
          if (arburst[p] != 2'd1) protocol_error($sformatf("port %0d ARBURST %0d", p, arburst[p]));
          if (addr[5:0] != 0)
            protocol_error($sformatf("port %0d ARADDR 0x%012x not line aligned", p, addr));
          if ((addr & 4095) + 64 * (arlen[p] + 1) > 4096)
            protocol_error(
                $sformatf(
                "port %0d burst at 0x%012x of %0d beats crosses 4 KiB", p, addr, arlen[p] + 1));
          if (bursts[p].size() >= MAX_OUTSTANDING)
            protocol_error($sformatf(
                           "port %0d has more than %0d bursts outstanding", p, MAX_OUTSTANDING));
          for (int i = 0; i < bursts[p].size(); i++)
          if (bursts[p][i].id == arid[p])
            protocol_error($sformatf("port %0d ARID %0d reused while outstanding", p, arid[p]));
          burst.id    = arid[p];
          burst.addr  = addr;
          burst.beats = arlen[p] + 1;
          burst.sent  = 0;
          burst.due   = due_for(addr, burst.beats, cycle + $urandom_range(latency_max, latency_min));
          bursts[p].push_back(burst);
          ar_total++;
          if (arlen[p] != 0) burst_total++;
          if (first_ar_cycle < 0) first_ar_cycle = cycle;
        end
        arready[p] <= draw_ready() && !ar_hold[p];

        // data handshake
        if (rvalid[p] && rready[p]) begin
          beats_total++;
          last_beat_cycle = cycle;
          bursts[p][current[p]].sent++;
          if (bursts[p][current[p]].sent == bursts[p][current[p]].beats)
            bursts[p].delete(current[p]);
          current[p] = -1;
        end

        // next beat, from any burst that is due
        if (current[p] < 0) begin
          automatic int eligible[$];
          for (int i = 0; i < bursts[p].size(); i++)
          if (bursts[p][i].due <= cycle) eligible.push_back(i);
          // The random draw comes first, so that a run without r_batch keeps
          // its seed's sequence
          if (eligible.size() > 0 && draw_ready() && r_open()) begin
            automatic int                  pick = eligible[$urandom_range(eligible.size()-1)];
            automatic longint              addr = bursts[p][pick].addr + 64 * bursts[p][pick].sent;
            automatic logic   [LINE_W-1:0] line;
            current[p] = pick;
            tg_mem_read_line(addr, line);
            rvalid[p] <= 1'b1;
            rid[p]    <= bursts[p][pick].id;
            rdata[p]  <= line;
            rresp[p]  <= resp_for(addr, 1'b0);
            rlast[p]  <= bursts[p][pick].sent + 1 == bursts[p][pick].beats;
          end else begin
            rvalid[p] <= 1'b0;
            rdata[p]  <= '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint              addr;
  } aw_t;

  typedef struct {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strb;
  } w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint              due;
  } b_t;

  aw_t aw_queue[$];
  w_t  w_queue [$];
  b_t  b_queue [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      wr_done <= 1'b0;
      wr_id   <= '0;
      wr_addr <= '0;
      wr_data <= '0;
      wr_strb <= '0;
      wr_resp <= '0;
    end else begin
      wr_done <= 1'b0;

      if (awvalid && awready) begin
        aw_t aw;
        if (awlen != 0) protocol_error($sformatf("AWLEN %0d, expected 0", awlen));
        if (awsize != 3'd6) protocol_error($sformatf("AWSIZE %0d, expected 6", awsize));
        if (awburst != 2'd1) protocol_error($sformatf("AWBURST %0d, expected INCR", awburst));
        if (awaddr[5:0] != 0) protocol_error($sformatf("AWADDR 0x%012x not line aligned", awaddr));
        if (awid > 4) protocol_error($sformatf("AWID %0d above 4", awid));
        aw.id   = awid;
        aw.addr = longint'(awaddr);
        aw_queue.push_back(aw);
      end
      if (wvalid && wready) begin
        w_t w;
        if (!wlast) protocol_error("WLAST low on a single-beat burst");
        w.data = wdata;
        w.strb = wstrb;
        w_queue.push_back(w);
      end
      awready <= draw_ready();
      wready  <= draw_ready();

      // pair address and data
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        automatic aw_t aw = aw_queue.pop_front();
        automatic w_t w = w_queue.pop_front();
        b_t b;
        b.id   = aw.id;
        b.resp = resp_for(aw.addr, 1'b1);
        b.due  = cycle + $urandom_range(backpressure ? 30 : 4, 2);
        if (b.resp == RESP_OKAY) tg_mem_write_line(aw.addr, w.data, w.strb);
        b_queue.push_back(b);
        wr_done <= 1'b1;
        wr_id   <= aw.id;
        wr_addr <= aw.addr;
        wr_data <= w.data;
        wr_strb <= w.strb;
        wr_resp <= b.resp;
      end

      // responses in order
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
        bvalid <= 1'b0;
      end else if (!bvalid && b_queue.size() > 0 && b_queue[0].due <= cycle && draw_ready()) begin
        bvalid <= 1'b1;
        bid    <= b_queue[0].id;
        bresp  <= b_queue[0].resp;
      end
    end
  end

endmodule
