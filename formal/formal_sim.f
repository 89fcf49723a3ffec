// =============================================================================
// formal_sim.f
// Files of the proof harness simulation
// =============================================================================
-F ../rtl/ftr_if.f
../rtl/common/ftr_fifo.sv
../rtl/common/ftr_sync.sv
../rtl/common/ftr_div.sv
../rtl/ftr_sym_merge.sv
../rtl/ftr_rpt_apb.sv
../rtl/ftr_deadline_time.sv
../rtl/checkers/ftr_deadline_time_chk.sv
ftr_fifo_prove.sv
ftr_div_prove.sv
ftr_sym_merge_prove.sv
ftr_rpt_apb_prove.sv
ftr_deadline_time_prove.sv
ftr_formal_tb.sv
