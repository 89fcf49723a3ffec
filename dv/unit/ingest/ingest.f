// =============================================================================
// ingest.f
// Files of the sample port and ring tests
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_sp.sv
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_fifo.sv
../../../rtl/ftr_ingest.sv
../../../rtl/ftr_mf.sv
../../../rtl/checkers/ftr_ingest_chk.sv
../../../rtl/checkers/ftr_mf_chk.sv
tb_ftr_ingest.sv
