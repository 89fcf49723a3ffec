// =============================================================================
// ftr_grant_rate.sv
// Rate boundary between consecutive grants of a channel
// =============================================================================

module ftr_grant_rate
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  logic    [      CH_W-1:0]                 in_channel,
    input  queued_t                                  in_grant,
    input  logic    [  CHANNELS-1:0][       K_W-1:0] k_now,
    input  logic    [  CHANNELS-1:0][COEF_SET_W-1:0] coef_now,
    input  logic    [  CHANNELS-1:0]                 switch_dropped,
    input  logic    [  CHANNELS-1:0][          15:0] calibration,
    input  logic    [    TICK_W-1:0]                 now,
    input  logic                                     jump,
    input  ts_t                                      jump_amount,
    input  logic    [          15:0]                 horizon,
    output logic                                     advance_valid,
    output logic    [      CH_W-1:0]                 advance_channel,
    output logic                                     advance_early,
    output logic                                     advance_late,
    output logic                                     req_valid,
    output logic    [ CHANNEL_W-1:0]                 req_channel,
    output logic    [    TICK_W-1:0]                 req_boundary,
    output logic    [       K_W-1:0]                 req_k,
    output logic    [COEF_SET_W-1:0]                 req_coef_set,
    output logic    [    TICK_W-1:0]                 req_slack,
    output logic    [    TICK_W-1:0]                 req_open
);

  localparam int TICKS_W = SAMPLE_TOTAL_W + K_MAX + 1;
  localparam int FRACTION_W = 18;
  localparam int WHOLE_W = FRACTION_W - 8;

  // k_now of a channel that has had no rate since reset
  localparam logic [K_W-1:0] K_UNSET = '0;

  logic unused_grant_bits;

  assign unused_grant_bits = ^{in_grant.tag, in_grant.profile};

  // ===========================================================================
  // Timestamp and jumps
  // ===========================================================================

  // The timestamp is taken a cycle late, far inside the 64 ticks either way that the planning
  // limits allow, to keep the port off the lead subtract.
  logic [TICK_W-1:0] now_q;
  logic              jump_q;
  ts_t               jump_amount_q;
  logic [TICK_W-1:0] jump_total;
  logic [TICK_W-1:0] now_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q         <= '0;
      jump_q        <= 1'b0;
      jump_amount_q <= '0;
      jump_total    <= '0;
      now_kept      <= '0;
    end else begin
      now_q         <= now;
      jump_q        <= jump;
      jump_amount_q <= jump_amount;
      now_kept      <= now_q - jump_total;
      if (jump_q) begin
        jump_total <= jump_total + jump_amount_q.tick + TICK_W'(|jump_amount_q.frac);
      end
    end
  end

  // ===========================================================================
  // Stage 1: window extent in samples
  // ===========================================================================

  logic                       s1_valid;
  logic [           CH_W-1:0] s1_channel;
  logic                       s1_skip;
  logic [         TICK_W-1:0] s1_t_start;
  logic [         TICK_W-1:0] s1_accepted;
  logic [         TICK_W-1:0] s1_accepted_kept;
  logic [            K_W-1:0] s1_k;
  logic [     COEF_SET_W-1:0] s1_coef_set;
  logic [WINDOW_SAMPLE_W-1:0] s1_pre_samples;
  logic [ SAMPLE_TOTAL_W-1:0] s1_late_samples;
  logic                       s1_jumped;

  logic [WINDOW_SAMPLE_W-1:0] pre_samples;
  logic [WINDOW_SAMPLE_W-1:0] post_samples;

  always_comb begin
    if (in_grant.grant_class == CLASS_INITIAL) begin
      pre_samples  = in_grant.ir_window;
      post_samples = in_grant.ir_window;
    end else begin
      pre_samples  = WINDOW_SAMPLE_W'(in_grant.window_pre) << 1;
      post_samples = WINDOW_SAMPLE_W'(in_grant.window_post) << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_channel       <= in_channel;
    s1_skip          <= in_grant.invalid;
    s1_t_start       <= in_grant.t_start;
    s1_accepted      <= in_grant.accepted;
    s1_accepted_kept <= in_grant.accepted - jump_total;
    s1_k             <= in_grant.k;
    s1_coef_set      <= in_grant.coef_set;
    s1_pre_samples   <= pre_samples;
    s1_late_samples  <= (SAMPLE_TOTAL_W'(in_grant.length) << 1) + SAMPLE_TOTAL_W'(post_samples);
    s1_jumped        <= jump || jump_q;
  end

  // ===========================================================================
  // Stage 2: window start and latest end in ticks, channel state
  // ===========================================================================

  // Kept per channel: the last grant that took part, with its latest end held in kept time (ticks
  // less the jump total), so that a jump moves it like the anchors.
  logic [  CHANNELS-1:0][    TICK_W-1:0] last_end;
  logic [  CHANNELS-1:0][       K_W-1:0] last_k;
  logic [  CHANNELS-1:0][COEF_SET_W-1:0] last_coef_set;
  logic [  CHANNELS-1:0]                 last_valid;
  logic [  CHANNELS-1:0]                 held;
  logic [  CHANNELS-1:0][    TICK_W-1:0] last_open;
  logic [  CHANNELS-1:0]                 last_fixed;

  logic                                  s2_valid;
  logic                                  s2_jumped;
  logic [      CH_W-1:0]                 s2_channel;
  logic                                  s2_skip;
  logic [       K_W-1:0]                 s2_k;
  logic [COEF_SET_W-1:0]                 s2_coef_set;
  logic [    TICK_W-1:0]                 s2_start;
  logic [    TICK_W-1:0]                 s2_open;
  logic [    TICK_W-1:0]                 s2_end;
  logic [    TICK_W-1:0]                 s2_lead;
  logic [    TICK_W-1:0]                 s2_reach;
  logic [    TICK_W-1:0]                 s2_behind;
  logic [    TICK_W-1:0]                 s2_notice;
  logic [    TICK_W-1:0]                 s2_jump_total;
  logic [    TICK_W-1:0]                 s2_previous_end;
  logic                                  s2_kept;
  logic [    TICK_W-1:0]                 s2_previous_open;
  logic [    TICK_W-1:0]                 s2_age;
  logic [       K_W-1:0]                 s2_last_k;
  logic [COEF_SET_W-1:0]                 s2_last_coef_set;
  logic                                  s2_held;
  logic [       K_W-1:0]                 s2_k_now;
  logic [          15:0]                 s2_calibration;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // samples of 2^(k-1) ticks
  logic [TICKS_W-1:0] pre_ticks;
  logic [TICKS_W-1:0] late_ticks;

  assign pre_ticks  = (TICKS_W'(s1_pre_samples) << s1_k) >> 1;
  assign late_ticks = (TICKS_W'(s1_late_samples) << s1_k) >> 1;

  // A later entry of the same channel is read at least RATE_HOLD cycles after the last stage has
  // written the channel state, so the state is read here and not bypassed.
  always_ff @(posedge clk) begin
    s2_channel <= s1_channel;
    s2_jumped <= s1_jumped || jump;
    s2_skip <= s1_skip;
    s2_k <= s1_k;
    s2_coef_set <= s1_coef_set;
    s2_start <= s1_t_start - TICK_W'(pre_ticks);
    s2_open <= s1_t_start - TICK_W'(pre_ticks) - TICK_W'(OPEN_LEAD_TICKS);
    s2_end <= s1_t_start + TICK_W'(late_ticks);
    s2_lead <= s1_t_start - now_q - TICK_W'(pre_ticks);
    s2_reach <= TICK_W'(horizon) << (s1_k - K_W'(1));
    s2_behind <= TICK_W'(0) - (TICK_W'(LAST_SAMPLE_OFFSET) << (s1_k - K_W'(1)));
    s2_notice <= s1_accepted + TICK_W'(NOTICE_TICKS);
    s2_jump_total <= jump_total;
    s2_previous_end  <= last_fixed[s1_channel] ? last_end[s1_channel] + jump_total
                                                 : last_end[s1_channel];
    s2_kept <= last_valid[s1_channel];
    s2_previous_open <= last_open[s1_channel];
    s2_age <= (last_fixed[s1_channel] ? s1_accepted_kept : s1_accepted) - last_end[s1_channel];
    s2_last_k <= last_k[s1_channel];
    s2_last_coef_set <= last_coef_set[s1_channel];
    s2_k_now <= k_now[s1_channel];
    s2_held <= held[s1_channel];
    s2_calibration <= calibration[s1_channel];
  end

  // ===========================================================================
  // Stage 3: marks and comparison with the kept grant
  // ===========================================================================

  logic           early;
  logic           late;
  logic           plan;
  logic           kept;
  logic           unset;
  logic           change;
  logic [K_W-1:0] previous_k;

  // A grant beyond the horizon or already late will be reported at once, so it plans no
  // boundary and is not kept as the previous grant of its channel. The late limit lets the window
  // start run 62 samples behind the timestamp, as far as the correlator can still search it.
  assign late = $signed(s2_lead) < $signed(s2_behind);
  assign early = $signed(s2_lead) > $signed(s2_reach);
  assign plan = !s2_skip && !early && !late;

  // The kept grant expires for a grant accepted more than 2^30 ticks after its latest end, so
  // the outcome follows from the grant port and not from the planning time.
  assign kept = s2_kept &&
      !(!s2_age[TICK_W-1] && s2_age[RATE_EXPIRY_BIT] && (|s2_age[RATE_EXPIRY_BIT-1:0]));
  assign unset = !kept && (s2_k_now == K_UNSET);

  // Without a kept grant the comparison is with the profile in effect, which a marked first
  // grant, an expired kept grant or a dropped switch leaves in last_k and last_coef_set.
  always_comb begin
    if (kept) begin
      previous_k = s2_last_k;
      change     = (s2_last_k != s2_k) || (s2_last_coef_set != s2_coef_set);
    end else begin
      previous_k = unset ? s2_k : s2_k_now;
      change = (s2_k_now != s2_k) || ((s2_held || s2_kept) && (s2_last_coef_set != s2_coef_set));
    end
  end

  logic                  s3_valid;
  logic                  s3_jumped;
  logic [      CH_W-1:0] s3_channel;
  logic                  s3_plan;
  logic                  s3_first;
  logic                  s3_bounded;
  logic                  s3_kept;
  logic                  s3_early;
  logic                  s3_late;
  logic [       K_W-1:0] s3_k;
  logic [       K_W-1:0] s3_k_max;
  logic [COEF_SET_W-1:0] s3_coef_set;
  logic [    TICK_W-1:0] s3_base;
  logic [    TICK_W-1:0] s3_start;
  logic [    TICK_W-1:0] s3_gap;
  logic [    TICK_W-1:0] s3_notice;
  logic [    TICK_W-1:0] s3_end;
  logic [    TICK_W-1:0] s3_open;
  logic                  s3_opened;
  logic [    TICK_W-1:0] s3_previous_open;
  logic [    TICK_W-1:0] open_wait;

  assign open_wait = now_q - s2_open;
  logic [TICK_W-1:0] s3_jump_total;
  logic [      15:0] s3_calibration;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  // A channel without a rate takes its first grant's rate at once, so no boundary is formed.
  always_ff @(posedge clk) begin
    s3_channel       <= s2_channel;
    s3_jumped        <= s2_jumped || jump;
    s3_plan          <= plan;
    s3_first         <= !s2_skip && unset;
    s3_bounded       <= plan && change && !unset;
    s3_kept          <= kept;
    s3_early         <= early;
    s3_late          <= late;
    s3_k             <= s2_k;
    s3_k_max         <= (previous_k > s2_k) ? previous_k : s2_k;
    s3_coef_set      <= s2_coef_set;
    s3_base          <= kept ? s2_previous_end : s2_start;
    s3_start         <= s2_start;
    s3_gap           <= kept ? (s2_start - s2_previous_end) : '0;
    s3_notice        <= s2_notice;
    s3_end           <= s2_end;
    s3_open          <= s2_open;
    s3_opened        <= !open_wait[TICK_W-1];
    s3_previous_open <= s2_previous_open;
    s3_jump_total    <= s2_jump_total;
    s3_calibration   <= s2_calibration;
  end

  // ===========================================================================
  // Stages 4 to 8: boundary rounded up to a sample instant of both rates
  // ===========================================================================

  // Both ends are expected positions and carry the channel's calibration, so the midpoint is
  // e + gap / 2 + CALIBRATION / 256 and the floor is e + CALIBRATION / 256. The half tick of an
  // odd gap and the calibration are summed as a fraction in 1/256 tick, whose whole part is added
  // and whose remainder rounds up. A negative gap leaves the midpoint at the floor.
  logic                         s4_valid;
  logic                         s4_jumped;
  logic        [      CH_W-1:0] s4_channel;
  logic                         s4_plan;
  logic                         s4_first;
  logic                         s4_bounded;
  logic                         s4_kept;
  logic                         s4_early;
  logic                         s4_late;
  logic        [       K_W-1:0] s4_k;
  logic        [COEF_SET_W-1:0] s4_coef_set;
  logic        [    TICK_W-1:0] s4_base;
  logic        [    TICK_W-1:0] s4_half;
  logic        [    TICK_W-1:0] s4_mask;
  logic        [    TICK_W-1:0] s4_notice;
  logic        [    TICK_W-1:0] s4_end_kept;
  logic        [    TICK_W-1:0] s4_end_tick;
  logic        [    TICK_W-1:0] s4_open;
  logic                         s4_opened;
  logic        [    TICK_W-1:0] s4_previous_open;
  logic signed [FRACTION_W-1:0] s4_fraction;
  logic signed [   WHOLE_W-1:0] s4_calibration_up;
  logic        [    TICK_W-1:0] s4_cap;
  logic                         s3_widen;

  assign s3_widen = s3_kept && !s3_gap[TICK_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_channel <= s3_channel;
    s4_jumped <= s3_jumped || jump;
    s4_plan <= s3_plan;
    s4_first <= s3_first;
    s4_bounded <= s3_bounded;
    s4_kept <= s3_kept;
    s4_early <= s3_early;
    s4_late <= s3_late;
    s4_k <= s3_k;
    s4_coef_set <= s3_coef_set;
    s4_base <= s3_base;
    s4_half <= s3_widen ? {1'b0, s3_gap[TICK_W-1:1]} : '0;
    s4_mask <= (TICK_W'(1) << (s3_k_max - K_W'(1))) - TICK_W'(1);
    s4_notice <= s3_notice;
    s4_end_kept <= s3_end - s3_jump_total;
    s4_end_tick <= s3_end;
    s4_open <= s3_open;
    s4_opened <= s3_opened;
    s4_previous_open <= s3_previous_open;
    s4_fraction <= FRACTION_W'($signed(
        s3_calibration
    )) + ((s3_widen && s3_gap[0]) ? FRACTION_W'(128) : FRACTION_W'(0));
    s4_calibration_up <= WHOLE_W'($signed(s3_calibration) >>> 8) + WHOLE_W'(|s3_calibration[7:0]);
    s4_cap <= s3_start + TICK_W'($signed(s3_calibration) >>> 8);
  end

  logic                         s5_valid;
  logic                         s5_jumped;
  logic        [      CH_W-1:0] s5_channel;
  logic                         s5_plan;
  logic                         s5_first;
  logic                         s5_bounded;
  logic                         s5_kept;
  logic                         s5_early;
  logic                         s5_late;
  logic        [       K_W-1:0] s5_k;
  logic        [COEF_SET_W-1:0] s5_coef_set;
  logic        [    TICK_W-1:0] s5_middle;
  logic        [    TICK_W-1:0] s5_floor;
  logic        [    TICK_W-1:0] s5_mask;
  logic        [    TICK_W-1:0] s5_notice;
  logic        [    TICK_W-1:0] s5_end_kept;
  logic        [    TICK_W-1:0] s5_end_tick;
  logic        [    TICK_W-1:0] s5_open;
  logic                         s5_opened;
  logic        [    TICK_W-1:0] s5_previous_open;
  logic signed [   WHOLE_W-1:0] s5_whole;
  logic        [    TICK_W-1:0] s5_cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_channel       <= s4_channel;
    s5_jumped        <= s4_jumped || jump;
    s5_plan          <= s4_plan;
    s5_first         <= s4_first;
    s5_bounded       <= s4_bounded;
    s5_kept          <= s4_kept;
    s5_early         <= s4_early;
    s5_late          <= s4_late;
    s5_k             <= s4_k;
    s5_coef_set      <= s4_coef_set;
    s5_middle        <= s4_base + s4_half;
    s5_floor         <= s4_base + TICK_W'(s4_calibration_up);
    s5_mask          <= s4_mask;
    s5_notice        <= (s4_notice + s4_mask) & ~s4_mask;
    s5_end_kept      <= s4_end_kept;
    s5_end_tick      <= s4_end_tick;
    s5_open          <= s4_open;
    s5_opened        <= s4_opened;
    s5_previous_open <= s4_previous_open;
    // whole ticks of the fraction, plus one for any remainder
    s5_whole         <= WHOLE_W'(s4_fraction >>> 8) + WHOLE_W'(|s4_fraction[7:0]);
    s5_cap           <= s4_cap & ~s4_mask;
  end

  logic                  s6_valid;
  logic                  s6_jumped;
  logic [      CH_W-1:0] s6_channel;
  logic                  s6_plan;
  logic                  s6_first;
  logic                  s6_bounded;
  logic                  s6_kept;
  logic                  s6_early;
  logic                  s6_late;
  logic [       K_W-1:0] s6_k;
  logic [COEF_SET_W-1:0] s6_coef_set;
  logic [    TICK_W-1:0] s6_middle;
  logic [    TICK_W-1:0] s6_floor;
  logic [    TICK_W-1:0] s6_mask;
  logic [    TICK_W-1:0] s6_notice;
  logic [    TICK_W-1:0] s6_end_kept;
  logic [    TICK_W-1:0] s6_end_tick;
  logic [    TICK_W-1:0] s6_open;
  logic                  s6_opened;
  logic [    TICK_W-1:0] s6_previous_open;
  logic [    TICK_W-1:0] s6_cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    s6_channel       <= s5_channel;
    s6_jumped        <= s5_jumped || jump;
    s6_plan          <= s5_plan;
    s6_first         <= s5_first;
    s6_bounded       <= s5_bounded;
    s6_kept          <= s5_kept;
    s6_early         <= s5_early;
    s6_late          <= s5_late;
    s6_k             <= s5_k;
    s6_coef_set      <= s5_coef_set;
    s6_middle        <= s5_middle + TICK_W'(s5_whole);
    s6_floor         <= (s5_floor + s5_mask) & ~s5_mask;
    s6_mask          <= s5_mask;
    s6_notice        <= s5_notice;
    s6_end_kept      <= s5_end_kept;
    s6_end_tick      <= s5_end_tick;
    s6_open          <= s5_open;
    s6_opened        <= s5_opened;
    s6_previous_open <= s5_previous_open;
    s6_cap           <= s5_cap;
  end

  logic                  s7_valid;
  logic                  s7_jumped;
  logic [      CH_W-1:0] s7_channel;
  logic                  s7_plan;
  logic                  s7_first;
  logic                  s7_bounded;
  logic                  s7_kept;
  logic                  s7_early;
  logic                  s7_late;
  logic [       K_W-1:0] s7_k;
  logic [COEF_SET_W-1:0] s7_coef_set;
  logic [    TICK_W-1:0] s7_middle;
  logic [    TICK_W-1:0] s7_floor;
  logic [    TICK_W-1:0] s7_notice;
  logic [    TICK_W-1:0] s7_end_kept;
  logic [    TICK_W-1:0] s7_end_tick;
  logic [    TICK_W-1:0] s7_open;
  logic                  s7_opened;
  logic [    TICK_W-1:0] s7_previous_open;
  logic [    TICK_W-1:0] s7_cap;
  logic                  s7_cap_below_floor;
  logic                  s7_notice_over_cap;
  logic                  s7_notice_over_floor;
  logic [    TICK_W-1:0] cap_less_floor;
  logic [    TICK_W-1:0] notice_less_cap;
  logic [    TICK_W-1:0] notice_less_floor;

  assign cap_less_floor    = s6_cap - s6_floor;
  assign notice_less_cap   = s6_notice - s6_cap;
  assign notice_less_floor = s6_notice - s6_floor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    s7_channel           <= s6_channel;
    s7_jumped            <= s6_jumped || jump;
    s7_plan              <= s6_plan;
    s7_first             <= s6_first;
    s7_bounded           <= s6_bounded;
    s7_kept              <= s6_kept;
    s7_early             <= s6_early;
    s7_late              <= s6_late;
    s7_k                 <= s6_k;
    s7_coef_set          <= s6_coef_set;
    s7_middle            <= (s6_middle + s6_mask) & ~s6_mask;
    s7_floor             <= s6_floor;
    s7_notice            <= s6_notice;
    s7_end_kept          <= s6_end_kept;
    s7_end_tick          <= s6_end_tick;
    s7_open              <= s6_open;
    s7_opened            <= s6_opened;
    s7_previous_open     <= s6_previous_open;
    s7_cap               <= s6_cap;
    s7_cap_below_floor   <= cap_less_floor[TICK_W-1];
    s7_notice_over_cap   <= !notice_less_cap[TICK_W-1];
    s7_notice_over_floor <= !notice_less_floor[TICK_W-1];
  end

  // Every candidate is on the grid. The midpoint is capped at the last grid point before the
  // window start, the cap raised to the floor, and the later of that and the notice point taken.
  // Without a kept grant the cap alone stands against the notice point.
  logic                  s8_valid;
  logic                  s8_jumped;
  logic [      CH_W-1:0] s8_channel;
  logic                  s8_plan;
  logic                  s8_first;
  logic                  s8_bounded;
  logic                  s8_kept;
  logic                  s8_early;
  logic                  s8_late;
  logic [       K_W-1:0] s8_k;
  logic [COEF_SET_W-1:0] s8_coef_set;
  logic [    TICK_W-1:0] s8_boundary;
  logic [    TICK_W-1:0] s8_floor;
  logic [    TICK_W-1:0] s8_end_kept;
  logic [    TICK_W-1:0] s8_end_tick;
  logic [    TICK_W-1:0] s8_open;
  logic                  s8_opened;
  logic [    TICK_W-1:0] s8_previous_open;
  logic [    TICK_W-1:0] notice_ahead;
  logic [    TICK_W-1:0] middle_less_cap;
  logic [    TICK_W-1:0] capped;
  logic                  notice_over_capped;

  assign notice_ahead    = s7_notice - s7_middle;
  assign middle_less_cap = s7_middle - s7_cap;

  always_comb begin
    if (!s7_kept) begin
      capped             = s7_cap;
      notice_over_capped = s7_notice_over_cap;
    end else if (s7_cap_below_floor) begin
      capped             = s7_floor;
      notice_over_capped = s7_notice_over_floor;
    end else if (!middle_less_cap[TICK_W-1]) begin
      capped             = s7_cap;
      notice_over_capped = s7_notice_over_cap;
    end else begin
      capped             = s7_middle;
      notice_over_capped = !notice_ahead[TICK_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s8_valid <= 1'b0;
    end else begin
      s8_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk) begin
    s8_channel       <= s7_channel;
    s8_jumped        <= s7_jumped || jump;
    s8_plan          <= s7_plan;
    s8_first         <= s7_first;
    s8_bounded       <= s7_bounded;
    s8_kept          <= s7_kept;
    s8_early         <= s7_early;
    s8_late          <= s7_late;
    s8_k             <= s7_k;
    s8_coef_set      <= s7_coef_set;
    s8_boundary      <= notice_over_capped ? s7_notice : capped;
    s8_floor         <= s7_floor;
    s8_end_kept      <= s7_end_kept;
    s8_end_tick      <= s7_end_tick;
    s8_open          <= s7_open;
    s8_opened        <= s7_opened;
    s8_previous_open <= s7_previous_open;
  end

  // ===========================================================================
  // Stage 9: planning limit and channel state
  // ===========================================================================

  logic [TICK_W-1:0] boundary_lead;
  logic              short_lead;
  logic              request;
  logic              keep;

  // A boundary that the timebase could not install before it is reached makes the grant late.
  // So does a jump while the boundary is planned, because its floor would not follow the jump.
  assign boundary_lead = s8_boundary - now_q;
  assign short_lead = s8_bounded && (($signed(
      boundary_lead
  ) < $signed(
      TICK_W'(PLAN_LEAD_TICKS)
  )) || s8_jumped || jump);
  assign request = (s8_bounded && !short_lead) || s8_first;
  assign keep = s8_plan && !short_lead;

  // Sweep of one channel per cycle. A kept end is held as a tick value until the kept grant's
  // opening time, because a jump before it moves the grant's window in samples and not in ticks,
  // and is brought into kept time there. Expiry itself is judged from the acceptance time in
  // stage 3. The sweep only drops a kept grant 1.5 x 2^30 ticks old, before its age could wrap.
  logic [  CH_W-1:0] sweep;
  logic [TICK_W-1:0] sweep_age;
  logic [TICK_W-1:0] sweep_open;
  logic              expire;
  logic              fix;

  logic              unused_age_bits;

  assign sweep_age = (last_fixed[sweep] ? now_kept : now_q) - last_end[sweep];
  assign sweep_open = now_q - last_open[sweep];
  assign fix = last_valid[sweep] && !last_fixed[sweep] && !sweep_open[TICK_W-1] && !jump && !jump_q
      && !(s8_valid && keep && s8_channel == sweep);
  assign unused_age_bits = ^sweep_age[RATE_EXPIRY_BIT-2:0];
  assign expire = last_valid[sweep] && (sweep_age[TICK_W-1:RATE_EXPIRY_BIT-1] == 3'b011)
      && !(s8_valid && keep && s8_channel == sweep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep <= '0;
    end else if (sweep == CH_W'(CHANNELS - 1)) begin
      sweep <= '0;
    end else begin
      sweep <= sweep + 1'b1;
    end
  end

  // A switch that the timebase drops after a jump takes its grant out of the rate changes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= '0;
      held       <= '0;
    end else begin
      last_valid <= last_valid & ~switch_dropped;
      held       <= held | switch_dropped;
      if (expire) begin
        last_valid[sweep] <= 1'b0;
        held[sweep]       <= 1'b1;
      end
      if (s8_valid && keep) begin
        last_valid[s8_channel] <= 1'b1;
      end
      // A marked first grant leaves its profile as the one in effect.
      if (s8_valid && s8_first) begin
        held[s8_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_fixed <= '0;
    end else begin
      if (fix) begin
        last_fixed[sweep] <= 1'b1;
      end
      if (s8_valid && keep) begin
        last_fixed[s8_channel] <= s8_opened;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fix) begin
      last_end[sweep] <= last_end[sweep] - jump_total;
    end
    if (s8_valid && keep) begin
      last_end[s8_channel]  <= s8_opened ? s8_end_kept : s8_end_tick;
      last_open[s8_channel] <= s8_open;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (switch_dropped[c]) begin
        last_k[c]        <= k_now[c];
        last_coef_set[c] <= coef_now[c];
      end
    end
    if (s8_valid && (keep || s8_first)) begin
      last_k[s8_channel]        <= s8_k;
      last_coef_set[s8_channel] <= s8_coef_set;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_valid <= 1'b0;
      req_valid     <= 1'b0;
    end else begin
      advance_valid <= s8_valid;
      req_valid     <= s8_valid && request;
    end
  end

  always_ff @(posedge clk) begin
    advance_channel <= s8_channel;
    advance_early   <= s8_early;
    advance_late    <= s8_late || short_lead;
    req_channel     <= CHANNEL_W'(s8_channel);
    req_k           <= s8_k;
    req_coef_set    <= s8_coef_set;
    req_boundary    <= s8_boundary;
    req_slack       <= s8_kept ? (s8_boundary - s8_floor) : SLACK_NONE;
    req_open        <= s8_previous_open;
  end

endmodule
