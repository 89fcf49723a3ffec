// =============================================================================
// gate.f
// Top-level testbench around a synthesized netlist
// =============================================================================
// The netlist and the cell models are added on the command line.
../../rtl/ftr_pkg.sv

// testbench
../tb/ftr_tb_pkg.sv
../tb/ftr_tb_apb.sv
../tb/ftr_tb_sink.sv
../tb/ftr_tb_chan.sv
../tb/ftr_tb_grant.sv
../tb/ftr_tb_tserver.sv
../tb/ftr_tb_timing.sv
../tb/ftr_tb_counts.sv
../tb/ftr_tb_scoreboard.sv
../tb/ftr_tb_top.sv
ftr_gate_xcheck.sv
