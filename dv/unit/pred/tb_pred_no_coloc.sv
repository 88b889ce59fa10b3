// =============================================================================
// tb_pred_no_coloc.sv : predictor unit testbench with COLOC = 0
// =============================================================================
module tb_pred_no_coloc;

  tb_pred #(
      .COLOC(0)
  ) u_bench ();

endmodule
