// =============================================================================
// ftr_carrier_start.sv
// Preamble phase, frequency and gain from the detection record
// =============================================================================

module ftr_carrier_start
  import ftr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic  [          2:0] pdet_shift,
    input  logic                  in_valid,
    input  logic  [CHANNEL_W-1:0] in_channel,
    input  logic  [ REFINE_W-1:0] in_refine,
    input  corr_t                 in_corr,
    input  corr_t                 in_first,
    input  corr_t                 in_second,
    output logic                  out_valid,
    output logic  [CHANNEL_W-1:0] out_channel,
    output logic  [         31:0] out_phase,
    output logic  [         31:0] out_freq,
    output logic  [         15:0] out_scale,
    output logic  [          4:0] out_shift,
    output iq_t                   out_phasor
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int ANGLE_W = 24;
  localparam int ROTATE_ANGLE_W = 20;
  localparam int VECTOR_ITERATIONS = 18;
  localparam int ROTATE_ITERATIONS = 14;
  localparam int MAG_W = CORR_W + 2;
  localparam int LZ_W = 5;
  localparam int NUM_W = 40;
  localparam int QUO_W = 16;
  localparam int SCALE_W = 16;
  localparam int TURN_W = 32;

  // Scale numerator: 8192 / 0.75 * 32 * sqrt(2) * 2^20 = 518,314,751,996 times
  // the combined pulse p(r) / p(0) at the centre of each 1/128 sample bin of
  // abs(refine). The integer peak sits r off the pulse peak, so abs(c) reads
  // low by p(r), and without the factor the symbols come out up to 11.5 % large.
  // The values hold for roll-off 0.25 and the block's 17-tap matched filter.
  // The CORDIC gain of the magnitude and of the phasor rotation cancel.
  localparam int BIN_W = 6;
  localparam int BINS = 2 ** BIN_W;
  localparam logic [NUM_W-1:0] SCALE_NUMERATOR[BINS] = '{
      40'd518311492511,
      40'd518284792976,
      40'd518231186275,
      40'd518150677635,
      40'd518043274907,
      40'd517908988565,
      40'd517747831704,
      40'd517559820038,
      40'd517344971900,
      40'd517103308238,
      40'd516834852611,
      40'd516539631192,
      40'd516217672757,
      40'd515869008687,
      40'd515493672965,
      40'd515091702166,
      40'd514663135458,
      40'd514208014596,
      40'd513726383916,
      40'd513218290328,
      40'd512683783317,
      40'd512122914927,
      40'd511535739766,
      40'd510922314988,
      40'd510282700296,
      40'd509616957928,
      40'd508925152655,
      40'd508207351766,
      40'd507463625068,
      40'd506694044871,
      40'd505898685984,
      40'd505077625704,
      40'd504230943805,
      40'd503358722532,
      40'd502461046587,
      40'd501538003125,
      40'd500589681734,
      40'd499616174436,
      40'd498617575664,
      40'd497593982261,
      40'd496545493460,
      40'd495472210878,
      40'd494374238503,
      40'd493251682676,
      40'd492104652085,
      40'd490933257750,
      40'd489737613007,
      40'd488517833498,
      40'd487274037154,
      40'd486006344183,
      40'd484714877056,
      40'd483399760490,
      40'd482061121434,
      40'd480699089056,
      40'd479313794724,
      40'd477905371991,
      40'd476473956583,
      40'd475019686376,
      40'd473542701387,
      40'd472043143749,
      40'd470521157703,
      40'd468976889574,
      40'd467410487754,
      40'd465822102689
  };
  localparam int SCALE_EXPONENT = 20;

  // Halves are 16 symbols apart, and the centre of 32 symbols is 15.5 symbols
  // after symbol 0, so theta0 = phi - delta * 31/32.
  localparam int HALF_SHIFT = 4;
  localparam int CENTRE_SHIFT = 5;

  // ===========================================================================
  // Refine bin
  // ===========================================================================

  // A negative refine takes its one's complement, which is 1/8192 sample off
  // and keeps -0.5 in the last bin. The top bit is always clear and the bits below
  // the bin go unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [REFINE_W-2:0] refine_magnitude;
  // verilator lint_on UNUSEDSIGNAL
  logic [   BIN_W-1:0] refine_bin;

  always_comb begin
    refine_magnitude = in_refine[REFINE_W-2:0];
    if (in_refine[REFINE_W-1]) begin
      refine_magnitude = ~in_refine[REFINE_W-2:0];
    end
  end
  assign refine_bin = refine_magnitude[REFINE_W-3-:BIN_W];

  // ===========================================================================
  // Angles and magnitude
  // ===========================================================================

  logic                        vector_valid;
  logic        [CHANNEL_W-1:0] vector_channel;
  logic        [    BIN_W-1:0] vector_bin;
  logic signed [   CORR_W+1:0] corr_magnitude;
  logic        [  ANGLE_W-1:0] corr_angle;
  logic        [  ANGLE_W-1:0] first_angle;
  logic        [  ANGLE_W-1:0] second_angle;

  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b1),
      .DATA_W    (CORR_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(VECTOR_ITERATIONS),
      .PER_STAGE (1),
      .USER_W    (CHANNEL_W + BIN_W)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_corr.i),
      .in_y     (in_corr.q),
      .in_angle ('0),
      .in_user  ({in_channel, refine_bin}),
      .out_valid(vector_valid),
      .out_x    (corr_magnitude),
      .out_y    (),
      .out_angle(corr_angle),
      .out_user ({vector_channel, vector_bin})
  );

  ftr_cordic #(
      .VECTORING (1'b1),
      .DATA_W    (CORR_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(VECTOR_ITERATIONS),
      .PER_STAGE (1),
      .USER_W    (1)
  ) u_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_first.i),
      .in_y     (in_first.q),
      .in_angle ('0),
      .in_user  (1'b0),
      .out_valid(),
      .out_x    (),
      .out_y    (),
      .out_angle(first_angle),
      .out_user ()
  );

  ftr_cordic #(
      .VECTORING (1'b1),
      .DATA_W    (CORR_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(VECTOR_ITERATIONS),
      .PER_STAGE (1),
      .USER_W    (1)
  ) u_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_second.i),
      .in_y     (in_second.q),
      .in_angle ('0),
      .in_user  (1'b0),
      .out_valid(),
      .out_x    (),
      .out_y    (),
      .out_angle(second_angle),
      .out_user ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Frequency, magnitude exponent
  // ===========================================================================

  logic                 norm_valid;
  logic [CHANNEL_W-1:0] norm_channel;
  logic [  ANGLE_W-1:0] norm_phi;
  logic [  ANGLE_W-1:0] norm_delta;
  logic [    MAG_W-1:0] norm_magnitude;
  logic [     LZ_W-1:0] norm_zeros;
  logic [    NUM_W-1:0] norm_numerator;
  logic [     LZ_W-1:0] leading_zeros;

  always_comb begin
    leading_zeros = LZ_W'(MAG_W - 1);
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (corr_magnitude[bit_index]) begin
        leading_zeros = LZ_W'(MAG_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= vector_valid;
    end
  end

  always_ff @(posedge clk) begin
    norm_channel   <= vector_channel;
    norm_phi       <= corr_angle;
    norm_delta     <= second_angle - first_angle;
    norm_magnitude <= corr_magnitude;
    norm_zeros     <= leading_zeros;
    norm_numerator <= SCALE_NUMERATOR[vector_bin];
  end

  // ===========================================================================
  // Start phase, normalized magnitude
  // ===========================================================================

  logic                 shift_valid;
  logic [CHANNEL_W-1:0] shift_channel;
  logic [  ANGLE_W-1:0] shift_theta;
  logic [   TURN_W-1:0] shift_freq;
  logic [    MAG_W-1:0] shift_magnitude;
  logic [     LZ_W-1:0] shift_zeros;
  logic [    NUM_W-1:0] shift_numerator;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    shift_channel   <= norm_channel;
    shift_theta     <= norm_phi - norm_delta + ANGLE_W'($signed(norm_delta) >>> CENTRE_SHIFT);
    shift_freq      <= TURN_W'($signed(norm_delta)) <<< (TURN_W - ANGLE_W - HALF_SHIFT);
    shift_magnitude <= norm_magnitude << norm_zeros;
    shift_zeros     <= norm_zeros;
    shift_numerator <= norm_numerator;
  end

  // ===========================================================================
  // Reciprocal gain
  // ===========================================================================

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [ANGLE_W-1:0]   theta;
    logic [TURN_W-1:0]    freq;
    logic [LZ_W-1:0]      zeros;
  } carry_t;

  logic               div_valid;
  logic   [QUO_W-1:0] div_quotient;
  carry_t             div_carry;

  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (NUM_W),
      .DEN_W (MAG_W),
      .QUO_W (QUO_W),
      .USER_W($bits(carry_t))
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (shift_valid),
      .numerator  (shift_numerator),
      .denominator(shift_magnitude),
      .in_user    ({shift_channel, shift_theta, shift_freq, shift_zeros}),
      .out_valid  (div_valid),
      .quotient   (div_quotient),
      .remainder  (),
      .saturated  (),
      .out_user   (div_carry)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Phasor of the first symbol
  // ===========================================================================

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [TURN_W-1:0]    theta;
    logic [TURN_W-1:0]    freq;
    logic [SCALE_W-1:0]   scale;
    logic [4:0]           shift;
  } result_t;

  logic        [        TURN_W-1:0] theta_turn;
  logic        [ROTATE_ANGLE_W-1:0] rotate_angle;
  logic signed [               6:0] shift_signed;
  logic        [               4:0] shift_clamped;
  result_t                          rotate_in;
  result_t                          rotate_out;
  // CORDIC growth bits stay clear, the phasor is below 2^15.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [       SCALE_W+1:0] phasor_i;
  logic signed [       SCALE_W+1:0] phasor_q;
  // verilator lint_on UNUSEDSIGNAL

  assign theta_turn = {div_carry.theta, {(TURN_W - ANGLE_W) {1'b0}}};
  assign rotate_angle = -theta_turn[TURN_W-1-:ROTATE_ANGLE_W];
  assign shift_signed = 7'(SCALE_EXPONENT) + 7'(pdet_shift) - 7'(div_carry.zeros);
  assign shift_clamped = shift_signed[6] ? '0 : (shift_signed[5] ? '1 : shift_signed[4:0]);

  always_comb begin
    rotate_in.channel = div_carry.channel;
    rotate_in.theta   = theta_turn;
    rotate_in.freq    = div_carry.freq;
    rotate_in.scale   = div_quotient;
    rotate_in.shift   = shift_clamped;
  end

  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SCALE_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(ROTATE_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    ($bits(result_t))
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (div_valid),
      .in_x     (div_quotient),
      .in_y     ('0),
      .in_angle (rotate_angle),
      .in_user  (rotate_in),
      .out_valid(out_valid),
      .out_x    (phasor_i),
      .out_y    (phasor_q),
      .out_angle(),
      .out_user (rotate_out)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_channel = rotate_out.channel;
  assign out_phase   = rotate_out.theta;
  assign out_freq    = rotate_out.freq;
  assign out_scale   = rotate_out.scale;
  assign out_shift   = rotate_out.shift;
  assign out_phasor  = '{q: SAMPLE_W'(phasor_q), i: SAMPLE_W'(phasor_i)};

endmodule
