// ============================================================================
// tg_lane_packed_chk.sv : Packed list invariants, bound to tg_lane
// ============================================================================

module tg_lane_packed_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // Only the neighbor bases of the relations and the atoms' relations are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input rel_t [QUERIES-1:0][RELATIONS-1:0] rel,
    input var_t [QUERIES-1:0][   LEVELS-1:0] vars,
    /* verilator lint_on UNUSEDSIGNAL */

    // decode pipeline and join
    input logic                  dec_in_valid,
    input logic [     CTX_W-1:0] dec_in_ctx,
    input logic                  dec_out_valid,
    input logic [     CTX_W-1:0] dec_out_ctx,
    input logic                  dec_out_half,
    input logic [JOIN_CNT_W-1:0] join_held,
    input logic                  join_out_valid,
    input logic                  join_out_decoded,
    input logic                  p0_valid,
    input logic                  p0_local,
    input logic [     CTX_W-1:0] p0_ctx,
    input logic                  p0_half,

    // decode requests and the reads they serve
    input unpack_req_t [CTX_PER_LANE-1:0]      request,
    input logic        [CTX_PER_LANE-1:0]      packed_read,
    input logic        [CTX_PER_LANE-1:0][1:0] issued,
    input logic        [CTX_PER_LANE-1:0][1:0] got,
    input logic                                req_valid,
    input logic                                req_ready,
    input logic        [ LINE_ADDR_W-1:0]      req_line,
    input logic        [  LANE_TAG_W-1:0]      req_tag,

    // step datapath at P2
    input logic                p2_valid,
    input op_e                 p2_op,
    input logic  [  CTX_W-1:0] p2_ctx,
    input logic  [  QID_W-1:0] p2_query,
    input logic  [LEVEL_W-1:0] p2_depth,
    input logic                p2_half,
    input logic                p2_pair,
    input logic                p2_stored,
    input logic                p2_packed,
    // Only the bounds of the iterator are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input iter_t               p2_it,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [ ATOM_W-1:0] p2_driver,
    input logic  [ ATOM_W-1:0] p2_ratom,
    input logic  [ ATOM_W-1:0] p2_seek_atom
);

  localparam int LINE_POS_W = POS_W - 6;

  // ==========================================================================
  // Join of decoded and bypassing responses
  // ==========================================================================
  a_unpack_join :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (join_held <= JOIN_CNT_W'(UNPACK_STAGES))
      && (!dec_out_valid || (join_out_valid && join_out_decoded))
  )
  else $error("join holds %0d responses or holds a decoded line", $sampled(join_held));

  a_unpack_join_p0 :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dec_out_valid |=> p0_valid && !p0_local && (p0_ctx == $past(
      dec_out_ctx
  )) && (p0_half == $past(
      dec_out_half
  )))
  else $error("decoded line of context %0d missing at P0", $past(dec_out_ctx));

  // ==========================================================================
  // Decode requests stay put while their lines are out
  // ==========================================================================
  // A line is out from its issue to P0, counted per context as it passes the
  // decoder, and a first half is kept until its pair arrives.
  logic [CTX_PER_LANE-1:0][3:0] decoding;
  logic [CTX_PER_LANE-1:0]      line_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        decoding[c] <= decoding[c] + 4'(dec_in_valid && (dec_in_ctx == CTX_W'(c)))
                                   - 4'(dec_out_valid && (dec_out_ctx == CTX_W'(c)));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      line_out[c] = (issued[c] != 2'b00) || (got[c] != 2'b00) || (decoding[c] != '0)
                 || (dec_in_valid && (dec_in_ctx == CTX_W'(c)));
    end
  end

  for (genvar c = 0; c < CTX_PER_LANE; c++) begin : g_request
    a_unpack_request :
    assert property (@(posedge clk) disable iff (!rst_n) line_out[c] |=> $stable(
        packed_read[c]
    ) && (!packed_read[c] || $stable(
        request[c]
    )))
    else $error("decode request of context %0d changed with a line out", c);
  end

  // ==========================================================================
  // Packed reads stay inside their list
  // ==========================================================================
  // The line of every read is kept from its request, so the bound is checked
  // against the address that was read, not against the probe that formed it.
  logic [CTX_PER_LANE-1:0][1:0][LINE_ADDR_W-1:0] read_line;

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      read_line[req_tag[LANE_TAG_W-1:1]][req_tag[0]] <= req_line;
    end
  end

  logic                   list_read;
  logic [     ATOM_W-1:0] read_atom;
  logic [      REL_W-1:0] list_relation;
  logic [LINE_ADDR_W-1:0] list_base;
  logic [ LINE_POS_W-1:0] line_begin;
  logic [ LINE_POS_W-1:0] line_end;
  logic [            1:0] read_halves;
  logic [            1:0] read_inside;

  always_comb begin
    list_read = p2_valid && p2_packed && !p2_stored
             && ((p2_op == OP_LOAD) || (p2_op == OP_ISECT) || (p2_op == OP_SEEK));
    unique case (p2_op)
      OP_LOAD:  read_atom = p2_driver;
      OP_ISECT: read_atom = p2_ratom;
      default:  read_atom = p2_seek_atom;
    endcase
    list_relation = vars[p2_query][p2_depth].atoms[read_atom].rel;
    list_base     = LINE_ADDR_W'(rel[p2_query][list_relation].nbr_base >> 6);
    line_begin    = p2_it.first_pos[POS_W-1:6];
    line_end      = p2_it.end_pos[POS_W-1:6];
    read_halves   = p2_pair ? 2'b11 : (p2_half ? 2'b10 : 2'b01);
    for (int h = 0; h < 2; h++) begin
      logic [LINE_ADDR_W-1:0] offset;
      offset         = read_line[p2_ctx][h] - list_base;
      read_inside[h] = (offset >= LINE_ADDR_W'(line_begin)) && (offset < LINE_ADDR_W'(line_end));
    end
  end

  a_packed_inside :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    list_read |-> ((read_halves & ~read_inside) == 2'b00)
  )
  else
    $error(
        "packed read of context %0d outside lines [%0d, %0d)",
        $sampled(
            p2_ctx
        ),
        $sampled(
            line_begin
        ),
        $sampled(
            line_end
        )
    );

endmodule
