// =============================================================================
// ftr_tbase_anchor_chk.sv
// Rate switch assertions of the anchor tables
// =============================================================================

module ftr_tbase_anchor_chk
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [CHANNELS-1:0]             switch_pending,
    input logic [CHANNELS-1:0][TICK_W-1:0] pend_slack,
    input logic [  TICK_W-1:0]             nco_tick,
    input logic                            rate_write,
    input logic                            rate_shift,
    input logic [  TICK_W-1:0]             rate_bound,
    input logic [CHANNELS-1:0]             switch_dropped,
    input logic [CHANNELS-1:0]             move_left,
    input logic [CHANNELS-1:0][  TS_W-1:0] pend_bound,
    input logic [CHANNELS-1:0]             carry_held,
    input logic [CHANNELS-1:0]             carry_met,
    input logic                            install,
    input logic                            install_held
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

    // A switch left behind by a jump is moved ahead of the timestamp. The reset edge is left out by
    // rst_n in the antecedent, because disable iff sees the new value in the cycle that reset
    // ends, and after a one-cycle reset that edge still samples the state from before the reset.
    a_moved_ahead :
    assert property (rst_n && move_left[c] |=> $signed(
        pend_bound[c][FRAC_W+:TICK_W] - nco_tick
    ) > 0);
  end

  // ===========================================================================
  // Slips carried to a pending switch
  // ===========================================================================

  // A held slip stays held while its switch is met, and is added before the switch is installed.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_carry
    a_carry_kept :
    assert property (rst_n && carry_held[c] && carry_met[c] |=> carry_held[c]);
  end

  a_carry_before_install :
  assert property (install |-> !install_held);

endmodule

bind ftr_tbase_anchor ftr_tbase_anchor_chk #(
    .CHANNELS(CHANNELS)
) u_anchor_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .switch_pending(pend_valid),
    .pend_slack    (pend_slack),
    .nco_tick      (nco_time[FRAC_W+:TICK_W]),
    .rate_write    (rate_valid[RATE_STAGES] && rate_anchored),
    .rate_shift    (rate_shift),
    .rate_bound    (rate_bound[RATE_STAGES][FRAC_W+:TICK_W]),
    .switch_dropped(switch_dropped),
    .move_left     (move_left),
    .pend_bound    (pend_bound),
    .carry_held    (carry_held),
    .carry_met     (carry_met),
    .install       (install),
    .install_held  (carry_held[install_channel])
);
