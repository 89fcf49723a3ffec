// =============================================================================
// ftr_rpt_tb.f
// Report unit testbench with its RTL
// =============================================================================
-F ftr_rpt.f
../../../rtl/checkers/ftr_rpt_chk.sv
ftr_rpt_tb.sv
