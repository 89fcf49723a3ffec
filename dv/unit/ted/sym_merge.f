-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_fifo.sv
../../../rtl/ftr_sym_merge.sv
ftr_sym_merge_tb.sv
