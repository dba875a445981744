// ============================================================================
// tb_mem.sv : Read port unit testbench
// ============================================================================

module tb_mem;
  import tg_pkg::*;

  // ==========================================================================
  // Address map of the test image
  // ==========================================================================
  // Line bit 41 marks an uncounted command read, bits 40:39 carry the query,
  // and bit 38 selects the region where some lines answer with an error.
  localparam int UNCOUNTED_BIT = 41;
  localparam int QUERY_LSB = 39;
  localparam int ERROR_BIT = 38;
  localparam int MISS_SLOTS = CACHE_BANKS * CACHE_MSHRS;
  localparam int BW_LANES = (LANES < 4) ? LANES : 4;
  localparam int BW_LINES = 1024;
  localparam longint WATCHDOG = 400000;
  localparam int BALANCE_DIV = 6;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tg_fill_if fill ();
  tg_cmd_rd_if cmd_rd ();
  tg_stream_if stream[LANES] ();
  tg_read_count_if read_count ();
  logic [QUERIES-1:0] quiet;

  logic         [READ_PORTS-1:0]                           m_axi_arvalid;
  logic         [READ_PORTS-1:0]                           m_axi_arready;
  logic         [READ_PORTS-1:0][AXI_ID_W-1:0]             m_axi_arid;
  logic         [READ_PORTS-1:0][  ADDR_W-1:0]             m_axi_araddr;
  logic         [READ_PORTS-1:0][         7:0]             m_axi_arlen;
  logic         [READ_PORTS-1:0][         2:0]             m_axi_arsize;
  logic         [READ_PORTS-1:0][         1:0]             m_axi_arburst;
  logic         [READ_PORTS-1:0]                           m_axi_rvalid;
  logic         [READ_PORTS-1:0]                           m_axi_rready;
  logic         [READ_PORTS-1:0][AXI_ID_W-1:0]             m_axi_rid;
  logic         [READ_PORTS-1:0][  LINE_W-1:0]             m_axi_rdata;
  logic         [READ_PORTS-1:0][         1:0]             m_axi_rresp;
  logic         [READ_PORTS-1:0]                           m_axi_rlast;

  // Stream interfaces flattened for the agents
  logic         [     LANES-1:0]                           s_open_valid;
  logic         [     LANES-1:0]                           s_open_ready;
  stream_open_t [     LANES-1:0]                           s_open;
  logic         [     LANES-1:0][ STREAMS-1:0]             s_close;
  logic         [     LANES-1:0][ STREAMS-1:0]             s_data_valid;
  logic         [     LANES-1:0][ STREAMS-1:0]             s_data_ready;
  logic         [     LANES-1:0][ STREAMS-1:0]             s_data_err;
  logic         [     LANES-1:0][ STREAMS-1:0][LINE_W-1:0] s_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign stream[lane].open_valid = s_open_valid[lane];
    assign stream[lane].open       = s_open[lane];
    assign stream[lane].close      = s_close[lane];
    assign stream[lane].data_ready = s_data_ready[lane];
    assign s_open_ready[lane]      = stream[lane].open_ready;
    assign s_data_valid[lane]      = stream[lane].data_valid;
    assign s_data_err[lane]        = stream[lane].data_err;
    assign s_data[lane]            = stream[lane].data;
  end

  always #1 clk = !clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  tg_mem dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill         (fill.mem),
      .cmd_rd       (cmd_rd.mem),
      .stream       (stream),
      .read_count   (read_count.mem),
      .quiet        (quiet),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  int     lat_min = 120;
  int     lat_max = 200;
  int     ar_stall_pct = 20;
  int     r_gap_pct = 15;
  int     fill_stall_pct = 10;
  int     data_stall_pct = 20;
  int     close_permille = 2;
  int     miss_pct = 30;
  int     cmd_pct = 10;
  int     open_pct = 5;
  bit     use_errors = 1'b1;
  bit     gen_on = 1'b0;
  bit     merge_consumer = 1'b0;
  bit     reset_req = 1'b1;
  bit     first_requests = 1'b0;
  logic   [READ_PORTS-1:0] ar_block = '0;

  longint cycle;
  int     errors;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // ==========================================================================
  // Memory image
  // ==========================================================================
  function automatic logic [LINE_W-1:0] image_line(input logic [LINE_ADDR_W-1:0] line);
    logic [63:0] x;
    for (int w = 0; w < LINE_W / 32; w++) begin
      x = {22'b0, line} * 64'h9E37_79B9_7F4A_7C15 + 64'(w) * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 29);
      x = x * 64'h94D0_49BB_1331_11EB;
      image_line[w*32+:32] = x[63:32] ^ x[31:0];
    end
  endfunction

  function automatic logic [1:0] image_resp(input logic [LINE_ADDR_W-1:0] line);
    logic [63:0] x;
    if (!line[ERROR_BIT]) begin
      return 2'b00;
    end
    x = {22'b0, line} * 64'hD6E8_FEB8_6659_FD93;
    case (x[40:38])
      3'd0:    return 2'b10;
      3'd1:    return 2'b11;
      default: return 2'b00;
    endcase
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(input logic [QID_W-1:0] query,
                                                       input bit uncounted, input int span);
    logic [LINE_ADDR_W-1:0] line;
    line = {$urandom(), $urandom()};
    line[LINE_ADDR_W-1:28] = '0;
    if (span > 0) begin
      line[27:0] = line[27:0] & 28'h7FF_FFFF;
    end
    line[UNCOUNTED_BIT]    = uncounted;
    line[QUERY_LSB+:QID_W] = query;
    line[ERROR_BIT]        = use_errors && ($urandom_range(0, 1) == 1);
    return line;
  endfunction

  // ==========================================================================
  // AXI4 read slave model
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    int                     len;
    int                     beat;
    longint                 due;
  } burst_s;

  burst_s slave_q          [READ_PORTS] [$];
  int     slave_cur        [READ_PORTS];
  int     last_rid         [READ_PORTS];
  bit     last_open        [READ_PORTS];

  longint ar_count;
  longint beat_count;
  longint split_count;
  longint interleave_count;
  longint rready_low;
  longint err_lines;
  longint bw_first_ar;
  longint bw_last_r;
  longint bw_beats;
  longint bw_port_beats    [READ_PORTS];
  bit     bw_window;

  task automatic slave_reset();
    for (int p = 0; p < READ_PORTS; p++) begin
      slave_q[p].delete();
      slave_cur[p] = -1;
      last_open[p] = 1'b0;
    end
    m_axi_arready <= '0;
    m_axi_rvalid  <= '0;
  endtask

  task automatic slave_step();
    for (int p = 0; p < READ_PORTS; p++) begin
      burst_s b;
      int     pick;
      int     eligible[$];

      if (!m_axi_rready[p]) begin
        rready_low++;
      end

      // read data accepted
      if (m_axi_rvalid[p] && m_axi_rready[p]) begin
        beat_count++;
        if (bw_window) begin
          bw_beats++;
          bw_port_beats[p]++;
          bw_last_r = cycle;
        end
        slave_q[p][slave_cur[p]].beat++;
        last_rid[p]  = slave_q[p][slave_cur[p]].id;
        last_open[p] = !m_axi_rlast[p];
        if (m_axi_rlast[p]) begin
          slave_q[p].delete(slave_cur[p]);
        end
        slave_cur[p] = -1;
      end

      // address accepted
      if (m_axi_arvalid[p] && m_axi_arready[p]) begin
        logic [LINE_ADDR_W-1:0] line;
        line = m_axi_araddr[p][ADDR_W-1:6];
        ar_count++;
        if (bw_window && (bw_first_ar < 0)) begin
          bw_first_ar = cycle;
        end
        if ((m_axi_arlen[p] < 8'd7) && ((line[5:0] + 6'(m_axi_arlen[p])) == 6'd63)) begin
          split_count++;
        end
        if ((int'(line[5:0]) + int'(m_axi_arlen[p])) > 63) begin
          fail($sformatf("port %0d burst at line %h crosses a 4 KiB page", p, line));
        end
        b.id   = m_axi_arid[p];
        b.line = line;
        b.len  = int'(m_axi_arlen[p]);
        b.beat = 0;
        b.due  = cycle + longint'($urandom_range(lat_min, lat_max));
        slave_q[p].push_back(b);
        if ($test$plusargs("trace"))
          $display("[%0d] AR port %0d id %0d line %h len %0d", cycle, p, b.id, b.line, b.len);
      end

      m_axi_arready[p] <= !ar_block[p] && ($urandom_range(0, 99) >= ar_stall_pct);

      // next read beat
      if (slave_cur[p] < 0) begin
        eligible.delete();
        for (int i = 0; i < slave_q[p].size(); i++) begin
          if (slave_q[p][i].due <= cycle) begin
            eligible.push_back(i);
          end
        end
        if ((eligible.size() > 0) && ($urandom_range(0, 99) >= r_gap_pct)) begin
          pick = eligible[$urandom_range(0, eligible.size()-1)];
          slave_cur[p] = pick;
          b = slave_q[p][pick];
          if (last_open[p] && (b.id != AXI_ID_W'(last_rid[p]))) begin
            interleave_count++;
          end
          m_axi_rvalid[p] <= 1'b1;
          m_axi_rid[p]    <= b.id;
          m_axi_rdata[p]  <= image_line(b.line + LINE_ADDR_W'(b.beat));
          m_axi_rresp[p]  <= image_resp(b.line + LINE_ADDR_W'(b.beat));
          m_axi_rlast[p]  <= (b.beat == b.len);
          if ($test$plusargs("trace"))
            $display(
                "[%0d] R port %0d id %0d line %h beat %0d",
                cycle,
                p,
                b.id,
                b.line + LINE_ADDR_W'(b.beat),
                b.beat
            );
        end else begin
          m_axi_rvalid[p] <= 1'b0;
        end
      end
    end
  endtask

  // ==========================================================================
  // Read count monitor
  // ==========================================================================
  longint counted_lines;

  task automatic count_check();
    for (int p = 0; p < READ_PORTS; p++) begin
      logic [LINE_ADDR_W-1:0] line;
      bit                     expect_count;
      line         = m_axi_araddr[p][ADDR_W-1:6];
      expect_count = m_axi_arvalid[p] && m_axi_arready[p] && !line[UNCOUNTED_BIT];
      if (read_count.valid[p] !== expect_count) begin
        fail($sformatf(
             "port %0d read count valid %b, expected %b", p, read_count.valid[p], expect_count));
      end else if (expect_count) begin
        counted_lines += int'(read_count.count[p].lines);
        if ((read_count.count[p].query != line[QUERY_LSB+:QID_W]) ||
            (read_count.count[p].lines != 4'(m_axi_arlen[p] + 8'd1))) begin
          fail($sformatf(
               "port %0d read count %0d lines of query %0d, expected %0d of %0d",
               p,
               read_count.count[p].lines,
               read_count.count[p].query,
               m_axi_arlen[p] + 8'd1,
               line[QUERY_LSB+:QID_W]
               ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Miss agents
  // ==========================================================================
  bit                       miss_busy [MISS_SLOTS];
  logic   [LINE_ADDR_W-1:0] miss_line [MISS_SLOTS];
  longint                   miss_sent;
  longint                   miss_done;

  task automatic miss_reset();
    for (int m = 0; m < MISS_SLOTS; m++) begin
      miss_busy[m] = 1'b0;
    end
    fill.miss_valid <= '0;
    fill.fill_ready <= '0;
  endtask

  task automatic miss_step(input bit force_new);
    for (int p = 0; p < READ_PORTS; p++) begin
      int slot;

      // fills
      if (fill.fill_valid[p] && fill.fill_ready[p]) begin
        slot = int'({fill.fill[p].bank, fill.fill[p].mshr});
        if (!miss_busy[slot]) begin
          fail($sformatf(
               "fill on channel %0d for idle bank %0d mshr %0d",
               p,
               fill.fill[p].bank,
               fill.fill[p].mshr
               ));
        end else begin
          if (fill.fill[p].data !== image_line(miss_line[slot])) begin
            fail($sformatf("fill data for line %h wrong", miss_line[slot]));
          end
          if (fill.fill[p].err !== (image_resp(miss_line[slot]) != 2'b00)) begin
            fail($sformatf("fill error flag for line %h wrong", miss_line[slot]));
          end
          err_lines += fill.fill[p].err;
          miss_busy[slot] = 1'b0;
          miss_done++;
        end
      end
      fill.fill_ready[p] <= ($urandom_range(0, 99) >= fill_stall_pct);

      // misses
      if (!fill.miss_valid[p] || fill.miss_ready[p]) begin
        fill.miss_valid[p] <= 1'b0;
        if (force_new || (gen_on && ($urandom_range(0, 99) < miss_pct))) begin
          slot = $urandom_range(0, MISS_SLOTS - 1);
          for (int i = 0; (i < MISS_SLOTS) && miss_busy[slot]; i++) begin
            slot = (slot + 1) % MISS_SLOTS;
          end
          if (!miss_busy[slot]) begin
            miss_t m;
            miss_busy[slot] = 1'b1;
            miss_line[slot] = make_line(QID_W'($urandom()), 1'b0, 0);
            m.line = miss_line[slot];
            m.query = miss_line[slot][QUERY_LSB+:QID_W];
            m.bank = BANK_W'(slot >> MSHR_W);
            m.mshr = MSHR_W'(slot);
            fill.miss_valid[p] <= 1'b1;
            fill.miss[p]       <= m;
            miss_sent++;
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Command agent
  // ==========================================================================
  bit                       cmd_busy [CMD_READS];
  logic   [LINE_ADDR_W-1:0] cmd_line [CMD_READS];
  longint                   cmd_sent;
  longint                   cmd_done;

  task automatic cmd_reset();
    for (int t = 0; t < CMD_READS; t++) begin
      cmd_busy[t] = 1'b0;
    end
    cmd_rd.req_valid <= 1'b0;
  endtask

  task automatic cmd_step(input bit force_new);
    if (cmd_rd.rsp_valid) begin
      int t;
      t = int'(cmd_rd.rsp.tag);
      if (!cmd_busy[t]) begin
        fail($sformatf("command response for idle tag %0d", t));
      end else begin
        if (cmd_rd.rsp.data !== image_line(cmd_line[t])) begin
          fail($sformatf("command data for line %h wrong", cmd_line[t]));
        end
        if (cmd_rd.rsp.err !== (image_resp(cmd_line[t]) != 2'b00)) begin
          fail($sformatf("command error flag for line %h wrong", cmd_line[t]));
        end
        cmd_busy[t] = 1'b0;
        cmd_done++;
      end
    end

    if (!cmd_rd.req_valid || cmd_rd.req_ready) begin
      cmd_rd.req_valid <= 1'b0;
      if (force_new || (gen_on && ($urandom_range(0, 99) < cmd_pct))) begin
        int t;
        t = $urandom_range(0, CMD_READS - 1);
        if (!cmd_busy[t]) begin
          cmd_rd_req_t r;
          bit          uncounted;
          uncounted   = ($urandom_range(0, 3) == 0);
          cmd_busy[t] = 1'b1;
          cmd_line[t] = make_line(QID_W'($urandom()), uncounted, 0);
          r.line      = cmd_line[t];
          r.query     = cmd_line[t][QUERY_LSB+:QID_W];
          r.counted   = !uncounted;
          r.tag       = CMD_TAG_W'(t);
          cmd_rd.req_valid <= 1'b1;
          cmd_rd.req       <= r;
          cmd_sent++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Stream agents
  // ==========================================================================
  bit                       st_active            [LANES][STREAMS];
  logic   [LINE_ADDR_W-1:0] st_first             [LANES][STREAMS];
  int                       st_lines             [LANES][STREAMS];
  int                       st_got               [LANES][STREAMS];
  bit                       st_hold              [LANES][STREAMS];
  bit                       st_stall             [LANES][STREAMS];
  longint                   st_opens;
  longint                   st_closes;
  longint                   open_waits;
  bit                       force_close = 1'b0;
  longint                   st_delivered;
  int                       open_lines_min = 0;
  int                       open_lines_max = 300;

  // An accepted open waits inside the unit until its stream is idle, so the
  // waits of lane 0 are counted there as well as at the port.
  always @(posedge clk) begin
    if (rst_n && dut.g_lane[0].held_valid && !dut.g_lane[0].open_fire) begin
      open_waits++;
    end
  end

  task automatic stream_reset();
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < STREAMS; s++) begin
        st_active[l][s] = 1'b0;
        st_hold[l][s]   = 1'b0;
        st_stall[l][s]  = 1'b0;
      end
    end
    s_open_valid <= '0;
    s_close      <= '0;
    s_data_ready <= '0;
  endtask

  task automatic stream_open(input int l, input int s, input int lines);
    stream_open_t o;
    o.stream  = STREAM_W'(s);
    o.query   = QID_W'($urandom());
    o.line    = make_line(o.query, 1'b0, lines);
    o.lines   = POS_W'(lines);
    st_first[l][s] = o.line;
    st_lines[l][s] = lines;
    s_open_valid[l] <= 1'b1;
    s_open[l]       <= o;
  endtask

  task automatic stream_step(input bit force_new);
    for (int l = 0; l < LANES; l++) begin
      int pick;

      // closes take effect
      for (int s = 0; s < STREAMS; s++) begin
        if (s_close[l][s]) begin
          st_active[l][s] = 1'b0;
        end
      end

      // data
      for (int s = 0; s < STREAMS; s++) begin
        if (s_close[l][s]) begin
          continue;
        end else if (s_data_valid[l][s] && !st_active[l][s]) begin
          fail($sformatf("lane %0d stream %0d data while idle", l, s));
        end else if (s_data_valid[l][s] && s_data_ready[l][s]) begin
          logic [LINE_ADDR_W-1:0] line;
          line = st_first[l][s] + LINE_ADDR_W'(st_got[l][s]);
          if (s_data[l][s] !== image_line(line)) begin
            fail($sformatf("lane %0d stream %0d line %0d (%h) data wrong", l, s, st_got[l][s], line
                 ));
          end
          if (s_data_err[l][s] !== (image_resp(line) != 2'b00)) begin
            fail($sformatf("lane %0d stream %0d line %h error flag wrong", l, s, line));
          end
          err_lines += s_data_err[l][s];
          st_got[l][s]++;
          st_delivered++;
          if (st_got[l][s] == st_lines[l][s]) begin
            st_active[l][s] = 1'b0;
          end
        end
      end

      // opens
      if (s_open_valid[l] && !s_open_ready[l]) begin
        open_waits++;
      end
      if (s_open_valid[l] && s_open_ready[l]) begin
        int s;
        s = int'(s_open[l].stream);
        st_active[l][s] = (st_lines[l][s] != 0);
        st_got[l][s]    = 0;
        st_hold[l][s]   = 1'b0;
        st_opens++;
        if ($test$plusargs("trace"))
          $display(
              "[%0d] open lane %0d stream %0d first %h lines %0d",
              cycle,
              l,
              s,
              st_first[l][s],
              st_lines[l][s]
          );
        s_open_valid[l] <= 1'b0;
      end else if (!s_open_valid[l]) begin
        pick = $urandom_range(0, STREAMS - 1);
        if ((force_new || (gen_on && ($urandom_range(
                0, 99
            ) < open_pct))) && !st_active[l][pick]) begin
          st_hold[l][pick] = 1'b1;
          stream_open(l, pick, $urandom_range(open_lines_min, open_lines_max));
        end
      end

      // closes and ready
      for (int s = 0; s < STREAMS; s++) begin
        bit close_now;
        close_now = st_active[l][s] && ((gen_on && ($urandom_range(0, 999) < close_permille)) ||
                                        (force_close && (l == 0) && (s == 0)));
        s_close[l][s] <= close_now;
        if (close_now) begin
          if ($test$plusargs("trace"))
            $display("[%0d] close lane %0d stream %0d at %0d", cycle, l, s, st_got[l][s]);
          st_closes++;
        end
        if (merge_consumer) begin
          s_data_ready[l][s] <= (s == ((st_got[l][1] < st_got[l][0]) ? 1 : 0));
        end else begin
          s_data_ready[l][s] <= !close_now && !st_stall[l][s]
                             && ($urandom_range(0, 99) >= data_stall_pct);
        end
      end
    end
  endtask

  // ==========================================================================
  // Reset checks
  // ==========================================================================
  task automatic reset_quiet_check();
    if ((m_axi_arvalid != '0) || (m_axi_rready != '0) || (fill.miss_ready != '0) ||
        (fill.fill_valid != '0) || cmd_rd.req_ready || cmd_rd.rsp_valid ||
        (read_count.valid != '0) || (s_open_ready != '0) || (s_data_valid != '0)) begin
      fail("a valid or ready output is high during reset");
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  always @(posedge clk) begin
    bit first;
    cycle++;
    if (cycle > WATCHDOG) begin
      fail("watchdog expired");
      $finish;
    end

    first = !rst_n && !reset_req;
    if (!rst_n) begin
      reset_quiet_check();
      slave_reset();
      miss_reset();
      cmd_reset();
      stream_reset();
    end else begin
      count_check();
      slave_step();
      miss_step(1'b0);
      cmd_step(1'b0);
      stream_step(1'b0);
    end

    // A request is presented in the very first cycle after reset.
    if (first) begin
      rst_n <= 1'b1;
      if (first_requests) begin
        miss_step(1'b1);
        cmd_step(1'b1);
        stream_step(1'b1);
      end
    end else if (reset_req) begin
      rst_n <= 1'b0;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic bit all_idle();
    for (int m = 0; m < MISS_SLOTS; m++) begin
      if (miss_busy[m]) return 1'b0;
    end
    for (int t = 0; t < CMD_READS; t++) begin
      if (cmd_busy[t]) return 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      if (s_open_valid[l]) return 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (st_active[l][s]) return 1'b0;
      end
    end
    for (int p = 0; p < READ_PORTS; p++) begin
      if (slave_q[p].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(input string name, input int limit);
    int waited;
    gen_on = 1'b0;
    waited = 0;
    while (!all_idle()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s did not drain in %0d cycles", name, limit));
        return;
      end
    end

    // Every burst has returned, so every query turns quiet
    waited = 0;
    while (quiet != '1) begin
      @(negedge clk);
      waited++;
      if (waited > 8) begin
        fail($sformatf("%s left quiet at %b with every burst returned", name, quiet));
        return;
      end
    end
  endtask

  task automatic do_reset(input int cycles, input bit with_requests);
    @(negedge clk);
    reset_req      = 1'b1;
    first_requests = with_requests;
    repeat (cycles) @(negedge clk);
    reset_req = 1'b0;
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic quiet_knobs();
    ar_stall_pct   = 0;
    r_gap_pct      = 0;
    fill_stall_pct = 0;
    data_stall_pct = 0;
    use_errors     = 1'b0;
  endtask

  task automatic noisy_knobs();
    lat_min        = 120;
    lat_max        = 200;
    ar_stall_pct   = 20;
    r_gap_pct      = 15;
    fill_stall_pct = 10;
    data_stall_pct = 20;
    use_errors     = 1'b1;
  endtask

  // Every miss channel presents a miss in every cycle, so the fill rate is
  // bound by the misses that the tags and MSHRs keep in flight.
  task automatic miss_rate();
    longint start_done;
    real    rate;
    quiet_knobs();
    lat_min        = 120;
    lat_max        = 200;
    miss_pct       = 100;
    cmd_pct        = 0;
    open_pct       = 0;
    close_permille = 0;
    gen_on         = 1'b1;
    repeat (1000) @(negedge clk);
    start_done = miss_done;
    repeat (3000) @(negedge clk);
    rate = real'(miss_done - start_done) / 3000.0;
    drain("miss rate", 5000);
    miss_pct       = 30;
    cmd_pct        = 10;
    open_pct       = 5;
    close_permille = 2;
    $display("miss rate: %0.2f fills per cycle at 120 to 200 cycles latency", rate);
  endtask

  // Four quick closes bring stream 0 of lane 0 back to the generation of
  // its first bursts while they are still in flight. The reopen must wait for
  // them, and the last stream must see none of their lines.
  task automatic close_storm();
    longint waits;
    quiet_knobs();
    lat_min        = 190;
    lat_max        = 200;
    data_stall_pct = 100;
    @(negedge clk);
    waits = open_waits;
    for (int i = 0; i < 4; i++) begin
      stream_open(0, 0, 64);
      @(negedge clk);
      while (s_open_valid[0]) @(negedge clk);
      repeat (12) @(negedge clk);
      force_close = 1'b1;
      @(negedge clk);
      force_close = 1'b0;
      @(negedge clk);
    end
    data_stall_pct = 0;
    stream_open(0, 0, 64);
    @(negedge clk);
    while (s_open_valid[0]) @(negedge clk);
    drain("close storm", 5000);
    if (open_waits == waits) begin
      fail("the reopen after four closes never waited for bursts in flight");
    end
    $display("close storm: reopen waited %0d cycles for bursts of an old generation",
             open_waits - waits);
  endtask

  // Both streams of lane 0 are filled before reading starts, so the memory
  // keeps up and each stream must deliver one line per cycle.
  task automatic stream_rate();
    int lines;
    int gaps;
    lines = STREAM_LINES / 2;
    quiet_knobs();
    @(negedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      st_lines[0][s] = lines;
      st_first[0][s] = make_line(QID_W'(s), 1'b0, lines);
    end
    data_stall_pct = 100;
    for (int s = 0; s < STREAMS; s++) begin
      stream_open_t o;
      o.stream = STREAM_W'(s);
      o.query  = QID_W'(s);
      o.line   = st_first[0][s];
      o.lines  = POS_W'(lines);
      s_open[0]       <= o;
      s_open_valid[0] <= 1'b1;
      @(negedge clk);
      while (s_open_valid[0]) @(negedge clk);
      st_first[0][s] = o.line;
    end
    repeat (600) @(negedge clk);
    data_stall_pct = 0;
    while (!s_data_ready[0][0]) @(negedge clk);
    gaps = 0;
    while (st_active[0][0] || st_active[0][1]) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (st_active[0][s] && !s_data_valid[0][s]) gaps++;
      end
      @(negedge clk);
    end
    if (gaps != 0) begin
      fail($sformatf("prefilled streams missed %0d cycles of one line per cycle", gaps));
    end
    $display("stream rate: two streams of %0d lines each at one line per cycle, %0d gaps", lines,
             gaps);
  endtask

  task automatic bandwidth();
    real util;
    quiet_knobs();
    lat_min = 160;
    lat_max = 160;
    @(negedge clk);
    bw_first_ar    = -1;
    bw_beats       = 0;
    foreach (bw_port_beats[p]) bw_port_beats[p] = 0;
    bw_window      = 1'b1;
    merge_consumer = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      for (int l = 0; l < BW_LANES; l++) begin
        stream_open(l, s, BW_LINES);
      end
      @(negedge clk);
      while (s_open_valid[BW_LANES-1:0] != '0) @(negedge clk);
    end
    drain("bandwidth run", 40000);
    bw_window = 1'b0;
    merge_consumer = 1'b0;
    util = 100.0 * real'(bw_beats) / (real'(READ_PORTS) * real'(bw_last_r - bw_first_ar + 1));
    if (BW_LANES < 4) begin
      $display("read bandwidth: %0d lanes, %0d beats in %0d cycles, %0.1f%% of %0d ports",
               BW_LANES, bw_beats, bw_last_r - bw_first_ar + 1, util, READ_PORTS);
      $display("read bandwidth: the 70%% target needs four lanes, this build has %0d", LANES);
    end else begin
      $display(
          "read bandwidth: %0d lanes, %0d beats in %0d cycles, %0.1f%% of %0d ports (target 70%%)",
          BW_LANES, bw_beats, bw_last_r - bw_first_ar + 1, util, READ_PORTS);
    end
    for (int p = 0; p < READ_PORTS; p++) begin
      $display("read bandwidth: port %0d carried %0d beats", p, bw_port_beats[p]);
      if (bw_port_beats[p] * BALANCE_DIV < bw_beats) begin
        fail($sformatf("port %0d carried %0d of %0d stream beats, under 1/%0d", p,
                       bw_port_beats[p], bw_beats, BALANCE_DIV));
      end
    end
  endtask

  // Ports 1 to 3 stop taking addresses. Filler streams that are never read
  // fill their request registers and AR skid buffers, three bursts a port, so
  // only port 0 stays usable, and every probe stream opened after that must be
  // read in full through port 0 alone. A 64-line filler holds only two bursts
  // a partition, so the builds with two lanes or more take a filler on the
  // second stream of lanes 0 and 1.
  task automatic single_port();
    localparam int FILL_LANES = (LANES < 2) ? LANES : 2;
    longint start;
    quiet_knobs();
    lat_min = 120;
    lat_max = 200;
    @(negedge clk);
    ar_block = {{(READ_PORTS - 1){1'b1}}, 1'b0};
    for (int l = 0; l < FILL_LANES; l++) begin
      st_stall[l][1] = 1'b1;
      stream_open(l, 1, 256);
    end
    @(negedge clk);
    while (s_open_valid[FILL_LANES-1:0] != '0) @(negedge clk);
    repeat (200) @(negedge clk);
    for (int l = 0; l < BW_LANES; l++) stream_open(l, 0, 64);
    @(negedge clk);
    while (s_open_valid[BW_LANES-1:0] != '0) @(negedge clk);
    start = cycle;
    for (int l = 0; l < BW_LANES; l++) begin
      while (st_active[l][0] && (cycle - start < 4000)) @(negedge clk);
      if (st_active[l][0]) begin
        fail($sformatf("single port: lane %0d probe stream stuck at line %0d of 64", l,
                       st_got[l][0]));
      end
    end
    $display("single port: %0d probe streams of 64 lines read through port 0 in %0d cycles",
             BW_LANES, cycle - start);
    ar_block = '0;
    for (int l = 0; l < FILL_LANES; l++) st_stall[l][1] = 1'b0;
    drain("single port", 20000);
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    slave_reset();
    miss_reset();
    cmd_reset();
    stream_reset();
    for (int p = 0; p < READ_PORTS; p++) begin
      m_axi_rid[p]   = '0;
      m_axi_rdata[p] = '0;
      m_axi_rresp[p] = '0;
      m_axi_rlast[p] = 1'b0;
    end

    // reset, then requests in the first cycle
    noisy_knobs();
    repeat (5) @(negedge clk);
    do_reset(3, 1'b1);
    drain("first requests", 5000);
    if ((miss_done == 0) || (cmd_done == 0) || (st_opens == 0)) begin
      fail("requests in the first cycle after reset were not served");
    end

    // random traffic
    $display("[%0d] random traffic", cycle);
    gen_on = 1'b1;
    repeat (12000) @(negedge clk);

    // reset under traffic
    $display("[%0d] reset under traffic", cycle);
    do_reset($urandom_range(1, 6), 1'b1);
    gen_on = 1'b1;
    repeat (10000) @(negedge clk);
    drain("random traffic", 40000);

    // directed runs
    miss_rate();
    close_storm();
    stream_rate();
    drain("stream rate", 5000);
    single_port();
    bandwidth();

    $display("ars %0d beats %0d page splits %0d interleaved beats %0d error lines %0d", ar_count,
             beat_count, split_count, interleave_count, err_lines);
    $display("port cycles with RREADY low %0d", rready_low);
    $display("misses %0d/%0d commands %0d/%0d opens %0d closes %0d stream lines %0d counted %0d",
             miss_done, miss_sent, cmd_done, cmd_sent, st_opens, st_closes, st_delivered,
             counted_lines);
    if ((split_count == 0) || (interleave_count == 0) || (err_lines == 0) || (st_closes == 0) ||
        (rready_low == 0)) begin
      fail(
          "random traffic missed page splits, interleaving, errors, closes or a full landing buffer");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
