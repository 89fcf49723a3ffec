// =============================================================================
// ftr_rpt_rtl.f
// Report unit and its submodules
// =============================================================================
../../../rtl/ftr_rpt_apb.sv
../../../rtl/ftr_rpt_cfg.sv
../../../rtl/ftr_rpt_regs.sv
../../../rtl/ftr_rpt_irq.sv
../../../rtl/ftr_rpt_stats_bank.sv
../../../rtl/ftr_rpt_stats.sv
../../../rtl/ftr_rpt_range.sv
