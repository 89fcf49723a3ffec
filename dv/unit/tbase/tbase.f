// =============================================================================
// tbase.f
// Files of the timebase unit tests
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/ftr_tbase.sv
../../../rtl/checkers/ftr_tbase_chk.sv
tb_ftr_tbase.sv
