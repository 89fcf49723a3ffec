// =============================================================================
// ftr_ted_error.sv
// ZCD, MZCD, ELD, MELD and MMD timing errors
// =============================================================================

module ftr_ted_error
  import ftr_pkg::*;
#(
    parameter int ERROR_W = SAMPLE_W
) (
    input  logic                      clk,
    input  ted_e                      detector,
    input  logic                      enable,
    input  logic                      q_enable,
    input  logic        [        1:0] history,
    input  qpsk_t                     decision,
    input  qpsk_t                     previous,
    input  qpsk_t                     older,
    input  iq_t                       on_time,
    input  iq_t                       mid,
    input  iq_t                       previous_on,
    input  iq_t                       previous_mid,
    output logic signed [ERROR_W-1:0] error
);

  // Decisions are {q_negative, i_negative}. ELD and MELD score the previous
  // symbol from the mid-points on both sides of it, so they lag one symbol,
  // and MELD also needs the decision before that one.

  localparam int TERM_W = SAMPLE_W + 2;

  typedef logic signed [TERM_W-1:0] term_t;

  function automatic term_t signed_by(input logic negative, input term_t value);
    return negative ? -value : value;
  endfunction

  // ===========================================================================
  // Per axis terms
  // ===========================================================================

  term_t term_q[2];
  logic enable_q;

  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    logic  current_negative;
    logic  previous_negative;
    logic  older_negative;
    term_t mid_value;
    term_t on_value;
    term_t previous_on_value;
    term_t mid_step;
    term_t term;

    assign current_negative = decision[axis];
    assign previous_negative = previous[axis];
    assign older_negative = older[axis];
    assign mid_value = (axis == 0) ? TERM_W'(mid.i) : TERM_W'(mid.q);
    assign on_value = (axis == 0) ? TERM_W'(on_time.i) : TERM_W'(on_time.q);
    assign previous_on_value = (axis == 0) ? TERM_W'(previous_on.i) : TERM_W'(previous_on.q);
    assign mid_step = mid_value - ((axis == 0) ? TERM_W'(previous_mid.i) : TERM_W'(previous_mid.q));

    always_comb begin
      case (detector)
        // (c[n-1] - c[n]) y(n - 1/2)
        TED_ZCD: begin
          if (previous_negative == current_negative) begin
            term = '0;
          end else begin
            term = signed_by(previous_negative, mid_value <<< 1);
          end
        end

        // table weight (c[n-1] - c[n]) / 2 on y(n - 1/2) minus the table mean
        TED_MZCD: begin
          if (previous_negative == current_negative) begin
            term = '0;
          end else begin
            term = signed_by(previous_negative, mid_value);
          end
        end

        // c[n-1] (y(n - 1/2) - y(n - 3/2))
        TED_ELD: begin
          term = signed_by(previous_negative, mid_step);
        end

        // coincidence gate on c[n-2] and c[n]
        TED_MELD: begin
          if (older_negative == current_negative) begin
            term = signed_by(previous_negative, mid_step);
          end else begin
            term = '0;
          end
        end

        // c[n-1] y(n) - c[n] y(n-1)
        TED_MMD: begin
          term = signed_by(previous_negative, on_value) -
              signed_by(current_negative, previous_on_value);
        end

        default: begin
          term = '0;
        end
      endcase
    end

    // BPSK data leaves the Q axis out
    always_ff @(posedge clk) begin
      term_q[axis] <= ((axis == 1) && !q_enable) ? '0 : term;
    end
  end

  // History needed: one symbol for ZCD, MZCD, ELD and MMD, two for MELD.
  always_ff @(posedge clk) begin
    enable_q <= enable && (history != 2'd0) && ((detector != TED_MELD) || history[1]);
  end

  // ===========================================================================
  // Sum of the axes
  // ===========================================================================

  // Half the sum is given, saturated to ERROR_W bits. Points within +-2 of the
  // unit constellation never reach the limit.
  localparam int SUM_W = TERM_W + 1;
  localparam logic signed [SUM_W-1:0] HALF_MAX = SUM_W'(2 ** (ERROR_W - 1) - 1);

  logic signed [SUM_W-1:0] half;

  assign half = (SUM_W'(term_q[0]) + SUM_W'(term_q[1])) >>> 1;

  always_ff @(posedge clk) begin
    if (!enable_q) begin
      error <= '0;
    end else if (half > HALF_MAX) begin
      error <= ERROR_W'(HALF_MAX);
    end else if (half < -HALF_MAX) begin
      error <= -ERROR_W'(HALF_MAX);
    end else begin
      error <= ERROR_W'(half);
    end
  end

endmodule
