// =============================================================================
// ftr_if.f
// Package and interfaces
// =============================================================================
ftr_pkg.sv
ftr_anchor_if.sv
ftr_beat_if.sv
ftr_cfg_if.sv
ftr_conv_if.sv
ftr_derot_if.sv
ftr_done_if.sv
ftr_farrow_if.sv
ftr_frame_if.sv
ftr_job_if.sv
ftr_level_if.sv
ftr_link_status_if.sv
ftr_loop_if.sv
ftr_nco_if.sv
ftr_rate_if.sv
ftr_ring_if.sv
ftr_servo_status_if.sv
ftr_sum_if.sv
ftr_sym_if.sv
ftr_ts_if.sv
ftr_win_if.sv
ftr_xchg_if.sv
