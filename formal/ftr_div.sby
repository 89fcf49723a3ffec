# =============================================================================
# ftr_div.sby
# Pipelined divider proofs at two small sizes
# =============================================================================

[tasks]
wide_num
wide_quo

[options]
mode prove
depth 8
wide_quo: depth 12

[engines]
smtbmc yices

[script]
wide_num: read_slang -DFORMAL ftr_div.sv ftr_div_prove.sv --top ftr_div_prove -G NUM_W=8 -G DEN_W=4 -G QUO_W=4
wide_quo: read_slang -DFORMAL ftr_div.sv ftr_div_prove.sv --top ftr_div_prove -G NUM_W=6 -G DEN_W=5 -G QUO_W=8
prep -top ftr_div_prove

[files]
../rtl/common/ftr_div.sv
ftr_div_prove.sv
