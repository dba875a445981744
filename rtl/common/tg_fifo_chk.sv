// ============================================================================
// tg_fifo_chk.sv : FIFO occupancy and output handshake rules
// ============================================================================

module tg_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    parameter  bit COUNTED = 1'b1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  // Longest wait from a stored word to out_valid, in the RAM form
  localparam int FILL_CYCLES = 3;
  localparam int SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] expected_count;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ==========================================================================
  // Order
  // ==========================================================================
  // A ring of the words taken in, read in the order they came, so a word
  // that is lost, repeated or passed shows as the wrong word at the output.
  logic [ WIDTH-1:0] shadow     [DEPTH];
  logic [SLOT_W-1:0] shadow_in;
  logic [SLOT_W-1:0] shadow_out;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow_in  <= '0;
      shadow_out <= '0;
    end else begin
      if (push) begin
        shadow[shadow_in] <= in_data;
        shadow_in         <= (shadow_in == SLOT_W'(DEPTH - 1)) ? '0 : shadow_in + 1'b1;
      end
      if (pop) begin
        shadow_out <= (shadow_out == SLOT_W'(DEPTH - 1)) ? '0 : shadow_out + 1'b1;
      end
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pop |-> out_data == shadow[shadow_out])
  else $error("%m: word %0h out of order, %0h expected", out_data, shadow[shadow_out]);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready |-> expected_count < COUNT_W'(DEPTH))
  else $error("%m: ready while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> expected_count != '0)
  else $error("%m: valid while empty");

  // The skid buffer keeps no count
  if (COUNTED) begin : g_counted
    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
    else $error("%m: count %0d above depth", count);

    a_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n) count == expected_count)
    else $error("%m: count %0d, transfers give %0d", count, expected_count);
  end

  a_drains :
  assert property (@(posedge clk) disable iff (!rst_n || clear || !$sampled(past_valid))
      expected_count != '0 |-> ##[0:FILL_CYCLES] out_valid)
  else $error("%m: stored words never reach the output");

  // A clear leaves no word and room for the next. The reset term is explicit
  // for the edge where a reset ends, as in the handshake rules.
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear |=> in_ready && !out_valid)
  else $error("%m: words or no room left after a clear");

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready))
  else $error("%m: in_ready is unknown");

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  // A clear may drop a waiting word, so it ends the handshake rules like a
  // reset.
  tg_handshake_chk #(
      .WIDTH          (WIDTH),
      .VALID_RESET_LOW(1'b1),
      .READY_RESET_LOW(1'b0)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n && !clear),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Input ready stays low in reset, so nothing is taken while the FIFO clears
  a_in_ready_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready)
  else $error("%m: in_ready asserted in reset");

endmodule
