// =============================================================================
// ftr_interp_farrow.sv
// Farrow values, soft value and derivative interpolation
// =============================================================================

module ftr_interp_farrow
  import ftr_pkg::*;
#(
    parameter int MU_W   = 14,
    parameter int USER_W = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  iq_t  [       9:0] in_samples,
    input  logic [  MU_W-1:0] in_mu,
    input  logic [USER_W-1:0] in_user,
    output logic              out_valid,
    output iq_t               out_on_time,
    output iq_t               out_mid,
    output iq_t               out_derivative,
    output iq_t               out_soft,
    output logic [USER_W-1:0] out_user
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // in_samples[0] is x[n-4], so x[n] sits at index 4.
  localparam int CENTRE = 4;
  localparam int SPAN = 10;
  localparam int STAGES = 7;
  localparam int POINTS = 6;
  localparam int ORDER = 6;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int COEF6_W = SAMPLE_W + 4;
  localparam int TAP_W = 16;
  localparam int TAP_FRAC_W = 14;
  localparam int DERIV_W = SAMPLE_W + 2;
  localparam int WEIGHT_W = 9;
  localparam int WEIGHTED_W = DERIV_W + WEIGHT_W;
  localparam int DCOEF_W = WEIGHTED_W + 3;
  localparam int DCOEF_DROP = 8;
  localparam int DTERM_W = DERIV_W;
  localparam int COEF_DROP = 2;
  localparam int NARROW_W = COEF6_W - COEF_DROP;
  localparam int TERM_W = NARROW_W + MU_W + 1;
  localparam int VALUE_W = TERM_W + 2;
  localparam int DSUM_W = DTERM_W + MU_W + 4;

  // soft value widths and rounding
  localparam int SWEIGHT_W = 16;
  localparam int SWEIGHT_FRAC_W = 14;
  localparam int SPRODUCT_W = SAMPLE_W + SWEIGHT_W;
  localparam int SCOEF_SUM_W = SPRODUCT_W + 3;
  localparam logic signed [DTERM_W+MU_W:0] SOFT_ROUND = (DTERM_W + MU_W + 1)'(2 ** (MU_W - 1));
  localparam int SOFT_FIRST = CENTRE - 2;
  localparam int SOFT_DELAY = 3;

  // Six times the value gives 0.75 of it after a shift by 3, two of which
  // are taken before the multiply to keep it near 16 x 16. The quintic
  // coefficients are 120 / 256 of their value, so a shift by -1 leaves 0.9375.
  // Their sum over six weights stays below 2^16.4, inside DTERM_W.
  localparam int VALUE_SHIFT = MU_W + 3 - COEF_DROP;
  localparam int DERIV_SHIFT = MU_W - 1;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  // FIR5 derivative taps 2/3 and -1/12 in Q1.14
  localparam logic signed [TAP_W-1:0] TAP_ONE = 16'sd10923;
  localparam logic signed [TAP_W-1:0] TAP_TWO = -16'sd1365;

  // 120 times the quintic Lagrange weights on nodes -2 .. 3, per power of mu
  localparam logic signed [WEIGHT_W-1:0] LAGRANGE[ORDER][POINTS] = '{
      '{9'sd0, 9'sd0, 9'sd120, 9'sd0, 9'sd0, 9'sd0},
      '{9'sd6, -9'sd60, -9'sd40, 9'sd120, -9'sd30, 9'sd4},
      '{-9'sd5, 9'sd80, -9'sd150, 9'sd80, -9'sd5, 9'sd0},
      '{-9'sd5, -9'sd5, 9'sd50, -9'sd70, 9'sd35, -9'sd5},
      '{9'sd5, -9'sd20, 9'sd30, -9'sd20, 9'sd5, 9'sd0},
      '{-9'sd1, 9'sd5, -9'sd10, 9'sd10, -9'sd5, 9'sd1}
  };

  // Quintic weights times 0.75 x 2^14 / 120, which gives the soft value the
  // 0.75 scale of the cubic ones. The 0.4 LSB dropped on the powers 1 and 5
  // keeps each row sum at zero.
  localparam logic signed [SWEIGHT_W-1:0] SOFT_WEIGHT[ORDER][POINTS] = '{
      '{16'sd0, 16'sd0, 16'sd12288, 16'sd0, 16'sd0, 16'sd0},
      '{16'sd614, -16'sd6144, -16'sd4096, 16'sd12288, -16'sd3072, 16'sd410},
      '{-16'sd512, 16'sd8192, -16'sd15360, 16'sd8192, -16'sd512, 16'sd0},
      '{-16'sd512, -16'sd512, 16'sd5120, -16'sd7168, 16'sd3584, -16'sd512},
      '{16'sd512, -16'sd2048, 16'sd3072, -16'sd2048, 16'sd512, 16'sd0},
      '{-16'sd102, 16'sd512, -16'sd1024, 16'sd1024, -16'sd512, 16'sd102}
  };

  typedef logic signed [COEF6_W-1:0] coef6_t[4];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Six times the cubic Lagrange coefficients on nodes -1, 0, 1, 2
  function automatic coef6_t farrow_coef6(
      input logic signed [COEF6_W-1:0] xm1, input logic signed [COEF6_W-1:0] x0,
      input logic signed [COEF6_W-1:0] x1, input logic signed [COEF6_W-1:0] x2);
    coef6_t c;
    c[0] = (x0 <<< 2) + (x0 <<< 1);
    c[1] = -(xm1 <<< 1) - ((x0 <<< 1) + x0) + ((x1 <<< 2) + (x1 <<< 1)) - x2;
    c[2] = ((xm1 <<< 1) + xm1) - ((x0 <<< 2) + (x0 <<< 1)) + ((x1 <<< 1) + x1);
    c[3] = -xm1 + ((x0 <<< 1) + x0) - ((x1 <<< 1) + x1) + x2;
    return c;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [DSUM_W-1:0] value);
    if (value > DSUM_W'(SAMPLE_MAX)) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (value < DSUM_W'(SAMPLE_MIN)) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return SAMPLE_W'(value);
  endfunction

  // ===========================================================================
  // Valid and user pipeline
  // ===========================================================================

  logic [STAGES:0]             valid_q;
  logic [STAGES:0][USER_W-1:0] user_q;

  assign valid_q[0] = in_valid;
  assign user_q[0]  = in_user;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_pipe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_q[stage-1];
      end
      user_q[stage] <= user_q[stage-1];
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_user  = user_q[STAGES];

  // ===========================================================================
  // mu powers
  // ===========================================================================

  logic [MU_W:0] mu_q[1:5];
  logic [MU_W:0] mu2_q[2:5];
  logic [MU_W:0] mu3_q[3:5];
  logic [MU_W:0] mu4_q[3:5];
  logic [MU_W:0] mu5_q[4:5];

  // Products keep their Q0.14 bits only.
  // verilator lint_off UNUSEDSIGNAL
  logic [2*MU_W+1:0] mu_square;
  logic [2*MU_W+1:0] mu_cube;
  logic [2*MU_W+1:0] mu_fourth;
  logic [2*MU_W+1:0] mu_fifth;
  // verilator lint_on UNUSEDSIGNAL

  assign mu_square = mu_q[1] * mu_q[1];
  assign mu_cube   = mu2_q[2] * mu_q[2];
  assign mu_fourth = mu2_q[2] * mu2_q[2];
  assign mu_fifth  = mu4_q[3] * mu_q[3];

  always_ff @(posedge clk) begin
    mu_q[1]  <= {1'b0, in_mu};
    mu2_q[2] <= mu_square[2*MU_W:MU_W];
    mu3_q[3] <= mu_cube[2*MU_W:MU_W];
    mu4_q[3] <= mu_fourth[2*MU_W:MU_W];
    mu5_q[4] <= mu_fifth[2*MU_W:MU_W];
    mu5_q[5] <= mu5_q[4];
    for (int stage = 2; stage <= 5; stage++) begin
      mu_q[stage] <= mu_q[stage-1];
    end
    for (int stage = 3; stage <= 5; stage++) begin
      mu2_q[stage] <= mu2_q[stage-1];
    end
    for (int stage = 4; stage <= 5; stage++) begin
      mu3_q[stage] <= mu3_q[stage-1];
      mu4_q[stage] <= mu4_q[stage-1];
    end
  end

  // ===========================================================================
  // Per axis datapath (0 = I, 1 = Q)
  // ===========================================================================

  logic signed [SAMPLE_W-1:0] on_axis  [2];
  logic signed [SAMPLE_W-1:0] mid_axis [2];
  logic signed [SAMPLE_W-1:0] der_axis [2];
  logic signed [SAMPLE_W-1:0] soft_axis[2];

  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    logic signed [SAMPLE_W-1:0] x[SPAN];

    for (genvar tap = 0; tap < SPAN; tap++) begin : g_x
      assign x[tap] = (axis == 0) ? in_samples[tap].i : in_samples[tap].q;
    end

    // -------------------------------------------------------------------------
    // Stage 1: value coefficients, derivative differences
    // -------------------------------------------------------------------------

    coef6_t on_coef_c;
    coef6_t mid_coef_c;
    logic signed [COEF6_W-1:0] on_coef_q[1:2][4];
    logic signed [COEF6_W-1:0] mid_coef_q[1:2][4];
    logic signed [NARROW_W-1:0] on_narrow_q[4];
    logic signed [NARROW_W-1:0] mid_narrow_q[4];
    logic signed [DIFF_W-1:0] near_q[POINTS];
    logic signed [DIFF_W-1:0] far_q[POINTS];

    assign on_coef_c = farrow_coef6(
        COEF6_W'(x[CENTRE-1]), COEF6_W'(x[CENTRE]), COEF6_W'(x[CENTRE+1]), COEF6_W'(x[CENTRE+2])
    );
    assign mid_coef_c = farrow_coef6(
        COEF6_W'(x[CENTRE-2]), COEF6_W'(x[CENTRE-1]), COEF6_W'(x[CENTRE]), COEF6_W'(x[CENTRE+1])
    );

    always_ff @(posedge clk) begin
      for (int p = 0; p < 4; p++) begin
        on_coef_q[1][p]  <= on_coef_c[p];
        mid_coef_q[1][p] <= mid_coef_c[p];
        on_coef_q[2][p]  <= on_coef_q[1][p];
        mid_coef_q[2][p] <= mid_coef_q[1][p];
        on_narrow_q[p]   <= NARROW_W'(on_coef_q[2][p] >>> COEF_DROP);
        mid_narrow_q[p]  <= NARROW_W'(mid_coef_q[2][p] >>> COEF_DROP);
      end
    end

    // soft value nodes n-2 .. n+3 wait for the derivative
    logic signed [SAMPLE_W-1:0] node_q[1:SOFT_DELAY][POINTS];

    always_ff @(posedge clk) begin
      for (int point = 0; point < POINTS; point++) begin
        node_q[1][point] <= x[SOFT_FIRST+point];
        for (int stage = 2; stage <= SOFT_DELAY; stage++) begin
          node_q[stage][point] <= node_q[stage-1][point];
        end
      end
    end

    // derivative points k = n-2 .. n+3
    for (genvar point = 0; point < POINTS; point++) begin : g_diff
      localparam int K = CENTRE - 2 + point;
      always_ff @(posedge clk) begin
        near_q[point] <= DIFF_W'(x[K+1]) - DIFF_W'(x[K-1]);
        far_q[point]  <= DIFF_W'(x[K+2]) - DIFF_W'(x[K-2]);
      end
    end

    // -------------------------------------------------------------------------
    // Stage 2: derivative tap products
    // -------------------------------------------------------------------------

    logic signed [DIFF_W+TAP_W-1:0] near_product_q[POINTS];
    logic signed [DIFF_W+TAP_W-1:0] far_product_q [POINTS];

    always_ff @(posedge clk) begin
      for (int point = 0; point < POINTS; point++) begin
        near_product_q[point] <= near_q[point] * TAP_ONE;
        far_product_q[point]  <= far_q[point] * TAP_TWO;
      end
    end

    // -------------------------------------------------------------------------
    // Stage 3: derivative at the sample instants
    // -------------------------------------------------------------------------

    logic signed [DERIV_W-1:0] deriv_q[POINTS];

    for (genvar point = 0; point < POINTS; point++) begin : g_deriv
      logic signed [DIFF_W+TAP_W:0] tap_sum;

      assign tap_sum = (DIFF_W + TAP_W + 1)'(near_product_q[point])
          + (DIFF_W + TAP_W + 1)'(far_product_q[point]);

      always_ff @(posedge clk) begin
        deriv_q[point] <= DERIV_W'(tap_sum >>> TAP_FRAC_W);
      end
    end

    // -------------------------------------------------------------------------
    // Stage 4: value terms, weighted derivative points and soft nodes
    // -------------------------------------------------------------------------

    logic signed [TERM_W-1:0] on_term_q[4];
    logic signed [TERM_W-1:0] mid_term_q[4];
    logic signed [WEIGHTED_W-1:0] weighted_q[ORDER][POINTS];
    logic signed [SPRODUCT_W-1:0] soft_weighted_q[ORDER][POINTS];

    always_ff @(posedge clk) begin
      on_term_q[0]  <= TERM_W'(on_narrow_q[0]) <<< MU_W;
      mid_term_q[0] <= TERM_W'(mid_narrow_q[0]) <<< MU_W;
      on_term_q[1]  <= on_narrow_q[1] * $signed(mu_q[3]);
      mid_term_q[1] <= mid_narrow_q[1] * $signed(mu_q[3]);
      on_term_q[2]  <= on_narrow_q[2] * $signed(mu2_q[3]);
      mid_term_q[2] <= mid_narrow_q[2] * $signed(mu2_q[3]);
      on_term_q[3]  <= on_narrow_q[3] * $signed(mu3_q[3]);
      mid_term_q[3] <= mid_narrow_q[3] * $signed(mu3_q[3]);
      for (int p = 0; p < ORDER; p++) begin
        for (int point = 0; point < POINTS; point++) begin
          weighted_q[p][point]      <= deriv_q[point] * LAGRANGE[p][point];
          soft_weighted_q[p][point] <= node_q[SOFT_DELAY][point] * SOFT_WEIGHT[p][point];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Stage 5: value sums, derivative and soft coefficients
    // -------------------------------------------------------------------------

    logic signed [SAMPLE_W-1:0] on_q[5:7];
    logic signed [SAMPLE_W-1:0] mid_q[5:7];
    logic signed [VALUE_W-1:0] on_sum;
    logic signed [VALUE_W-1:0] mid_sum;
    logic signed [DTERM_W-1:0] dcoef_q[ORDER];
    logic signed [DTERM_W-1:0] soft_coef_q[ORDER];

    assign on_sum = VALUE_W'(on_term_q[0]) + VALUE_W'(on_term_q[1]) + VALUE_W'(on_term_q[2])
        + VALUE_W'(on_term_q[3]);
    assign mid_sum = VALUE_W'(mid_term_q[0]) + VALUE_W'(mid_term_q[1]) + VALUE_W'(mid_term_q[2])
        + VALUE_W'(mid_term_q[3]);

    for (genvar p = 0; p < ORDER; p++) begin : g_dcoef
      logic signed [DCOEF_W-1:0] weight_sum;
      logic signed [SCOEF_SUM_W-1:0] soft_weight_sum;

      always_comb begin
        weight_sum      = '0;
        soft_weight_sum = '0;
        for (int point = 0; point < POINTS; point++) begin
          weight_sum      = weight_sum + DCOEF_W'(weighted_q[p][point]);
          soft_weight_sum = soft_weight_sum + SCOEF_SUM_W'(soft_weighted_q[p][point]);
        end
      end

      always_ff @(posedge clk) begin
        dcoef_q[p]     <= DTERM_W'(weight_sum >>> DCOEF_DROP);
        soft_coef_q[p] <= DTERM_W'(soft_weight_sum >>> SWEIGHT_FRAC_W);
      end
    end

    always_ff @(posedge clk) begin
      on_q[5]  <= saturate(DSUM_W'(on_sum >>> VALUE_SHIFT));
      mid_q[5] <= saturate(DSUM_W'(mid_sum >>> VALUE_SHIFT));
      on_q[6]  <= on_q[5];
      mid_q[6] <= mid_q[5];
      on_q[7]  <= on_q[6];
      mid_q[7] <= mid_q[6];
    end

    // -------------------------------------------------------------------------
    // Stage 6: derivative and soft terms
    // -------------------------------------------------------------------------

    logic [MU_W:0] mu_power[1:ORDER-1];
    logic signed [DTERM_W+MU_W:0] dterm_q[ORDER];
    logic signed [DTERM_W+MU_W:0] soft_term_q[ORDER];

    assign mu_power[1] = mu_q[5];
    assign mu_power[2] = mu2_q[5];
    assign mu_power[3] = mu3_q[5];
    assign mu_power[4] = mu4_q[5];
    assign mu_power[5] = mu5_q[5];

    // The rounding half of the soft sum sits in the clear low bits of its
    // power 0 term, so it costs no adder input.
    always_ff @(posedge clk) begin
      dterm_q[0]     <= (DTERM_W + MU_W + 1)'(dcoef_q[0]) <<< MU_W;
      soft_term_q[0] <= ((DTERM_W + MU_W + 1)'(soft_coef_q[0]) <<< MU_W) | SOFT_ROUND;
      for (int p = 1; p < ORDER; p++) begin
        dterm_q[p]     <= dcoef_q[p] * $signed(mu_power[p]);
        soft_term_q[p] <= soft_coef_q[p] * $signed(mu_power[p]);
      end
    end

    // -------------------------------------------------------------------------
    // Stage 7: derivative and soft sums
    // -------------------------------------------------------------------------

    logic signed [  DSUM_W-1:0] dsum;
    logic signed [  DSUM_W-1:0] soft_sum;
    logic signed [SAMPLE_W-1:0] der_q;
    logic signed [SAMPLE_W-1:0] soft_q;

    always_comb begin
      dsum     = '0;
      soft_sum = '0;
      for (int p = 0; p < ORDER; p++) begin
        dsum     = dsum + DSUM_W'(dterm_q[p]);
        soft_sum = soft_sum + DSUM_W'(soft_term_q[p]);
      end
    end

    always_ff @(posedge clk) begin
      der_q  <= saturate(dsum >>> DERIV_SHIFT);
      soft_q <= saturate(soft_sum >>> MU_W);
    end

    assign on_axis[axis]   = on_q[7];
    assign mid_axis[axis]  = mid_q[7];
    assign der_axis[axis]  = der_q;
    assign soft_axis[axis] = soft_q;
  end

  assign out_on_time    = '{q: on_axis[1], i: on_axis[0]};
  assign out_mid        = '{q: mid_axis[1], i: mid_axis[0]};
  assign out_derivative = '{q: der_axis[1], i: der_axis[0]};
  assign out_soft       = '{q: soft_axis[1], i: soft_axis[0]};

endmodule
