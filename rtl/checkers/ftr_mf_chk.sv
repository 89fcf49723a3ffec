// =============================================================================
// ftr_mf_chk.sv
// Matched filter assertions
// =============================================================================

module ftr_mf_chk
  import ftr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 raw_valid,
    input logic [CHANNEL_W-1:0] raw_channel,
    input logic                 filtered_valid,
    input logic [CHANNEL_W-1:0] filtered_channel,
    input logic                 bypass
);

  localparam int LATENCY = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one filtered beat per raw beat, same channel, fixed latency
  a_beat_out :
  assert property (raw_valid && rst_n |-> ##LATENCY filtered_valid && filtered_channel == $past(
      raw_channel, LATENCY
  ));

  a_no_spurious_beat :
  assert property (filtered_valid |-> $past(raw_valid, LATENCY));

  // the bypass serves only a channel repeated in consecutive cycles
  a_bypass_consecutive :
  assert property (bypass |-> $past(
      raw_valid, 2
  ) && $past(
      raw_valid
  ) && $past(
      raw_channel, 2
  ) == $past(
      raw_channel
  ));

endmodule

bind ftr_mf ftr_mf_chk u_mf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .raw_valid       (raw.valid),
    .raw_channel     (raw.beat.channel),
    .filtered_valid  (filtered.valid),
    .filtered_channel(filtered.beat.channel),
    .bypass          (bypass_1)
);
