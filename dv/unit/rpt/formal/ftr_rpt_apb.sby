# =============================================================================
# ftr_rpt_apb.sby
# Bounded check of the APB bridge under resets
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 52
cover: mode cover
cover: depth 48
multiclock on

[engines]
smtbmc yices

[script]
read_slang ftr_pkg.sv ftr_sync.sv ftr_rpt_apb.sv ftr_rpt_apb_fv.sv --top ftr_rpt_apb_fv
prep -top ftr_rpt_apb_fv

[files]
../../../../rtl/ftr_pkg.sv
../../../../rtl/common/ftr_sync.sv
../../../../rtl/ftr_rpt_apb.sv
ftr_rpt_apb_fv.sv
