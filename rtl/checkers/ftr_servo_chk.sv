// =============================================================================
// ftr_servo_chk.sv
// Servo state and correction assertions
// =============================================================================

module ftr_servo_chk
  import ftr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          enable,
    input logic         [          31:0] slew_limit,
    input servo_state_e                  state,
    input logic                          locked,
    input logic                          holdover,
    input logic         [    LINK_W-1:0] active_link,
    input logic                          failover,
    input logic                          jumped,
    input logic                          jump,
    input logic                          accepted,
    input logic                          exchange0,
    input logic                          exchange1,
    input logic signed  [NCO_CORR_W-1:0] correction,
    input logic signed  [      TS_W-1:0] bias
);

  localparam int CLEAN_HOLD = 16;

  logic        [           4:0] clean_q;
  logic signed [  NCO_CORR_W:0] change;

  logic signed [NCO_CORR_W-1:0] previous_q;

  always_ff @(posedge clk) begin
    previous_q <= correction;
  end

  assign change = {correction[NCO_CORR_W-1], correction} - {previous_q[NCO_CORR_W-1], previous_q};

  // active link of the previous cycle, and whether the servo was running then
  logic [LINK_W-1:0] active_link_q;
  logic              running_q;

  always_ff @(posedge clk) begin
    active_link_q <= active_link;
    running_q     <= rst_n && enable && state != SERVO_FREE;
  end

  // exchanges taken by the loop since the last jump
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_q <= 5'(CLEAN_HOLD);
    end else if (jump) begin
      clean_q <= '0;
    end else if (accepted && clean_q != 5'(CLEAN_HOLD)) begin
      clean_q <= clean_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state inside {SERVO_FREE, SERVO_STEP,
      SERVO_FREQ, SERVO_PHASE, SERVO_LOCKED, SERVO_HOLDOVER});

  a_locked_state :
  assert property (@(posedge clk) disable iff (!rst_n) locked == (state == SERVO_LOCKED));

  a_holdover_state :
  assert property (@(posedge clk) disable iff (!rst_n) holdover == (state == SERVO_HOLDOVER));

  a_disabled_free :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> correction == '0);

  a_slew_limit :
  assert property (@(posedge clk) disable iff (!rst_n) enable && $past(
      enable
  ) && $past(
      rst_n
  ) |-> (change <= $signed(
      {1'b0, slew_limit}
  )) && (change >= -$signed(
      {1'b0, slew_limit}
  )));

  // The link filter starts its difference in the exchange cycle, which needs this spacing.
  a_exchange0_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) exchange0 |=> !exchange0 [* 2]);

  a_exchange1_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) exchange1 |=> !exchange1 [* 2]);

  // Once the servo has taken an exchange, the active link changes only with the failover event.
  a_link_change_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && enable &&
      state != SERVO_FREE && active_link != active_link_q |-> failover);

  // Leaving holdover latches no bias, on either link. A change to the other link writes the bias
  // three cycles after holdover falls, and a return that follows an exit on the same link writes it
  // four cycles after at the earliest.
  a_holdover_exit_unbiased :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(holdover) |-> ##3 bias == '0);

  a_step_hold_off :
  assert property (@(posedge clk) disable iff (!rst_n) jumped |-> clean_q == 5'(CLEAN_HOLD));

endmodule

bind ftr_servo ftr_servo_chk u_servo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (cfg.servo.servo_enable),
    .slew_limit (cfg.servo.slew_limit),
    .state      (status.state),
    .locked     (status.locked),
    .holdover   (status.holdover),
    .active_link(status.active_link),
    .failover   (status.failover),
    .jumped     (status.jumped),
    .jump       (ts.jump),
    .accepted   (consume[active_q]),
    .exchange0  (x_valid[0]),
    .exchange1  (x_valid[1]),
    .correction (nco.correction),
    .bias       (bias_q)
);
