// ============================================================================
// tg_mem_stream_chk.sv : Stream buffer delivery and occupancy checks
// ============================================================================

module tg_mem_stream_chk
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   active,
    input logic                                   close,
    input logic                                   open_fire,
    input logic                                   open_ok,
    input logic                                   data_valid,
    input logic                                   data_ready,
    input logic                                   data_err,
    input logic [     LINE_W-1:0]                 data,
    input logic [ READ_PORTS-1:0][      PART_W:0] used,
    input logic [ READ_PORTS-1:0][PART_LINES-1:0] present,
    input logic [ORDER_CNT_W-1:0]                 order_count,
    input logic [       GENS-1:0][  FLIGHT_W-1:0] flight,
    input logic [       GENS-1:0][           2:0] done,
    input logic                                   issue_here,
    input logic [      LEN_W-1:0]                 issue_len,
    input logic [      LEN_W-1:0]                 req_len
);

  // ==========================================================================
  // Delivery
  // ==========================================================================
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && data_valid && !data_ready && !close |=>
      close || (data_valid && $stable(
      data
  ) && $stable(
      data_err
  )));

  // The stream sums its next line and count from the request register, so a
  // burst that reaches it must be the one that it still offers
  a_issue_offered :
  assert property (@(posedge clk) disable iff (!rst_n) issue_here |-> issue_len == req_len)
  else
    $error("%m: burst of %0d lines reached a stream that offers %0d", issue_len + 1, req_len + 1);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active |-> (present == '0) && (order_count == '0 || !open_ok));

  a_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n) open_fire |-> open_ok);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_part
    a_used_bound :
    assert property (@(posedge clk) disable iff (!rst_n) used[p] <= (PART_W + 1)'(PART_LINES));
  end

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_CNT_W'(ORDER_DEPTH));

  for (genvar g = 0; g < GENS; g++) begin : g_gen
    a_flight_floor :
    assert property (@(posedge clk) disable iff (!rst_n) FLIGHT_W'(done[g]) <= flight[g]);
  end

endmodule
