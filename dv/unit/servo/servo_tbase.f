// =============================================================================
// servo_tbase.f
// Servo testbench on the timebase RTL
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/ftr_tlink.sv
../../../rtl/ftr_tdelay.sv
../../../rtl/ftr_servo_link.sv
../../../rtl/ftr_servo.sv
../../../rtl/checkers/ftr_tlink_chk.sv
../../../rtl/checkers/ftr_tdelay_chk.sv
../../../rtl/checkers/ftr_servo_chk.sv
tb_servo_pkg.sv
../../../rtl/ftr_tbase.sv
../../../rtl/checkers/ftr_tbase_chk.sv
tb_servo_tbase.sv
tb_servo_server.sv
tb_servo.sv
