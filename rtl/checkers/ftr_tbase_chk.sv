// =============================================================================
// ftr_tbase_chk.sv
// Timebase assertions
// =============================================================================

module ftr_tbase_chk
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            step,
    input logic [    TS_W-1:0]             now,
    input logic                            jump,
    input logic [ EPOCH_W-1:0]             epoch,
    input logic                            req_valid,
    input logic                            resp_valid,
    input logic [CHANNELS-1:0]             switch_pending,
    input logic [CHANNELS-1:0]             anchored,
    input logic [CHANNELS-1:0][TICK_W-1:0] pend_slack,
    input logic [  TICK_W-1:0]             nco_tick,
    input logic                            rate_write,
    input logic                            rate_shift,
    input logic [  TICK_W-1:0]             rate_bound,
    input logic [CHANNELS-1:0]             switch_dropped,
    input logic [CHANNELS-1:0]             move_left,
    input logic [CHANNELS-1:0][  TS_W-1:0] pend_bound
);

  localparam int JUMP_DELAY = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  // Never backwards except at a jump
  a_monotonic :
  assert property (!jump && $past(rst_n) |-> $signed(now - $past(now)) >= 0);

  a_jump_commanded :
  assert property (jump |-> $past(step, JUMP_DELAY));

  a_step_applied :
  assert property (rst_n && step |-> ##JUMP_DELAY jump);

  a_epoch_steps :
  assert property ($past(
      rst_n
  ) |-> (epoch == $past(
      epoch
  )) || (jump && epoch == $past(
      epoch
  ) + 1'b1));

  // ===========================================================================
  // Conversion and anchors
  // ===========================================================================

  a_conv_latency :
  assert property (rst_n && req_valid |-> ##CONV_LATENCY resp_valid);

  a_conv_no_spurious :
  assert property (resp_valid |-> $past(req_valid, CONV_LATENCY));

  a_pending_anchored :
  assert property (switch_pending == (switch_pending & anchored));

  // ===========================================================================
  // Rate switches
  // ===========================================================================

  // A switch is written ahead of its boundary unless a jump has moved it since it was planned.
  a_switch_ahead :
  assert property (rate_write && !rate_shift |-> $signed(rate_bound - nco_tick) > 0);

  // A pending boundary never lies before its floor.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_floor
    a_floor_kept :
    assert property (switch_pending[c] |-> !pend_slack[c][TICK_W-1]);

    // Only a pending switch is dropped, and it is gone in the same cycle.
    a_drop_pending :
    assert property (switch_dropped[c] |-> $past(switch_pending[c]) && !switch_pending[c]);

    // A switch left behind by a jump is moved ahead of the timestamp.
    a_moved_ahead :
    assert property (move_left[c] |=> $signed(pend_bound[c][FRAC_W+:TICK_W] - nco_tick) > 0);
  end

endmodule

bind ftr_tbase ftr_tbase_chk #(
    .CHANNELS(CHANNELS)
) u_tbase_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .step          (nco.step),
    .now           (ts.now),
    .jump          (ts.jump),
    .epoch         (ts.epoch),
    .req_valid     (conv.req_valid),
    .resp_valid    (conv.resp_valid),
    .switch_pending(rate.switch_pending),
    .anchored      (anchor.anchored),
    .pend_slack    (pend_slack),
    .nco_tick      (nco_time[FRAC_W+:TICK_W]),
    .rate_write    (rate_valid[RATE_STAGES] && rate_anchored),
    .rate_shift    (rate_shift),
    .rate_bound    (rate_bound[RATE_STAGES][FRAC_W+:TICK_W]),
    .switch_dropped(rate.switch_dropped),
    .move_left     (move_left),
    .pend_bound    (pend_bound)
);
