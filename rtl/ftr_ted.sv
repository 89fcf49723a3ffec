// =============================================================================
// ftr_ted.sv
// Timing error detectors, timing loop and output FIFOs
// =============================================================================

module ftr_ted
  import ftr_pkg::*;
#(
    parameter int LANE = 0,
    parameter int CHANNELS = 32
) (
    input logic               clk,
    input logic               rst_n,
          ftr_cfg_if.ted_unit cfg,
          ftr_derot_if.ted    derot,
          ftr_loop_if.ted     loop,
          ftr_sym_if.tx       sym,
          ftr_sum_if.lane     sum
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
  localparam int SLOPE_SUM_W = 30;
  localparam int HISTORY_W = 2;
  localparam int SYMBOL_FIFO_DEPTH = 512;
  localparam int SUMMARY_FIFO_DEPTH = 4;

  // Correction per symbol is kept inside (-1, 1) sample, so the base index
  // moves by at most one sample from the nominal two.
  localparam logic signed [LOOP_W-1:0] CORRECTION_MAX = LOOP_W'(2 ** LOOP_FRAC_W - 1);
  localparam logic [LOOP_W-1:0] NOMINAL_STEP = LOOP_W'(2) << LOOP_FRAC_W;
  localparam logic signed [LOOP_W-1:0] INTEGRAL_MAX = LOOP_W'(2 ** (LOOP_FRAC_W - 1));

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
    logic                             cut;
    logic [COEF_SET_W-1:0]            coef_set;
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
  logic   [LANE_CHANNELS-1:0][  FLAGS_W-1:0] demod_flags;
  logic   [LANE_CHANNELS-1:0][    CFO_W-1:0] cfo;

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic   [         LC_W-1:0]                start_lc;
  burst_t                                    start_burst;
  logic                                      start_short;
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

    // A grant shorter than its preamble is ranged from its own symbols.
    start_burst.cut = start_job.length < LENGTH_W'(start_job.profile.pre_length);
    start_burst.coef_set = start_job.profile.coef_set;
    start_burst.detector = start_job.profile.detector;
    start_burst.modulation = start_job.profile.modulation;
    start_burst.kp_pre = start_job.profile.kp_pre;
    start_burst.ki_pre = start_job.profile.ki_pre;
    start_burst.kp_data = start_job.profile.kp_data;
    start_burst.ki_data = start_job.profile.ki_data;
    start_burst.detector_gain = start_job.profile.detector_gain;
    start_burst.range_gain = start_job.profile.range_gain;
    start_burst.range_offset = start_job.profile.range_offset;
    if (start_burst.cut) begin
      start_burst.start_offset = '0;
    end else if (start_short) begin
      start_burst.start_offset = start_job.profile.range_offset;
    end else begin
      start_burst.start_offset = start_job.profile.start_offset;
    end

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
  logic signed [      LOOP_W-1:0] load_value;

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
      correction_q <= stage_token[4].pre_last ? (LOOP_W + 1)'($signed(load_value)) : '0;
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

  logic     [         LC_W:0] launch_pick;
  logic     [       LC_W-1:0] launch_last_q;
  logic                       launch_valid_q;
  summary_t                   launch_summary_q;
  logic     [      SUM_W-1:0] launch_range_q;
  logic     [      SUM_W-1:0] launch_late_q;
  logic     [SLOPE_SUM_W-1:0] launch_slope_q;
  logic                       launch_cut_q;
  logic     [      SUM_W-1:0] launch_power_q;
  logic     [      SUM_W-1:0] launch_error_q;
  logic     [  PRE_LEN_W-1:0] launch_count_q;
  logic     [     LOOP_W-1:0] launch_load_q;
  logic     [  PRE_LEN_W-1:0] launch_drift_count_q;
  logic     [       LC_W-1:0] launch_lc;
  logic     [      SUM_W-1:0] launch_range;
  logic     [      SUM_W-1:0] launch_late;
  logic     [SLOPE_SUM_W-1:0] launch_slope;
  logic     [     LOOP_W-1:0] launch_load;
  logic     [  PRE_LEN_W-1:0] launch_drift_count;
  logic     [      SUM_W-1:0] launch_power;
  logic     [      SUM_W-1:0] launch_error;
  logic     [  PRE_LEN_W-1:0] launch_count;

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
    // A grant shorter than its preamble passes e0 in place of the load.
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
    launch_range_q              <= launch_range;
    launch_late_q               <= launch_late;
    launch_slope_q              <= launch_slope;
    launch_cut_q                <= burst[launch_lc].cut && !empty[launch_lc];
    launch_load_q               <= burst[launch_lc].cut ? drift[launch_lc] : launch_load;
    launch_drift_count_q        <= empty[launch_lc] ? '0 : launch_drift_count;
    launch_power_q              <= launch_power;
    launch_error_q              <= launch_error;
    launch_count_q              <= empty[launch_lc] ? '0 : launch_count;
  end

  logic     summary_valid;
  summary_t summary_data;

  ftr_ted_summary #(
      .SUM_W      (SUM_W),
      .SLOPE_SUM_W(SLOPE_SUM_W)
  ) u_summary (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (launch_valid_q),
      .in_summary    (launch_summary_q),
      .in_range_sum  (launch_range_q),
      .in_late_sum   (launch_late_q),
      .in_slope_sum  (launch_slope_q),
      .in_cut        (launch_cut_q),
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
  // Ranging estimator and start offset
  // ===========================================================================

  logic              offset_valid;
  logic [  LC_W-1:0] offset_lc;
  logic [LOOP_W-1:0] offset;
  logic [  LC_W-1:0] started_lc;

  assign started_lc = derot.started_channel[LC_W:1];

  ftr_ted_range #(
      .LANE_CHANNELS(LANE_CHANNELS),
      .LOOP_W       (LOOP_W),
      .LOOP_FRAC_W  (LOOP_FRAC_W),
      .SUM_W        (SUM_W),
      .SLOPE_SUM_W  (SLOPE_SUM_W)
  ) u_range (
      .clk               (clk),
      .rst_n             (rst_n),
      .derot             (derot),
      .start_short       (start_short),
      .start_cut         (start_burst.cut),
      .lags              (cfg.lag),
      .start_set         (start_job.profile.coef_set),
      .symbol_set        (derot_burst.coef_set),
      .range_gain        (derot_burst.range_gain),
      .range_offset      (derot_burst.range_offset),
      .started_ranged    (burst[started_lc].ranged),
      .started_gain      (burst[started_lc].range_gain),
      .started_offset    (burst[started_lc].start_offset),
      .t1_lc             (stage_token[1].lc),
      .t1_drift          (drift[stage_token[1].lc]),
      .t3_lc             (stage_token[3].lc),
      .t4_valid          (stage_valid[4]),
      .t4_lc             (stage_token[4].lc),
      .t4_preamble       (stage_token[4].preamble),
      .t4_zero           (stage_token[4].zero),
      .t4_pre_last       (stage_token[4].pre_last),
      .load_value        (load_value),
      .offset_valid      (offset_valid),
      .offset_lc         (offset_lc),
      .offset            (offset),
      .launch_lc         (launch_lc),
      .launch_range      (launch_range),
      .launch_late       (launch_late),
      .launch_slope      (launch_slope),
      .launch_load       (launch_load),
      .launch_drift_count(launch_drift_count),
      .launch_power      (launch_power),
      .launch_error      (launch_error),
      .launch_count      (launch_count)
  );

  // O4: the output pass starts at the offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.start_valid <= 1'b0;
    end else begin
      loop.start_valid <= offset_valid;
    end
  end

  always_ff @(posedge clk) begin
    loop.start_channel <= CHANNEL_W'({offset_lc, LANE[0]});
    loop.start_offset  <= offset;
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
      demod_flags[start_lc] <= '0;
      cfo[start_lc]         <= '0;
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

    // O4: the output pass starts at the offset
    if (offset_valid) begin
      drift[offset_lc] <= offset;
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
