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
    input logic  [ ATOM_W-1:0] p2_seek_atom,
    input logic  [  KEY_W-1:0] p2_line_last,

    // step datapath at write-back
    input logic                       p5_valid,
    input op_e                        p5_op,
    input logic         [  CTX_W-1:0] p5_ctx,
    input logic                       p5_packed,
    input logic                       p5_pair,
    input logic                       p5_stored,
    // Only the position and the line last key of these iterators are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input iter_t                      p5_it,
    input iter_t        [  ATOMS-1:0] p5_old_iter,
    input iter_t        [  ATOMS-1:0] wr_iter,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [BOUND_W-1:0] p5_target,
    input seek_result_e               seek_result,
    input logic         [  POS_W-1:6] seek_line,
    input logic                       wb_free,
    input logic                       wr_frame,
    input logic         [  CTX_W-1:0] wr_ctx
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
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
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
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        line_out[c] |=> $stable(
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

  // ==========================================================================
  // Line last keys
  // ==========================================================================
  // A context has one operation in flight, so the line that a LOAD or ISECT
  // decodes is kept per context from P2 to its write-back. A line kept in the
  // pair buffer is the line of the position, which the seek that found it set.
  logic [CTX_PER_LANE-1:0]                 decoded;
  logic [CTX_PER_LANE-1:0][    ATOM_W-1:0] decoded_atom;
  logic [CTX_PER_LANE-1:0][LINE_POS_W-1:0] decoded_line;
  logic [CTX_PER_LANE-1:0][     KEY_W-1:0] decoded_last;
  logic [  LINE_POS_W-1:0]                 read_offset;

  assign read_offset = LINE_POS_W'(read_line[p2_ctx][p2_half] - list_base);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded <= '0;
    end else if (p2_valid) begin
      decoded[p2_ctx] <= p2_packed && ((p2_op == OP_LOAD) || (p2_op == OP_ISECT));
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      decoded_atom[p2_ctx] <= read_atom;
      decoded_line[p2_ctx] <= p2_stored ? p2_it.pos[POS_W-1:6] : read_offset;
      decoded_last[p2_ctx] <= p2_line_last;
    end
  end

  // Every iterator whose line last key is valid and changed at this write
  // must hold its position in the line just decoded for it, with that line's
  // last key. Hand-overs copy the key from the donor and are left out.
  logic             last_check;
  logic [ATOMS-1:0] last_wrong;

  always_comb begin
    last_check = p5_valid && wr_frame && (wr_ctx == p5_ctx)
              && ((p5_op == OP_LOAD) || (p5_op == OP_ISECT) || (p5_op == OP_SEEK)
               || (p5_op == OP_ENTER) || (p5_op == OP_OPEN));
    for (int a = 0; a < ATOMS; a++) begin
      logic changed;
      logic agrees;
      changed = (wr_iter[a].line_last_valid != p5_old_iter[a].line_last_valid)
             || (wr_iter[a].pos[POS_W-1:6] != p5_old_iter[a].pos[POS_W-1:6])
             || (wr_iter[a].line_last != p5_old_iter[a].line_last);
      agrees  = decoded[p5_ctx] && (decoded_atom[p5_ctx] == ATOM_W'(a))
             && (wr_iter[a].pos[POS_W-1:6] == decoded_line[p5_ctx])
             && (wr_iter[a].line_last == decoded_last[p5_ctx]);
      // Frame RAMs start unknown in the runs from X, so an iterator that no
      // write has set yet is left out by the case compares.
      last_wrong[a] = (wr_iter[a].line_last_valid === 1'b1) && (changed === 1'b1)
                   && (agrees !== 1'b1);
    end
  end

  a_packed_last_line :
  assert property (@(posedge clk) disable iff (!rst_n) last_check |-> (last_wrong == '0))
  else $error("context %0d writes a line last key of another line", $sampled(p5_ctx));

  // ==========================================================================
  // Seek cost over packed lists
  // ==========================================================================
  // A search starts at its first SEEK step. The iterator's last key lies in
  // the line of its position, or in the line before when the position sits
  // at the first slot of a line whose last key is not kept.
  function automatic int packed_bound(input logic [LINE_POS_W:0] lines);
    int bits;
    bits = 0;
    while (((LINE_POS_W + 1)'(1) << bits) < lines) bits++;
    return 2 * bits + 2;
  endfunction

  logic [CTX_PER_LANE-1:0]                 searching;
  logic [CTX_PER_LANE-1:0][           7:0] search_reads;
  logic [CTX_PER_LANE-1:0][LINE_POS_W-1:0] search_line;
  logic [CTX_PER_LANE-1:0]                 search_kept;
  logic                                    packed_seek;
  logic [             7:0]                 reads_now;
  logic [  LINE_POS_W-1:0]                 line_now;
  logic                                    kept_now;
  logic [    LINE_POS_W:0]                 lines_found;

  always_comb begin
    packed_seek = p5_valid && (p5_op == OP_SEEK) && p5_packed;
    reads_now   = (searching[p5_ctx] ? search_reads[p5_ctx] : 8'd0)
                + (p5_stored ? 8'd0 : (p5_pair ? 8'd2 : 8'd1));
    if (searching[p5_ctx]) begin
      line_now = search_line[p5_ctx];
      kept_now = search_kept[p5_ctx];
    end else begin
      line_now = p5_it.pos[POS_W-1:6];
      if (!p5_it.line_last_valid && (p5_it.pos[5:0] == 6'd0)) line_now = line_now - 1'b1;
      kept_now = p5_it.line_last_valid && (p5_target <= BOUND_W'(p5_it.line_last));
    end
    lines_found = {1'b0, seek_line} - {1'b0, line_now};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      searching <= '0;
    end else if (packed_seek) begin
      searching[p5_ctx] <= (seek_result == SEEK_NEXT) && !wb_free;
    end
  end

  always_ff @(posedge clk) begin
    if (packed_seek) begin
      search_reads[p5_ctx] <= reads_now;
      search_line[p5_ctx]  <= line_now;
      search_kept[p5_ctx]  <= kept_now;
    end
  end

  a_seek_cost_packed :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    packed_seek && (seek_result == SEEK_FOUND)
      |-> (int'(reads_now) <= (kept_now ? 1 : packed_bound(
      lines_found
  ))))
  else
    $error(
        "packed seek %0d lines past its last key read %0d lines",
        $sampled(
            lines_found
        ),
        $sampled(
            reads_now
        )
    );

endmodule
