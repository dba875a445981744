// ============================================================================
// tg_skid.sv : Two-entry skid buffer at full throughput
// ============================================================================

module tg_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             push;
  logic             main_load;
  logic             skid_valid;
  logic             skid_valid_next;
  logic [WIDTH-1:0] skid_data;

  assign push      = in_valid && in_ready;
  assign main_load = out_ready || !out_valid;

  // ==========================================================================
  // Valid and ready
  // ==========================================================================
  always_comb begin
    skid_valid_next = skid_valid;
    if (main_load) begin
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  // Ready comes from a flop so that it is low in reset and the input side
  // sees no path from out_ready. A clear empties both entries and drops a
  // word pushed with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else if (clear) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b1;
    end else begin
      if (main_load) begin
        out_valid <= skid_valid || push;
      end
      skid_valid <= skid_valid_next;
      in_ready   <= !skid_valid_next;
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (main_load) begin
      if (skid_valid) begin
        out_data <= skid_data;
      end else if (push) begin
        out_data <= in_data;
      end
    end else if (push) begin
      skid_data <= in_data;
    end
  end

endmodule
