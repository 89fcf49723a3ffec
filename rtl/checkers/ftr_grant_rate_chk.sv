// =============================================================================
// ftr_grant_rate_chk.sv
// Rate boundary planning assertions
// =============================================================================

module ftr_grant_rate_chk
  import ftr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              valid,
    input logic              bounded,
    input logic              kept,
    input logic              short_lead,
    input logic [TICK_W-1:0] boundary,
    input logic [TICK_W-1:0] floor,
    input logic [TICK_W-1:0] now,
    input logic              req_valid,
    input logic [TICK_W-1:0] req_slack
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Planned boundaries
  // ===========================================================================

  a_boundary_after_floor :
  assert property (valid && bounded && kept |-> $signed(boundary - floor) >= 0);

  a_boundary_ahead :
  assert property (valid && bounded && !short_lead |-> $signed(
      boundary - now
  ) >= $signed(
      TICK_W'(PLAN_LEAD_TICKS)
  ));

  a_slack_not_negative :
  assert property (req_valid |-> !req_slack[TICK_W-1]);

endmodule

bind ftr_grant_rate ftr_grant_rate_chk u_grant_rate_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (s8_valid),
    .bounded   (s8_bounded),
    .kept      (s8_kept),
    .short_lead(short_lead),
    .boundary  (s8_boundary),
    .floor     (s8_floor),
    .now       (now),
    .req_valid (req_valid),
    .req_slack (req_slack)
);
