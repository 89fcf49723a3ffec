# =============================================================================
# ftr_deadline_time.sby
# Deadline time proof by induction
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL ftr_pkg.sv ftr_ts_if.sv ftr_deadline_time.sv ftr_deadline_time_prove.sv --top ftr_deadline_time_prove
prep -top ftr_deadline_time_prove

[files]
../rtl/ftr_pkg.sv
../rtl/ftr_ts_if.sv
../rtl/ftr_deadline_time.sv
ftr_deadline_time_prove.sv
