// =============================================================================
// servo_restart.f
// Servo testbench with the stamp and restart checks
// =============================================================================
-F servo.f
tb_servo_restart_chk.sv
