// =============================================================================
// ftr_deadline_time_prove.sv
// Proof harness for the deadline time
// =============================================================================

module ftr_deadline_time_prove
  import ftr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ts_t  now,
    input logic jump,
    input ts_t  jump_amount
);

  ftr_ts_if ts ();

  logic [TICK_W-1:0] now_tick;
  logic              jump_now;
  ts_t               jump_amount_out;
  logic [TICK_W-1:0] jump_tick;
  logic [TICK_W-1:0] deadline_now;

  assign ts.now         = now;
  assign ts.jump        = jump;
  assign ts.jump_amount = jump_amount;
  assign ts.epoch       = '0;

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
  // Reference sum
  // ===========================================================================

  ts_t               jumps_seen;
  ts_t               jumps_last;
  ts_t               amount_last;
  ts_t               time_last;
  ts_t               time_second;
  logic              jump_last;
  logic              jump_second;
  logic [TICK_W-1:0] deadline_last;
  logic              armed;
  ts_t               time_less_jumps;
  logic [  FRAC_W:0] frac_sum_last;

  always_ff @(posedge clk) begin
    time_last     <= now;
    time_second   <= time_last;
    jump_last     <= jump && rst_n;
    jump_second   <= jump_last;
    amount_last   <= jump_amount;
    jumps_last    <= jumps_seen;
    deadline_last <= deadline_now;
    if (!rst_n) begin
      jumps_seen <= '0;
      armed      <= 1'b0;
    end else begin
      armed <= 1'b1;
      if (jump) begin
        jumps_seen <= ts_t'(jumps_seen + jump_amount);
      end
    end
  end

  assign time_less_jumps = ts_t'(time_second - jumps_last);
  assign frac_sum_last   = {1'b0, jumps_last.frac} + {1'b0, amount_last.frac};

  // ===========================================================================
  // Properties of the checker
  // ===========================================================================

  a_jump_tick_sums :
  assert property (@(posedge clk) !rst_n || !armed || jump_tick == jumps_last.tick);

  a_deadline_time_follows :
  assert property (@(posedge clk) !rst_n || !armed || jump_second
                   || deadline_now == time_less_jumps.tick);

  a_deadline_time_holds :
  assert property (@(posedge clk) !rst_n || !armed || !jump_second
                   || deadline_now == deadline_last);

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================

  a_reference_sum :
  assert property (@(posedge clk) !rst_n || !armed
                   || jumps_seen == ts_t'(jumps_last + (jump_last ? amount_last : '0)));

  a_registered_port :
  assert property (@(posedge clk) !rst_n || !armed || (dut.jump_q == jump_last
                   && dut.now_tick_q == time_last.tick && dut.jump_amount_q == amount_last));

  a_frac_total :
  assert property (@(posedge clk) !rst_n || dut.frac_total == jumps_seen.frac);

  a_frac_carry :
  assert property (@(posedge clk) !rst_n || !armed || !jump_last
                   || dut.frac_carry == frac_sum_last[FRAC_W]);

  a_frac_borrow :
  assert property (@(posedge clk) !rst_n || !armed
                   || dut.frac_borrow == (time_last.frac < jumps_last.frac));

endmodule
