// ============================================================================
// tb_model.sv : packed against plain check of the reference model
// ============================================================================

module tb_model;
  import "DPI-C" function int tg_model_check(input string dir);

  initial begin
    string dir = "dv/tests/cases";
    int    errors;
    if (!$value$plusargs("CASES=%s", dir)) begin
      string candidates[$] = '{
          "dv/tests/cases",
          "../../../dv/tests/cases",
          "../../../../dv/tests/cases"
      };
      foreach (candidates[i]) begin
        // Assigned apart from its declaration, which a static block runs once only
        int file;
        file = $fopen({candidates[i], "/ref_counts.txt"}, "r");
        if (file != 0) begin
          $fclose(file);
          dir = candidates[i];
          break;
        end
      end
    end
    errors = tg_model_check(dir);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("model check found %0d errors", errors);
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end
endmodule
