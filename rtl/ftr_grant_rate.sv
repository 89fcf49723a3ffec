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

  // k_now of a channel that has had no rate since reset
  localparam logic [K_W-1:0] K_UNSET = '0;

  logic unused_grant_bits;

  assign unused_grant_bits = ^{in_grant.tag, in_grant.profile};

  // ===========================================================================
  // Timestamp and jumps
  // ===========================================================================

  // The timestamp arrives registered from the unit's input and is used as it is. jump_total
  // follows it two cycles late, and the cycles of jump and jump_q are excluded wherever both meet.
  logic              jump_q;
  ts_t               jump_amount_q;
  logic [TICK_W-1:0] jump_total;
  logic [TICK_W-1:0] now_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_q        <= 1'b0;
      jump_amount_q <= '0;
      jump_total    <= '0;
      now_kept      <= '0;
    end else begin
      jump_q        <= jump;
      jump_amount_q <= jump_amount;
      now_kept      <= now - jump_total;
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
    s2_lead <= s1_t_start - now - TICK_W'(pre_ticks);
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

  assign open_wait = now - s2_open;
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
  // Boundary on the sample grid
  // ===========================================================================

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

  ftr_grant_rate_boundary #(
      .CHANNELS(CHANNELS)
  ) u_boundary (
      .clk              (clk),
      .rst_n            (rst_n),
      .jump             (jump),
      .in_valid         (s3_valid),
      .in_jumped        (s3_jumped),
      .in_channel       (s3_channel),
      .in_plan          (s3_plan),
      .in_first         (s3_first),
      .in_bounded       (s3_bounded),
      .in_kept          (s3_kept),
      .in_early         (s3_early),
      .in_late          (s3_late),
      .in_k             (s3_k),
      .in_k_max         (s3_k_max),
      .in_coef_set      (s3_coef_set),
      .in_base          (s3_base),
      .in_start         (s3_start),
      .in_gap           (s3_gap),
      .in_notice        (s3_notice),
      .in_end           (s3_end),
      .in_open          (s3_open),
      .in_opened        (s3_opened),
      .in_previous_open (s3_previous_open),
      .in_jump_total    (s3_jump_total),
      .in_calibration   (s3_calibration),
      .out_valid        (s8_valid),
      .out_jumped       (s8_jumped),
      .out_channel      (s8_channel),
      .out_plan         (s8_plan),
      .out_first        (s8_first),
      .out_bounded      (s8_bounded),
      .out_kept         (s8_kept),
      .out_early        (s8_early),
      .out_late         (s8_late),
      .out_k            (s8_k),
      .out_coef_set     (s8_coef_set),
      .out_boundary     (s8_boundary),
      .out_floor        (s8_floor),
      .out_end_kept     (s8_end_kept),
      .out_end_tick     (s8_end_tick),
      .out_open         (s8_open),
      .out_opened       (s8_opened),
      .out_previous_open(s8_previous_open)
  );

  // ===========================================================================
  // Stage 9: planning limit and channel state
  // ===========================================================================

  logic [TICK_W-1:0] boundary_lead;
  logic              short_lead;
  logic              request;
  logic              keep;

  // A boundary that the timebase could not install before it is reached makes the grant late.
  // So does a jump while the boundary is planned, because its floor would not follow the jump.
  assign boundary_lead = s8_boundary - now;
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

  assign sweep_age = (last_fixed[sweep] ? now_kept : now) - last_end[sweep];
  assign sweep_open = now - last_open[sweep];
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
