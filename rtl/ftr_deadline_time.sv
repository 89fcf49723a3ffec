// =============================================================================
// ftr_deadline_time.sv
// Registered timestamp and deadline time
// =============================================================================

module ftr_deadline_time
  import ftr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           ftr_ts_if.sink              ts,
    output logic          [TICK_W-1:0] now_tick,
    output logic                       jump_now,
    output ts_t                        jump_amount,
    output logic          [TICK_W-1:0] jump_tick,
    output logic          [TICK_W-1:0] deadline_now
);

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  // Every user takes the timestamp a cycle late from here, to keep the unit's input port, which
  // carries 30% of the period as input delay, off the wide jump and deadline arithmetic.
  logic [TICK_W-1:0] now_tick_q;
  logic              jump_q;
  ts_t               jump_amount_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_q <= 1'b0;
    end else begin
      jump_q <= ts.jump;
    end
  end

  always_ff @(posedge clk) begin
    now_tick_q    <= ts.now.tick;
    jump_amount_q <= ts.jump_amount;
  end

  // ===========================================================================
  // Jump total
  // ===========================================================================

  // The fraction of the total is summed from the port in the cycle of ts.jump, and compared with
  // the timestamp's fraction there, a cycle ahead of the ticks. A 48-bit sum in one cycle misses
  // the clock as a ripple chain, while these 16-bit steps fit beside the port's input delay.
  logic [FRAC_W-1:0] frac_total;
  logic [  FRAC_W:0] frac_sum;
  logic              frac_carry;
  logic              frac_borrow;
  logic [TICK_W-1:0] tick_total;

  assign frac_sum = {1'b0, frac_total} + {1'b0, ts.jump_amount.frac};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_total  <= '0;
      frac_borrow <= 1'b0;
    end else begin
      frac_borrow <= ts.now.frac < frac_total;
      if (ts.jump) begin
        frac_total <= frac_sum[FRAC_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    frac_carry <= frac_sum[FRAC_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_total <= '0;
    end else if (jump_q) begin
      tick_total <= tick_total + jump_amount_q.tick + TICK_W'(frac_carry);
    end
  end

  // ===========================================================================
  // Deadline time
  // ===========================================================================

  // Deadlines are held as timestamp ticks less every jump since reset. A jump then leaves them on
  // the same samples, with no rewrite of the places that hold them.
  assign now_tick    = now_tick_q;
  assign jump_now    = jump_q;
  assign jump_amount = jump_amount_q;
  assign jump_tick   = tick_total;

  // The timestamp carries a jump from the cycle of jump_q and the total from the next, so the
  // deadline time holds for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_now <= '0;
    end else if (!jump_q) begin
      deadline_now <= now_tick_q - tick_total - TICK_W'(frac_borrow);
    end
  end

endmodule
