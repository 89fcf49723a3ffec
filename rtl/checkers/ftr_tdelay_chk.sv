// =============================================================================
// ftr_tdelay_chk.sv
// Exchange timing assertions
// =============================================================================

module ftr_tdelay_chk
  import ftr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               rx_frame,
    input logic               match,
    input logic               valid,
    input logic               clean,
    input logic               jump,
    input logic [EPOCH_W-1:0] epoch,
    input logic [EPOCH_W-1:0] calc_epoch,
    input logic [       15:0] window_valid
);

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_match_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n) match |-> rx_frame);

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) valid |=> !valid [* 8]);

  // an exchange is never delivered in another epoch than its stamps
  a_valid_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> $past(epoch) == calc_epoch);

  a_clean_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(clean));

  a_restart_on_jump :
  assert property (@(posedge clk) disable iff (!rst_n) jump |=> window_valid == '0);

endmodule

bind ftr_tdelay ftr_tdelay_chk u_tdelay_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_frame    (frame.rx_frame),
    .match       (match),
    .valid       (xchg.valid),
    .clean       (xchg.clean),
    .jump        (ts.jump),
    .epoch       (ts.epoch),
    .calc_epoch  (calc_epoch_q),
    .window_valid(window_valid_q)
);
