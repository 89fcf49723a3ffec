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
  localparam int ROTATE_ANGLE_W = 20;
  localparam int ROTATE_ITERATIONS = 14;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));
  localparam int CFO_SHIFT = TURN_W - 20;
  localparam int CFO_MAX = 2 ** (CFO_W - 1) - 1;
  localparam int CFO_MIN = -(2 ** (CFO_W - 1));

  // Start pass sums, two halves of at most 16 symbols
  localparam int START_TERM_W = SAMPLE_W + 1;
  localparam int START_SUM_W = START_TERM_W + 5;
  localparam int HALF_W = 5;
  localparam int HALF_MAX = 16;
  localparam int RANGE_SUM_W = 26;
  localparam int WALK_W = 7;

  // Held symbols take their phasor from a short rotation of their own, which
  // matches the Farrow in latency.
  localparam int HELD_ITERATIONS = 14;

  // derotated interpolants
  localparam int POINT_ON = 0;
  localparam int POINT_MID = 1;
  localparam int POINT_DERIVATIVE = 2;
  localparam int POINT_SOFT = 3;
  localparam int POINTS = 4;

  // ===========================================================================
  // Context
  // ===========================================================================

  logic [LANE_CHANNELS-1:0][      TURN_W-1:0] theta;
  logic [LANE_CHANNELS-1:0][      TURN_W-1:0] freq;
  logic [LANE_CHANNELS-1:0][     SCALE_W-1:0] scale;
  logic [LANE_CHANNELS-1:0][     SHIFT_W-1:0] shift;
  iq_t  [LANE_CHANNELS-1:0]                   phasor;
  logic [LANE_CHANNELS-1:0]                   track;
  logic [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0] kc_phase;
  logic [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0] kc_freq;
  logic [LANE_CHANNELS-1:0][      TURN_W-1:0] issue_phase;

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic                                       start_take;
  logic [         LC_W-1:0]                   start_lc;
  logic                                       estimate_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic [    CHANNEL_W-1:0]                   estimate_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic [       TURN_W-1:0]                   estimate_phase;
  logic [       TURN_W-1:0]                   estimate_freq;
  logic [      SCALE_W-1:0]                   estimate_scale;
  logic [      SHIFT_W-1:0]                   estimate_shift;
  iq_t                                        estimate_phasor;
  logic                                       second_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic [    CHANNEL_W-1:0]                   second_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic [       TURN_W-1:0]                   second_phase;
  logic [       TURN_W-1:0]                   second_freq;
  logic                                       second_complete;
  logic [         LC_W-1:0]                   estimate_lc;

  assign farrow.start_ready = 1'b1;
  assign start_take = farrow.start_valid && !farrow.start_job.skip;
  assign start_lc = farrow.start_job.channel[LC_W:1];
  assign estimate_lc = estimate_channel[LC_W:1];

  // h = min(L' / 2, 16) with L' = min(L, N), and 1 for a one-symbol preamble.
  // A job without preamble symbols takes the detection record's half sums as
  // its start sums, as halves of 16 symbols, and its one start symbol adds
  // nothing.
  logic [LENGTH_W-1:0] start_pre_symbols;
  logic [  HALF_W-1:0] start_half;
  logic                start_preset;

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

  logic [LANE_CHANNELS-1:0][HALF_W-1:0] half;

  ftr_carrier_sums #(
      .LANE         (LANE),
      .LANE_CHANNELS(LANE_CHANNELS),
      .SUM_W        (START_SUM_W),
      .HALF_W       (HALF_W),
      .WALK_W       (WALK_W)
  ) u_sums (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_take           (start_take),
      .start_lc             (start_lc),
      .start_half           (start_half),
      .start_preset         (start_preset),
      .start_pre_length     (farrow.start_job.profile.pre_length),
      .start_first_i        (start_preset ? START_SUM_W'(farrow.start_job.det.corr_first.i) : '0),
      .start_first_q        (start_preset ? START_SUM_W'(farrow.start_job.det.corr_first.q) : '0),
      .start_second_i       (start_preset ? START_SUM_W'(farrow.start_job.det.corr_second.i) : '0),
      .start_second_q       (start_preset ? START_SUM_W'(farrow.start_job.det.corr_second.q) : '0),
      .symbol_valid         (stage_valid[1]),
      .symbol_lc            (stage_token[1].channel[LC_W:1]),
      .symbol_start_pass    (stage_token[1].start_pass),
      .symbol_start_last    (stage_token[1].start_last),
      .symbol_second        (stage_token[1].second),
      .symbol_second_last   (stage_token[1].second_last),
      .symbol_zero          (stage_token[1].zero),
      .symbol_pre_symbol    (stage_token[1].pre_symbol),
      .symbol_soft          (c1_soft),
      .symbol_derivative    (c1_der),
      .half                 (half),
      .launch_valid         (launch_valid),
      .launch_channel       (launch_channel),
      .launch_half          (launch_half),
      .launch_second        (launch_second),
      .launch_walk          (launch_walk),
      .launch_first_present (launch_first_present),
      .launch_second_present(launch_second_present),
      .launch_first_i       (launch_first_i),
      .launch_first_q       (launch_first_q),
      .launch_second_i      (launch_second_i),
      .launch_second_q      (launch_second_q),
      .launch_slope_first_i (launch_slope_first_i),
      .launch_slope_first_q (launch_slope_first_q),
      .launch_slope_second_i(launch_slope_second_i),
      .launch_slope_second_q(launch_slope_second_q)
  );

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
  // Phase tracking (stages U1, U2, A1, A2 and the rotation)
  // ===========================================================================

  logic              update_valid;
  logic [  LC_W-1:0] update_lc;
  logic              update_held;
  logic [TURN_W-1:0] update_theta;
  logic [TURN_W-1:0] update_freq;
  logic              add_valid;
  logic [  LC_W-1:0] add_lc;
  logic [TURN_W-1:0] add_phase;
  logic [TURN_W-1:0] add_freq;
  logic              rotate_valid;
  logic [  LC_W-1:0] rotate_lc;
  iq_t               rotate_phasor;
  logic [  LC_W-1:0] derot_lc;

  assign derot_lc = stage_token[4].channel[LC_W:1];

  ftr_carrier_track #(
      .LANE_CHANNELS(LANE_CHANNELS),
      .HALF_W       (HALF_W)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_take        (start_take),
      .start_lc          (start_lc),
      .start_kc_phase    (farrow.start_job.profile.kc_phase),
      .start_kc_freq     (farrow.start_job.profile.kc_freq),
      .start_line        (start_pre_symbols > LENGTH_W'(2 * HALF_MAX + 1)),
      .pick_valid        (farrow.held_valid),
      .pick_lc           (held_lc),
      .symbol_valid      (stage_valid[4]),
      .symbol_lc         (derot_lc),
      .symbol_start_pass (stage_token[4].start_pass),
      .symbol_held       (stage_token[4].held),
      .symbol_preamble   (stage_token[4].preamble),
      .symbol_zero       (stage_token[4].zero),
      .symbol_track      (stage_track[4]),
      .symbol_pre_symbol (stage_token[4].pre_symbol),
      .symbol_on_time    (derot_value[POINT_ON]),
      .symbol_theta      (stage_state[4].theta),
      .symbol_freq       (stage_state[4].freq),
      .symbol_scale      (stage_state[4].scale),
      .symbol_kc_phase   (stage_state[4].kc_phase),
      .symbol_kc_freq    (stage_state[4].kc_freq),
      .symbol_issue_phase(issue_phase[derot_lc]),
      .half              (half),
      .update_valid      (update_valid),
      .update_lc         (update_lc),
      .update_held       (update_held),
      .update_theta      (update_theta),
      .update_freq       (update_freq),
      .add_valid         (add_valid),
      .add_lc            (add_lc),
      .add_phase         (add_phase),
      .add_freq          (add_freq),
      .rotate_valid      (rotate_valid),
      .rotate_lc         (rotate_lc),
      .rotate_phasor     (rotate_phasor)
  );

  // ===========================================================================
  // Context update
  // ===========================================================================


  always_ff @(posedge clk) begin
    if (start_take) begin
      track[start_lc] <= (farrow.start_job.profile.modulation == MOD_QPSK);
      kc_phase[start_lc] <= farrow.start_job.profile.kc_phase;
      kc_freq[start_lc] <= farrow.start_job.profile.kc_freq;
    end

    if (farrow.held_valid) begin
      issue_phase[held_lc] <= issue_phase[held_lc] + freq[held_lc];
    end

    if (add_valid) begin
      issue_phase[add_lc] <= issue_phase[add_lc] + add_phase;
      freq[add_lc]        <= freq[add_lc] + add_freq;
    end

    if (estimate_valid) begin
      issue_phase[estimate_lc] <= estimate_phase;
      theta[estimate_lc] <= estimate_phase;
      freq[estimate_lc] <= estimate_freq;
      scale[estimate_lc] <= estimate_scale;
      shift[estimate_lc] <= estimate_shift;
      phasor[estimate_lc] <= estimate_phasor;
    end

    if (update_valid) begin
      theta[update_lc] <= update_theta;
      if (!update_held) begin
        freq[update_lc] <= update_freq;
      end
    end

    if (rotate_valid) begin
      phasor[rotate_lc] <= rotate_phasor;
    end

    if (second_load) begin
      issue_phase[turn_lc] <= turn_out.theta;
      theta[turn_lc]       <= turn_out.theta;
      freq[turn_lc]        <= turn_out.freq;
      phasor[turn_lc]      <= '{q: SAMPLE_W'(turn_q), i: SAMPLE_W'(turn_i)};
    end
  end

endmodule
