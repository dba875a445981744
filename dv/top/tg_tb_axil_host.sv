// ============================================================================
// tg_tb_axil_host.sv : AXI4-Lite register master for the host model
// ============================================================================

module tg_tb_axil_host
  import tg_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  output logic                   awvalid,
  input  logic                   awready,
  output logic [AXIL_ADDR_W-1:0] awaddr,
  output logic [2:0]             awprot,
  output logic                   wvalid,
  input  logic                   wready,
  output logic [31:0]            wdata,
  output logic [3:0]             wstrb,
  input  logic                   bvalid,
  output logic                   bready,
  input  logic [1:0]             bresp,
  output logic                   arvalid,
  input  logic                   arready,
  output logic [AXIL_ADDR_W-1:0] araddr,
  output logic [2:0]             arprot,
  input  logic                   rvalid,
  output logic                   rready,
  input  logic [31:0]            rdata,
  input  logic [1:0]             rresp
);

  localparam int TIMEOUT = 5000;

  bit       backpressure = 1;
  semaphore bus          = new(1);
  int       errors       = 0;

  initial begin
    if ($test$plusargs("NO_BACKPRESSURE")) backpressure = 0;
    idle();
  end

  function automatic void idle();
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  endfunction

  task automatic gap();
    if (backpressure) repeat ($urandom_range(2)) @(posedge clk);
  endtask

  task automatic timeout_error(string what, logic [AXIL_ADDR_W-1:0] addr);
    errors++;
    $error("register %s at 0x%03x got no response in %0d cycles", what, addr, TIMEOUT);
  endtask

  // ==========================================================================
  // Write, address and data in either order
  // ==========================================================================
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int order;
    bit aw_on, w_on, aw_done, w_done;
    int waited;
    bus.get(1);
    order      = backpressure ? $urandom_range(2) : 2;
    awaddr     <= addr;
    awprot     <= 3'($urandom_range(7));
    wdata      <= data;
    wstrb      <= strb;
    aw_on      = order != 1;
    w_on       = order != 0;
    aw_done    = 0;
    w_done     = 0;
    waited     = 0;
    awvalid <= aw_on;
    wvalid  <= w_on;
    while (!(aw_done && w_done) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (aw_on && awready) begin
        aw_done = 1;
        aw_on   = 0;
      end
      if (w_on && wready) begin
        w_done = 1;
        w_on   = 0;
      end
      if (!aw_done) aw_on = 1;
      if (!w_done) w_on = 1;
      awvalid <= aw_on;
      wvalid  <= w_on;
    end
    bready <= !backpressure || $urandom_range(1);
    resp = 2'bxx;
    while (waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
      bready <= !backpressure || $urandom_range(3) != 0;
    end
    bready <= 1'b0;
    if (waited >= TIMEOUT) timeout_error("write", addr);
    bus.put(1);
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================
  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    bus.get(1);
    araddr  <= addr;
    arprot  <= 3'($urandom_range(7));
    arvalid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!arready && waited < TIMEOUT);
    arvalid <= 1'b0;
    rready  <= !backpressure || $urandom_range(1);
    data = 'x;
    resp = 2'bxx;
    while (waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
      rready <= !backpressure || $urandom_range(3) != 0;
    end
    rready <= 1'b0;
    if (waited >= TIMEOUT) timeout_error("read", addr);
    bus.put(1);
  endtask

  // ==========================================================================
  // Reset of the master side
  // ==========================================================================
  // A task killed by the testbench leaves the semaphore taken, so a reset
  // renews it along with the channel signals.
  task automatic abandon();
    bus = new(1);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

endmodule
