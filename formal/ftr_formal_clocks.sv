// =============================================================================
// ftr_formal_clocks.sv
// Clock order assumptions for two-clock proofs
// =============================================================================

// Read with the built-in frontend, which has the global clock that the other frontend lacks.
module ftr_formal_clocks (
    input wire fixed_ratio,
    input wire fast_clk,
    input wire slow_clk
);

  localparam SLOW_HALF = 4;

  reg        fast_prev = 1'b0;
  reg        slow_prev = 1'b0;
  reg        fast_rose = 1'b0;
  reg  [2:0] phase;

  wire       fast_edge = fast_clk && !fast_prev;
  wire       slow_edge = slow_clk && !slow_prev;

  always @($global_clock) begin
    fast_prev <= fast_clk;
    slow_prev <= slow_clk;
    phase     <= (phase == SLOW_HALF - 1) ? 3'd0 : phase + 1'b1;
    if (slow_edge) begin
      fast_rose <= 1'b0;
    end else if (fast_edge) begin
      fast_rose <= 1'b1;
    end
  end

  // at least one fast edge between two slow edges
  always @* begin
    if (slow_edge) begin
      assume (fast_rose || fast_edge);
    end
  end

  // With fixed_ratio set, the fast clock toggles at every step and the slow one every fourth step,
  // from any starting phase. phase has no initial value on purpose.
  always @* begin
    if (fixed_ratio) begin
      assume (fast_clk != fast_prev);
      assume (phase < SLOW_HALF);
      assume ((slow_clk != slow_prev) == (phase == 0));
    end
  end

endmodule
