// =============================================================================
// ftr_grant_tb.f
// Grant unit testbench file list
// =============================================================================
-F ftr_grant_rtl.f
../../../rtl/checkers/ftr_grant_chk.sv
../../../rtl/checkers/ftr_deadline_time_chk.sv
../../../rtl/checkers/ftr_grant_rate_chk.sv
ftr_grant_tb.sv
