// =============================================================================
// ftr_grant_rtl.f
// RTL of the grant unit with shared definitions
// =============================================================================
-F ../../../rtl/ftr_if.f
../../../rtl/common/ftr_ram_sp.sv
../../../rtl/common/ftr_ram_2p.sv
../../../rtl/common/ftr_fifo.sv
../../../rtl/ftr_grant_pkg.sv
../../../rtl/ftr_grant_pick.sv
../../../rtl/ftr_grant_rate_boundary.sv
../../../rtl/ftr_grant_rate.sv
../../../rtl/ftr_grant_decide.sv
../../../rtl/ftr_grant_lane.sv
../../../rtl/ftr_grant_window.sv
../../../rtl/ftr_grant_request.sv
../../../rtl/ftr_grant_convert.sv
../../../rtl/ftr_deadline_time.sv
../../../rtl/ftr_grant_queue.sv
../../../rtl/ftr_grant.sv
