# =============================================================================
# ftr_fifo.sby
# Flop FIFO proofs at depths 4 and 3
# =============================================================================

[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL ftr_fifo.sv ftr_fifo_prove.sv --top ftr_fifo_prove -G DEPTH=4
depth3: read_slang -DFORMAL ftr_fifo.sv ftr_fifo_prove.sv --top ftr_fifo_prove -G DEPTH=3
prep -top ftr_fifo_prove

[files]
../rtl/common/ftr_fifo.sv
ftr_fifo_prove.sv
