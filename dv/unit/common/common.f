// =============================================================================
// common.f
// Files of the common helper tests
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_sp.sv
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_fifo.sv
../../../rtl/common/ftr_sync.sv
../../../rtl/common/ftr_div.sv
tb_ftr_div.sv
tb_ftr_fifo.sv
tb_ftr_ram.sv
