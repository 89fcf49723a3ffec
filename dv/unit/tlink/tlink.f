// =============================================================================
// tlink.f
// Files of the link testbench
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/ftr_tlink.sv
../../../rtl/checkers/ftr_tlink_chk.sv
../servo/tb_servo_pkg.sv
tb_tlink.sv
