// =============================================================================
// ftr_ted_range.sv
// Ranging estimator, start offset and preamble sums
// =============================================================================

module ftr_ted_range
  import ftr_pkg::*;
#(
    parameter int LANE_CHANNELS = 16,
    parameter int LOOP_W        = 32,
    parameter int LOOP_FRAC_W   = 24,
    parameter int SUM_W         = 40
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           ftr_derot_if.ted                             derot,
    input  logic                                        start_short,
    input  logic            [         RANGE_GAIN_W-1:0] range_gain,
    input  logic signed     [       RANGE_OFFSET_W-1:0] range_offset,
    input  logic                                        started_ranged,
    input  logic            [         RANGE_GAIN_W-1:0] started_gain,
    input  logic signed     [       RANGE_OFFSET_W-1:0] started_offset,
    input  logic            [$clog2(LANE_CHANNELS)-1:0] t1_lc,
    input  logic signed     [               LOOP_W-1:0] t1_drift,
    input  logic            [$clog2(LANE_CHANNELS)-1:0] t3_lc,
    input  logic                                        t4_valid,
    input  logic            [$clog2(LANE_CHANNELS)-1:0] t4_lc,
    input  logic                                        t4_preamble,
    input  logic                                        t4_zero,
    input  logic                                        t4_pre_last,
    output logic signed     [               LOOP_W-1:0] load_value,
    output logic                                        offset_valid,
    output logic            [$clog2(LANE_CHANNELS)-1:0] offset_lc,
    output logic signed     [               LOOP_W-1:0] offset,
    input  logic            [$clog2(LANE_CHANNELS)-1:0] launch_lc,
    output logic            [                SUM_W-1:0] launch_range,
    output logic            [               LOOP_W-1:0] launch_load,
    output logic            [            PRE_LEN_W-1:0] launch_drift_count,
    output logic            [                SUM_W-1:0] launch_power,
    output logic            [                SUM_W-1:0] launch_error,
    output logic            [            PRE_LEN_W-1:0] launch_count
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LC_W = $clog2(LANE_CHANNELS);
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC_W = 4;
  localparam int SUM_LOW_W = 24;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int INVERSE_W = 17;
  localparam int INVERSE_FRAC_W = 16;
  localparam int INVERSE_NUM_W = INVERSE_W + RANGE_SLOPE_FRAC_W + 1;
  localparam int GAP_W = 20;
  localparam int GAP_DROP = LOOP_FRAC_W - RANGE_OFFSET_FRAC_W;

  localparam logic signed [LOOP_W-1:0] CORRECTION_MAX = LOOP_W'(2 ** LOOP_FRAC_W - 1);

  // QPSK point on one axis, 8192 / sqrt(2)
  localparam int AXIS_POINT = 5793;

  function automatic logic signed [SAMPLE_W:0] by_sign(input logic negative,
                                                       input logic signed [SAMPLE_W-1:0] value);
    return negative ? -(SAMPLE_W + 1)'(value) : (SAMPLE_W + 1)'(value);
  endfunction

  function automatic logic signed [LOOP_W-1:0] clamp(input logic signed [LOOP_W:0] value,
                                                     input logic signed [LOOP_W-1:0] limit);
    if (value > (LOOP_W + 1)'(limit)) begin
      return limit;
    end else if (value < -(LOOP_W + 1)'(limit)) begin
      return -limit;
    end
    return LOOP_W'(value);
  endfunction

  // ===========================================================================
  // Context
  // ===========================================================================

  logic [LANE_CHANNELS-1:0][    SUM_W-1:0] drift_sum;
  logic [LANE_CHANNELS-1:0][    SUM_W-1:0] late_sum;
  logic [LANE_CHANNELS-1:0][PRE_LEN_W-1:0] drift_count;
  logic [LANE_CHANNELS-1:0][   LOOP_W-1:0] load;
  logic [LANE_CHANNELS-1:0][INVERSE_W-1:0] inverse;
  logic [LANE_CHANNELS-1:0][INVERSE_W-1:0] start_inverse;
  logic [LANE_CHANNELS-1:0][    SUM_W-1:0] power_sum;
  logic [LANE_CHANNELS-1:0][    SUM_W-1:0] error_sum;
  logic [LANE_CHANNELS-1:0][PRE_LEN_W-1:0] pre_count;

  logic                                    start_take;
  logic [         LC_W-1:0]                start_lc;

  assign start_take = derot.start_valid;
  assign start_lc   = derot.start_job.channel[LC_W:1];

  // ===========================================================================
  // 1 / S for the load and 1 / S0 for the start offset
  // ===========================================================================

  // A job asks for 1 / S in its start cycle and, from L = 34 on, for 1 / S0 in
  // the next. Up to L = 33 S0 is S, so the first quotient serves both. Jobs
  // start two cycles apart or more, so the second request never meets a job.
  typedef struct packed {
    logic [LC_W-1:0] lc;
    logic            range;
    logic            start;
  } inverse_user_t;

  logic                              first_valid;
  logic                              second_valid;
  logic          [RANGE_SLOPE_W-1:0] second_slope;
  logic          [         LC_W-1:0] second_lc;
  logic                              divide_valid;
  logic          [RANGE_SLOPE_W-1:0] divide_slope;
  inverse_user_t                     divide_user;
  logic                              inverse_valid;
  logic          [    INVERSE_W-1:0] inverse_value;
  inverse_user_t                     inverse_user;

  assign first_valid = derot.start_valid && !derot.start_job.skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
    end else begin
      second_valid <= first_valid && !start_short;
    end
  end

  always_ff @(posedge clk) begin
    second_slope <= derot.start_job.profile.start_slope;
    second_lc    <= start_lc;
  end

  assign divide_valid = first_valid || second_valid;

  always_comb begin
    if (second_valid) begin
      divide_slope      = second_slope;
      divide_user.lc    = second_lc;
      divide_user.range = 1'b0;
      divide_user.start = 1'b1;
    end else begin
      divide_slope      = derot.start_job.profile.range_slope;
      divide_user.lc    = start_lc;
      divide_user.range = 1'b1;
      divide_user.start = start_short;
    end
  end

  // The remainder is not needed, and a zero slope saturates the inverse.
  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (INVERSE_NUM_W),
      .DEN_W (RANGE_SLOPE_W),
      .QUO_W (INVERSE_W),
      .USER_W($bits(inverse_user_t))
  ) u_inverse (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (divide_valid),
      .numerator  (INVERSE_NUM_W'(1) << (INVERSE_FRAC_W + RANGE_SLOPE_FRAC_W)),
      .denominator(divide_slope),
      .in_user    (divide_user),
      .out_valid  (inverse_valid),
      .quotient   (inverse_value),
      .remainder  (),
      .saturated  (),
      .out_user   (inverse_user)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Ranging, power and MER on the preamble (T1 .. T4)
  // ===========================================================================

  logic signed [       SAMPLE_W+1:0] late_sum_q;
  logic        [   RANGE_GAIN_W-1:0] range_gain_q;
  logic signed [ RANGE_OFFSET_W-1:0] range_offset_q;
  iq_t                               raw_q;
  logic signed [       SAMPLE_W-1:0] miss_i_q;
  logic signed [       SAMPLE_W-1:0] miss_q_q;
  logic signed [SAMPLE_W+GAIN_W+2:0] late_q;
  logic        [       SQUARE_W-1:0] raw_ii_q;
  logic        [       SQUARE_W-1:0] raw_qq_q;
  logic        [       SQUARE_W-1:0] miss_ii_q;
  logic        [       SQUARE_W-1:0] miss_qq_q;
  logic signed [           LOOP_W:0] late_term_q;
  logic signed [          GAP_W-1:0] gap_q;
  logic        [      INVERSE_W-1:0] inverse_q;
  logic signed [  GAP_W+INVERSE_W:0] scaled_gap_q;
  logic signed [         LOOP_W-1:0] drift_q;
  logic        [         SQUARE_W:0] power_q;
  logic        [       SQUARE_W+4:0] miss_q;
  logic signed [         LOOP_W-1:0] load_q;
  qpsk_t                             known;

  assign known = derot.pre_symbol;

  // Misses beyond +-4 on the unit constellation are clipped before squaring.
  function automatic logic signed [SAMPLE_W-1:0] narrow(input logic signed [SAMPLE_W+1:0] value);
    if (value > (SAMPLE_W + 2)'(SAMPLE_MAX)) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (value < -(SAMPLE_W + 2)'(SAMPLE_MAX)) begin
      return -SAMPLE_W'(SAMPLE_MAX);
    end
    return SAMPLE_W'(value);
  endfunction

  logic signed [SAMPLE_W+1:0] miss_i_wide;
  logic signed [SAMPLE_W+1:0] miss_q_wide;

  assign miss_i_wide = (SAMPLE_W + 2)'(derot.on_time.i) - (known[0] ? -(SAMPLE_W + 2)'(AXIS_POINT)
      : (SAMPLE_W + 2)'(AXIS_POINT));
  assign miss_q_wide = (SAMPLE_W + 2)'(derot.on_time.q) - (known[1] ? -(SAMPLE_W + 2)'(AXIS_POINT)
      : (SAMPLE_W + 2)'(AXIS_POINT));

  // T1: derivative against the known symbol, decision miss
  always_ff @(posedge clk) begin
    late_sum_q <= (SAMPLE_W + 2)'(by_sign(
        known[0], derot.derivative.i
    )) + (SAMPLE_W + 2)'(by_sign(
        known[1], derot.derivative.q
    ));
    range_gain_q <= range_gain;
    range_offset_q <= range_offset;
    raw_q <= derot.raw;
    miss_i_q <= narrow(miss_i_wide);
    miss_q_q <= narrow(miss_q_wide);
  end

  // T2: products, C - E for the load
  always_ff @(posedge clk) begin
    late_q    <= late_sum_q * $signed({1'b0, range_gain_q});
    gap_q     <= GAP_W'(range_offset_q) - GAP_W'(late_sum[t1_lc] >> GAP_DROP);
    inverse_q <= inverse[t1_lc];
    drift_q   <= t1_drift;
    raw_ii_q  <= SQUARE_W'(raw_q.i * raw_q.i);
    raw_qq_q  <= SQUARE_W'(raw_q.q * raw_q.q);
    miss_ii_q <= SQUARE_W'(miss_i_q * miss_i_q);
    miss_qq_q <= SQUARE_W'(miss_q_q * miss_q_q);
  end

  // T3: late[n] = Re(conj(c) d) / p''(0) in 2^-24 sample, (C - E) / S
  always_ff @(posedge clk) begin
    late_term_q <= -(LOOP_W + 1)'(late_q >>> GAIN_FRAC_W);
    scaled_gap_q <= gap_q * $signed({1'b0, inverse_q});
    power_q <= (SQUARE_W + 1)'(raw_ii_q) + (SQUARE_W + 1)'(raw_qq_q);
    miss_q <= (SQUARE_W + 5)'(miss_ii_q) + (SQUARE_W + 5)'(miss_qq_q);
  end

  // T4: sums read ahead of their update, which comes a cycle later to keep
  // the read mux and the 40-bit add in separate stages
  typedef struct packed {
    logic [SUM_W-1:0]     late;
    logic [SUM_W-1:0]     drift;
    logic [SUM_W-1:0]     power;
    logic [SUM_W-1:0]     error;
    logic [PRE_LEN_W-1:0] drift_count;
    logic [PRE_LEN_W-1:0] pre_count;
  } sums_t;

  sums_t                      sums_q;
  logic signed [    LOOP_W:0] late_term_d;
  logic signed [  LOOP_W-1:0] drift_d;
  logic        [  SQUARE_W:0] power_d;
  logic        [SQUARE_W+4:0] miss_d;
  logic signed [  LOOP_W-1:0] drift_t3;

  always_ff @(posedge clk) begin
    drift_t3           <= drift_q;
    sums_q.late        <= late_sum[t3_lc];
    sums_q.drift       <= drift_sum[t3_lc];
    sums_q.power       <= power_sum[t3_lc];
    sums_q.error       <= error_sum[t3_lc];
    sums_q.drift_count <= drift_count[t3_lc];
    sums_q.pre_count   <= pre_count[t3_lc];
    late_term_d        <= late_term_q;
    drift_d            <= drift_t3;
    power_d            <= power_q;
    miss_d             <= miss_q;
  end

  // T5 and T6: each 40-bit sum adds its low 24 bits in T5 and its high 16 bits
  // with the carry in T6. A later symbol of the channel reads the sum in T4,
  // which needs the symbols of one channel three cycles apart or more.
  typedef struct packed {
    logic [SUM_HIGH_W-1:0] base;
    logic [SUM_HIGH_W-1:0] term;
    logic                  carry;
  } high_part_t;

  typedef struct packed {
    logic            enable;
    logic            ranging;
    logic [LC_W-1:0] lc;
    high_part_t      late;
    high_part_t      drift;
    high_part_t      power;
    high_part_t      error;
  } high_t;

  function automatic logic [SUM_HIGH_W-1:0] high_sum(input high_part_t part);
    return part.base + part.term + SUM_HIGH_W'(part.carry);
  endfunction

  logic                sum_low_enable;
  logic                sum_low_ranging;
  logic  [  SUM_W-1:0] late_term_wide;
  logic  [  SUM_W-1:0] drift_term_wide;
  logic  [  SUM_W-1:0] power_term_wide;
  logic  [  SUM_W-1:0] error_term_wide;
  logic  [SUM_LOW_W:0] late_low;
  logic  [SUM_LOW_W:0] drift_low;
  logic  [SUM_LOW_W:0] power_low;
  logic  [SUM_LOW_W:0] error_low;
  high_t               high_q;

  assign sum_low_enable = t4_valid && t4_preamble && !t4_zero;
  assign sum_low_ranging = !t4_pre_last;
  assign late_term_wide = SUM_W'(late_term_d);
  assign drift_term_wide = SUM_W'(drift_d);
  assign power_term_wide = SUM_W'(power_d);
  assign error_term_wide = SUM_W'(miss_d);
  assign late_low = (SUM_LOW_W + 1)'(sums_q.late[SUM_LOW_W-1:0])
      + (SUM_LOW_W + 1)'(late_term_wide[SUM_LOW_W-1:0]);
  assign drift_low = (SUM_LOW_W + 1)'(sums_q.drift[SUM_LOW_W-1:0])
      + (SUM_LOW_W + 1)'(drift_term_wide[SUM_LOW_W-1:0]);
  assign power_low = (SUM_LOW_W + 1)'(sums_q.power[SUM_LOW_W-1:0])
      + (SUM_LOW_W + 1)'(power_term_wide[SUM_LOW_W-1:0]);
  assign error_low = (SUM_LOW_W + 1)'(sums_q.error[SUM_LOW_W-1:0])
      + (SUM_LOW_W + 1)'(error_term_wide[SUM_LOW_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_q.enable <= 1'b0;
    end else begin
      high_q.enable <= sum_low_enable;
    end
  end

  always_ff @(posedge clk) begin
    high_q.ranging     <= sum_low_ranging;
    high_q.lc          <= t4_lc;
    high_q.late.base   <= sums_q.late[SUM_W-1:SUM_LOW_W];
    high_q.late.term   <= late_term_wide[SUM_W-1:SUM_LOW_W];
    high_q.late.carry  <= late_low[SUM_LOW_W];
    high_q.drift.base  <= sums_q.drift[SUM_W-1:SUM_LOW_W];
    high_q.drift.term  <= drift_term_wide[SUM_W-1:SUM_LOW_W];
    high_q.drift.carry <= drift_low[SUM_LOW_W];
    high_q.power.base  <= sums_q.power[SUM_W-1:SUM_LOW_W];
    high_q.power.term  <= power_term_wide[SUM_W-1:SUM_LOW_W];
    high_q.power.carry <= power_low[SUM_LOW_W];
    high_q.error.base  <= sums_q.error[SUM_W-1:SUM_LOW_W];
    high_q.error.term  <= error_term_wide[SUM_W-1:SUM_LOW_W];
    high_q.error.carry <= error_low[SUM_LOW_W];
  end

  // T4: load, the estimate less t0
  always_ff @(posedge clk) begin
    load_q <= clamp((LOOP_W + 1)'(scaled_gap_q >>> (INVERSE_FRAC_W - GAP_DROP)), CORRECTION_MAX);
  end

  assign load_value = load_q;

  // ===========================================================================
  // Start offset from the start pass (O0 .. O4)
  // ===========================================================================

  // The load's arithmetic on the start pass sum, with START_SLOPE and
  // START_OFFSET in place of S and C, gives the output pass its start, t0 plus
  // the offset. drift begins at the offset, so D0 carries it into the
  // estimate. A burst without a detection or a ranging preamble starts at t0.
  localparam int RANGE_SUM_W = 26;

  logic                                     o0_valid;
  logic        [                  LC_W-1:0] o0_lc;
  logic                                     o0_ranged;
  logic signed [           RANGE_SUM_W-1:0] o0_range;
  logic        [          RANGE_GAIN_W-1:0] o0_gain;
  logic signed [        RANGE_OFFSET_W-1:0] o0_offset;
  logic                                     o1_valid;
  logic        [                  LC_W-1:0] o1_lc;
  logic                                     o1_ranged;
  logic signed [RANGE_SUM_W+RANGE_GAIN_W:0] o1_product;
  logic signed [        RANGE_OFFSET_W-1:0] o1_offset;
  logic        [             INVERSE_W-1:0] o1_inverse;
  logic                                     o2_valid;
  logic        [                  LC_W-1:0] o2_lc;
  logic                                     o2_ranged;
  logic signed [                 GAP_W-1:0] o2_gap;
  logic        [             INVERSE_W-1:0] o2_inverse;
  logic                                     o3_valid;
  logic        [                  LC_W-1:0] o3_lc;
  logic                                     o3_ranged;
  logic signed [         GAP_W+INVERSE_W:0] o3_scaled;
  logic signed [                LOOP_W-1:0] start_offset;
  logic        [                  LC_W-1:0] started_lc;

  assign started_lc = derot.started_channel[LC_W:1];
  assign start_offset = o3_ranged ? clamp(
      (LOOP_W + 1)'(o3_scaled >>> (INVERSE_FRAC_W - GAP_DROP)), CORRECTION_MAX
  ) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o0_valid <= 1'b0;
      o1_valid <= 1'b0;
      o2_valid <= 1'b0;
      o3_valid <= 1'b0;
    end else begin
      o0_valid <= derot.started_valid;
      o1_valid <= o0_valid;
      o2_valid <= o1_valid;
      o3_valid <= o2_valid;
    end
  end

  // C - E with E = -(sum of s) x range gain / 16, then times 1 / S, all over
  // the start pass's own set
  always_ff @(posedge clk) begin
    o0_lc      <= started_lc;
    o0_ranged  <= started_ranged;
    o0_range   <= derot.started_range;
    o0_gain    <= started_gain;
    o0_offset  <= started_offset;
    o1_lc      <= o0_lc;
    o1_ranged  <= o0_ranged;
    o1_product <= o0_range * $signed({1'b0, o0_gain});
    o1_offset  <= o0_offset;
    o1_inverse <= start_inverse[o0_lc];
    o2_lc      <= o1_lc;
    o2_ranged  <= o1_ranged;
    o2_gap     <= GAP_W'(o1_offset) + GAP_W'(o1_product >>> (GAIN_FRAC_W + GAP_DROP));
    o2_inverse <= o1_inverse;
    o3_lc      <= o2_lc;
    o3_ranged  <= o2_ranged;
    o3_scaled  <= o2_gap * $signed({1'b0, o2_inverse});
  end

  assign offset_valid       = o3_valid;
  assign offset_lc          = o3_lc;
  assign offset             = start_offset;

  // ===========================================================================
  // Summary reads
  // ===========================================================================

  assign launch_range       = drift_sum[launch_lc];
  assign launch_load        = load[launch_lc];
  assign launch_drift_count = drift_count[launch_lc];
  assign launch_power       = power_sum[launch_lc];
  assign launch_error       = error_sum[launch_lc];
  assign launch_count       = pre_count[launch_lc];

  // ===========================================================================
  // Context update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (start_take) begin
      drift_sum[start_lc]   <= '0;
      late_sum[start_lc]    <= '0;
      drift_count[start_lc] <= '0;
      load[start_lc]        <= '0;
      power_sum[start_lc]   <= '0;
      error_sum[start_lc]   <= '0;
      pre_count[start_lc]   <= '0;
    end

    if (inverse_valid && inverse_user.range) begin
      inverse[inverse_user.lc] <= inverse_value;
    end

    if (inverse_valid && inverse_user.start) begin
      start_inverse[inverse_user.lc] <= inverse_value;
    end

    // T5: low parts of the preamble sums; the last preamble symbol is left out of
    // the ranging sums
    if (sum_low_enable) begin
      if (sum_low_ranging) begin
        late_sum[t4_lc][SUM_LOW_W-1:0]  <= late_low[SUM_LOW_W-1:0];
        drift_sum[t4_lc][SUM_LOW_W-1:0] <= drift_low[SUM_LOW_W-1:0];
        drift_count[t4_lc]              <= sums_q.drift_count + 1'b1;
      end
      power_sum[t4_lc][SUM_LOW_W-1:0] <= power_low[SUM_LOW_W-1:0];
      error_sum[t4_lc][SUM_LOW_W-1:0] <= error_low[SUM_LOW_W-1:0];
      pre_count[t4_lc]                <= sums_q.pre_count + 1'b1;
    end

    // T6: high parts with the carries
    if (high_q.enable) begin
      if (high_q.ranging) begin
        late_sum[high_q.lc][SUM_W-1:SUM_LOW_W]  <= high_sum(high_q.late);
        drift_sum[high_q.lc][SUM_W-1:SUM_LOW_W] <= high_sum(high_q.drift);
      end
      power_sum[high_q.lc][SUM_W-1:SUM_LOW_W] <= high_sum(high_q.power);
      error_sum[high_q.lc][SUM_W-1:SUM_LOW_W] <= high_sum(high_q.error);
    end

    // T5: ranging estimate less t0
    if (t4_valid && t4_pre_last) begin
      load[t4_lc] <= load_q;
    end
  end

endmodule
