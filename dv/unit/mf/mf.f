// =============================================================================
// mf.f
// Files of the matched filter unit tests
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/ftr_mf.sv
../../../rtl/checkers/ftr_mf_chk.sv
tb_ftr_mf.sv
