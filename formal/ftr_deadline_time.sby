# =============================================================================
# ftr_deadline_time.sby
# Deadline time and jump total proof
# =============================================================================

[tasks]
prove
reach

# Induction closes at depth 2. The base case runs on to depth 6, past the first cycle in which
# a jump reaches the total (step 4), so a fault in the sum ends in a trace and not in an unknown.
[options]
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL ftr_pkg.sv ftr_ts_if.sv ftr_deadline_time.sv ftr_deadline_time_chk.sv ftr_deadline_time_prove.sv --top ftr_deadline_time_prove
prep -top ftr_deadline_time_prove

[files]
../rtl/ftr_pkg.sv
../rtl/ftr_ts_if.sv
../rtl/ftr_deadline_time.sv
../rtl/checkers/ftr_deadline_time_chk.sv
ftr_deadline_time_prove.sv
