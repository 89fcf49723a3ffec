// =============================================================================
// ftr_pdet_tb.f
// Correlator testbench file list
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_div.sv
../../../rtl/ftr_pdet_hist.sv
../../../rtl/ftr_pdet_corr.sv
../../../rtl/ftr_pdet_track.sv
../../../rtl/ftr_pdet_refine.sv
../../../rtl/ftr_pdet.sv
../../../rtl/checkers/ftr_pdet_chk.sv
ftr_pdet_tb.sv
ftr_pdet_refine_tb.sv
