// =============================================================================
// ftr_rpt.f
// Report unit with the shared definitions it uses
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_fifo.sv
../../../rtl/common/ftr_sync.sv
-F ftr_rpt_rtl.f
../../../rtl/ftr_rpt.sv
