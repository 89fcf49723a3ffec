// =============================================================================
// ftr_ted.sv
// Timing error detectors, timing loop and ranging estimator
// =============================================================================

module ftr_ted
  import ftr_pkg::*;
#(
    parameter int LANE = 0,
    parameter int CHANNELS = 32
) (
    input logic            clk,
    input logic            rst_n,
          ftr_cfg_if.unit  cfg,
          ftr_derot_if.ted derot,
          ftr_loop_if.ted  loop,
          ftr_sym_if.tx    sym,
          ftr_sum_if.lane  sum
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANE_CHANNELS = CHANNELS / LANES;
  localparam int LC_W = $clog2(LANE_CHANNELS);
  localparam int ERROR_W = SAMPLE_W;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC_W = 4;
  localparam int LOOP_W = 32;
  localparam int LOOP_FRAC_W = 24;
  localparam int SUM_W = 40;
  localparam int SUM_LOW_W = 24;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int HISTORY_W = 2;
  localparam int SYMBOL_FIFO_DEPTH = 512;
  localparam int SUMMARY_FIFO_DEPTH = 4;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int INVERSE_W = 17;
  localparam int INVERSE_FRAC_W = 16;
  localparam int INVERSE_NUM_W = INVERSE_W + RANGE_SLOPE_FRAC_W + 1;
  localparam int GAP_W = 20;
  localparam int GAP_DROP = LOOP_FRAC_W - RANGE_OFFSET_FRAC_W;

  // Correction per symbol is kept inside (-1, 1) sample, so the base index
  // moves by at most one sample from the nominal two.
  localparam logic signed [LOOP_W-1:0] CORRECTION_MAX = LOOP_W'(2 ** LOOP_FRAC_W - 1);
  localparam logic [LOOP_W-1:0] NOMINAL_STEP = LOOP_W'(2) << LOOP_FRAC_W;
  localparam logic signed [LOOP_W-1:0] INTEGRAL_MAX = LOOP_W'(2 ** (LOOP_FRAC_W - 1));

  // QPSK point on one axis, 8192 / sqrt(2)
  localparam int AXIS_POINT = 5793;

  function automatic logic signed [SAMPLE_W:0] by_sign(input logic negative,
                                                       input logic signed [SAMPLE_W-1:0] value);
    return negative ? -(SAMPLE_W + 1)'(value) : (SAMPLE_W + 1)'(value);
  endfunction

  // Written out because a bare '0 in a conditional would make the shift logical.
  function automatic logic signed [LOOP_W-1:0] gain_shift(input logic signed [LOOP_W-1:0] value,
                                                          input logic [GAIN_SHIFT_W-1:0] shift);
    if (shift == GAIN_OFF) begin
      return '0;
    end
    return value >>> shift;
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

  typedef struct packed {
    logic [TAG_W-1:0]                 tag;
    logic [K_W-1:0]                   k;
    logic [FLAGS_W-1:0]               flags;
    idx_fix_t                         expected;
    logic [IDX_W-1:0]                 peak_index;
    logic signed [REFINE_W-1:0]       refine;
    logic                             found;
    logic                             hold;
    logic                             ranged;
    ted_e                             detector;
    modulation_e                      modulation;
    logic [GAIN_SHIFT_W-1:0]          kp_pre;
    logic [GAIN_SHIFT_W-1:0]          ki_pre;
    logic [GAIN_SHIFT_W-1:0]          kp_data;
    logic [GAIN_SHIFT_W-1:0]          ki_data;
    logic [DETECTOR_GAIN_W-1:0]       detector_gain;
    logic [RANGE_GAIN_W-1:0]          range_gain;
    logic signed [RANGE_OFFSET_W-1:0] range_offset;
    logic signed [RANGE_OFFSET_W-1:0] start_offset;
  } burst_t;

  burst_t [LANE_CHANNELS-1:0]                burst;
  logic   [LANE_CHANNELS-1:0]                pending;
  logic   [LANE_CHANNELS-1:0]                empty;
  logic   [LANE_CHANNELS-1:0][HISTORY_W-1:0] history;
  qpsk_t  [LANE_CHANNELS-1:0]                previous_decision;
  qpsk_t  [LANE_CHANNELS-1:0]                older_decision;
  iq_t    [LANE_CHANNELS-1:0]                previous_on;
  iq_t    [LANE_CHANNELS-1:0]                previous_mid;
  logic   [LANE_CHANNELS-1:0][   LOOP_W-1:0] integral;
  logic   [LANE_CHANNELS-1:0][   LOOP_W-1:0] drift;
  logic   [LANE_CHANNELS-1:0][    SUM_W-1:0] drift_sum;
  logic   [LANE_CHANNELS-1:0][    SUM_W-1:0] late_sum;
  logic   [LANE_CHANNELS-1:0][PRE_LEN_W-1:0] drift_count;
  logic   [LANE_CHANNELS-1:0][   LOOP_W-1:0] load;
  logic   [LANE_CHANNELS-1:0][INVERSE_W-1:0] inverse;
  logic   [LANE_CHANNELS-1:0][INVERSE_W-1:0] start_inverse;
  logic   [LANE_CHANNELS-1:0][    SUM_W-1:0] power_sum;
  logic   [LANE_CHANNELS-1:0][    SUM_W-1:0] error_sum;
  logic   [LANE_CHANNELS-1:0][PRE_LEN_W-1:0] pre_count;
  logic   [LANE_CHANNELS-1:0][  FLAGS_W-1:0] demod_flags;
  logic   [LANE_CHANNELS-1:0][    CFO_W-1:0] cfo;

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic   [         LC_W-1:0]                start_lc;
  burst_t                                    start_burst;
  logic                                      start_short;
  logic   [RANGE_SLOPE_W-1:0]                start_slope;
  // Only some fields of the job reach the detector's context.
  // verilator lint_off UNUSEDSIGNAL
  job_t                                      start_job;

  assign start_job = derot.start_job;
  assign start_lc = start_job.channel[LC_W:1];
  // verilator lint_on UNUSEDSIGNAL

  // Up to 33 preamble symbols the start pass covers the whole ranging set, so
  // its constants are RANGE_SLOPE and RANGE_OFFSET. Taking them from there
  // keeps PROF_START out of every profile that does not need it.
  assign start_short = (start_job.profile.pre_length <= PRE_LEN_W'(PDET_SYMS + 1));
  assign start_slope = start_short ? start_job.profile.range_slope : start_job.profile.start_slope;

  always_comb begin
    logic [IDX_FRAC_W-1:0] fraction;
    logic                  round_up;
    fraction = start_job.expected[IDX_FRAC_W-1:0];
    round_up = fraction[IDX_FRAC_W-1];
    start_burst.tag = start_job.tag;
    start_burst.k = start_job.profile.k;
    start_burst.flags = start_job.flags;
    start_burst.flags[FLAG_FOUND] = start_job.flags[FLAG_FOUND] || start_job.det.found;
    start_burst.flags[FLAG_NO_ENERGY] = start_job.flags[FLAG_NO_ENERGY] || start_job.det.no_energy;
    start_burst.flags[FLAG_OUT_OF_WINDOW] = start_job.flags[FLAG_OUT_OF_WINDOW]
        || start_job.det.out_of_window;
    start_burst.flags[FLAG_COLLISION] = start_job.flags[FLAG_COLLISION] || start_job.det.collision;
    start_burst.expected = start_job.expected;
    start_burst.found = start_job.det.found && !start_job.skip;

    // A found burst with a preamble of two symbols or more holds its start over
    // the preamble and is loaded with the ranging estimate after it, whatever
    // kp_pre says, so that its preamble symbols issue without the round trip.
    start_burst.ranged = start_burst.found && (start_job.profile.pre_length > PRE_LEN_W'(1));
    start_burst.hold = start_burst.ranged;
    start_burst.detector = start_job.profile.detector;
    start_burst.modulation = start_job.profile.modulation;
    start_burst.kp_pre = start_job.profile.kp_pre;
    start_burst.ki_pre = start_job.profile.ki_pre;
    start_burst.kp_data = start_job.profile.kp_data;
    start_burst.ki_data = start_job.profile.ki_data;
    start_burst.detector_gain = start_job.profile.detector_gain;
    start_burst.range_gain = start_job.profile.range_gain;
    start_burst.range_offset = start_job.profile.range_offset;
    start_burst.start_offset = start_short ? start_job.profile.range_offset
        : start_job.profile.start_offset;

    // Without a peak the burst runs at the expected index plus the MF delay,
    // given here as a peak index and refine like a detection.
    if (start_job.det.found) begin
      start_burst.peak_index = start_job.det.peak_index;
      start_burst.refine     = start_job.det.refine;
    end else begin
      start_burst.peak_index = start_job.expected[IDX_FIX_W-1:IDX_FRAC_W] + IDX_W'(MF_DELAY)
          + IDX_W'(round_up);
      start_burst.refine = {round_up, fraction};
    end
  end

  // ===========================================================================
  // 1 / S for the load and for the start offset
  // ===========================================================================

  logic                 inverse_valid;
  logic [INVERSE_W-1:0] inverse_value;
  logic [     LC_W-1:0] inverse_lc;

  // The remainder is not needed, and a zero slope saturates the inverse.
  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (INVERSE_NUM_W),
      .DEN_W (RANGE_SLOPE_W),
      .QUO_W (INVERSE_W),
      .USER_W(LC_W)
  ) u_inverse (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (derot.start_valid && !start_job.skip),
      .numerator  (INVERSE_NUM_W'(1) << (INVERSE_FRAC_W + RANGE_SLOPE_FRAC_W)),
      .denominator(start_job.profile.range_slope),
      .in_user    (start_lc),
      .out_valid  (inverse_valid),
      .quotient   (inverse_value),
      .remainder  (),
      .saturated  (),
      .out_user   (inverse_lc)
  );

  // The start pass sums at most 32 symbols, so its offset divides by the
  // profile's own slope over that set.
  logic                 start_inverse_valid;
  logic [INVERSE_W-1:0] start_inverse_value;
  logic [     LC_W-1:0] start_inverse_lc;

  ftr_div #(
      .NUM_W (INVERSE_NUM_W),
      .DEN_W (RANGE_SLOPE_W),
      .QUO_W (INVERSE_W),
      .USER_W(LC_W)
  ) u_start_inverse (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (derot.start_valid && !start_job.skip),
      .numerator  (INVERSE_NUM_W'(1) << (INVERSE_FRAC_W + RANGE_SLOPE_FRAC_W)),
      .denominator(start_slope),
      .in_user    (start_lc),
      .out_valid  (start_inverse_valid),
      .quotient   (start_inverse_value),
      .remainder  (),
      .saturated  (),
      .out_user   (start_inverse_lc)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Detector error (T1, T2)
  // ===========================================================================

  logic        [   LC_W-1:0] derot_lc;
  // This stage reads only the burst fields of the detector and the loop.
  // verilator lint_off UNUSEDSIGNAL
  burst_t                    derot_burst;
  // verilator lint_on UNUSEDSIGNAL
  qpsk_t                     decision;
  logic                      loop_enable;
  logic                      q_enable;
  logic signed [ERROR_W-1:0] error;

  assign derot_lc = derot.channel[LC_W:1];
  assign derot_burst = burst[derot_lc];
  assign decision = derot.preamble ? derot.pre_symbol :
      {derot.on_time.q[SAMPLE_W-1], derot.on_time.i[SAMPLE_W-1]};

  // Above QPSK the loop holds after the preamble. Without a peak it never runs.
  assign loop_enable = derot_burst.found && !derot.zero
      && (derot.preamble || (derot_burst.modulation == MOD_QPSK)
          || (derot_burst.modulation == MOD_BPSK));
  assign q_enable = derot.preamble || (derot_burst.modulation != MOD_BPSK);

  ftr_ted_error #(
      .ERROR_W(ERROR_W)
  ) u_error (
      .clk         (clk),
      .detector    (derot_burst.detector),
      .enable      (loop_enable),
      .q_enable    (q_enable),
      .history     (history[derot_lc]),
      .decision    (decision),
      .previous    (previous_decision[derot_lc]),
      .older       (older_decision[derot_lc]),
      .on_time     (derot.on_time),
      .mid         (derot.mid),
      .previous_on (previous_on[derot_lc]),
      .previous_mid(previous_mid[derot_lc]),
      .error       (error)
  );

  // ===========================================================================
  // Symbol pipeline fields (T1 .. T6)
  // ===========================================================================

  typedef struct packed {
    logic [LC_W-1:0]         lc;
    logic                    last;
    logic                    preamble;
    logic                    pre_last;
    logic                    hold;
    logic                    zero;
    logic                    free;
    logic [FLAGS_W-1:0]      flags;
    logic [CFO_W-1:0]        cfo;
    logic [GAIN_SHIFT_W-1:0] kp;
    logic [GAIN_SHIFT_W-1:0] ki;
    logic [GAIN_W-1:0]       detector_gain;
  } token_t;

  logic   [5:1] stage_valid;
  token_t [6:1] stage_token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[4:1], derot.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_token[1].lc <= derot_lc;
    stage_token[1].last <= derot.last;
    stage_token[1].preamble <= derot.preamble;
    stage_token[1].pre_last <= derot.pre_last;
    stage_token[1].hold <= derot_burst.hold && derot.preamble;
    stage_token[1].zero <= derot.zero;
    stage_token[1].free <= derot.free;
    stage_token[1].flags <= derot.flags;
    stage_token[1].cfo <= derot.cfo;
    stage_token[1].kp <= derot.preamble ? derot_burst.kp_pre : derot_burst.kp_data;
    stage_token[1].ki            <= (derot_burst.hold && derot.preamble) ? GAIN_OFF
        : (derot.preamble ? derot_burst.ki_pre : derot_burst.ki_data);
    stage_token[1].detector_gain <= derot_burst.detector_gain;
    for (int stage = 2; stage <= 6; stage++) begin
      stage_token[stage] <= stage_token[stage-1];
    end
  end

  // ===========================================================================
  // Loop filter (T3 .. T6)
  // ===========================================================================

  logic        [      GAIN_W-1:0] gain_q;
  logic signed [ERROR_W+GAIN_W:0] scaled_q;
  logic signed [      LOOP_W-1:0] proportional_q;
  logic signed [      LOOP_W-1:0] integral_q;
  logic signed [        LOOP_W:0] correction_q;
  logic signed [      LOOP_W-1:0] normalized;
  logic signed [      LOOP_W-1:0] integral_next;
  logic signed [      LOOP_W-1:0] correction;
  logic signed [      LOOP_W-1:0] load_q;

  // T2: gain of the detector
  always_ff @(posedge clk) begin
    gain_q <= stage_token[1].detector_gain;
  end

  // T3: error (halved) over the detector slope
  always_ff @(posedge clk) begin
    scaled_q <= error * $signed({1'b0, gain_q});
  end

  // T4: gains and integral
  assign normalized = LOOP_W'(scaled_q >>> (GAIN_FRAC_W - 1));
  assign integral_next = clamp(
      (LOOP_W + 1)'($signed(
          integral[stage_token[3].lc]
      )) + (LOOP_W + 1)'(gain_shift(
          normalized, stage_token[3].ki
      )),
      INTEGRAL_MAX
  );

  always_ff @(posedge clk) begin
    proportional_q <= gain_shift(normalized, stage_token[3].kp);
    integral_q     <= integral_next;
  end

  // T5: proportional plus integral, or while holding nothing until the load
  always_ff @(posedge clk) begin
    if (stage_token[4].hold) begin
      correction_q <= stage_token[4].pre_last ? (LOOP_W + 1)'($signed(load_q)) : '0;
    end else begin
      correction_q <= (LOOP_W + 1)'(proportional_q) + (LOOP_W + 1)'(integral_q);
    end
  end

  // T6: write-back step
  assign correction = clamp(correction_q, CORRECTION_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.valid <= 1'b0;
    end else begin
      loop.valid <= stage_valid[5];
    end
  end

  always_ff @(posedge clk) begin
    loop.channel <= CHANNEL_W'({stage_token[5].lc, LANE[0]});
    loop.free    <= stage_token[5].free;
    loop.step    <= NOMINAL_STEP + correction;
  end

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
    range_gain_q <= derot_burst.range_gain;
    range_offset_q <= derot_burst.range_offset;
    raw_q <= derot.raw;
    miss_i_q <= narrow(miss_i_wide);
    miss_q_q <= narrow(miss_q_wide);
  end

  // T2: products, C - E for the load
  always_ff @(posedge clk) begin
    late_q    <= late_sum_q * $signed({1'b0, range_gain_q});
    gap_q     <= GAP_W'(range_offset_q) - GAP_W'(late_sum[stage_token[1].lc] >> GAP_DROP);
    inverse_q <= inverse[stage_token[1].lc];
    drift_q   <= drift[stage_token[1].lc];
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
    sums_q.late        <= late_sum[stage_token[3].lc];
    sums_q.drift       <= drift_sum[stage_token[3].lc];
    sums_q.power       <= power_sum[stage_token[3].lc];
    sums_q.error       <= error_sum[stage_token[3].lc];
    sums_q.drift_count <= drift_count[stage_token[3].lc];
    sums_q.pre_count   <= pre_count[stage_token[3].lc];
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

  assign sum_low_enable = stage_valid[4] && stage_token[4].preamble && !stage_token[4].zero;
  assign sum_low_ranging = !stage_token[4].pre_last;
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
    high_q.lc          <= stage_token[4].lc;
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
      o0_valid         <= 1'b0;
      o1_valid         <= 1'b0;
      o2_valid         <= 1'b0;
      o3_valid         <= 1'b0;
      loop.start_valid <= 1'b0;
    end else begin
      o0_valid         <= derot.started_valid;
      o1_valid         <= o0_valid;
      o2_valid         <= o1_valid;
      o3_valid         <= o2_valid;
      loop.start_valid <= o3_valid;
    end
  end

  // C - E with E = -(sum of s) x range gain / 16, then times 1 / S, all over
  // the start pass's own set
  always_ff @(posedge clk) begin
    o0_lc              <= started_lc;
    o0_ranged          <= burst[started_lc].ranged;
    o0_range           <= derot.started_range;
    o0_gain            <= burst[started_lc].range_gain;
    o0_offset          <= burst[started_lc].start_offset;
    o1_lc              <= o0_lc;
    o1_ranged          <= o0_ranged;
    o1_product         <= o0_range * $signed({1'b0, o0_gain});
    o1_offset          <= o0_offset;
    o1_inverse         <= start_inverse[o0_lc];
    o2_lc              <= o1_lc;
    o2_ranged          <= o1_ranged;
    o2_gap             <= GAP_W'(o1_offset) + GAP_W'(o1_product >>> (GAIN_FRAC_W + GAP_DROP));
    o2_inverse         <= o1_inverse;
    o3_lc              <= o2_lc;
    o3_ranged          <= o2_ranged;
    o3_scaled          <= o2_gap * $signed({1'b0, o2_inverse});
    loop.start_channel <= CHANNEL_W'({o3_lc, LANE[0]});
    loop.start_offset  <= start_offset;
  end

  // ===========================================================================
  // Output symbols
  // ===========================================================================

  // FIFO room is read only by the bound checker; the credits guarantee it.
  // verilator lint_off UNUSEDSIGNAL
  logic    symbol_room;
  logic    summary_room;
  // verilator lint_on UNUSEDSIGNAL
  symbol_t symbol_in;
  logic    symbol_fifo_valid;
  symbol_t symbol_fifo_data;
  logic    symbol_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_push <= 1'b0;
    end else begin
      symbol_push <= derot.valid;
    end
  end

  always_ff @(posedge clk) begin
    symbol_in.channel <= derot.channel;
    symbol_in.tag     <= derot_burst.tag;
    symbol_in.first   <= derot.first;
    symbol_in.last    <= derot.last;
    symbol_in.iq      <= derot.zero ? '0 : derot.soft_symbol;
  end

  // The symbol port is the narrowest point at full load, so the FIFO is deep
  // enough to let the lane finish its bursts while the port drains them.
  ftr_ted_fifo #(
      .WIDTH($bits(symbol_t)),
      .DEPTH(SYMBOL_FIFO_DEPTH)
  ) u_symbols (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (symbol_push),
      .in_ready (symbol_room),
      .in_data  (symbol_in),
      .out_valid(symbol_fifo_valid),
      .out_ready(sym.ready),
      .out_data (symbol_fifo_data)
  );

  assign sym.valid  = symbol_fifo_valid;
  assign sym.symbol = symbol_fifo_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.symbol_credit <= 1'b0;
    end else begin
      loop.symbol_credit <= sym.valid && sym.ready;
    end
  end

  // ===========================================================================
  // Summary launch
  // ===========================================================================

  logic     [       LC_W:0] launch_pick;
  logic     [     LC_W-1:0] launch_last_q;
  logic                     launch_valid_q;
  summary_t                 launch_summary_q;
  logic     [    SUM_W-1:0] launch_range_q;
  logic     [    SUM_W-1:0] launch_power_q;
  logic     [    SUM_W-1:0] launch_error_q;
  logic     [PRE_LEN_W-1:0] launch_count_q;
  logic     [   LOOP_W-1:0] launch_load_q;
  logic     [PRE_LEN_W-1:0] launch_drift_count_q;
  logic     [     LC_W-1:0] launch_lc;

  always_comb begin
    launch_pick = '0;
    for (int k = LANE_CHANNELS; k >= 1; k--) begin
      if (pending[launch_last_q+LC_W'(k)]) begin
        launch_pick = {1'b1, launch_last_q + LC_W'(k)};
      end
    end
  end

  assign launch_lc = launch_pick[LC_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid_q <= 1'b0;
      launch_last_q  <= '0;
    end else begin
      launch_valid_q <= launch_pick[LC_W];
      if (launch_pick[LC_W]) begin
        launch_last_q <= launch_lc;
      end
    end
  end

  always_ff @(posedge clk) begin
    launch_summary_q.channel    <= CHANNEL_W'({launch_lc, LANE[0]});
    launch_summary_q.tag        <= burst[launch_lc].tag;
    launch_summary_q.k          <= burst[launch_lc].k;
    launch_summary_q.flags      <= burst[launch_lc].flags | demod_flags[launch_lc];
    launch_summary_q.expected   <= burst[launch_lc].expected;
    launch_summary_q.peak_index <= burst[launch_lc].peak_index;
    launch_summary_q.refine     <= burst[launch_lc].refine;
    launch_summary_q.correction <= '0;
    launch_summary_q.cfo        <= cfo[launch_lc];
    launch_summary_q.power      <= '0;
    launch_summary_q.mer        <= '0;
    launch_range_q              <= drift_sum[launch_lc];
    launch_load_q               <= load[launch_lc];
    launch_drift_count_q        <= empty[launch_lc] ? '0 : drift_count[launch_lc];
    launch_power_q              <= power_sum[launch_lc];
    launch_error_q              <= error_sum[launch_lc];
    launch_count_q              <= empty[launch_lc] ? '0 : pre_count[launch_lc];
  end

  logic     summary_valid;
  summary_t summary_data;

  ftr_ted_summary #(
      .SUM_W(SUM_W)
  ) u_summary (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (launch_valid_q),
      .in_summary    (launch_summary_q),
      .in_range_sum  (launch_range_q),
      .in_load       (launch_load_q),
      .in_drift_count(launch_drift_count_q),
      .in_power_sum  (launch_power_q),
      .in_error_sum  (launch_error_q),
      .in_count      (launch_count_q),
      .out_valid     (summary_valid),
      .out_summary   (summary_data)
  );

  // Credits count the entries, so the FIFO's own count is not needed.
  // verilator lint_off PINCONNECTEMPTY
  ftr_fifo #(
      .WIDTH($bits(summary_t)),
      .DEPTH(SUMMARY_FIFO_DEPTH)
  ) u_summaries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (summary_valid),
      .in_ready (summary_room),
      .in_data  (summary_data),
      .out_valid(sum.valid),
      .out_ready(sum.ready),
      .out_data (sum.summary),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.summary_credit <= 1'b0;
    end else begin
      loop.summary_credit <= sum.valid && sum.ready;
    end
  end

  // ===========================================================================
  // Context update
  // ===========================================================================

  logic start_take;

  assign start_take = derot.start_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (launch_pick[LC_W]) begin
        pending[launch_lc] <= 1'b0;
      end
      if (start_take && start_job.skip) begin
        pending[start_lc] <= 1'b1;
      end
      if (stage_valid[5] && stage_token[5].last) begin
        pending[stage_token[5].lc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      burst[start_lc]       <= start_burst;
      empty[start_lc]       <= start_job.skip;
      history[start_lc]     <= '0;
      integral[start_lc]    <= '0;
      drift[start_lc]       <= '0;
      drift_sum[start_lc]   <= '0;
      late_sum[start_lc]    <= '0;
      drift_count[start_lc] <= '0;
      load[start_lc]        <= '0;
      power_sum[start_lc]   <= '0;
      error_sum[start_lc]   <= '0;
      pre_count[start_lc]   <= '0;
      demod_flags[start_lc] <= '0;
      cfo[start_lc]         <= '0;
    end

    if (inverse_valid) begin
      inverse[inverse_lc] <= inverse_value;
    end

    if (start_inverse_valid) begin
      start_inverse[start_inverse_lc] <= start_inverse_value;
    end

    // T1: detector history
    if (derot.valid) begin
      previous_decision[derot_lc] <= decision;
      older_decision[derot_lc]    <= previous_decision[derot_lc];
      previous_on[derot_lc]       <= derot.on_time;
      previous_mid[derot_lc]      <= derot.mid;
      history[derot_lc]           <= (history[derot_lc] == '1) ? '1 : history[derot_lc] + 1'b1;
    end

    // T4: integral, which a held symbol leaves unchanged through its ki
    if (stage_valid[3]) begin
      integral[stage_token[3].lc] <= integral_next;
    end

    // T5: low parts of the preamble sums; the last preamble symbol is left out of
    // the ranging sums
    if (sum_low_enable) begin
      if (sum_low_ranging) begin
        late_sum[stage_token[4].lc][SUM_LOW_W-1:0]  <= late_low[SUM_LOW_W-1:0];
        drift_sum[stage_token[4].lc][SUM_LOW_W-1:0] <= drift_low[SUM_LOW_W-1:0];
        drift_count[stage_token[4].lc]              <= sums_q.drift_count + 1'b1;
      end
      power_sum[stage_token[4].lc][SUM_LOW_W-1:0] <= power_low[SUM_LOW_W-1:0];
      error_sum[stage_token[4].lc][SUM_LOW_W-1:0] <= error_low[SUM_LOW_W-1:0];
      pre_count[stage_token[4].lc]                <= sums_q.pre_count + 1'b1;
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
    if (stage_valid[4] && stage_token[4].pre_last) begin
      load[stage_token[4].lc] <= load_q;
    end

    // O4: the output pass starts at the offset
    if (o3_valid) begin
      drift[o3_lc] <= start_offset;
    end

    // T6: position relative to nominal, flags and frequency of the last symbol
    if (stage_valid[5]) begin
      drift[stage_token[5].lc] <= drift[stage_token[5].lc] + correction;
      if (stage_token[5].last) begin
        demod_flags[stage_token[5].lc] <= stage_token[5].flags;
        cfo[stage_token[5].lc]         <= stage_token[5].cfo;
      end
    end
  end

endmodule
