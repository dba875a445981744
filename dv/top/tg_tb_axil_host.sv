// ============================================================================
// tg_tb_axil_host.sv : AXI4-Lite register master for the host model
// ============================================================================

module tg_tb_axil_host
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [           31:0] wdata,
    output logic [            3:0] wstrb,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [           31:0] rdata,
    input  logic [            1:0] rresp
);

  localparam int TIMEOUT = 5000;

  // The channels are driven by one clocked process, so that every simulator
  // samples the handshakes alike. Tasks hand it one request at a time.
  bit                         backpressure = 1;
  int                         errors = 0;
  semaphore                   bus = new(1);

  bit                         request_write;
  logic     [AXIL_ADDR_W-1:0] request_addr;
  logic     [           31:0] request_data;
  logic     [            3:0] request_strb;
  int                         requests_made = 0;
  int                         requests_done = 0;
  logic     [           31:0] response_data;
  logic     [            1:0] response_resp;

  // set for the last cycle of a reset, so that a request waiting then starts
  // in the first cycle after it
  bit                         release_pending = 0;

  initial if ($test$plusargs("NO_BACKPRESSURE")) backpressure = 0;

  typedef enum int {
    IDLE,
    ADDRESS,
    RESPONSE
  } phase_e;

  phase_e phase;
  int     waited;
  int     lag;
  bit     aw_done;
  bit     w_done;

  function automatic bit draw(int percent);
    return !backpressure || $urandom_range(99) < percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && !release_pending) begin
      if (phase != IDLE) begin
        response_data <= 'x;
        response_resp <= 2'bxx;
        requests_done <= requests_done + 1;
      end
      phase   <= IDLE;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
    end else begin
      case (phase)
        IDLE:
        if (requests_made != requests_done) begin
          waited <= 0;
          awprot <= 3'($urandom_range(7));
          arprot <= 3'($urandom_range(7));
          if (request_write) begin
            // address first, data first, or both at once
            automatic int order = backpressure ? $urandom_range(2) : 2;
            awaddr  <= request_addr;
            wdata   <= request_data;
            wstrb   <= request_strb;
            awvalid <= order != 1;
            wvalid  <= order != 0;
            lag     <= $urandom_range(3, 1);
            aw_done <= 1'b0;
            w_done  <= 1'b0;
          end else begin
            araddr  <= request_addr;
            arvalid <= 1'b1;
          end
          phase <= ADDRESS;
        end

        ADDRESS: begin
          waited <= waited + 1;
          if (request_write) begin
            automatic bit aw_now = aw_done || (awvalid && awready);
            automatic bit w_now = w_done || (wvalid && wready);
            if (awvalid && awready) awvalid <= 1'b0;
            if (wvalid && wready) wvalid <= 1'b0;
            if (lag > 0) lag <= lag - 1;
            if (lag == 1 && !aw_now && !awvalid) awvalid <= 1'b1;
            if (lag == 1 && !w_now && !wvalid) wvalid <= 1'b1;
            aw_done <= aw_now;
            w_done  <= w_now;
            if (aw_now && w_now) begin
              phase  <= RESPONSE;
              bready <= draw(60);
            end
          end else if (arvalid && arready) begin
            arvalid <= 1'b0;
            phase   <= RESPONSE;
            rready  <= draw(60);
          end
        end

        RESPONSE: begin
          waited <= waited + 1;
          if (request_write && bvalid && bready) begin
            response_resp <= bresp;
            requests_done <= requests_done + 1;
            bready        <= 1'b0;
            phase         <= IDLE;
          end else if (!request_write && rvalid && rready) begin
            response_data <= rdata;
            response_resp <= rresp;
            requests_done <= requests_done + 1;
            rready        <= 1'b0;
            phase         <= IDLE;
          end else if (request_write) bready <= draw(75);
          else rready <= draw(75);
        end

        default: phase <= IDLE;
      endcase

      if (phase != IDLE && waited == TIMEOUT) begin
        errors++;
        $error("register %s at 0x%03x got no response in %0d cycles",
               request_write ? "write" : "read", request_addr, TIMEOUT);
        response_data <= 'x;
        response_resp <= 2'bxx;
        requests_done <= requests_done + 1;
        awvalid       <= 1'b0;
        wvalid        <= 1'b0;
        arvalid       <= 1'b0;
        bready        <= 1'b0;
        rready        <= 1'b0;
        phase         <= IDLE;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  // A transfer cut short by reset answers an unknown response.
  task automatic transfer(input bit write, input logic [AXIL_ADDR_W-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] read_data, output logic [1:0] resp);
    int ticket;
    bus.get(1);
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = strb;
    ticket        = requests_made + 1;
    requests_made = ticket;
    while (requests_done < ticket) @(posedge clk);
    read_data = response_data;
    resp      = response_resp;
    bus.put(1);
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, resp);
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    transfer(1'b0, addr, 32'h0, 4'h0, data, resp);
  endtask

  // Drop a request that reset left unanswered.
  function automatic void abandon();
    requests_done = requests_made;
    bus           = new(1);
  endfunction

endmodule
