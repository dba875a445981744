// ============================================================================
// tg_plan_table.sv : Local copy of the loaded query plans
// ============================================================================

module tg_plan_table
  import tg_pkg::*;
(
  input  logic   clk,
  tg_plan_if.unit plan,
  output query_t [QUERIES-1:0]                qry,
  output rel_t   [QUERIES-1:0][RELATIONS-1:0] rel,
  output var_t   [QUERIES-1:0][LEVELS-1:0]    vars
);

  // Plan records are configuration written before a slot turns active, so they
  // carry no reset. Consumers qualify every read with the slot's active bit.
  always_ff @(posedge clk) begin
    if (plan.valid) begin
      unique case (plan.wr.kind)
        PLAN_QUERY: qry[plan.wr.query] <= plan.wr.qrec;
        PLAN_REL:   rel[plan.wr.query][plan.wr.index] <= plan.wr.rrec;
        PLAN_VAR: begin
          if (plan.wr.index < 3'(LEVELS)) begin
            vars[plan.wr.query][plan.wr.index[$clog2(LEVELS)-1:0]] <= plan.wr.vrec;
          end
        end
        default: ;
      endcase
    end
  end

endmodule
