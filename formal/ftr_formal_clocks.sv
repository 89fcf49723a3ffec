// =============================================================================
// ftr_formal_clocks.sv
// Clock order assumptions for two-clock proofs
// =============================================================================

// Read with the built-in frontend, which has the global clock that the other frontend lacks.
module ftr_formal_clocks (
    input wire       fixed_ratio,
    input wire [3:0] slow_half,
    input wire       fast_clk,
    input wire       slow_clk
);

  reg        fast_prev = 1'b0;
  reg        slow_prev = 1'b0;
  reg        fast_rose = 1'b0;
  reg  [3:0] phase;

  wire       fast_edge = fast_clk && !fast_prev;
  wire       slow_edge = slow_clk && !slow_prev;

  always @($global_clock) begin
    fast_prev <= fast_clk;
    slow_prev <= slow_clk;
    phase     <= (phase == slow_half - 1'b1) ? 4'd0 : phase + 1'b1;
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

  // With fixed_ratio set, the fast clock toggles at every step and the slow one every slow_half
  // steps, from any starting phase. phase has no initial value on purpose.
  always @* begin
    if (fixed_ratio) begin
      assume (fast_clk != fast_prev);
      assume (phase < slow_half);
      assume ((slow_clk != slow_prev) == (phase == 0));
    end
  end

endmodule
