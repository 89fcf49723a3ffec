// =============================================================================
// ftr_tbase_chk.sv
// Timebase assertions
// =============================================================================

module ftr_tbase_chk
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                step,
    input logic [    TS_W-1:0] now,
    input logic                jump,
    input logic [ EPOCH_W-1:0] epoch,
    input logic                req_valid,
    input logic                resp_valid,
    input logic [CHANNELS-1:0] switch_pending,
    input logic [CHANNELS-1:0] anchored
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
    .anchored      (anchor.anchored)
);
