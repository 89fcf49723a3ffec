// =============================================================================
// ftr_tb.f
// Top-level testbench with the full block
// =============================================================================
-F ../../rtl/ftr_top.f

// bound checkers
../../rtl/checkers/ftr_tlink_chk.sv
../../rtl/checkers/ftr_tdelay_chk.sv
../../rtl/checkers/ftr_servo_chk.sv
../../rtl/checkers/ftr_tbase_chk.sv
../../rtl/checkers/ftr_ingest_chk.sv
../../rtl/checkers/ftr_mf_chk.sv
../../rtl/checkers/ftr_pdet_chk.sv
../../rtl/checkers/ftr_grant_chk.sv
../../rtl/checkers/ftr_grant_rate_chk.sv
../../rtl/checkers/ftr_interp_chk.sv
../../rtl/checkers/ftr_carrier_chk.sv
../../rtl/checkers/ftr_carrier_track_chk.sv
../../rtl/checkers/ftr_ted_chk.sv
../../rtl/checkers/ftr_rpt_chk.sv

// testbench
ftr_tb_pkg.sv
ftr_tb_file_pkg.sv
ftr_tb_apb.sv
ftr_tb_apb_regs.sv
ftr_tb_sink.sv
ftr_tb_chan.sv
ftr_tb_grant.sv
ftr_tb_tserver.sv
ftr_tb_timing.sv
ftr_tb_counts.sv
ftr_tb_scoreboard.sv
ftr_tb_top.sv
