# =============================================================================
# ftr_grant.sby
# Grant queue checks at four channels
# =============================================================================

[tasks]
control
reach
order

[options]
control: mode bmc
control: depth 44
reach: mode cover
reach: depth 44
order: mode bmc
order: depth 44

[engines]
control: abc bmc3
reach: smtbmc yices
order: abc bmc3

[script]
~order: read_slang -DFORMAL -DFTR_CONTROL ftr_pkg.sv ftr_cfg_if.sv ftr_ts_if.sv ftr_anchor_if.sv ftr_conv_if.sv ftr_rate_if.sv ftr_level_if.sv ftr_win_if.sv ftr_job_if.sv ftr_done_if.sv ftr_grant_pkg.sv ftr_ram_sp.sv ftr_ram_2p.sv ftr_fifo.sv fakeram_256x64.sv ftr_grant_pick.sv ftr_grant_rate_boundary.sv ftr_grant_rate.sv ftr_grant_decide.sv ftr_grant_lane.sv ftr_grant_window.sv ftr_grant_request.sv ftr_grant_convert.sv ftr_deadline_time.sv ftr_grant_queue.sv ftr_grant.sv ftr_grant_prove.sv --top ftr_grant_prove
order: read_slang -DFORMAL ftr_pkg.sv ftr_cfg_if.sv ftr_ts_if.sv ftr_anchor_if.sv ftr_conv_if.sv ftr_rate_if.sv ftr_level_if.sv ftr_win_if.sv ftr_job_if.sv ftr_done_if.sv ftr_grant_pkg.sv ftr_ram_sp.sv ftr_ram_2p.sv ftr_fifo.sv fakeram_256x64.sv ftr_grant_pick.sv ftr_grant_rate_boundary.sv ftr_grant_rate.sv ftr_grant_decide.sv ftr_grant_lane.sv ftr_grant_window.sv ftr_grant_request.sv ftr_grant_convert.sv ftr_deadline_time.sv ftr_grant_queue.sv ftr_grant.sv ftr_grant_prove.sv --top ftr_grant_prove
prep -top ftr_grant_prove
~order: cutpoint w:dut.ram_rdata
~order: opt_clean

[files]
../rtl/ftr_pkg.sv
../rtl/ftr_cfg_if.sv
../rtl/ftr_ts_if.sv
../rtl/ftr_anchor_if.sv
../rtl/ftr_conv_if.sv
../rtl/ftr_rate_if.sv
../rtl/ftr_level_if.sv
../rtl/ftr_win_if.sv
../rtl/ftr_job_if.sv
../rtl/ftr_done_if.sv
../rtl/ftr_grant_pkg.sv
../rtl/common/ftr_ram_sp.sv
../rtl/common/ftr_ram_2p.sv
../rtl/common/ftr_fifo.sv
../rtl/common/sim/fakeram_256x64.sv
../rtl/ftr_grant_pick.sv
../rtl/ftr_grant_rate_boundary.sv
../rtl/ftr_grant_rate.sv
../rtl/ftr_grant_decide.sv
../rtl/ftr_grant_lane.sv
../rtl/ftr_grant_window.sv
../rtl/ftr_grant_request.sv
../rtl/ftr_grant_convert.sv
../rtl/ftr_deadline_time.sv
../rtl/ftr_grant_queue.sv
../rtl/ftr_grant.sv
ftr_grant_prove.sv
