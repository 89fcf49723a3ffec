// =============================================================================
// ftr_rpt_tb_reduced.f
// Report unit testbench at the reduced build size
// =============================================================================
-F ftr_rpt_tb.f
ftr_rpt_tb_reduced.sv
