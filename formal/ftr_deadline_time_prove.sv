// =============================================================================
// ftr_deadline_time_prove.sv
// Proof harness for the deadline time
// =============================================================================

module ftr_deadline_time_prove
  import ftr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input ts_t                now,
    input logic               jump,
    input ts_t                jump_amount,
    input logic [EPOCH_W-1:0] epoch
);

  // ===========================================================================
  // Unit and its checker
  // ===========================================================================

  ftr_ts_if ts ();

  assign ts.now         = now;
  assign ts.jump        = jump;
  assign ts.jump_amount = jump_amount;
  assign ts.epoch       = epoch;

  logic [TICK_W-1:0] now_tick;
  logic              jump_now;
  ts_t               jump_amount_out;
  logic [TICK_W-1:0] jump_tick;
  logic [TICK_W-1:0] deadline_now;

  // The checker is bound into the unit, so its own assertions are part of this proof.
  ftr_deadline_time dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts          (ts),
      .now_tick    (now_tick),
      .jump_now    (jump_now),
      .jump_amount (jump_amount_out),
      .jump_tick   (jump_tick),
      .deadline_now(deadline_now)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Reference jump total
  // ===========================================================================

  // Every jump on the port is summed with a plain 48-bit add. The unit applies a jump two cycles
  // after the port shows it, so its total is compared with the sum a cycle behind.
  ts_t jumps_seen;
  ts_t jumps_before;
  ts_t jump_sum_plain;
  ts_t total_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jumps_seen   <= '0;
      jumps_before <= '0;
    end else begin
      jumps_before <= jumps_seen;
      if (jump) begin
        jumps_seen <= ts_t'(jumps_seen + jump_amount);
      end
    end
  end

  assign jump_sum_plain = ts_t'(dut.jump_total + dut.jump_amount_q);
  assign total_ahead    = dut.jump_q ? dut.jump_sum : dut.jump_total;

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_jump_sum :
  assert property (@(posedge clk) !rst_n || dut.jump_sum == jump_sum_plain);

  a_jump_total :
  assert property (@(posedge clk) !rst_n || dut.jump_total == jumps_before);

  // ===========================================================================
  // Strengthening
  // ===========================================================================

  // The unit's pending jump completes the sum seen so far.
  a_total_ahead :
  assert property (@(posedge clk) !rst_n || total_ahead == jumps_seen);

  // Checker state against the unit. The checker's delay registers have no reset, so they match
  // only once a cycle out of reset has passed.
  a_checker_sum :
  assert property (@(posedge clk) !rst_n || dut.u_deadline_time_chk.jumps_seen == jumps_seen);

  a_checker_sum_last :
  assert property (@(posedge clk) !rst_n || !dut.u_deadline_time_chk.deadline_armed[0]
                   || dut.u_deadline_time_chk.jumps_last == jumps_before);

  a_checker_armed :
  assert property (@(posedge clk) !rst_n || dut.u_deadline_time_chk.deadline_armed
                   inside {3'b000, 3'b001, 3'b011, 3'b111});

  a_checker_time :
  assert property (@(posedge clk) !rst_n || dut.u_deadline_time_chk.time_last == dut.now_q);

  a_checker_jump :
  assert property (@(posedge clk) !rst_n || !dut.u_deadline_time_chk.deadline_armed[0]
                   || dut.u_deadline_time_chk.jump_last == dut.jump_q);

  // ===========================================================================
  // Reach
  // ===========================================================================

  logic carry_through;
  logic total_wraps;

  assign carry_through = dut.section_carry_in[2] && !dut.section_plain[1][dut.JUMP_SECTION_W];
  assign total_wraps   = jump_sum_plain < dut.jump_total;

  c_carry_low :
  cover property (@(posedge clk) rst_n && dut.jump_q && dut.section_carry_in[1]);

  c_carry_through :
  cover property (@(posedge clk) rst_n && dut.jump_q && carry_through);

  c_total_wraps :
  cover property (@(posedge clk) rst_n && dut.jump_q && total_wraps);

  c_frac_borrow :
  cover property (@(posedge clk) rst_n && !dut.jump_q && dut.frac_borrow);

`ifndef FORMAL
  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  // The antecedents take rst_n as sampled. A disable on rst_n alone misses the cycle in which a
  // synchronous reset takes effect, because rst_n has already risen when the attempt starts.
  logic jump_applied;
  logic jump_absent;
  ts_t  sum_last;
  ts_t  total_last;

  assign jump_applied = rst_n && dut.jump_q;
  assign jump_absent  = rst_n && !dut.jump_q;

  always_ff @(posedge clk) begin
    sum_last   <= jump_sum_plain;
    total_last <= dut.jump_total;
  end

  a_jump_adds :
  assert property (@(posedge clk) disable iff (!rst_n) jump_applied |=> dut.jump_total == sum_last);

  a_jump_total_held :
  assert property (@(posedge clk) disable iff (!rst_n) jump_absent |=> dut.jump_total == total_last);
`endif

endmodule
