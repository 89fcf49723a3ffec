// =============================================================================
// ftr_carrier.sv
// Carrier estimation, derotation and tracking
// =============================================================================

module ftr_carrier
  import ftr_pkg::*;
#(
    parameter int LANE     = 0,
    parameter int CHANNELS = 32
) (
    input logic                 clk,
    input logic                 rst_n,
          ftr_cfg_if.unit       cfg,
          ftr_farrow_if.carrier farrow,
          ftr_derot_if.carrier  derot
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANE_CHANNELS = CHANNELS / LANES;
  localparam int LC_W = $clog2(LANE_CHANNELS);
  localparam int TURN_W = 32;
  localparam int SCALE_W = 16;
  localparam int SHIFT_W = 5;
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int ERROR_W = SAMPLE_W + 1;
  localparam int ROTATE_ANGLE_W = 20;
  localparam int ROTATE_ITERATIONS = 14;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));
  localparam int CFO_SHIFT = TURN_W - 20;
  localparam int CFO_MAX = 2 ** (CFO_W - 1) - 1;
  localparam int CFO_MIN = -(2 ** (CFO_W - 1));

  // Phase error of a QPSK decision is about 11585 per radian. Shifted up by 15
  // it is about half a unit of 2^-32 turn per radian before the loop gain.
  localparam int PHASE_ERROR_SHIFT = 15;

  // Start pass sums, two halves of at most 16 symbols
  localparam int START_TERM_W = SAMPLE_W + 1;
  localparam int START_SUM_W = START_TERM_W + 5;
  localparam int HALF_W = 5;
  localparam int HALF_MAX = 16;
  localparam int PASS_INDEX_W = 6;
  localparam int RANGE_SUM_W = 26;
  localparam int WALK_W = 7;

  // Held symbols take their phasor from a short rotation of their own, which
  // matches the Farrow in latency.
  localparam int HELD_ITERATIONS = 14;

  // Held preamble tracking sums the errors of blocks of five held symbols and
  // applies block k after the pick of the last symbol of block k + 1. Five
  // picks at least three cycles apart outlast the 13 cycles from a pick to its
  // error, so the delay does not depend on the lane's load.
  localparam int BLOCK = 5;
  localparam int BLOCK_SLOT_W = 3;
  localparam int BLOCK_SUM_W = ERROR_W + 3;

  // derotated interpolants
  localparam int POINT_ON = 0;
  localparam int POINT_MID = 1;
  localparam int POINT_DERIVATIVE = 2;
  localparam int POINT_SOFT = 3;
  localparam int POINTS = 4;

  // ===========================================================================
  // Context
  // ===========================================================================

  logic        [LANE_CHANNELS-1:0][      TURN_W-1:0]                  theta;
  logic        [LANE_CHANNELS-1:0][      TURN_W-1:0]                  freq;
  logic        [LANE_CHANNELS-1:0][     SCALE_W-1:0]                  scale;
  logic        [LANE_CHANNELS-1:0][     SHIFT_W-1:0]                  shift;
  iq_t         [LANE_CHANNELS-1:0]                                    phasor;
  logic        [LANE_CHANNELS-1:0]                                    track;
  logic        [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  kc_phase;
  logic        [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  kc_freq;
  logic        [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  held_kc_phase;
  logic        [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  held_kc_freq;
  logic        [LANE_CHANNELS-1:0][PASS_INDEX_W-1:0]                  held_index;
  logic        [LANE_CHANNELS-1:0][BLOCK_SLOT_W-1:0]                  derot_slot;
  logic        [LANE_CHANNELS-1:0]                                    derot_parity;
  logic        [LANE_CHANNELS-1:0][BLOCK_SLOT_W-1:0]                  pick_slot;
  logic        [LANE_CHANNELS-1:0]                                    pick_parity;
  logic signed [LANE_CHANNELS-1:0][             1:0][BLOCK_SUM_W-1:0] block_sum;
  logic        [LANE_CHANNELS-1:0][      TURN_W-1:0]                  issue_phase;
  logic        [LANE_CHANNELS-1:0][      HALF_W-1:0]                  half;
  logic        [LANE_CHANNELS-1:0]                                    preset;
  logic        [LANE_CHANNELS-1:0][   PRE_LEN_W-1:0]                  pre_length;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  slope_first_i;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  slope_first_q;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  slope_second_i;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  slope_second_q;
  logic        [LANE_CHANNELS-1:0]                                    first_present;
  logic        [LANE_CHANNELS-1:0]                                    second_present;
  logic        [LANE_CHANNELS-1:0][PASS_INDEX_W-1:0]                  pass_index;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  first_i;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  first_q;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  second_i;
  logic signed [LANE_CHANNELS-1:0][ START_SUM_W-1:0]                  second_q;

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic                                                               start_take;
  logic        [         LC_W-1:0]                                    start_lc;
  logic                                                               estimate_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic        [    CHANNEL_W-1:0]                                    estimate_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       TURN_W-1:0]                                    estimate_phase;
  logic        [       TURN_W-1:0]                                    estimate_freq;
  logic        [      SCALE_W-1:0]                                    estimate_scale;
  logic        [      SHIFT_W-1:0]                                    estimate_shift;
  iq_t                                                                estimate_phasor;
  logic                                                               second_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic        [    CHANNEL_W-1:0]                                    second_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       TURN_W-1:0]                                    second_phase;
  logic        [       TURN_W-1:0]                                    second_freq;
  logic                                                               second_complete;
  logic        [         LC_W-1:0]                                    estimate_lc;

  assign farrow.start_ready = 1'b1;
  assign start_take = farrow.start_valid && !farrow.start_job.skip;
  assign start_lc = farrow.start_job.channel[LC_W:1];
  assign estimate_lc = estimate_channel[LC_W:1];

  // h = min(L' / 2, 16) with L' = min(L, N), and 1 for a one-symbol preamble.
  // A job without preamble symbols takes the detection record's half sums as
  // its start sums, as halves of 16 symbols, and its one start symbol adds
  // nothing.
  logic [    LENGTH_W-1:0] start_pre_symbols;
  logic [      HALF_W-1:0] start_half;
  logic                    start_preset;
  logic [GAIN_SHIFT_W-1:0] start_held_phase;
  logic [GAIN_SHIFT_W-1:0] start_held_freq;

  always_comb begin
    start_pre_symbols = LENGTH_W'(farrow.start_job.profile.pre_length);
    if (farrow.start_job.length < start_pre_symbols) begin
      start_pre_symbols = farrow.start_job.length;
    end
    start_preset = (start_pre_symbols == '0);
    if ((start_pre_symbols > LENGTH_W'(2 * HALF_MAX - 1)) || start_preset) begin
      start_half = HALF_W'(HALF_MAX);
    end else if (start_pre_symbols < LENGTH_W'(2)) begin
      start_half = HALF_W'(1);
    end else begin
      start_half = start_pre_symbols[HALF_W:1];
    end
  end

  // Held preamble gains. The block loop is stable at twice the nominal
  // detector gain only for KC_PHASE 3 or 4 with KC_FREQ from 2 KC_PHASE + 1 to
  // 2 KC_PHASE + 3, so the profile's gains are clamped to that range. GAIN_OFF
  // on the phase term switches the held tracking off.
  localparam logic [GAIN_SHIFT_W-1:0] HELD_PHASE_MIN = GAIN_SHIFT_W'(3);
  localparam logic [GAIN_SHIFT_W-1:0] HELD_PHASE_MAX = GAIN_SHIFT_W'(4);

  always_comb begin
    logic [GAIN_SHIFT_W-1:0] phase_gain;
    logic [GAIN_SHIFT_W-1:0] freq_gain;
    logic [GAIN_SHIFT_W-1:0] freq_min;
    phase_gain = farrow.start_job.profile.kc_phase;
    freq_gain  = farrow.start_job.profile.kc_freq;
    if (phase_gain < HELD_PHASE_MIN) begin
      phase_gain = HELD_PHASE_MIN;
    end else if (phase_gain > HELD_PHASE_MAX) begin
      phase_gain = HELD_PHASE_MAX;
    end
    freq_min = GAIN_SHIFT_W'({phase_gain, 1'b1});
    if (freq_gain < freq_min) begin
      freq_gain = freq_min;
    end else if (freq_gain > freq_min + GAIN_SHIFT_W'(2)) begin
      freq_gain = freq_min + GAIN_SHIFT_W'(2);
    end
    if (farrow.start_job.profile.kc_phase == GAIN_OFF) begin
      start_held_phase = GAIN_OFF;
      start_held_freq  = GAIN_OFF;
    end else begin
      start_held_phase = phase_gain;
      start_held_freq  = freq_gain;
    end
  end

  logic                          launch_valid;
  logic        [  CHANNEL_W-1:0] launch_channel;
  logic        [     HALF_W-1:0] launch_half;
  logic                          launch_second;
  logic signed [     WALK_W-1:0] launch_walk;
  logic                          launch_first_present;
  logic                          launch_second_present;
  logic signed [START_SUM_W-1:0] launch_first_i;
  logic signed [START_SUM_W-1:0] launch_first_q;
  logic signed [START_SUM_W-1:0] launch_second_i;
  logic signed [START_SUM_W-1:0] launch_second_q;
  logic signed [START_SUM_W-1:0] launch_slope_first_i;
  logic signed [START_SUM_W-1:0] launch_slope_first_q;
  logic signed [START_SUM_W-1:0] launch_slope_second_i;
  logic signed [START_SUM_W-1:0] launch_slope_second_q;
  logic                          range_valid;
  logic        [  CHANNEL_W-1:0] range_channel;
  logic signed [RANGE_SUM_W-1:0] range_sum;

  ftr_carrier_start #(
      .SUM_W      (START_SUM_W),
      .HALF_W     (HALF_W),
      .WALK_W     (WALK_W),
      .RANGE_SUM_W(RANGE_SUM_W)
  ) u_start (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (launch_valid),
      .in_channel         (launch_channel),
      .in_half            (launch_half),
      .in_second          (launch_second),
      .in_walk            (launch_walk),
      .in_first_present   (launch_first_present),
      .in_second_present  (launch_second_present),
      .in_first_i         (launch_first_i),
      .in_first_q         (launch_first_q),
      .in_second_i        (launch_second_i),
      .in_second_q        (launch_second_q),
      .in_slope_first_i   (launch_slope_first_i),
      .in_slope_first_q   (launch_slope_first_q),
      .in_slope_second_i  (launch_slope_second_i),
      .in_slope_second_q  (launch_slope_second_q),
      .out_valid          (estimate_valid),
      .out_channel        (estimate_channel),
      .out_phase          (estimate_phase),
      .out_freq           (estimate_freq),
      .out_scale          (estimate_scale),
      .out_shift          (estimate_shift),
      .out_phasor         (estimate_phasor),
      .out_second_valid   (second_valid),
      .out_second_channel (second_channel),
      .out_second_phase   (second_phase),
      .out_second_freq    (second_freq),
      .out_second_complete(second_complete),
      .out_range_valid    (range_valid),
      .out_range_channel  (range_channel),
      .out_range_sum      (range_sum)
  );

  // The detector learns of the job at once, long before its first symbol.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      derot.start_valid   <= 1'b0;
      derot.started_valid <= 1'b0;
    end else begin
      derot.start_valid   <= farrow.start_valid;
      derot.started_valid <= range_valid;
    end
  end

  always_ff @(posedge clk) begin
    derot.start_job       <= farrow.start_job;
    derot.started_channel <= range_channel;
    derot.started_range   <= range_sum;
  end

  // ===========================================================================
  // Derotation (stages C1 to C4)
  // ===========================================================================

  // Written out because a bare '0 in a conditional would make the shift logical.
  function automatic logic signed [TURN_W-1:0] gain_shift(input logic signed [TURN_W-1:0] value,
                                                          input logic [GAIN_SHIFT_W-1:0] gain);
    if (gain == GAIN_OFF) begin
      return '0;
    end
    return value >>> gain;
  endfunction

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic                 first;
    logic                 last;
    logic                 preamble;
    logic                 pre_last;
    logic                 zero;
    qpsk_t                pre_symbol;
    logic [FLAGS_W-1:0]   flags;
    logic                 held;
    logic                 free;
    logic                 start_pass;
    logic                 start_last;
    logic                 second;
    logic                 second_last;
    iq_t                  raw;
  } token_t;

  typedef struct packed {
    logic [TURN_W-1:0]       theta;
    logic [TURN_W-1:0]       freq;
    logic [SCALE_W-1:0]      scale;
    logic [GAIN_SHIFT_W-1:0] kc_phase;
    logic [GAIN_SHIFT_W-1:0] kc_freq;
  } loop_state_t;

  logic        [     4:1]              stage_valid;
  token_t      [     4:1]              stage_token;
  loop_state_t [     4:1]              stage_state;
  logic        [     3:1][SHIFT_W-1:0] stage_shift;
  logic        [     4:1]              stage_track;
  logic        [LC_W-1:0]              farrow_lc;

  assign farrow_lc = farrow.channel[LC_W:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[3:1], farrow.valid};
    end
  end

  // Held phasor: -theta_n of the channel's issue phase, turned while the Farrow
  // runs, with theta_n carried along for the phase update
  logic        [   LC_W-1:0] held_lc;
  // Read only by the bound checker, which holds it in step with the Farrow.
  // verilator lint_off UNUSEDSIGNAL
  logic                      held_out_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ TURN_W-1:0] held_theta;
  // Growth bits stay clear because the scale stays below 11,586.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SCALE_W+1:0] held_i;
  logic signed [SCALE_W+1:0] held_q;
  // verilator lint_on UNUSEDSIGNAL

  assign held_lc = farrow.held_channel[LC_W:1];

  // A rotation has no angle to read back.
  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SCALE_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(HELD_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    (TURN_W)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (farrow.held_valid),
      .in_x     (scale[held_lc]),
      .in_y     ('0),
      .in_angle (-issue_phase[held_lc][TURN_W-1-:ROTATE_ANGLE_W]),
      .in_user  (issue_phase[held_lc]),
      .out_valid(held_out_valid),
      .out_x    (held_i),
      .out_y    (held_q),
      .out_angle(),
      .out_user (held_theta)
  );
  // verilator lint_on PINCONNECTEMPTY

  // C1: context read
  iq_t c1_on;
  iq_t c1_mid;
  iq_t c1_der;
  iq_t c1_soft;
  iq_t c1_phasor;

  always_ff @(posedge clk) begin
    stage_token[1].channel <= farrow.channel;
    stage_token[1].first <= farrow.first;
    stage_token[1].last <= farrow.last;
    stage_token[1].preamble <= farrow.preamble;
    stage_token[1].pre_last <= farrow.pre_last;
    stage_token[1].zero <= farrow.zero;
    stage_token[1].pre_symbol <= farrow.pre_symbol;
    stage_token[1].flags <= farrow.flags;
    stage_token[1].held <= farrow.held;
    stage_token[1].free <= farrow.free;
    stage_token[1].start_pass <= farrow.start_pass;
    stage_token[1].start_last <= farrow.start_last;
    stage_token[1].second <= farrow.second;
    stage_token[1].second_last <= farrow.second_last;
    stage_token[1].raw <= farrow.on_time;
    stage_state[1].theta <= farrow.held ? held_theta : theta[farrow_lc];
    stage_state[1].freq <= freq[farrow_lc];
    stage_state[1].scale <= scale[farrow_lc];
    stage_track[1] <= track[farrow_lc];
    stage_state[1].kc_phase <= kc_phase[farrow_lc];
    stage_state[1].kc_freq <= kc_freq[farrow_lc];
    stage_shift[1] <= shift[farrow_lc];
    c1_on <= farrow.on_time;
    c1_mid <= farrow.mid;
    c1_der <= farrow.derivative;
    c1_soft <= farrow.soft_symbol;
    c1_phasor <= farrow.held ? '{q: SAMPLE_W'(held_q), i: SAMPLE_W'(held_i)} : phasor[farrow_lc];
  end

  for (genvar stage = 2; stage <= 4; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      stage_token[stage] <= stage_token[stage-1];
      stage_state[stage] <= stage_state[stage-1];
      stage_track[stage] <= stage_track[stage-1];
      if (stage <= 3) begin
        stage_shift[stage] <= stage_shift[stage-1];
      end
    end
  end

  // C2 to C4 per interpolant: multiply, add, scale
  iq_t interpolant[POINTS];
  iq_t derot_value[POINTS];

  assign interpolant[POINT_ON] = c1_on;
  assign interpolant[POINT_MID] = c1_mid;
  assign interpolant[POINT_DERIVATIVE] = c1_der;
  assign interpolant[POINT_SOFT] = c1_soft;

  for (genvar point = 0; point < POINTS; point++) begin : g_point
    iq_t                         value;
    logic signed [PRODUCT_W-1:0] ii_q;
    logic signed [PRODUCT_W-1:0] qq_q;
    logic signed [PRODUCT_W-1:0] iq_q;
    logic signed [PRODUCT_W-1:0] qi_q;
    logic signed [    SUM_W-1:0] real_q;
    logic signed [    SUM_W-1:0] imag_q;
    logic signed [    SUM_W-1:0] real_shift;
    logic signed [    SUM_W-1:0] imag_shift;
    logic signed [ SAMPLE_W-1:0] real_out;
    logic signed [ SAMPLE_W-1:0] imag_out;

    assign value = interpolant[point];

    always_ff @(posedge clk) begin
      ii_q   <= value.i * c1_phasor.i;
      qq_q   <= value.q * c1_phasor.q;
      iq_q   <= value.i * c1_phasor.q;
      qi_q   <= value.q * c1_phasor.i;
      real_q <= SUM_W'(ii_q) - SUM_W'(qq_q);
      imag_q <= SUM_W'(iq_q) + SUM_W'(qi_q);
    end

    assign real_shift = real_q >>> stage_shift[3];
    assign imag_shift = imag_q >>> stage_shift[3];

    always_ff @(posedge clk) begin
      real_out <= (real_shift > SUM_W'(SAMPLE_MAX)) ? SAMPLE_W'(SAMPLE_MAX) :
          ((real_shift < SUM_W'(SAMPLE_MIN)) ? SAMPLE_W'(SAMPLE_MIN) : SAMPLE_W'(real_shift));
      imag_out <= (imag_shift > SUM_W'(SAMPLE_MAX)) ? SAMPLE_W'(SAMPLE_MAX) :
          ((imag_shift < SUM_W'(SAMPLE_MIN)) ? SAMPLE_W'(SAMPLE_MIN) : SAMPLE_W'(imag_shift));
    end

    assign derot_value[point] = '{q: imag_out, i: real_out};
  end

  logic signed [TURN_W-1:0] cfo_turn;

  assign cfo_turn = $signed(stage_state[4].freq) >>> CFO_SHIFT;

  assign derot.valid = stage_valid[4] && !stage_token[4].start_pass;
  assign derot.channel = stage_token[4].channel;
  assign derot.first = stage_token[4].first;
  assign derot.last = stage_token[4].last;
  assign derot.preamble = stage_token[4].preamble;
  assign derot.pre_last = stage_token[4].pre_last;
  assign derot.zero = stage_token[4].zero;
  assign derot.pre_symbol = stage_token[4].pre_symbol;
  assign derot.flags = stage_token[4].flags;
  assign derot.free = stage_token[4].free;
  assign derot.raw = stage_token[4].raw;
  assign derot.on_time = derot_value[POINT_ON];
  assign derot.mid = derot_value[POINT_MID];
  assign derot.derivative = derot_value[POINT_DERIVATIVE];
  assign derot.soft_symbol = derot_value[POINT_SOFT];
  assign derot.cfo        = (cfo_turn > TURN_W'(CFO_MAX)) ? CFO_W'(CFO_MAX) :
      ((cfo_turn < TURN_W'(CFO_MIN)) ? CFO_W'(CFO_MIN) : CFO_W'(cfo_turn));

  // ===========================================================================
  // Preamble sums (stages C2, C3)
  // ===========================================================================

  // The start pass fills S1, S2, B1 and B2 at t0. The last 2h held symbols
  // refill S1 and S2 at t0 + e0 for the second estimate, and the tracked symbol,
  // the last of them, launches it.
  // conj(c) s with c = +-1 +-j takes sign changes and one add per axis.
  logic                           term_valid;
  logic                           term_add;
  logic                           term_start;
  logic                           term_launch;
  logic                           term_second;
  logic                           term_zero;
  logic        [        LC_W-1:0] term_lc;
  logic signed [START_TERM_W-1:0] term_i;
  logic signed [START_TERM_W-1:0] term_q;
  logic signed [START_TERM_W-1:0] slope_term_i;
  logic signed [START_TERM_W-1:0] slope_term_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= stage_valid[1] && (stage_token[1].start_pass || stage_token[1].second
          || stage_token[1].second_last);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [START_TERM_W-1:0] soft_i;
    logic signed [START_TERM_W-1:0] soft_q;
    logic signed [START_TERM_W-1:0] slope_i;
    logic signed [START_TERM_W-1:0] slope_q;
    soft_i  = START_TERM_W'(c1_soft.i);
    soft_q  = START_TERM_W'(c1_soft.q);
    slope_i = START_TERM_W'(c1_der.i);
    slope_q = START_TERM_W'(c1_der.q);
    term_add <= stage_token[1].start_pass || stage_token[1].second;
    term_start <= stage_token[1].start_pass;
    term_launch <= stage_token[1].start_last || stage_token[1].second_last;
    term_second <= stage_token[1].second_last;
    term_zero <= stage_token[1].zero;
    term_lc <= stage_token[1].channel[LC_W:1];
    term_i      <= (stage_token[1].pre_symbol[0] ? -soft_i : soft_i)
        + (stage_token[1].pre_symbol[1] ? -soft_q : soft_q);
    term_q      <= (stage_token[1].pre_symbol[0] ? -soft_q : soft_q)
        - (stage_token[1].pre_symbol[1] ? -soft_i : soft_i);
    slope_term_i <= (stage_token[1].pre_symbol[0] ? -slope_i : slope_i)
        + (stage_token[1].pre_symbol[1] ? -slope_q : slope_q);
    slope_term_q <= (stage_token[1].pre_symbol[0] ? -slope_q : slope_q)
        - (stage_token[1].pre_symbol[1] ? -slope_i : slope_i);
  end

  // Read, add and write in one stage, so terms of one channel may come in
  // consecutive cycles. A one-symbol pass adds its symbol to both halves.
  logic                          in_first;
  logic                          in_second;
  logic                          pass_end;
  logic signed [START_SUM_W-1:0] first_i_next;
  logic signed [START_SUM_W-1:0] first_q_next;
  logic signed [START_SUM_W-1:0] second_i_next;
  logic signed [START_SUM_W-1:0] second_q_next;

  assign in_first = term_add && !preset[term_lc]
      && (pass_index[term_lc] < PASS_INDEX_W'(half[term_lc]));
  assign in_second = term_add && !preset[term_lc]
      && ((!in_first && (pass_index[term_lc] < PASS_INDEX_W'({half[term_lc], 1'b0})))
          || (term_start && term_launch && (pass_index[term_lc] == '0)));
  assign pass_end = term_valid && term_launch && term_start;
  assign first_i_next = first_i[term_lc] + (in_first ? START_SUM_W'(term_i) : '0);
  assign first_q_next = first_q[term_lc] + (in_first ? START_SUM_W'(term_q) : '0);
  assign second_i_next = second_i[term_lc] + (in_second ? START_SUM_W'(term_i) : '0);
  assign second_q_next = second_q[term_lc] + (in_second ? START_SUM_W'(term_q) : '0);

  // Derivative sums over the start symbols that enter the ranging sums (n < L - 1)
  logic                          in_ranging;
  logic signed [START_SUM_W-1:0] slope_first_i_next;
  logic signed [START_SUM_W-1:0] slope_first_q_next;
  logic signed [START_SUM_W-1:0] slope_second_i_next;
  logic signed [START_SUM_W-1:0] slope_second_q_next;

  assign in_ranging = term_start && !preset[term_lc]
      && ((PRE_LEN_W + 1)'(pass_index[term_lc]) + (PRE_LEN_W + 1)'(1) < (PRE_LEN_W + 1)'(pre_length[term_lc]));
  assign slope_first_i_next = slope_first_i[term_lc]
      + ((in_first && in_ranging) ? START_SUM_W'(slope_term_i) : '0);
  assign slope_first_q_next = slope_first_q[term_lc]
      + ((in_first && in_ranging) ? START_SUM_W'(slope_term_q) : '0);
  assign slope_second_i_next = slope_second_i[term_lc]
      + ((in_second && !in_first && in_ranging) ? START_SUM_W'(slope_term_i) : '0);
  assign slope_second_q_next = slope_second_q[term_lc]
      + ((in_second && !in_first && in_ranging) ? START_SUM_W'(slope_term_q) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= term_valid && term_launch;
    end
  end

  // The walk, in half symbols back from the centre of the first half, places
  // the loaded phase on the first symbol of the start pass (h - 1), or on the
  // first symbol after the last 2h held ones (-(3h + 1)).
  always_ff @(posedge clk) begin
    launch_channel <= CHANNEL_W'({term_lc, LANE[0]});
    launch_half <= half[term_lc];
    launch_second <= term_second;
    launch_walk     <= term_second ? -WALK_W'(3 * half[term_lc] + HALF_W'(1))
        : WALK_W'(half[term_lc] - HALF_W'(1));
    launch_first_present <= first_present[term_lc] || (in_first && !term_zero);
    launch_second_present <= second_present[term_lc] || (in_second && !term_zero);
    launch_first_i <= first_i_next;
    launch_first_q <= first_q_next;
    launch_second_i <= second_i_next;
    launch_second_q <= second_q_next;
    launch_slope_first_i <= slope_first_i_next;
    launch_slope_first_q <= slope_first_q_next;
    launch_slope_second_i <= slope_second_i_next;
    launch_slope_second_q <= slope_second_q_next;
  end

  // ===========================================================================
  // Second estimate phasor
  // ===========================================================================

  // The second estimate keeps the start pass's gain and shift, so its phasor
  // turns the channel's own scale by -thetaF. A second estimate with an absent
  // half is not loaded and the start pass's estimate carries on.
  typedef struct packed {
    logic [LC_W-1:0]   lc;
    logic              complete;
    logic [TURN_W-1:0] theta;
    logic [TURN_W-1:0] freq;
  } turn_t;

  logic        [   LC_W-1:0] second_lc;
  turn_t                     turn_in;
  turn_t                     turn_out;
  logic                      turn_valid;
  logic                      second_load;
  logic        [   LC_W-1:0] turn_lc;
  // Growth bits stay clear because the scale stays below 11,586.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SCALE_W+1:0] turn_i;
  logic signed [SCALE_W+1:0] turn_q;
  // verilator lint_on UNUSEDSIGNAL

  assign second_lc = second_channel[LC_W:1];

  always_comb begin
    turn_in.lc       = second_lc;
    turn_in.complete = second_complete;
    turn_in.theta    = second_phase;
    turn_in.freq     = second_freq;
  end

  // A rotation has no angle to read back.
  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SCALE_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(ROTATE_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    ($bits(turn_t))
  ) u_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (second_valid),
      .in_x     (scale[second_lc]),
      .in_y     ('0),
      .in_angle (-second_phase[TURN_W-1-:ROTATE_ANGLE_W]),
      .in_user  (turn_in),
      .out_valid(turn_valid),
      .out_x    (turn_i),
      .out_y    (turn_q),
      .out_angle(),
      .out_user (turn_out)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign turn_lc = turn_out.lc;
  assign second_load = turn_valid && turn_out.complete;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      farrow.resume_valid <= 1'b0;
    end else begin
      farrow.resume_valid <= turn_valid;
    end
  end

  always_ff @(posedge clk) begin
    farrow.resume_channel <= CHANNEL_W'({turn_lc, LANE[0]});
  end

  // ===========================================================================
  // Phase tracking (stages U1, U2 and the rotation)
  // ===========================================================================

  logic                      u1_valid;
  logic                      u1_held;
  logic        [   LC_W-1:0] u1_lc;
  logic        [ TURN_W-1:0] u1_issue;
  logic                      u1_parity;
  logic signed [ERROR_W-1:0] u1_error;
  loop_state_t               u1_state;
  iq_t                       decided;

  assign decided = derot_value[POINT_ON];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
    end else begin
      u1_valid <= stage_valid[4] && !stage_token[4].start_pass;
    end
  end

  // Im(y * conj(d)), with d the hard decision on each axis, or on a held
  // symbol its known preamble symbol. Held symbols below 2h give no error,
  // because the start pass already spans them.
  qpsk_t            reference;
  logic  [LC_W-1:0] derot_lc;
  logic             held_tracked;

  assign reference = stage_token[4].held ? stage_token[4].pre_symbol
      : {decided.q[SAMPLE_W-1], decided.i[SAMPLE_W-1]};
  assign derot_lc = stage_token[4].channel[LC_W:1];
  assign held_tracked = stage_token[4].held
      && (held_index[derot_lc] >= PASS_INDEX_W'({half[derot_lc], 1'b0}));

  always_ff @(posedge clk) begin
    u1_lc    <= derot_lc;
    u1_held  <= stage_token[4].held;
    u1_issue <= issue_phase[derot_lc];
    u1_parity <= derot_parity[derot_lc];
    u1_state <= stage_state[4];
    if ((held_tracked || (stage_track[4] && !stage_token[4].preamble && !stage_token[4].held))
        && !stage_token[4].zero) begin
      u1_error <= (reference[0] ? -ERROR_W'(decided.q) : ERROR_W'(decided.q))
          - (reference[1] ? -ERROR_W'(decided.i) : ERROR_W'(decided.i));
    end else begin
      u1_error <= '0;
    end
  end

  logic signed [TURN_W-1:0] phase_error;
  logic signed [TURN_W-1:0] phase_step;
  logic signed [TURN_W-1:0] freq_step;
  logic        [TURN_W-1:0] theta_next;
  logic        [TURN_W-1:0] freq_next;

  assign phase_error = TURN_W'(u1_error) <<< PHASE_ERROR_SHIFT;
  assign phase_step  = gain_shift(phase_error, u1_state.kc_phase);
  assign freq_step   = gain_shift(phase_error, u1_state.kc_freq);
  assign freq_next   = u1_state.freq + freq_step;
  // The tracked symbol leaves the issue phase to the loop symbols. Blocks not
  // yet applied are dropped.
  assign theta_next  = u1_held ? u1_issue : u1_state.theta + u1_state.freq + phase_step;

  // Held preamble block apply (A1 read and shift, A2 add)
  logic                     apply_valid;
  logic        [  LC_W-1:0] apply_lc;
  logic                     apply_parity;
  logic                     add_valid;
  logic        [  LC_W-1:0] add_lc;
  logic        [TURN_W-1:0] add_phase;
  logic        [TURN_W-1:0] add_freq;
  logic signed [TURN_W-1:0] apply_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      add_valid   <= 1'b0;
    end else begin
      apply_valid <= farrow.held_valid && (pick_slot[held_lc] == BLOCK_SLOT_W'(BLOCK - 1));
      add_valid   <= apply_valid;
    end
  end

  assign apply_error = TURN_W'(block_sum[apply_lc][apply_parity]) <<< PHASE_ERROR_SHIFT;

  always_ff @(posedge clk) begin
    apply_lc     <= held_lc;
    apply_parity <= !pick_parity[held_lc];
    add_lc       <= apply_lc;
    add_phase    <= gain_shift(apply_error, held_kc_phase[apply_lc]);
    add_freq     <= gain_shift(apply_error, held_kc_freq[apply_lc]);
  end

  logic                      u2_valid;
  logic [          LC_W-1:0] u2_lc;
  logic [       SCALE_W-1:0] u2_scale;
  logic [ROTATE_ANGLE_W-1:0] u2_theta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
    end else begin
      u2_valid <= u1_valid;
    end
  end

  always_ff @(posedge clk) begin
    u2_lc    <= u1_lc;
    u2_scale <= u1_state.scale;
    u2_theta <= theta_next[TURN_W-1-:ROTATE_ANGLE_W];
  end

  logic                             rotate_valid;
  logic        [          LC_W-1:0] rotate_lc;
  // Growth bits stay clear because the scale stays below 11,586.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [       SCALE_W+1:0] rotate_i;
  logic signed [       SCALE_W+1:0] rotate_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ROTATE_ANGLE_W-1:0] rotate_angle;

  assign rotate_angle = -u2_theta;

  // A rotation has no angle to read back.
  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SCALE_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(ROTATE_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    (LC_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (u2_valid),
      .in_x     (u2_scale),
      .in_y     ('0),
      .in_angle (rotate_angle),
      .in_user  (u2_lc),
      .out_valid(rotate_valid),
      .out_x    (rotate_i),
      .out_y    (rotate_q),
      .out_angle(),
      .out_user (rotate_lc)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Context update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (start_take) begin
      half[start_lc] <= start_half;
      preset[start_lc] <= start_preset;
      first_present[start_lc] <= start_preset;
      pre_length[start_lc] <= farrow.start_job.profile.pre_length;
      slope_first_i[start_lc] <= '0;
      slope_first_q[start_lc] <= '0;
      slope_second_i[start_lc] <= '0;
      slope_second_q[start_lc] <= '0;
      second_present[start_lc] <= start_preset;
      pass_index[start_lc] <= '0;
      first_i[start_lc] <= start_preset ? START_SUM_W'(farrow.start_job.det.corr_first.i) : '0;
      first_q[start_lc] <= start_preset ? START_SUM_W'(farrow.start_job.det.corr_first.q) : '0;
      second_i[start_lc] <= start_preset ? START_SUM_W'(farrow.start_job.det.corr_second.i) : '0;
      second_q[start_lc] <= start_preset ? START_SUM_W'(farrow.start_job.det.corr_second.q) : '0;
      track[start_lc] <= (farrow.start_job.profile.modulation == MOD_QPSK);
      kc_phase[start_lc] <= farrow.start_job.profile.kc_phase;
      kc_freq[start_lc] <= farrow.start_job.profile.kc_freq;
      held_kc_phase[start_lc] <= start_held_phase;
      held_kc_freq[start_lc] <= start_held_freq;
    end

    // The start pass hands its sums over with its last symbol and clears them
    // for the held preamble.
    if (pass_end) begin
      pass_index[term_lc]     <= '0;
      first_present[term_lc]  <= 1'b0;
      second_present[term_lc] <= 1'b0;
      first_i[term_lc]        <= '0;
      first_q[term_lc]        <= '0;
      second_i[term_lc]       <= '0;
      second_q[term_lc]       <= '0;
    end else if (term_valid && term_add) begin
      pass_index[term_lc] <= pass_index[term_lc] + PASS_INDEX_W'(1);
      first_present[term_lc] <= first_present[term_lc] || (in_first && !term_zero);
      second_present[term_lc] <= second_present[term_lc] || (in_second && !term_zero);
      first_i[term_lc]    <= first_i_next;
      first_q[term_lc]    <= first_q_next;
      second_i[term_lc]   <= second_i_next;
      second_q[term_lc]   <= second_q_next;
      slope_first_i[term_lc] <= slope_first_i_next;
      slope_first_q[term_lc] <= slope_first_q_next;
      slope_second_i[term_lc] <= slope_second_i_next;
      slope_second_q[term_lc] <= slope_second_q_next;
    end

    if (farrow.held_valid) begin
      issue_phase[held_lc] <= issue_phase[held_lc] + freq[held_lc];
    end

    if (farrow.held_valid) begin
      if (pick_slot[held_lc] == BLOCK_SLOT_W'(BLOCK - 1)) begin
        pick_slot[held_lc]   <= '0;
        pick_parity[held_lc] <= !pick_parity[held_lc];
      end else begin
        pick_slot[held_lc] <= pick_slot[held_lc] + BLOCK_SLOT_W'(1);
      end
    end

    if (stage_valid[4] && stage_token[4].held) begin
      if (held_index[derot_lc] != PASS_INDEX_W'(2 * HALF_MAX)) begin
        held_index[derot_lc] <= held_index[derot_lc] + PASS_INDEX_W'(1);
      end
      if (derot_slot[derot_lc] == BLOCK_SLOT_W'(BLOCK - 1)) begin
        derot_slot[derot_lc]   <= '0;
        derot_parity[derot_lc] <= !derot_parity[derot_lc];
      end else begin
        derot_slot[derot_lc] <= derot_slot[derot_lc] + BLOCK_SLOT_W'(1);
      end
    end

    if (u1_valid && u1_held) begin
      block_sum[u1_lc][u1_parity] <= block_sum[u1_lc][u1_parity] + BLOCK_SUM_W'(u1_error);
    end

    if (apply_valid) begin
      block_sum[apply_lc][apply_parity] <= '0;
    end

    if (add_valid) begin
      issue_phase[add_lc] <= issue_phase[add_lc] + add_phase;
      freq[add_lc]        <= freq[add_lc] + add_freq;
    end

    if (start_take) begin
      held_index[start_lc]   <= '0;
      derot_slot[start_lc]   <= '0;
      derot_parity[start_lc] <= 1'b0;
      pick_slot[start_lc]    <= '0;
      pick_parity[start_lc]  <= 1'b0;
      block_sum[start_lc]    <= '0;
    end

    if (estimate_valid) begin
      issue_phase[estimate_lc] <= estimate_phase;
      theta[estimate_lc] <= estimate_phase;
      freq[estimate_lc] <= estimate_freq;
      scale[estimate_lc] <= estimate_scale;
      shift[estimate_lc] <= estimate_shift;
      phasor[estimate_lc] <= estimate_phasor;
    end

    if (u1_valid) begin
      theta[u1_lc] <= theta_next;
      if (!u1_held) begin
        freq[u1_lc] <= freq_next;
      end
    end

    if (rotate_valid) begin
      phasor[rotate_lc] <= '{q: SAMPLE_W'(rotate_q), i: SAMPLE_W'(rotate_i)};
    end

    if (second_load) begin
      issue_phase[turn_lc] <= turn_out.theta;
      theta[turn_lc]       <= turn_out.theta;
      freq[turn_lc]        <= turn_out.freq;
      phasor[turn_lc]      <= '{q: SAMPLE_W'(turn_q), i: SAMPLE_W'(turn_i)};
    end
  end

endmodule
