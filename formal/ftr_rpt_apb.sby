# =============================================================================
# ftr_rpt_apb.sby
# APB bridge proofs with two free clocks
# =============================================================================

[tasks]
safety
progress
progress_8
reset_error

[options]
multiclock on
safety: mode prove
reset_error: mode prove
progress: mode bmc
progress: depth 420
progress_8: mode bmc
progress_8: depth 840

[engines]
safety: abc pdr
reset_error: abc pdr
progress: abc bmc3
progress_8: abc bmc3

[script]
read_verilog -formal -sv ftr_formal_clocks.sv
safety: read_slang -DFORMAL -DFTR_SAFETY --extern-modules ftr_pkg.sv ftr_sync.sv ftr_rpt_apb.sv ftr_rpt_apb_prove.sv --top ftr_rpt_apb_prove
reset_error: read_slang -DFORMAL -DFTR_RESET_ERROR --extern-modules ftr_pkg.sv ftr_sync.sv ftr_rpt_apb.sv ftr_rpt_apb_prove.sv --top ftr_rpt_apb_prove
progress: read_slang -DFORMAL -DFTR_PROGRESS --extern-modules ftr_pkg.sv ftr_sync.sv ftr_rpt_apb.sv ftr_rpt_apb_prove.sv --top ftr_rpt_apb_prove
progress_8: read_slang -DFORMAL -DFTR_PROGRESS -DFTR_RATIO_8 --extern-modules ftr_pkg.sv ftr_sync.sv ftr_rpt_apb.sv ftr_rpt_apb_prove.sv --top ftr_rpt_apb_prove
prep -top ftr_rpt_apb_prove

[files]
../rtl/ftr_pkg.sv
../rtl/common/ftr_sync.sv
../rtl/ftr_rpt_apb.sv
ftr_formal_clocks.sv
ftr_rpt_apb_prove.sv
