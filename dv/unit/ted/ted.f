-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_fifo.sv
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_div.sv
../../../rtl/ftr_cordic.sv
../../../rtl/ftr_interp_pick.sv
../../../rtl/ftr_interp_fetch.sv
../../../rtl/ftr_interp.sv
../../../rtl/ftr_interp_farrow.sv
../../../rtl/ftr_carrier.sv
../../../rtl/ftr_carrier_start.sv
../../../rtl/ftr_carrier_sums.sv
../../../rtl/ftr_carrier_track.sv
../../../rtl/ftr_ted_fifo.sv
../../../rtl/ftr_ted.sv
../../../rtl/ftr_ted_error.sv
../../../rtl/ftr_ted_summary.sv
../../../rtl/ftr_ted_range.sv
../../../rtl/checkers/ftr_interp_chk.sv
../../../rtl/checkers/ftr_carrier_chk.sv
../../../rtl/checkers/ftr_carrier_track_chk.sv
../../../rtl/checkers/ftr_ted_chk.sv
ftr_ted_tb.sv
