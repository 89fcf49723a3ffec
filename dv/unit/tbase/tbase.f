// =============================================================================
// tbase.f
// Files of the timebase unit tests
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/ftr_tbase_nco.sv
../../../rtl/ftr_tbase_strobe.sv
../../../rtl/ftr_tbase_core.sv
../../../rtl/ftr_tbase_grant.sv
../../../rtl/ftr_tbase_sync.sv
../../../rtl/ftr_tbase_anchor.sv
../../../rtl/ftr_tbase.sv
../../../rtl/checkers/ftr_tbase_chk.sv
../../../rtl/checkers/ftr_tbase_anchor_chk.sv
tb_ftr_tbase.sv
