// =============================================================================
// front.f
// Files of the timebase, ingest and filter test
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_sp.sv
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_fifo.sv
../../../rtl/ftr_tbase_nco.sv
../../../rtl/ftr_tbase_strobe.sv
../../../rtl/ftr_tbase_core.sv
../../../rtl/ftr_tbase_grant.sv
../../../rtl/ftr_tbase_sync.sv
../../../rtl/ftr_tbase_anchor.sv
../../../rtl/ftr_tbase.sv
../../../rtl/ftr_ingest.sv
../../../rtl/ftr_mf.sv
../../../rtl/checkers/ftr_tbase_chk.sv
../../../rtl/checkers/ftr_tbase_anchor_chk.sv
../../../rtl/checkers/ftr_ingest_chk.sv
../../../rtl/checkers/ftr_mf_chk.sv
tb_ftr_front.sv
