// =============================================================================
// ftr_servo.sv
// PI servo for the timestamp NCO
// =============================================================================

module ftr_servo
  import ftr_pkg::*;
#(
    parameter int LINKS = 2
) (
    input logic                     clk,
    input logic                     rst_n,
          ftr_cfg_if.servo_unit     cfg,
          ftr_ts_if.sink            ts,
          ftr_xchg_if.servo         xchg0,
          ftr_xchg_if.servo         xchg1,
          ftr_nco_if.servo          nco,
          ftr_servo_status_if.servo status
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // A correction of one unit moves the phase by 6144 x 2^-40 tick = 3 x 2^-13 units of 2^-16 tick
  // per exchange, so an error e is removed in one exchange by e x 2^13/3, taken as e x 2731.
  localparam int SCALE_BITS = 12;
  localparam int SCALE_INDEX_W = 4;
  localparam logic [2**SCALE_INDEX_W-1:0] ERROR_SCALE = 16'd2731;
  localparam int MUL_IN_W = 40;
  localparam int MUL_W = MUL_IN_W + SCALE_BITS;
  localparam int F_FRAC = 16;
  localparam int F_W = NCO_CORR_W + F_FRAC;
  localparam int F_HALF_W = F_W / 2;
  localparam int WIDE_W = MUL_W + F_FRAC;
  localparam int TARGET_W = NCO_CORR_W + 3;
  localparam int HALF_W = TS_W / 2;
  localparam int MUL_HALF_W = MUL_W / 2;
  localparam int THRESHOLD_W = 32;
  // The bias ramps at the phase rate of SLEW_LIMIT / 32 (3 x SLEW_LIMIT / 2^18 units per exchange),
  // slow enough for the track loop to follow without unlocking.
  localparam int BIAS_SHIFT = 18;
  localparam int BIAS_SUM_W = THRESHOLD_W + 2;
  localparam int BIAS_W = BIAS_SUM_W - BIAS_SHIFT;
  localparam int CLEAN_HOLD = 16;
  localparam int CLEAN_W = 5;
  localparam int STEP_WAIT = 15;
  localparam int COUNT_W = 8;
  localparam int GEAR_W = 5;

  // ===========================================================================
  // Link inputs
  // ===========================================================================

  logic [LINKS_MAX-1:0]           x_valid;
  logic [LINKS_MAX-1:0]           x_clean;
  logic [LINKS_MAX-1:0]           x_up;
  logic [LINKS_MAX-1:0][TS_W-1:0] x_offset;
  logic [LINKS_MAX-1:0][TS_W-1:0] x_delay;

  assign x_valid[0]  = xchg0.valid;
  assign x_clean[0]  = xchg0.clean;
  assign x_up[0]     = xchg0.link_up;
  assign x_offset[0] = xchg0.offset;
  assign x_delay[0]  = xchg0.delay;
  assign x_valid[1]  = (LINKS > 1) && xchg1.valid;
  assign x_clean[1]  = xchg1.clean;
  assign x_up[1]     = (LINKS > 1) && xchg1.link_up;
  assign x_offset[1] = xchg1.offset;
  assign x_delay[1]  = xchg1.delay;

  logic [LINKS_MAX-1:0] ready;
  logic [LINKS_MAX-1:0] fresh;
  logic [LINKS_MAX-1:0] current;
  logic [LINKS_MAX-1:0] settled;
  logic [LINKS_MAX-1:0] consume;
  logic [     TS_W-1:0] active_offset;
  logic [     TS_W-1:0] active_delay;
  logic [     TS_W-1:0] active_ema;
  logic [     TS_W-1:0] active_lead;

  // ===========================================================================
  // Configuration terms
  // ===========================================================================

  logic [          2:0] freq_log_q;
  logic [   BIAS_W-1:0] bias_max_q;
  logic [   BIAS_W-1:0] bias_limit;
  logic [   BIAS_W-1:0] bias_limit_neg;
  logic [ TARGET_W-1:0] lock_high_q;

  assign bias_limit     = (bias_max_q == '0) ? BIAS_W'(1) : bias_max_q;
  assign bias_limit_neg = -bias_limit;

  // log2 of the largest power of two not above FREQ_EXCHANGES
  always_ff @(posedge clk) begin
    freq_log_q <= '0;
    for (int b = 1; b < COUNT_W; b++) begin
      if (cfg.servo.freq_exchanges[b]) begin
        freq_log_q <= 3'(b);
      end
    end
    bias_max_q  <= BIAS_W'((BIAS_SUM_W'(cfg.servo.slew_limit) +
                            (BIAS_SUM_W'(cfg.servo.slew_limit) << 1)) >> BIAS_SHIFT);
    lock_high_q <= TARGET_W'(cfg.servo.lock_threshold) << 2;
  end

  // ===========================================================================
  // Update sequencer
  // ===========================================================================

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_ERROR,
    SEQ_ABS,
    SEQ_DECIDE,
    SEQ_ACCUMULATE,
    SEQ_SPREAD,
    SEQ_MULTIPLY,
    SEQ_SHIFT,
    SEQ_INTEGRATE,
    SEQ_TARGET,
    SEQ_SLEW,
    SEQ_APPLY,
    SEQ_SWITCH,
    SEQ_SWITCH_SUM,
    SEQ_SWITCH_APPLY
  } seq_e;

  servo_state_e                     state_q;
  seq_e                             seq_q;
  logic         [       LINK_W-1:0] active_q;
  logic         [       LINK_W-1:0] other;
  logic         [       LINK_W-1:0] preferred;
  logic                             free_pick;
  logic                             return_due;
  logic                             switch_keep_q;
  logic                             enable;
  logic                             locked_q;
  logic                             holdover_q;
  logic                             failover_q;
  logic                             step_q;
  ts_t                              step_amount_q;
  logic         [              3:0] step_wait_q;
  logic         [      CLEAN_W-1:0] clean_count_q;
  logic         [      COUNT_W-1:0] lock_count_q;
  logic         [      COUNT_W-1:0] freq_count_q;
  logic         [ GAIN_SHIFT_W-1:0] gear_q;
  logic         [       GEAR_W-1:0] gear_count_q;
  logic                             pi_update_q;
  logic                             freq_update_q;
  logic                             abort;
  logic                             within_step;

  logic signed  [         TS_W-1:0] offset_q;
  logic         [         TS_W-1:0] delay_q;
  logic         [       HALF_W-1:0] ema_act_high_q;
  logic signed  [         TS_W-1:0] error_q;
  logic signed  [         TS_W-1:0] ema_error_q;
  logic signed  [         TS_W-1:0] neg_error_q;
  logic         [         TS_W-1:0] abs_error_q;
  logic         [         TS_W-1:0] abs_ema_q;
  logic signed  [         TS_W-1:0] bias_q;
  logic signed  [         TS_W-1:0] bias_step_q;
  logic signed  [         TS_W-1:0] bias_next_q;
  logic         [         HALF_W:0] bias_low_q;
  logic         [       HALF_W-1:0] bias_next_high;
  logic signed  [         TS_W-1:0] half_sum_diff_q;
  logic         [         HALF_W:0] error_low_q;
  logic         [         HALF_W:0] ema_error_low_q;
  logic         [         HALF_W:0] neg_error_low_q;
  logic         [         HALF_W:0] neg_ema_low_q;
  logic         [         HALF_W:0] half_sum_low;
  logic                             half_sum_subtract_next;
  logic                             half_sum_subtract_q;
  logic                             half_sum_carry_q;
  logic                             half_sum_high_q;
  logic         [       F_HALF_W:0] freq_low_q;
  logic                             step_above;
  logic                             step_below;

  logic signed  [     MUL_IN_W-1:0] mul_in_q;
  logic signed  [        MUL_W-1:0] mul_acc_q;
  logic signed  [        MUL_W-1:0] mul_in_wide;
  logic         [     MUL_HALF_W:0] mul_low;
  logic                             mul_carry_q;
  logic                             mul_shift_q;
  logic         [SCALE_INDEX_W-1:0] mul_bit_q;
  logic         [ GAIN_SHIFT_W-1:0] kp;
  logic         [ GAIN_SHIFT_W-1:0] kp_geared;
  logic         [ GAIN_SHIFT_W-1:0] ki_geared;
  logic         [ GAIN_SHIFT_W-1:0] ki;
  logic         [ GAIN_SHIFT_W-1:0] kp_q;
  logic         [ GAIN_SHIFT_W-1:0] f_shift_q;
  logic                             f_off_q;
  logic signed  [     TARGET_W-1:0] p_term_q;
  logic signed  [          F_W-1:0] f_delta_q;
  logic signed  [          F_W-1:0] freq_q;
  logic signed  [          F_W-1:0] freq_new_q;
  logic signed  [     TARGET_W-1:0] target_q;
  logic signed  [     TARGET_W-1:0] slew_low_q;
  logic signed  [     TARGET_W-1:0] slew_high_q;
  logic signed  [   NCO_CORR_W-1:0] corr_q;

  assign enable = cfg.servo.servo_enable;
  assign within_step = (abs_error_q[TS_W-1:THRESHOLD_W] == '0) &&
      (abs_error_q[THRESHOLD_W-1:0] <= cfg.servo.step_threshold);
  assign other = ~active_q;
  assign preferred = cfg.servo.preferred_link;

  // Before its first exchange the servo takes the preferred link as soon as it is current. Once
  // running, it returns to the preferred link when that link is current and settled while the
  // active one is still up.
  assign free_pick = (state_q == SERVO_FREE) && (active_q != preferred) && current[preferred];
  assign return_due = (state_q != SERVO_FREE) && (state_q != SERVO_HOLDOVER) &&
      (active_q != preferred) && x_up[active_q] && current[preferred] && settled[preferred];

  // A jump makes an exchange still being judged stale. Once the decision is taken the update
  // completes, including the one that commanded the jump.
  assign abort = ts.jump && (seq_q == SEQ_ERROR || seq_q == SEQ_ABS || seq_q == SEQ_DECIDE);
  assign kp_geared = geared(cfg.servo.kp_acquire, cfg.servo.kp_track, gear_q);
  assign ki_geared = geared(cfg.servo.ki_acquire, cfg.servo.ki_track, gear_q);
  assign kp = (state_q == SERVO_LOCKED) ? kp_geared : cfg.servo.kp_acquire;
  assign ki = (state_q == SERVO_LOCKED) ? ki_geared : cfg.servo.ki_acquire;

  // The gains move from acquire to track one shift per 32 updates. A single shift of several
  // octaves leaves the frequency error held by the proportional term as a phase error.
  function automatic logic [GAIN_SHIFT_W-1:0] geared(input logic [GAIN_SHIFT_W-1:0] acquire,
                                                     input logic [GAIN_SHIFT_W-1:0] track,
                                                     input logic [GAIN_SHIFT_W-1:0] gear);
    logic [GAIN_SHIFT_W:0] stepped;
    stepped = {1'b0, acquire} + {1'b0, gear};
    if (track == GAIN_OFF || acquire == GAIN_OFF || track <= acquire ||
        stepped >= {1'b0, track}) begin
      return track;
    end
    return stepped[GAIN_SHIFT_W-1:0];
  endfunction

  always_comb begin
    for (int l = 0; l < LINKS_MAX; l++) begin
      consume[l] = (seq_q == SEQ_IDLE) && enable && (LINK_W'(l) == active_q) && ready[l] &&
          x_up[l] && (step_wait_q == '0) && !ts.jump && (state_q != SERVO_HOLDOVER) &&
          !free_pick && !return_due;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation helpers
  // ---------------------------------------------------------------------------

  // saturation by the top bits, to keep comparators off these stages
  function automatic logic signed [MUL_IN_W-1:0] sat_mul_in(input logic signed [TS_W-1:0] value);
    if (value[TS_W-1:MUL_IN_W-1] == '0 || value[TS_W-1:MUL_IN_W-1] == '1) begin
      return value[MUL_IN_W-1:0];
    end
    return value[TS_W-1] ? {1'b1, {(MUL_IN_W - 1) {1'b0}}} : {1'b0, {(MUL_IN_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [F_W-1:0] sat_f(input logic signed [WIDE_W+1:0] value);
    if (value[WIDE_W+1:F_W-1] == '0 || value[WIDE_W+1:F_W-1] == '1) begin
      return value[F_W-1:0];
    end
    return value[WIDE_W+1] ? {1'b1, {(F_W - 1) {1'b0}}} : {1'b0, {(F_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [TARGET_W-1:0] sat_target(input logic signed [MUL_W-1:0] value);
    if (value[MUL_W-1:TARGET_W-1] == '0 || value[MUL_W-1:TARGET_W-1] == '1) begin
      return value[TARGET_W-1:0];
    end
    return value[MUL_W-1] ? {1'b1, {(TARGET_W - 1) {1'b0}}} : {1'b0, {(TARGET_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [NCO_CORR_W-1:0] sat_corr(
      input logic signed [TARGET_W-1:0] value);
    if (value[TARGET_W-1:NCO_CORR_W-1] == '0 || value[TARGET_W-1:NCO_CORR_W-1] == '1) begin
      return value[NCO_CORR_W-1:0];
    end
    if (value[TARGET_W-1]) begin
      return {1'b1, {(NCO_CORR_W - 1) {1'b0}}};
    end
    return {1'b0, {(NCO_CORR_W - 1) {1'b1}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q         <= SEQ_IDLE;
      state_q       <= SERVO_FREE;
      active_q      <= '0;
      locked_q      <= 1'b0;
      holdover_q    <= 1'b0;
      failover_q    <= 1'b0;
      step_q        <= 1'b0;
      step_wait_q   <= '0;
      clean_count_q <= CLEAN_W'(CLEAN_HOLD);
      lock_count_q  <= '0;
      freq_count_q  <= '0;
      gear_q        <= '0;
      gear_count_q  <= '0;
      pi_update_q   <= 1'b0;
      freq_update_q <= 1'b0;
      switch_keep_q <= 1'b0;
      bias_q        <= '0;
      freq_q        <= '0;
      corr_q        <= '0;
    end else begin
      failover_q <= 1'b0;
      step_q     <= 1'b0;
      if (step_wait_q != '0) begin
        step_wait_q <= step_wait_q - 1'b1;
      end
      if (ts.jump) begin
        clean_count_q <= '0;
        step_wait_q   <= '0;
      end
      if (ts.jump && state_q == SERVO_FREQ && seq_q == SEQ_IDLE) begin
        state_q <= SERVO_STEP;
      end

      if (!enable) begin
        seq_q      <= SEQ_IDLE;
        state_q    <= SERVO_FREE;
        active_q   <= cfg.servo.preferred_link;
        locked_q   <= 1'b0;
        holdover_q <= 1'b0;
        bias_q     <= '0;
        freq_q     <= '0;
        corr_q     <= '0;
      end else if (abort) begin
        seq_q <= SEQ_IDLE;
      end else begin
        unique case (seq_q)

          // link supervision and exchange intake
          SEQ_IDLE: begin
            pi_update_q   <= 1'b0;
            freq_update_q <= 1'b0;
            if (free_pick) begin
              active_q <= preferred;
            end else if (state_q == SERVO_FREE && !x_up[active_q] && current[other]) begin
              active_q <= other;
            end else if (state_q != SERVO_FREE && state_q != SERVO_HOLDOVER &&
                         !x_up[active_q]) begin
              if (current[other]) begin
                switch_keep_q <= fresh[active_q];
                seq_q         <= SEQ_SWITCH;
              end else begin
                state_q    <= SERVO_HOLDOVER;
                holdover_q <= 1'b1;
                locked_q   <= 1'b0;
                seq_q      <= SEQ_TARGET;
              end
            end else if (state_q == SERVO_HOLDOVER && x_up[active_q] && ready[active_q]) begin
              state_q      <= SERVO_PHASE;
              holdover_q   <= 1'b0;
              lock_count_q <= '0;
              bias_q       <= '0;
            end else if (return_due) begin
              switch_keep_q <= fresh[active_q];
              seq_q         <= SEQ_SWITCH;
            end else if (state_q == SERVO_HOLDOVER && current[other]) begin
              state_q       <= SERVO_PHASE;
              holdover_q    <= 1'b0;
              lock_count_q  <= '0;
              switch_keep_q <= 1'b0;
              seq_q         <= SEQ_SWITCH;
            end else if (consume[active_q]) begin
              seq_q <= SEQ_ERROR;
              if (clean_count_q != CLEAN_W'(CLEAN_HOLD)) begin
                clean_count_q <= clean_count_q + 1'b1;
              end
            end
          end

          SEQ_ERROR: seq_q <= SEQ_ABS;
          SEQ_ABS:   seq_q <= SEQ_DECIDE;

          // step, frequency estimate or loop update
          SEQ_DECIDE: begin
            if (!within_step && clean_count_q == CLEAN_W'(CLEAN_HOLD)) begin
              step_q       <= 1'b1;
              step_wait_q  <= 4'(STEP_WAIT);
              state_q      <= SERVO_STEP;
              locked_q     <= 1'b0;
              lock_count_q <= '0;
              seq_q        <= SEQ_TARGET;
            end else if (!within_step) begin
              // Beyond the step threshold inside the hold-off the loop would wind up, so the
              // exchange is skipped until a step is allowed.
              seq_q <= SEQ_IDLE;
            end else begin
              unique case (state_q)
                SERVO_FREE, SERVO_STEP: begin
                  freq_count_q <= '0;
                  lock_count_q <= '0;
                  if (freq_log_q == '0) begin
                    state_q <= SERVO_PHASE;
                    seq_q   <= SEQ_SPREAD;
                  end else begin
                    state_q <= SERVO_FREQ;
                    seq_q   <= SEQ_ACCUMULATE;
                  end
                end
                SERVO_FREQ: seq_q <= SEQ_ACCUMULATE;
                SERVO_PHASE: begin
                  seq_q <= SEQ_SPREAD;
                  if (abs_ema_q[TS_W-1:THRESHOLD_W] == '0 &&
                      abs_ema_q[THRESHOLD_W-1:0] < cfg.servo.lock_threshold) begin
                    if (lock_count_q + 1'b1 >= cfg.servo.lock_exchanges) begin
                      state_q      <= SERVO_LOCKED;
                      locked_q     <= 1'b1;
                      lock_count_q <= '0;
                      gear_q       <= GAIN_SHIFT_W'(1);
                      gear_count_q <= '0;
                    end else begin
                      lock_count_q <= lock_count_q + 1'b1;
                    end
                  end else begin
                    lock_count_q <= '0;
                  end
                end
                SERVO_LOCKED: begin
                  seq_q        <= SEQ_SPREAD;
                  gear_count_q <= gear_count_q + 1'b1;
                  if (gear_count_q == '1 && gear_q != '1) begin
                    gear_q <= gear_q + 1'b1;
                  end
                  if (TARGET_W'(abs_ema_q) > lock_high_q) begin
                    state_q  <= SERVO_PHASE;
                    locked_q <= 1'b0;
                  end
                end
                default:    seq_q <= SEQ_IDLE;
              endcase
            end
          end

          // frequency estimate from the two half sums
          SEQ_ACCUMULATE: begin
            freq_count_q <= freq_count_q + 1'b1;
            if (freq_count_q + 1'b1 == (COUNT_W'(1) << freq_log_q)) begin
              seq_q <= SEQ_SPREAD;
            end else begin
              seq_q <= SEQ_IDLE;
            end
          end

          SEQ_SPREAD: begin
            seq_q         <= SEQ_MULTIPLY;
            freq_update_q <= (state_q == SERVO_FREQ);
            pi_update_q   <= (state_q != SERVO_FREQ);
            if (state_q == SERVO_FREQ) begin
              state_q      <= SERVO_PHASE;
              lock_count_q <= '0;
            end
          end

          SEQ_MULTIPLY: begin
            if (mul_bit_q == '0) begin
              seq_q <= SEQ_SHIFT;
            end
          end

          SEQ_SHIFT:     seq_q <= SEQ_INTEGRATE;
          SEQ_INTEGRATE: seq_q <= SEQ_TARGET;
          SEQ_TARGET:    seq_q <= SEQ_SLEW;
          SEQ_SLEW:      seq_q <= SEQ_APPLY;

          // slew-limited correction, integrator held while the limit acts
          SEQ_APPLY: begin
            seq_q <= SEQ_IDLE;
            if (target_q < slew_low_q) begin
              corr_q <= sat_corr(slew_low_q);
            end else if (target_q > slew_high_q) begin
              corr_q <= sat_corr(slew_high_q);
            end else begin
              corr_q <= sat_corr(target_q);
            end
            if (freq_update_q || (pi_update_q && target_q >= slew_low_q &&
                                  target_q <= slew_high_q)) begin
              freq_q <= freq_new_q;
            end
            if (freq_update_q || pi_update_q) begin
              bias_q <= bias_next_q;
            end
          end

          // change of active link, the bias taking up the difference of the link averages
          SEQ_SWITCH:     seq_q <= SEQ_SWITCH_SUM;
          SEQ_SWITCH_SUM: seq_q <= SEQ_SWITCH_APPLY;
          SEQ_SWITCH_APPLY: begin
            seq_q      <= SEQ_IDLE;
            active_q   <= other;
            failover_q <= 1'b1;
            bias_q     <= switch_keep_q ? bias_next_q : '0;
          end

          default: seq_q <= SEQ_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link averages and failover bias
  // ---------------------------------------------------------------------------

  ftr_servo_link u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .jump         (ts.jump),
      .x_valid      (x_valid),
      .x_clean      (x_clean),
      .x_up         (x_up),
      .x_offset     (x_offset),
      .x_delay      (x_delay),
      .active       (active_q),
      .consume      (consume),
      .ready        (ready),
      .fresh        (fresh),
      .current      (current),
      .settled      (settled),
      .active_offset(active_offset),
      .active_delay (active_delay),
      .active_ema   (active_ema),
      .active_lead  (active_lead)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  // Every add of timestamp width or more is split over two cycles, the carry held between them.
  logic signed [WIDE_W-1:0] mul_wide;
  logic signed [WIDE_W-1:0] mul_shifted;
  logic signed [ MUL_W-1:0] p_shifted;
  logic        [F_HALF_W:0] freq_high;
  logic signed [     F_W:0] freq_diff;

  assign mul_wide = WIDE_W'(mul_acc_q) <<< F_FRAC;
  assign mul_shifted = mul_wide >>> f_shift_q;
  assign p_shifted = mul_acc_q >>> kp_q;
  assign mul_in_wide = MUL_W'(mul_in_q);

  assign step_above  = !bias_step_q[TS_W-1] &&
      (|bias_step_q[TS_W-2:BIAS_W] || bias_step_q[BIAS_W-1:0] > bias_limit);
  assign step_below  = bias_step_q[TS_W-1] &&
      (!(&bias_step_q[TS_W-2:BIAS_W]) || ~bias_step_q[BIAS_W-1:0] >= bias_limit);

  assign half_sum_subtract_next = (state_q != SERVO_FREQ) ||
      (freq_count_q < (COUNT_W'(1) << (freq_log_q - 1'b1)));

  assign half_sum_low = {1'b0, half_sum_diff_q[HALF_W-1:0]} +
      {1'b0, half_sum_subtract_next ? ~error_q[HALF_W-1:0] : error_q[HALF_W-1:0]} +
      (HALF_W + 1)'(half_sum_subtract_next);

  assign mul_low = {1'b0, mul_acc_q[MUL_HALF_W-2:0], 1'b0} +
      {1'b0, ERROR_SCALE[mul_bit_q-1'b1] ? mul_in_wide[MUL_HALF_W-1:0] : MUL_HALF_W'(0)};

  assign freq_high = {freq_q[F_W-1], freq_q[F_W-1:F_HALF_W]} -
      {f_delta_q[F_W-1], f_delta_q[F_W-1:F_HALF_W]} - freq_low_q[F_HALF_W];
  assign freq_diff = {freq_high, freq_low_q[F_HALF_W-1:0]};
  assign bias_next_high = bias_q[TS_W-1:HALF_W] - bias_step_q[TS_W-1:HALF_W] - bias_low_q[HALF_W];

  // high half of the half-sum difference, one cycle after its low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_sum_high_q <= 1'b0;
    end else begin
      half_sum_high_q <= (seq_q == SEQ_DECIDE) &&
          (state_q inside {SERVO_FREE, SERVO_STEP, SERVO_FREQ}) && within_step;
    end
  end

  always_ff @(posedge clk) begin
    if (half_sum_high_q) begin
      half_sum_diff_q[TS_W-1:HALF_W] <= half_sum_diff_q[TS_W-1:HALF_W] +
          (half_sum_subtract_q ? ~error_q[TS_W-1:HALF_W] : error_q[TS_W-1:HALF_W]) +
          HALF_W'(half_sum_carry_q);
    end

    unique case (seq_q)
      SEQ_IDLE: begin
        offset_q        <= active_offset;
        delay_q         <= active_delay;
        ema_act_high_q  <= active_ema[TS_W-1:HALF_W];
        error_low_q     <= {1'b0, active_offset[HALF_W-1:0]} - {1'b0, bias_q[HALF_W-1:0]};
        ema_error_low_q <= {1'b0, active_ema[HALF_W-1:0]} - {1'b0, bias_q[HALF_W-1:0]};
        if (state_q == SERVO_FREE || state_q == SERVO_STEP) begin
          half_sum_diff_q <= '0;
        end
      end
      SEQ_ERROR: begin
        error_q <= {
          offset_q[TS_W-1:HALF_W] - bias_q[TS_W-1:HALF_W] - error_low_q[HALF_W],
          error_low_q[HALF_W-1:0]
        };
        ema_error_q <= {
          ema_act_high_q - bias_q[TS_W-1:HALF_W] - ema_error_low_q[HALF_W],
          ema_error_low_q[HALF_W-1:0]
        };
        neg_error_low_q <= {1'b0, ~error_low_q[HALF_W-1:0]} + 1'b1;
        neg_ema_low_q <= {1'b0, ~ema_error_low_q[HALF_W-1:0]} + 1'b1;
      end
      SEQ_ABS: begin
        neg_error_q <= {
          ~error_q[TS_W-1:HALF_W] + neg_error_low_q[HALF_W], neg_error_low_q[HALF_W-1:0]
        };
        abs_error_q <= error_q[TS_W-1] ? {~error_q[TS_W-1:HALF_W] + neg_error_low_q[HALF_W],
                                          neg_error_low_q[HALF_W-1:0]} : error_q;
        abs_ema_q   <= ema_error_q[TS_W-1] ? {~ema_error_q[TS_W-1:HALF_W] + neg_ema_low_q[HALF_W],
                                              neg_ema_low_q[HALF_W-1:0]} : ema_error_q;
        bias_step_q <= bias_q;
      end
      SEQ_DECIDE: begin
        step_amount_q <= neg_error_q;
        if (step_above) begin
          bias_step_q <= TS_W'(bias_limit);
        end else if (step_below) begin
          bias_step_q <= {{(TS_W - BIAS_W) {1'b1}}, bias_limit_neg};
        end
        if (state_q inside {SERVO_FREE, SERVO_STEP, SERVO_FREQ} && within_step) begin
          half_sum_diff_q[HALF_W-1:0] <= half_sum_low[HALF_W-1:0];
          half_sum_carry_q            <= half_sum_low[HALF_W];
          half_sum_subtract_q         <= half_sum_subtract_next;
        end
      end
      SEQ_SPREAD: begin
        mul_bit_q <= SCALE_INDEX_W'(SCALE_BITS - 1);
        if (state_q == SERVO_FREQ) begin
          mul_in_q  <= sat_mul_in(half_sum_diff_q);
          mul_acc_q <= ERROR_SCALE[SCALE_BITS-1] ? MUL_W'(sat_mul_in(half_sum_diff_q)) : '0;
          kp_q      <= GAIN_OFF;
          f_shift_q <= 4'({freq_log_q - 1'b1, 1'b0});
          f_off_q   <= 1'b0;
        end else begin
          mul_in_q  <= sat_mul_in(error_q);
          mul_acc_q <= ERROR_SCALE[SCALE_BITS-1] ? MUL_W'(sat_mul_in(error_q)) : '0;
          kp_q      <= kp;
          f_shift_q <= ki;
          f_off_q   <= (ki == GAIN_OFF);
        end
      end

      // Shift and add, the high half one cycle behind the low half. The first product bit is
      // loaded with the operand, so the product is complete as the state ends.
      SEQ_MULTIPLY: begin
        mul_bit_q <= mul_bit_q - 1'b1;
        if (mul_bit_q != '0) begin
          mul_acc_q[MUL_HALF_W-1:0] <= mul_low[MUL_HALF_W-1:0];
          mul_carry_q               <= mul_low[MUL_HALF_W];
          mul_shift_q               <= mul_acc_q[MUL_HALF_W-1];
        end
        if (mul_bit_q != SCALE_INDEX_W'(SCALE_BITS - 1)) begin
          mul_acc_q[MUL_W-1:MUL_HALF_W] <= {mul_acc_q[MUL_W-2:MUL_HALF_W], mul_shift_q} +
              (ERROR_SCALE[mul_bit_q] ? mul_in_wide[MUL_W-1:MUL_HALF_W] : MUL_HALF_W'(0)) +
              MUL_HALF_W'(mul_carry_q);
        end
      end

      SEQ_SHIFT: begin
        p_term_q  <= (kp_q == GAIN_OFF) ? '0 : sat_target(p_shifted);
        f_delta_q <= f_off_q ? '0 : sat_f((WIDE_W + 2)'(mul_shifted));
      end
      SEQ_INTEGRATE: begin
        freq_low_q <= {1'b0, freq_q[F_HALF_W-1:0]} - {1'b0, f_delta_q[F_HALF_W-1:0]};
        bias_low_q <= {1'b0, bias_q[HALF_W-1:0]} - {1'b0, bias_step_q[HALF_W-1:0]};
      end
      SEQ_TARGET: begin
        if (!pi_update_q && !freq_update_q) begin
          freq_new_q <= freq_q;
          target_q   <= TARGET_W'(freq_q >>> F_FRAC);
        end else begin
          freq_new_q <= sat_f((WIDE_W + 2)'(freq_diff));
        end
        bias_next_q <= {bias_next_high, bias_low_q[HALF_W-1:0]};
        slew_low_q  <= TARGET_W'(corr_q) - TARGET_W'(cfg.servo.slew_limit);
        slew_high_q <= TARGET_W'(corr_q) + TARGET_W'(cfg.servo.slew_limit);
      end
      SEQ_SLEW: begin
        if (pi_update_q || freq_update_q) begin
          target_q <= TARGET_W'(freq_new_q >>> F_FRAC) - p_term_q;
        end
      end

      // The new bias is the old one minus the lead of the active link's average.
      SEQ_SWITCH: begin
        bias_step_q <= active_lead;
        bias_low_q  <= {1'b0, bias_q[HALF_W-1:0]} - {1'b0, active_lead[HALF_W-1:0]};
      end
      SEQ_SWITCH_SUM: bias_next_q <= {bias_next_high, bias_low_q[HALF_W-1:0]};
      default: ;
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic jump_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_seen_q <= 1'b0;
    end else begin
      jump_seen_q <= ts.jump;
    end
  end

  assign nco.correction     = corr_q;
  assign nco.step           = cfg.jump_valid || (step_q && enable);
  assign nco.step_amount    = cfg.jump_valid ? cfg.jump_amount : step_amount_q;

  assign xchg0.restart      = jump_seen_q;
  assign xchg1.restart      = jump_seen_q;
  assign xchg0.locked       = locked_q;
  assign xchg1.locked       = locked_q;

  assign status.state       = state_q;
  assign status.locked      = locked_q;
  assign status.holdover    = holdover_q;
  assign status.active_link = active_q;
  assign status.failover    = failover_q;
  assign status.jumped      = step_q && !cfg.jump_valid;
  assign status.offset      = offset_q;
  assign status.delay       = delay_q;
  assign status.correction  = corr_q;

endmodule
