// =============================================================================
// ftr_grant_idle_tb.f
// Grant unit idle-channel testbench file list
// =============================================================================
-F ftr_grant_rtl.f
../../../rtl/checkers/ftr_grant_chk.sv
ftr_grant_idle_tb.sv
