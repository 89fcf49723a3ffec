// =============================================================================
// ftr_ted_summary.sv
// Ranging correction, power and MER of a burst
// =============================================================================

module ftr_ted_summary
  import ftr_pkg::*;
#(
    parameter int SUM_W       = 40,
    parameter int SLOPE_SUM_W = 30
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  summary_t                      in_summary,
    input  logic signed [      SUM_W-1:0] in_range_sum,
    input  logic signed [      SUM_W-1:0] in_late_sum,
    input  logic signed [SLOPE_SUM_W-1:0] in_slope_sum,
    input  logic                          in_cut,
    // verilator lint_off UNUSEDSIGNAL
    input  logic signed [           31:0] in_load,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [  PRE_LEN_W-1:0] in_drift_count,
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [      SUM_W-1:0] in_power_sum,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [      SUM_W-1:0] in_error_sum,
    input  logic        [  PRE_LEN_W-1:0] in_count,
    output logic                          out_valid,
    output summary_t                      out_summary
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Drift sum and load are in 2^-24 sample, the correction in 2^-13 sample.
  localparam int RANGE_SHIFT = 11;
  localparam int LOAD_W = 32 - RANGE_SHIFT;
  localparam int CORRECTION_W = LOAD_W + 1;
  localparam int CORR_QUO_W = 16;
  localparam int CORRECTION_MAX = 2 ** 15 - 1;

  // Interpolants are 0.75 of the sample scale, so the power is the mean of
  // the sums times 16/9, over 2^16: (sum >> 12) / count / 9.
  localparam int POWER_SHIFT = 12;
  localparam int POWER_QUO_W = 20;
  localparam int NINTH = 7282;
  localparam int NINTH_SHIFT = 16;
  localparam int POWER_MAX = 2 ** POWER_W - 1;

  // MER in 1/256 dB is 10 log10(2) (log2(count) + 26 - log2(error)) with the
  // logs in 1/256 octave; 12330 / 4096 is 10 log10(2) * 256 / 256.
  localparam int LOG_W = 14;
  localparam int LOG_FRAC_W = 8;
  localparam int UNIT_LOG = 26 * 256;
  localparam int DB_PER_OCTAVE = 12330;
  localparam int DB_SHIFT = 12;
  localparam int MER_MAX = 2 ** MER_W - 1;
  localparam int TABLE_BITS = 5;

  localparam int CORR_LATENCY = CORR_QUO_W + 1;
  localparam int POWER_LATENCY = POWER_QUO_W + 1;
  localparam int MER_LATENCY = 5;

  localparam logic [LOG_FRAC_W-1:0] LOG_TABLE[2**TABLE_BITS] = '{
      8'd0,
      8'd11,
      8'd22,
      8'd33,
      8'd44,
      8'd54,
      8'd63,
      8'd73,
      8'd82,
      8'd92,
      8'd100,
      8'd109,
      8'd118,
      8'd126,
      8'd134,
      8'd142,
      8'd150,
      8'd157,
      8'd165,
      8'd172,
      8'd179,
      8'd186,
      8'd193,
      8'd200,
      8'd207,
      8'd213,
      8'd220,
      8'd226,
      8'd232,
      8'd238,
      8'd244,
      8'd250
  };

  // ===========================================================================
  // Correction: mean of the per-symbol estimates plus the load
  // ===========================================================================

  // A grant of at least its preamble divides its drift sum by its count and
  // adds the load it took in the loop. A grant shorter than its preamble takes
  // -E / V, with E in 2^-24 sample and V in 2^-14, from the same divider as
  // (abs(E) >> 5) / (V >> 8) in 2^-13 sample, and adds e0, which comes in
  // place of the load.
  localparam int LATE_SHIFT = 5;
  localparam int SLOPE_SHIFT = 8;
  localparam int CORR_NUM_W = SUM_W - LATE_SHIFT;
  localparam int CORR_DEN_W = 16;
  localparam int CORR_DEN_MAX = 2 ** CORR_DEN_W - 1;
  localparam int CUT_LOAD_MAX = 2 ** 13 - 1;
  localparam int SLOPE_ROUND_W = SLOPE_SUM_W - SLOPE_SHIFT + 1;

  // Low bits and the divider valid are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic        [        SUM_W-1:0] range_magnitude;
  logic        [        SUM_W-1:0] late_magnitude;
  logic signed [    SLOPE_SUM_W:0] slope_rounded_wide;
  logic                            corr_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SLOPE_ROUND_W-1:0] slope_rounded;
  logic        [   CORR_DEN_W-1:0] slope_denominator;
  logic        [   CORR_NUM_W-1:0] corr_numerator;
  logic        [   CORR_DEN_W-1:0] corr_denominator;
  logic                            corr_sign;
  logic        [   CORR_QUO_W-1:0] corr_quotient;
  logic                            corr_saturated;
  logic                            corr_negative;
  logic                            corr_none;
  logic                            corr_cut;
  logic signed [       LOAD_W-1:0] corr_load;

  assign range_magnitude = in_range_sum[SUM_W-1] ? SUM_W'(-in_range_sum) : SUM_W'(in_range_sum);
  assign late_magnitude = in_late_sum[SUM_W-1] ? SUM_W'(-in_late_sum) : SUM_W'(in_late_sum);

  // V rounded to 1/64 and limited to the divider
  assign slope_rounded_wide = (SLOPE_SUM_W + 1)'(in_slope_sum)
      + (SLOPE_SUM_W + 1)'(2 ** (SLOPE_SHIFT - 1));
  assign slope_rounded = SLOPE_ROUND_W'(slope_rounded_wide >>> SLOPE_SHIFT);

  always_comb begin
    if (slope_rounded <= 0) begin
      slope_denominator = '0;
    end else if (slope_rounded > SLOPE_ROUND_W'(CORR_DEN_MAX)) begin
      slope_denominator = CORR_DEN_W'(CORR_DEN_MAX);
    end else begin
      slope_denominator = CORR_DEN_W'(slope_rounded);
    end
  end

  always_comb begin
    if (in_cut) begin
      corr_numerator   = late_magnitude[SUM_W-1:LATE_SHIFT];
      corr_denominator = slope_denominator;
      corr_sign        = !in_late_sum[SUM_W-1];
    end else begin
      corr_numerator   = CORR_NUM_W'(range_magnitude[SUM_W-1:RANGE_SHIFT]);
      corr_denominator = CORR_DEN_W'(in_drift_count);
      corr_sign        = in_range_sum[SUM_W-1];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (CORR_NUM_W),
      .DEN_W (CORR_DEN_W),
      .QUO_W (CORR_QUO_W),
      .USER_W(LOAD_W + 3)
  ) u_correction (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .numerator  (corr_numerator),
      .denominator(corr_denominator),
      .in_user    ({corr_sign, corr_denominator == '0, in_cut, in_load[31:RANGE_SHIFT]}),
      .out_valid  (corr_valid),
      .quotient   (corr_quotient),
      .remainder  (),
      .saturated  (corr_saturated),
      .out_user   ({corr_negative, corr_none, corr_cut, corr_load})
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Power
  // ===========================================================================

  typedef struct packed {
    summary_t summary;
    logic     empty;
  } carry_t;

  logic                           power_valid;
  logic   [      POWER_QUO_W-1:0] power_quotient;
  logic                           power_saturated;
  carry_t                         power_carry;

  // Bits below 2^12 of the power sum fall well under the report unit.
  logic   [SUM_W-POWER_SHIFT-1:0] power_high;

  assign power_high = in_power_sum[SUM_W-1:POWER_SHIFT];

  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (SUM_W - POWER_SHIFT),
      .DEN_W (PRE_LEN_W),
      .QUO_W (POWER_QUO_W),
      .USER_W($bits(carry_t))
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .numerator  (power_high),
      .denominator(in_count),
      .in_user    ({in_summary, in_count == '0}),
      .out_valid  (power_valid),
      .quotient   (power_quotient),
      .remainder  (),
      .saturated  (power_saturated),
      .out_user   (power_carry)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // MER
  // ===========================================================================

  localparam int POS_W = $clog2(SUM_W);

  function automatic logic [POS_W-1:0] leading_one(input logic [SUM_W-1:0] value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (value[bit_index]) begin
        position = POS_W'(bit_index);
      end
    end
    return position;
  endfunction

  logic        [         SUM_W-1:0] mer_error_q;
  logic        [         SUM_W-1:0] mer_count_q;
  logic        [         POS_W-1:0] error_position_q;
  logic        [         POS_W-1:0] count_position_q;
  logic                             error_zero_q;
  logic        [    TABLE_BITS-1:0] error_fraction_q;
  logic        [    TABLE_BITS-1:0] count_fraction_q;
  logic        [         POS_W-1:0] error_position_d;
  logic        [         POS_W-1:0] count_position_d;
  logic                             error_zero_d;
  logic signed [         LOG_W+1:0] log_ratio_q;
  logic                             error_zero_r;
  logic signed [LOG_W+DB_SHIFT+2:0] mer_product_q;
  logic                             error_zero_p;
  logic        [         MER_W-1:0] mer_q;
  // verilator lint_off UNUSEDSIGNAL
  logic        [         SUM_W-1:0] error_normal;
  logic        [         SUM_W-1:0] count_normal;
  // verilator lint_on UNUSEDSIGNAL

  assign error_normal = mer_error_q << (POS_W'(SUM_W - 1) - error_position_q);
  assign count_normal = mer_count_q << (POS_W'(SUM_W - 1) - count_position_q);

  always_ff @(posedge clk) begin
    // leading ones
    mer_error_q <= in_error_sum;
    mer_count_q <= SUM_W'(in_count);
    error_position_q <= leading_one(in_error_sum);
    count_position_q <= leading_one(SUM_W'(in_count));
    error_zero_q <= (in_error_sum == '0);

    // mantissa bits below the leading one
    error_fraction_q <= error_normal[SUM_W-2-:TABLE_BITS];
    count_fraction_q <= count_normal[SUM_W-2-:TABLE_BITS];
    error_position_d <= error_position_q;
    count_position_d <= count_position_q;
    error_zero_d <= error_zero_q;

    // log2(count) + 26 - log2(error) in 1/256 octave
    log_ratio_q <= (LOG_W + 2)'({count_position_d, LOG_TABLE[count_fraction_q]})
        + (LOG_W + 2)'(UNIT_LOG)
        - (LOG_W + 2)'({error_position_d, LOG_TABLE[error_fraction_q]});
    error_zero_r <= error_zero_d;

    // to 1/256 dB
    mer_product_q <= log_ratio_q * (LOG_W + DB_SHIFT + 3)'(DB_PER_OCTAVE);
    error_zero_p <= error_zero_r;

    if (error_zero_p || (mer_product_q >>> DB_SHIFT) > (LOG_W + DB_SHIFT + 3)'(MER_MAX)) begin
      mer_q <= MER_W'(MER_MAX);
    end else if (mer_product_q < 0) begin
      mer_q <= '0;
    end else begin
      mer_q <= MER_W'(mer_product_q >>> DB_SHIFT);
    end
  end

  // ===========================================================================
  // Alignment to the power divider
  // ===========================================================================

  logic        [POWER_LATENCY-CORR_LATENCY-1:0][CORRECTION_W-1:0] corr_delay;
  logic signed [              CORRECTION_W-1:0]                   corr_mean;
  logic        [                CORR_QUO_W-1:0]                   corr_limit;
  logic        [                CORR_QUO_W-1:0]                   corr_clip;
  logic        [ POWER_LATENCY-MER_LATENCY-1:0][       MER_W-1:0] mer_delay;

  always_ff @(posedge clk) begin
    corr_delay[0] <= corr_mean + CORRECTION_W'(corr_load);
    for (int stage = 1; stage < POWER_LATENCY - CORR_LATENCY; stage++) begin
      corr_delay[stage] <= corr_delay[stage-1];
    end
    mer_delay[0] <= mer_q;
    for (int stage = 1; stage < POWER_LATENCY - MER_LATENCY; stage++) begin
      mer_delay[stage] <= mer_delay[stage-1];
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic signed [CORRECTION_W-1:0] corr_final;
  logic [POWER_QUO_W+NINTH_SHIFT-1:0] power_product;

  // Mean drift or -E / V with its sign, plus the load
  assign corr_limit = corr_cut ? CORR_QUO_W'(CUT_LOAD_MAX) : CORR_QUO_W'(CORRECTION_MAX);
  assign corr_clip = (corr_saturated || corr_quotient > corr_limit) ? corr_limit : corr_quotient;
  assign corr_mean = corr_none ? '0 : (corr_negative ? -CORRECTION_W'(corr_clip) : CORRECTION_W'(corr_clip));
  assign corr_final = corr_delay[POWER_LATENCY-CORR_LATENCY-1];
  assign power_product = power_quotient * (POWER_QUO_W + NINTH_SHIFT)'(NINTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= power_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_summary <= power_carry.summary;
    if (power_carry.empty) begin
      out_summary.correction <= '0;
      out_summary.power      <= '0;
      out_summary.mer        <= '0;
    end else begin
      if (corr_final > CORRECTION_W'(CORRECTION_MAX)) begin
        out_summary.correction <= 16'(CORRECTION_MAX);
      end else if (corr_final < -CORRECTION_W'(CORRECTION_MAX)) begin
        out_summary.correction <= -16'(CORRECTION_MAX);
      end else begin
        out_summary.correction <= 16'(corr_final);
      end
      if (power_saturated || (power_product >> NINTH_SHIFT) > (POWER_QUO_W + NINTH_SHIFT)'(POWER_MAX))
          begin
        out_summary.power <= POWER_W'(POWER_MAX);
      end else begin
        out_summary.power <= POWER_W'(power_product >> NINTH_SHIFT);
      end
      out_summary.mer <= mer_delay[POWER_LATENCY-MER_LATENCY-1];
    end
  end

endmodule
