// =============================================================================
// ftr_div_prove.sv
// Proof harness for the pipelined divider
// =============================================================================

module ftr_div_prove #(
    parameter int NUM_W  = 8,
    parameter int DEN_W  = 4,
    parameter int QUO_W  = 4,
    parameter int USER_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic [ NUM_W-1:0] numerator,
    input logic [ DEN_W-1:0] denominator,
    input logic [USER_W-1:0] in_user
);

  localparam int LATENCY = QUO_W + 1;
  localparam int WIDE_W = NUM_W + QUO_W + 1;

  logic              out_valid;
  logic [ QUO_W-1:0] quotient;
  logic [ DEN_W-1:0] remainder;
  logic              saturated;
  logic [USER_W-1:0] out_user;

  ftr_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUO_W (QUO_W),
      .USER_W(USER_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .numerator  (numerator),
      .denominator(denominator),
      .in_user    (in_user),
      .out_valid  (out_valid),
      .quotient   (quotient),
      .remainder  (remainder),
      .saturated  (saturated),
      .out_user   (out_user)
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
  // Reference
  // ===========================================================================

  // The reference divides in the harness itself, at a width where the quotient cannot overflow.
  logic [WIDE_W-1:0] wide_quotient;
  logic [WIDE_W-1:0] wide_remainder;
  logic              ref_saturated;

  always_comb begin
    wide_quotient  = '0;
    wide_remainder = '0;
    if (denominator != '0) begin
      wide_quotient  = WIDE_W'(numerator) / WIDE_W'(denominator);
      wide_remainder = WIDE_W'(numerator) % WIDE_W'(denominator);
    end
    ref_saturated = (denominator == '0) || (wide_quotient >= (WIDE_W'(1) << QUO_W));
  end

  logic [LATENCY-1:0]             ref_valid;
  logic [LATENCY-1:0][ QUO_W-1:0] ref_quotient;
  logic [LATENCY-1:0][ DEN_W-1:0] ref_remainder;
  logic [LATENCY-1:0]             ref_sat;
  logic [LATENCY-1:0][USER_W-1:0] ref_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= '0;
    end else begin
      ref_valid <= {ref_valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ref_quotient  <= {ref_quotient[LATENCY-2:0], ref_saturated ? '1 : QUO_W'(wide_quotient)};
    ref_remainder <= {ref_remainder[LATENCY-2:0], DEN_W'(wide_remainder)};
    ref_sat       <= {ref_sat[LATENCY-2:0], ref_saturated};
    ref_user      <= {ref_user[LATENCY-2:0], in_user};
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_valid_latency :
  assert property (@(posedge clk) !rst_n || out_valid == ref_valid[LATENCY-1]);

  a_quotient :
  assert property (@(posedge clk) !rst_n || !out_valid || quotient == ref_quotient[LATENCY-1]);

  a_saturated :
  assert property (@(posedge clk) !rst_n || !out_valid || saturated == ref_sat[LATENCY-1]);

  a_remainder :
  assert property (@(posedge clk) !rst_n || !out_valid || saturated
                   || remainder == ref_remainder[LATENCY-1]);

  a_user :
  assert property (@(posedge clk) !rst_n || !out_valid || out_user == ref_user[LATENCY-1]);

`ifndef FORMAL
  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  logic starts;
  logic result_matches;

  assign starts = rst_n && in_valid;
  assign result_matches = (quotient == ref_quotient[LATENCY-1])
      && (saturated == ref_sat[LATENCY-1]) && (out_user == ref_user[LATENCY-1]);

  a_result_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) starts |-> ##LATENCY out_valid
                   && result_matches);

  a_no_spurious_result :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !in_valid |-> ##LATENCY !out_valid);
`endif

endmodule
