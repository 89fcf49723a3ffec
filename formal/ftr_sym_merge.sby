# =============================================================================
# ftr_sym_merge.sby
# Symbol lane merge proof
# =============================================================================

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL ftr_pkg.sv ftr_sym_if.sv ftr_fifo.sv ftr_sym_merge.sv ftr_sym_merge_prove.sv --top ftr_sym_merge_prove
prep -top ftr_sym_merge_prove

[files]
../rtl/ftr_pkg.sv
../rtl/ftr_sym_if.sv
../rtl/common/ftr_fifo.sv
../rtl/ftr_sym_merge.sv
ftr_sym_merge_prove.sv
