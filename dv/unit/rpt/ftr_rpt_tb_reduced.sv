// =============================================================================
// ftr_rpt_tb_reduced.sv
// Report unit testbench at the reduced build size
// =============================================================================

module ftr_rpt_tb_reduced;

  ftr_rpt_tb #(
      .CHANNELS(4),
      .LINKS   (1)
  ) u_tb ();

endmodule
