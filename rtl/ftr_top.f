// =============================================================================
// ftr_top.f
// RTL file list of the full block
// =============================================================================
-F ftr_if.f
ftr_grant_pkg.sv
common/ftr_ram_sp.sv
common/ftr_ram_2p.sv
common/ftr_fifo.sv
common/ftr_sync.sv
common/ftr_div.sv
ftr_tlink.sv
ftr_tdelay.sv
ftr_servo_link.sv
ftr_servo.sv
ftr_tbase_nco.sv
ftr_tbase_strobe.sv
ftr_tbase_core.sv
ftr_tbase_grant.sv
ftr_tbase_sync.sv
ftr_tbase_anchor.sv
ftr_tbase.sv
ftr_ingest.sv
ftr_mf.sv
ftr_pdet_hist.sv
ftr_pdet_corr.sv
ftr_pdet_track.sv
ftr_pdet_refine.sv
ftr_pdet.sv
ftr_grant_pick.sv
ftr_grant_rate_boundary.sv
ftr_grant_rate.sv
ftr_grant_decide.sv
ftr_grant_lane.sv
ftr_grant_window.sv
ftr_grant_request.sv
ftr_grant_convert.sv
ftr_grant_queue.sv
ftr_grant.sv
ftr_cordic.sv
ftr_interp_pick.sv
ftr_deadline_time.sv
ftr_interp_fetch.sv
ftr_interp_farrow.sv
ftr_interp.sv
ftr_carrier_start.sv
ftr_carrier_sums.sv
ftr_carrier_track.sv
ftr_carrier.sv
ftr_ted_error.sv
ftr_ted_summary.sv
ftr_ted_fifo.sv
ftr_ted_range.sv
ftr_ted.sv
ftr_sym_merge.sv
ftr_rpt_apb.sv
ftr_rpt_cfg.sv
ftr_rpt_irq.sv
ftr_rpt_range.sv
ftr_rpt_regs.sv
ftr_rpt_stats_bank.sv
ftr_rpt_stats.sv
ftr_rpt.sv
ftr_top.sv
