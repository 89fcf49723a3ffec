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
    parameter int SUM_W         = 40,
    parameter int SLOPE_SUM_W   = 30
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           ftr_derot_if.ted                             derot,
    input  logic                                        start_short,
    input  logic                                        start_cut,
    input  lag_set_t        [            COEF_SETS-1:0] lags,
    input  logic            [           COEF_SET_W-1:0] start_set,
    input  logic            [           COEF_SET_W-1:0] symbol_set,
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
    output logic            [                SUM_W-1:0] launch_late,
    output logic            [          SLOPE_SUM_W-1:0] launch_slope,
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

  logic  [LANE_CHANNELS-1:0][      SUM_W-1:0] drift_sum;
  logic  [LANE_CHANNELS-1:0][      SUM_W-1:0] late_sum;
  logic  [LANE_CHANNELS-1:0][  PRE_LEN_W-1:0] drift_count;
  logic  [LANE_CHANNELS-1:0][     LOOP_W-1:0] load;
  logic  [LANE_CHANNELS-1:0][  INVERSE_W-1:0] inverse;
  logic  [LANE_CHANNELS-1:0][  INVERSE_W-1:0] start_inverse;
  logic  [LANE_CHANNELS-1:0][      SUM_W-1:0] power_sum;
  logic  [LANE_CHANNELS-1:0][      SUM_W-1:0] error_sum;
  logic  [LANE_CHANNELS-1:0][  PRE_LEN_W-1:0] pre_count;
  logic  [LANE_CHANNELS-1:0][SLOPE_SUM_W-1:0] slope_sum;
  qpsk_t [LANE_CHANNELS-1:0][ RANGE_LAGS-1:0] known_history;
  logic  [LANE_CHANNELS-1:0][ RANGE_LAGS-1:0] known_valid;

  logic                                       start_take;
  logic  [         LC_W-1:0]                  start_lc;
  logic  [         LC_W-1:0]                  derot_lc;

  assign start_take = derot.start_valid;
  assign start_lc   = derot.start_job.channel[LC_W:1];
  assign derot_lc   = derot.channel[LC_W:1];

  // ===========================================================================
  // Slope of a grant shorter than its preamble (J1 .. J6)
  // ===========================================================================

  // S0 of such a grant is T(M) over its M start-pass symbols, all within the
  // job's 32-symbol copy: 16384 M plus twice the lag-weighted sums of
  // Re(conj(c[n]) c[n - k]), each 1 less one per axis on which the two
  // symbols differ.
  localparam int GROUPS = 4;
  localparam int GROUP_SYMS = PDET_SYMS / GROUPS;
  localparam int COUNT_W = $clog2(PDET_SYMS + 1);
  localparam int GROUP_W = $clog2(2 * GROUP_SYMS + 1);
  localparam int RHO_SUM_W = COUNT_W + 2;
  localparam int PRODUCT_W = RANGE_LAG_W + RHO_SUM_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int TOTAL_W = PAIR_W + 4;
  localparam int SLOPE_DROP = RANGE_LAG_FRAC_W - RANGE_SLOPE_FRAC_W;
  localparam int SLOPE_MAX = 2 ** RANGE_SLOPE_W - 1;

  typedef struct packed {
    logic [LC_W-1:0]          lc;
    logic                     cut;
    logic                     start_short;
    logic [RANGE_SLOPE_W-1:0] range_slope;
    logic [RANGE_SLOPE_W-1:0] start_slope;
  } job_slope_t;

  logic                                                        first_valid;
  logic        [      COUNT_W-1:0]                             start_count;
  logic        [    PRE_LEN_W-1:0]                             start_held;
  logic        [              6:1]                             job_valid;
  job_slope_t  [              6:1]                             job_q;
  logic        [      COUNT_W-1:0]                             j1_count;
  qpsk_t       [    PDET_SYMS-1:0]                             j1_symbols;
  logic        [   COEF_SET_W-1:0]                             j1_set;
  logic        [   RANGE_LAGS-1:0][   GROUPS-1:0][GROUP_W-1:0] j2_groups;
  logic        [   RANGE_LAGS-1:0][  COUNT_W-1:0]              j2_base;
  logic        [   COEF_SET_W-1:0]                             j2_set;
  logic        [      COUNT_W-1:0]                             j2_count;
  logic signed [   RANGE_LAGS-1:0][RHO_SUM_W-1:0]              j3_rho;
  logic        [   COEF_SET_W-1:0]                             j3_set;
  logic        [      COUNT_W-1:0]                             j3_count;
  logic signed [   RANGE_LAGS-1:0][PRODUCT_W-1:0]              j4_product;
  logic        [      COUNT_W-1:0]                             j4_count;
  logic signed [ RANGE_LAGS/2-1:0][   PAIR_W-1:0]              j5_pair;
  logic        [      COUNT_W-1:0]                             j5_count;
  logic        [RANGE_SLOPE_W-1:0]                             j6_slope;

  assign first_valid = derot.start_valid && !derot.start_job.skip;

  // Start-pass length M = 2 min(floor(L' / 2), 16), or 1 for L' = 1
  always_comb begin
    start_held = (derot.start_job.length < LENGTH_W'(derot.start_job.profile.pre_length))
        ? PRE_LEN_W'(derot.start_job.length) : derot.start_job.profile.pre_length;
    if (start_held <= PRE_LEN_W'(1)) begin
      start_count = COUNT_W'(start_held);
    end else if (start_held >= PRE_LEN_W'(PDET_SYMS)) begin
      start_count = COUNT_W'(PDET_SYMS);
    end else begin
      start_count = COUNT_W'({start_held[PRE_LEN_W-1:1], 1'b0});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
    end else begin
      job_valid <= {job_valid[5:1], first_valid};
    end
  end

  always_ff @(posedge clk) begin
    job_q[1].lc          <= start_lc;
    job_q[1].cut         <= start_cut;
    job_q[1].start_short <= start_short;
    job_q[1].range_slope <= derot.start_job.profile.range_slope;
    job_q[1].start_slope <= derot.start_job.profile.start_slope;
    for (int stage = 2; stage <= 6; stage++) begin
      job_q[stage] <= job_q[stage-1];
    end
  end

  // J1: the job's copy, M and its coefficient set
  always_ff @(posedge clk) begin
    j1_count   <= start_count;
    j1_symbols <= derot.start_job.pre_reference;
    j1_set     <= start_set;
  end

  // J2: axis differences at lag k among symbols k to M - 1, counted in four groups
  logic [RANGE_LAGS-1:0][GROUPS-1:0][GROUP_W-1:0] group_count;

  always_comb begin
    group_count = '0;
    for (int k = 1; k <= RANGE_LAGS; k++) begin
      for (int n = k; n < PDET_SYMS; n++) begin
        if (COUNT_W'(n) < j1_count) begin
          group_count[k-1][n/GROUP_SYMS] = group_count[k-1][n/GROUP_SYMS]
              + GROUP_W'(j1_symbols[n][0] ^ j1_symbols[n-k][0])
              + GROUP_W'(j1_symbols[n][1] ^ j1_symbols[n-k][1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    j2_groups <= group_count;
    for (int k = 1; k <= RANGE_LAGS; k++) begin
      j2_base[k-1] <= (j1_count > COUNT_W'(k)) ? j1_count - COUNT_W'(k) : '0;
    end
    j2_set   <= j1_set;
    j2_count <= j1_count;
  end

  // J3: r_k = (M - k) - differences
  logic [RANGE_LAGS-1:0][RHO_SUM_W-1:0] differences;

  always_comb begin
    differences = '0;
    for (int k = 0; k < RANGE_LAGS; k++) begin
      for (int group = 0; group < GROUPS; group++) begin
        differences[k] = differences[k] + RHO_SUM_W'(j2_groups[k][group]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < RANGE_LAGS; k++) begin
      j3_rho[k] <= $signed(RHO_SUM_W'(j2_base[k])) - $signed(differences[k]);
    end
    j3_set   <= j2_set;
    j3_count <= j2_count;
  end

  // J4: LAG_k r_k
  always_ff @(posedge clk) begin
    for (int k = 0; k < RANGE_LAGS; k++) begin
      j4_product[k] <= PRODUCT_W'($signed(lags[j3_set][k]) * $signed(j3_rho[k]));
    end
    j4_count <= j3_count;
  end

  // J5: pairs
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < RANGE_LAGS / 2; pair++) begin
      j5_pair[pair] <= PAIR_W'($signed(j4_product[2*pair])) +
          PAIR_W'($signed(j4_product[2*pair+1]));
    end
    j5_count <= j4_count;
  end

  // J6: T(M) rounded to 1/64, the unit of START_SLOPE
  logic signed [TOTAL_W-1:0] total;
  logic signed [TOTAL_W-1:0] total_rounded;

  always_comb begin
    total = $signed(TOTAL_W'(j5_count) <<< RANGE_LAG_FRAC_W);
    for (int pair = 0; pair < RANGE_LAGS / 2; pair++) begin
      total = total + (TOTAL_W'($signed(j5_pair[pair])) <<< 1);
    end
    total_rounded = (total + TOTAL_W'(2 ** (SLOPE_DROP - 1))) >>> SLOPE_DROP;
  end

  always_ff @(posedge clk) begin
    if (total_rounded <= 0) begin
      j6_slope <= '0;
    end else if (total_rounded > TOTAL_W'(SLOPE_MAX)) begin
      j6_slope <= RANGE_SLOPE_W'(SLOPE_MAX);
    end else begin
      j6_slope <= RANGE_SLOPE_W'(total_rounded);
    end
  end

  // ===========================================================================
  // 1 / S for the load and 1 / S0 for the start offset
  // ===========================================================================

  // A job asks for 1 / S six cycles after its start and, from L = 34 on, for
  // 1 / S0 in the next. Up to L = 33 S0 is S, so the first quotient serves
  // both, and a grant shorter than its preamble asks for 1 / T(M) alone. Jobs
  // start two cycles apart or more, so the second request never meets a job.
  typedef struct packed {
    logic [LC_W-1:0] lc;
    logic            range;
    logic            start;
  } inverse_user_t;

  logic                              request_valid;
  logic          [         LC_W-1:0] first_lc;
  logic                              second_valid;
  logic          [RANGE_SLOPE_W-1:0] second_slope;
  logic          [         LC_W-1:0] second_lc;
  logic                              divide_valid;
  logic          [RANGE_SLOPE_W-1:0] divide_slope;
  inverse_user_t                     divide_user;
  logic                              inverse_valid;
  logic          [    INVERSE_W-1:0] inverse_value;
  inverse_user_t                     inverse_user;

  assign request_valid = job_valid[6];
  assign first_lc = job_q[6].lc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
    end else begin
      second_valid <= request_valid && !job_q[6].start_short && !job_q[6].cut;
    end
  end

  always_ff @(posedge clk) begin
    second_slope <= job_q[6].start_slope;
    second_lc    <= job_q[6].lc;
  end

  assign divide_valid = request_valid || second_valid;

  always_comb begin
    if (second_valid) begin
      divide_slope      = second_slope;
      divide_user.lc    = second_lc;
      divide_user.range = 1'b0;
      divide_user.start = 1'b1;
    end else begin
      divide_slope      = job_q[6].cut ? j6_slope : job_q[6].range_slope;
      divide_user.lc    = first_lc;
      divide_user.range = 1'b1;
      divide_user.start = job_q[6].start_short || job_q[6].cut;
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

  // Slope weight v[n] of a held symbol, from the known symbols before it
  localparam int TERM_W = RANGE_LAG_W + 1;
  localparam int WEIGHT_W = TERM_W + 4;

  logic        [ RANGE_LAGS-1:0]             rho_nonzero;
  logic        [ RANGE_LAGS-1:0]             rho_negative;
  logic        [ RANGE_LAGS-1:0]             rho_nonzero_q;
  logic        [ RANGE_LAGS-1:0]             rho_negative_q;
  logic        [ COEF_SET_W-1:0]             symbol_set_q;
  logic signed [ RANGE_LAGS-1:0][TERM_W-1:0] term_q;
  logic signed [   WEIGHT_W-1:0]             weight;
  logic signed [   WEIGHT_W-1:0]             weight_q;
  logic signed [   WEIGHT_W-1:0]             weight_d;
  logic        [SLOPE_SUM_W-1:0]             slope_read_q;

  // Re(conj(c[n]) c[n - k]) is 1 when both axes agree, -1 when both differ
  always_comb begin
    for (int k = 0; k < RANGE_LAGS; k++) begin
      logic [1:0] differ;
      differ = known ^ known_history[derot_lc][k];
      rho_nonzero[k] = known_valid[derot_lc][k] && (differ[0] == differ[1]);
      rho_negative[k] = differ[0];
    end
  end

  // T1: signs of the lag terms
  always_ff @(posedge clk) begin
    rho_nonzero_q  <= rho_nonzero;
    rho_negative_q <= rho_negative;
    symbol_set_q   <= symbol_set;
  end

  // T2: +-LAG_k or 0
  always_ff @(posedge clk) begin
    for (int k = 0; k < RANGE_LAGS; k++) begin
      if (!rho_nonzero_q[k]) begin
        term_q[k] <= '0;
      end else if (rho_negative_q[k]) begin
        term_q[k] <= -TERM_W'($signed(lags[symbol_set_q][k]));
      end else begin
        term_q[k] <= TERM_W'($signed(lags[symbol_set_q][k]));
      end
    end
  end

  // T3: v[n] = 16384 + 2 sum of the terms
  always_comb begin
    weight = WEIGHT_W'(2 ** RANGE_LAG_FRAC_W);
    for (int k = 0; k < RANGE_LAGS; k++) begin
      weight = weight + (WEIGHT_W'($signed(term_q[k])) <<< 1);
    end
  end

  always_ff @(posedge clk) begin
    weight_q <= weight;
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
    slope_read_q       <= slope_sum[t3_lc];
    weight_d           <= weight_q;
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
  assign launch_late        = late_sum[launch_lc];
  assign launch_slope       = slope_sum[launch_lc];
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
      slope_sum[start_lc]   <= '0;
      known_valid[start_lc] <= '0;
    end

    // T0: known symbols of the held preamble, newest first
    if (derot.valid && derot.preamble) begin
      known_history[derot_lc] <= {known_history[derot_lc][RANGE_LAGS-2:0], known};
      known_valid[derot_lc]   <= {known_valid[derot_lc][RANGE_LAGS-2:0], 1'b1};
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
        slope_sum[t4_lc]                <= slope_read_q + SLOPE_SUM_W'(weight_d);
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
