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
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic    [      CH_W-1:0]          in_channel,
    input  queued_t                           in_grant,
    input  logic    [  CHANNELS-1:0][K_W-1:0] k_now,
    input  logic    [  CHANNELS-1:0][   15:0] calibration,
    input  logic    [    TICK_W-1:0]          now,
    input  logic    [          15:0]          horizon,
    output logic                              advance_valid,
    output logic    [      CH_W-1:0]          advance_channel,
    output logic                              advance_early,
    output logic                              advance_late,
    output logic                              req_valid,
    output logic    [ CHANNEL_W-1:0]          req_channel,
    output logic    [    TICK_W-1:0]          req_boundary,
    output logic    [       K_W-1:0]          req_k,
    output logic    [COEF_SET_W-1:0]          req_coef_set
);

  localparam int TICKS_W = SAMPLE_TOTAL_W + K_MAX + 1;

  // k_now of a channel that has had no rate since reset
  localparam logic [K_W-1:0] K_UNSET = '0;

  logic unused_grant_bits;

  assign unused_grant_bits = ^{in_grant.tag, in_grant.profile};

  // ===========================================================================
  // Stage 1: window extent in samples
  // ===========================================================================

  logic                       s1_valid;
  logic [           CH_W-1:0] s1_channel;
  logic                       s1_skip;
  logic [         TICK_W-1:0] s1_t_start;
  logic [            K_W-1:0] s1_k;
  logic [     COEF_SET_W-1:0] s1_coef_set;
  logic [WINDOW_SAMPLE_W-1:0] s1_pre_samples;
  logic [ SAMPLE_TOTAL_W-1:0] s1_late_samples;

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
    s1_channel      <= in_channel;
    s1_skip         <= in_grant.invalid;
    s1_t_start      <= in_grant.t_start;
    s1_k            <= in_grant.k;
    s1_coef_set     <= in_grant.coef_set;
    s1_pre_samples  <= pre_samples;
    s1_late_samples <= (SAMPLE_TOTAL_W'(in_grant.length) << 1) + SAMPLE_TOTAL_W'(post_samples);
  end

  // ===========================================================================
  // Stage 2: earliest window start and latest burst end in ticks
  // ===========================================================================

  logic                  s2_valid;
  logic [      CH_W-1:0] s2_channel;
  logic                  s2_skip;
  logic [       K_W-1:0] s2_k;
  logic [COEF_SET_W-1:0] s2_coef_set;
  logic [    TICK_W-1:0] s2_t_start;
  logic [    TICK_W-1:0] s2_start;
  logic [    TICK_W-1:0] s2_end;
  logic [    TICK_W-1:0] s2_lead;
  logic [    TICK_W-1:0] s2_reach;
  logic [    TICK_W-1:0] s2_behind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // The timestamp is taken a cycle late, far inside the 64 ticks either way that the horizon and
  // late limits allow, to keep the port off the lead subtract.
  logic [TICK_W-1:0] now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now;
    end
  end

  // samples of 2^(k-1) ticks
  logic [TICKS_W-1:0] pre_ticks;
  logic [TICKS_W-1:0] late_ticks;

  assign pre_ticks  = (TICKS_W'(s1_pre_samples) << s1_k) >> 1;
  assign late_ticks = (TICKS_W'(s1_late_samples) << s1_k) >> 1;

  always_ff @(posedge clk) begin
    s2_channel  <= s1_channel;
    s2_skip     <= s1_skip;
    s2_k        <= s1_k;
    s2_coef_set <= s1_coef_set;
    s2_t_start  <= s1_t_start;
    s2_start    <= s1_t_start - TICK_W'(pre_ticks);
    s2_end      <= s1_t_start + TICK_W'(late_ticks);
    s2_lead     <= s1_t_start - now_q - TICK_W'(pre_ticks);
    s2_reach    <= TICK_W'(horizon) << (s1_k - K_W'(1));
    s2_behind   <= TICK_W'(0) - (TICK_W'(LAST_SAMPLE_OFFSET) << (s1_k - K_W'(1)));
  end

  // ===========================================================================
  // Stage 3: compare with the previous grant of the channel
  // ===========================================================================

  logic [CHANNELS-1:0][    TICK_W-1:0] last_end;
  logic [CHANNELS-1:0][       K_W-1:0] last_k;
  logic [CHANNELS-1:0][COEF_SET_W-1:0] last_coef_set;
  logic [CHANNELS-1:0]                 last_valid;
  logic [CHANNELS-1:0]                 held;

  logic [  TICK_W-1:0]                 previous_end;
  logic [     K_W-1:0]                 previous_k;
  logic                                change;
  logic                                early;
  logic                                late;
  logic                                plan;
  logic                                unset;
  logic                                first;

  // A grant beyond the horizon or already late will be reported at once, so it plans no
  // boundary and is not kept as the previous grant of its channel. The late limit lets the window
  // start run 62 samples behind the timestamp, as far as the correlator can still search it.
  assign late  = $signed(s2_lead) < $signed(s2_behind);
  assign early = $signed(s2_lead) > $signed(s2_reach);
  assign plan  = !s2_skip && !early && !late;

  // A marked first grant still gives a channel without a rate its rate. The timebase installs
  // that rate at once, so no boundary is involved.
  assign unset = !last_valid[s2_channel] && (k_now[s2_channel] == K_UNSET);
  assign first = !s2_skip && unset;

  always_comb begin
    if (last_valid[s2_channel]) begin
      previous_end = last_end[s2_channel];
      previous_k   = last_k[s2_channel];
      change       = (last_k[s2_channel] != s2_k) || (last_coef_set[s2_channel] != s2_coef_set);
    end else begin
      previous_end = s2_start;
      previous_k = s2_k;
      change       = (k_now[s2_channel] != s2_k)
          || (held[s2_channel] && (last_coef_set[s2_channel] != s2_coef_set));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else if (s2_valid && plan) begin
      last_valid[s2_channel] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && plan) begin
      last_end[s2_channel] <= s2_end;
    end
  end

  // A marked first grant leaves its profile as the one in effect, which the next grant is
  // compared with.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (s2_valid && first) begin
      held[s2_channel] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && (plan || first)) begin
      last_k[s2_channel]        <= s2_k;
      last_coef_set[s2_channel] <= s2_coef_set;
    end
  end

  logic                  s3_valid;
  logic [      CH_W-1:0] s3_channel;
  logic                  s3_request;
  logic                  s3_early;
  logic                  s3_late;
  logic [       K_W-1:0] s3_k;
  logic [       K_W-1:0] s3_k_max;
  logic [COEF_SET_W-1:0] s3_coef_set;
  logic [    TICK_W-1:0] s3_base;
  logic [    TICK_W-1:0] s3_t_start;
  logic [    TICK_W-1:0] s3_start;
  logic [    TICK_W-1:0] s3_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_channel  <= s2_channel;
    s3_request  <= (plan && change) || first;
    s3_early    <= early;
    s3_late     <= late;
    s3_k        <= s2_k;
    s3_k_max    <= (previous_k > s2_k) ? previous_k : s2_k;
    s3_coef_set <= s2_coef_set;
    s3_base     <= previous_end;
    s3_t_start  <= s2_t_start;
    s3_start    <= s2_start;
    s3_gap      <= s2_start - previous_end;
  end

  // ===========================================================================
  // Stages 4 to 7: midpoint rounded up to a sample instant of both rates
  // ===========================================================================

  // Both ends are expected positions, which carry the channel's calibration, so the midpoint is
  // e + gap / 2 + CALIBRATION / 256. The half tick of an odd gap and the calibration are summed
  // as a fraction in 1/256 tick, whose whole part is added to the midpoint and whose remainder
  // rounds it up.
  // A previous grant whose latest end lies after this grant's expected start (an unanchored grant
  // placed later than the grants offered behind it) would put the midpoint inside this burst, so
  // the boundary is taken from this window's start instead, as for a channel's first grant.
  localparam int FRACTION_W = 18;

  logic                         s4_valid;
  logic        [      CH_W-1:0] s4_channel;
  logic                         s4_request;
  logic                         s4_early;
  logic                         s4_late;
  logic        [       K_W-1:0] s4_k;
  logic        [COEF_SET_W-1:0] s4_coef_set;
  logic        [    TICK_W-1:0] s4_base;
  logic        [    TICK_W-1:0] s4_half;
  logic        [    TICK_W-1:0] s4_mask;
  logic signed [FRACTION_W-1:0] s4_fraction;
  logic                         s3_overlap;

  assign s3_overlap = $signed(s3_t_start - s3_base) < 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_channel <= s3_channel;
    s4_request <= s3_request;
    s4_early <= s3_early;
    s4_late <= s3_late;
    s4_k <= s3_k;
    s4_coef_set <= s3_coef_set;
    s4_base <= s3_overlap ? s3_start : s3_base;
    s4_half <= s3_overlap ? '0 : {s3_gap[TICK_W-1], s3_gap[TICK_W-1:1]};
    s4_mask <= (TICK_W'(1) << (s3_k_max - K_W'(1))) - TICK_W'(1);
    s4_fraction <= FRACTION_W'($signed(
        calibration[s3_channel]
    )) + ((s3_gap[0] && !s3_overlap) ? FRACTION_W'(128) : FRACTION_W'(0));
  end

  logic                         s5_valid;
  logic        [      CH_W-1:0] s5_channel;
  logic                         s5_request;
  logic                         s5_early;
  logic                         s5_late;
  logic        [       K_W-1:0] s5_k;
  logic        [COEF_SET_W-1:0] s5_coef_set;
  logic        [    TICK_W-1:0] s5_middle;
  logic        [    TICK_W-1:0] s5_mask;
  logic signed [FRACTION_W-9:0] s5_whole;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_channel  <= s4_channel;
    s5_request  <= s4_request;
    s5_early    <= s4_early;
    s5_late     <= s4_late;
    s5_k        <= s4_k;
    s5_coef_set <= s4_coef_set;
    s5_middle   <= s4_base + s4_half;
    s5_mask     <= s4_mask;
    // whole ticks of the fraction, plus one for any remainder
    s5_whole    <= (FRACTION_W - 8)'(s4_fraction >>> 8) + (FRACTION_W - 8)'(|s4_fraction[7:0]);
  end

  logic                  s6_valid;
  logic [      CH_W-1:0] s6_channel;
  logic                  s6_request;
  logic                  s6_early;
  logic                  s6_late;
  logic [       K_W-1:0] s6_k;
  logic [COEF_SET_W-1:0] s6_coef_set;
  logic [    TICK_W-1:0] s6_middle;
  logic [    TICK_W-1:0] s6_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    s6_channel  <= s5_channel;
    s6_request  <= s5_request;
    s6_early    <= s5_early;
    s6_late     <= s5_late;
    s6_k        <= s5_k;
    s6_coef_set <= s5_coef_set;
    s6_middle   <= s5_middle + TICK_W'(s5_whole);
    s6_mask     <= s5_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_valid <= 1'b0;
      req_valid     <= 1'b0;
    end else begin
      advance_valid <= s6_valid;
      req_valid     <= s6_valid && s6_request;
    end
  end

  always_ff @(posedge clk) begin
    advance_channel <= s6_channel;
    advance_early   <= s6_early;
    advance_late    <= s6_late;
    req_channel     <= CHANNEL_W'(s6_channel);
    req_k           <= s6_k;
    req_coef_set    <= s6_coef_set;
    req_boundary    <= (s6_middle + s6_mask) & ~s6_mask;
  end

endmodule
