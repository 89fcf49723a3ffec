// =============================================================================
// ftr_carrier_start.sv
// Carrier phase, frequency and gain from preamble half sums
// =============================================================================

module ftr_carrier_start
  import ftr_pkg::*;
#(
    parameter int SUM_W       = 22,
    parameter int HALF_W      = 5,
    parameter int WALK_W      = 7,
    parameter int RANGE_SUM_W = 26
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic        [  CHANNEL_W-1:0] in_channel,
    input  logic        [     HALF_W-1:0] in_half,
    input  logic                          in_second,
    input  logic signed [     WALK_W-1:0] in_walk,
    input  logic                          in_first_present,
    input  logic                          in_second_present,
    input  logic signed [      SUM_W-1:0] in_first_i,
    input  logic signed [      SUM_W-1:0] in_first_q,
    input  logic signed [      SUM_W-1:0] in_second_i,
    input  logic signed [      SUM_W-1:0] in_second_q,
    input  logic signed [      SUM_W-1:0] in_slope_first_i,
    input  logic signed [      SUM_W-1:0] in_slope_first_q,
    input  logic signed [      SUM_W-1:0] in_slope_second_i,
    input  logic signed [      SUM_W-1:0] in_slope_second_q,
    output logic                          out_valid,
    output logic        [  CHANNEL_W-1:0] out_channel,
    output logic        [           31:0] out_phase,
    output logic        [           31:0] out_freq,
    output logic        [           15:0] out_scale,
    output logic        [            4:0] out_shift,
    output iq_t                           out_phasor,
    output logic                          out_second_valid,
    output logic        [  CHANNEL_W-1:0] out_second_channel,
    output logic        [           31:0] out_second_phase,
    output logic        [           31:0] out_second_freq,
    output logic                          out_second_complete,
    output logic                          out_range_valid,
    output logic        [  CHANNEL_W-1:0] out_range_channel,
    output logic signed [RANGE_SUM_W-1:0] out_range_sum
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int ANGLE_W = 24;
  localparam int ROTATE_ANGLE_W = 20;
  localparam int VECTOR_ITERATIONS = 18;
  localparam int ROTATE_ITERATIONS = 14;
  localparam int MAG_W = SUM_W + 2;
  localparam int GAIN_W = MAG_W;
  localparam int LZ_W = 5;
  localparam int NUM_W = 40;
  localparam int QUO_W = 16;
  localparam int SCALE_W = 16;
  localparam int TURN_W = 32;
  localparam int RECIP_W = 17;
  localparam int RECIP_FRAC_W = 16;
  localparam int HALVES = 2 ** HALF_W;
  localparam int SLOPE_W = SUM_W + 2;
  localparam int REAL_W = SLOPE_W + 1;

  // The derivative sums turn in eight cycles, the gain takes four stages and the
  // divider, so their real part waits for the quotient this long.
  localparam int ROTATE_LATENCY = 1 + (ROTATE_ITERATIONS + 1) / 2;
  localparam int REAL_DELAY = 4 + (QUO_W + 1) - ROTATE_LATENCY - 1;

  // Gain numerator 8192 sqrt(2) 2^23 x 2h / 2^e(h), e(h) = ceil(log2(2h)). With
  // the magnitude sum normalized to [2^23, 2^24) the quotient stays within
  // 2,896 .. 11,585 and the phasor below 2^15.
  localparam logic [NUM_W-1:0] ROOT2_2_36 = 40'd97184015999;
  localparam int GAIN_EXPONENT = 23;

  function automatic int half_exponent(input int half);
    int exponent;
    exponent = 0;
    while ((1 << exponent) < 2 * half) begin
      exponent++;
    end
    return exponent;
  endfunction

  function automatic logic [NUM_W-1:0] gain_numerator(input int half);
    logic [NUM_W+HALF_W:0] product;
    product = (NUM_W + HALF_W + 1)'(ROOT2_2_36) * (NUM_W + HALF_W + 1)'(2 * half);
    return NUM_W'(product >> half_exponent(half));
  endfunction

  // 2^16 / h, rounded
  function automatic logic [RECIP_W-1:0] half_reciprocal(input int half);
    return RECIP_W'(((2 ** (RECIP_FRAC_W + 1)) / half + 1) / 2);
  endfunction

  // Per half length h: gain numerator, 2^16 / h and e(h)
  typedef struct packed {
    logic [NUM_W-1:0]   numerator;
    logic [RECIP_W-1:0] reciprocal;
    logic [2:0]         exponent;
  } half_entry_t;

  typedef half_entry_t [HALVES-1:0] half_table_t;

  function automatic half_table_t half_table();
    half_table_t table_value;
    table_value[0] = '0;
    for (int half = 1; half < HALVES; half++) begin
      table_value[half].numerator  = gain_numerator(half);
      table_value[half].reciprocal = half_reciprocal(half);
      table_value[half].exponent   = 3'(half_exponent(half));
    end
    return table_value;
  endfunction

  localparam half_table_t HALF_TABLE = half_table();

  // ===========================================================================
  // Half sums to angle and magnitude
  // ===========================================================================

  logic                        vector_valid;
  logic        [CHANNEL_W-1:0] vector_channel;
  logic        [   HALF_W-1:0] vector_half;
  logic                        vector_second;
  logic signed [   WALK_W-1:0] vector_walk;
  logic                        vector_first_present;
  logic                        vector_second_present;
  logic signed [    SUM_W-1:0] vector_slope_first_i;
  logic signed [    SUM_W-1:0] vector_slope_first_q;
  logic signed [    SUM_W-1:0] vector_slope_second_i;
  logic signed [    SUM_W-1:0] vector_slope_second_q;
  logic signed [    MAG_W-1:0] first_magnitude;
  logic signed [    MAG_W-1:0] second_magnitude;
  logic        [  ANGLE_W-1:0] first_angle;
  logic        [  ANGLE_W-1:0] second_angle;

  // Vectoring leaves y near zero, and the second CORDIC runs in step with the first.
  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b1),
      .DATA_W    (SUM_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(VECTOR_ITERATIONS),
      .PER_STAGE (1),
      .USER_W    (CHANNEL_W + HALF_W + 3 + WALK_W + 4 * SUM_W)
  ) u_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_x(in_first_i),
      .in_y(in_first_q),
      .in_angle('0),
      .in_user({
        in_channel,
        in_half,
        in_second,
        in_walk,
        in_first_present,
        in_second_present,
        in_slope_first_i,
        in_slope_first_q,
        in_slope_second_i,
        in_slope_second_q
      }),
      .out_valid(vector_valid),
      .out_x(first_magnitude),
      .out_y(),
      .out_angle(first_angle),
      .out_user({
        vector_channel,
        vector_half,
        vector_second,
        vector_walk,
        vector_first_present,
        vector_second_present,
        vector_slope_first_i,
        vector_slope_first_q,
        vector_slope_second_i,
        vector_slope_second_q
      })
  );

  ftr_cordic #(
      .VECTORING (1'b1),
      .DATA_W    (SUM_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(VECTOR_ITERATIONS),
      .PER_STAGE (1),
      .USER_W    (1)
  ) u_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_second_i),
      .in_y     (in_second_q),
      .in_angle ('0),
      .in_user  (1'b0),
      .out_valid(),
      .out_x    (second_magnitude),
      .out_y    (),
      .out_angle(second_angle),
      .out_user ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Derivative sums turned by their half's angle
  // ===========================================================================

  // Re(conj(S_k) B_k) / abs(S_k) for each half k, with B_k the derivative sum:
  // the timing part of the start pass, whatever the carrier phase.
  logic signed [SLOPE_W-1:0] first_real;
  logic signed [SLOPE_W-1:0] second_real;
  logic signed [ REAL_W-1:0] slope_real_q;
  logic signed [ REAL_W-1:0] real_delay_q [REAL_DELAY];

  // Only the real parts are read; the second rotation runs in step with the first.
  // verilator lint_off PINCONNECTEMPTY
  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SUM_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(ROTATE_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    (1)
  ) u_first_slope (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_valid),
      .in_x     (vector_slope_first_i),
      .in_y     (vector_slope_first_q),
      .in_angle (-first_angle[ANGLE_W-1-:ROTATE_ANGLE_W]),
      .in_user  (1'b0),
      .out_valid(),
      .out_x    (first_real),
      .out_y    (),
      .out_angle(),
      .out_user ()
  );

  ftr_cordic #(
      .VECTORING (1'b0),
      .DATA_W    (SUM_W),
      .ANGLE_W   (ROTATE_ANGLE_W),
      .ITERATIONS(ROTATE_ITERATIONS),
      .PER_STAGE (2),
      .USER_W    (1)
  ) u_second_slope (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_valid),
      .in_x     (vector_slope_second_i),
      .in_y     (vector_slope_second_q),
      .in_angle (-second_angle[ANGLE_W-1-:ROTATE_ANGLE_W]),
      .in_user  (1'b0),
      .out_valid(),
      .out_x    (second_real),
      .out_y    (),
      .out_angle(),
      .out_user ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    slope_real_q <= REAL_W'(first_real) + REAL_W'(second_real);
    real_delay_q[0] <= slope_real_q;
    for (int stage = 1; stage < REAL_DELAY; stage++) begin
      real_delay_q[stage] <= real_delay_q[stage-1];
    end
  end

  // ===========================================================================
  // Angle step and magnitude sum (stage A)
  // ===========================================================================

  logic                        a_valid;
  logic        [CHANNEL_W-1:0] a_channel;
  logic        [   HALF_W-1:0] a_half;
  logic                        a_second;
  logic                        a_complete;
  logic signed [   WALK_W-1:0] a_walk;
  logic        [  ANGLE_W-1:0] a_phi;
  logic        [  ANGLE_W-1:0] a_delta;
  logic        [   GAIN_W-1:0] a_gain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= vector_valid;
    end
  end

  // Vectoring leaves both magnitudes non-negative, so their sum fits MAG_W bits.
  // A half whose symbols all missed the ring has no angle, so the other half
  // gives the phase and the frequency is taken as zero.
  always_ff @(posedge clk) begin
    a_channel  <= vector_channel;
    a_half     <= vector_half;
    a_second   <= vector_second;
    a_complete <= vector_first_present && vector_second_present;
    a_walk     <= vector_walk;
    a_phi      <= vector_first_present ? first_angle : second_angle;
    a_delta    <= (vector_first_present && vector_second_present) ? second_angle - first_angle : '0;
    a_gain     <= GAIN_W'(first_magnitude) + GAIN_W'(second_magnitude);
  end

  // ===========================================================================
  // Frequency product, leading zeros (stage B)
  // ===========================================================================

  logic                            b_valid;
  logic        [    CHANNEL_W-1:0] b_channel;
  logic        [       HALF_W-1:0] b_half;
  logic                            b_second;
  logic                            b_complete;
  logic signed [       WALK_W-1:0] b_walk;
  logic        [      ANGLE_W-1:0] b_phi;
  logic signed [ANGLE_W+RECIP_W:0] b_product;
  logic        [       GAIN_W-1:0] b_gain;
  logic        [         LZ_W-1:0] b_zeros;
  logic        [         LZ_W-1:0] leading_zeros;

  always_comb begin
    leading_zeros = LZ_W'(GAIN_W);
    for (int bit_index = 0; bit_index < GAIN_W; bit_index++) begin
      if (a_gain[bit_index]) begin
        leading_zeros = LZ_W'(GAIN_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_channel  <= a_channel;
    b_half     <= a_half;
    b_second   <= a_second;
    b_complete <= a_complete;
    b_walk     <= a_walk;
    b_phi      <= a_phi;
    b_product  <= $signed(a_delta) * $signed({1'b0, HALF_TABLE[a_half].reciprocal});
    b_gain     <= a_gain;
    b_zeros    <= leading_zeros;
  end

  // ===========================================================================
  // Frequency, normalized gain, shift (stage C)
  // ===========================================================================

  logic                        c_valid;
  logic        [CHANNEL_W-1:0] c_channel;
  logic                        c_second;
  logic                        c_complete;
  logic signed [   WALK_W-1:0] c_walk;
  logic        [  ANGLE_W-1:0] c_phi;
  logic        [   TURN_W-1:0] c_freq;
  logic        [   GAIN_W-1:0] c_gain;
  logic        [          4:0] c_shift;
  logic        [    NUM_W-1:0] c_numerator;
  logic signed [          7:0] shift_signed;

  // f = delta / h, from 2^-40 turn to 2^-32 turn
  localparam int FREQ_DROP = ANGLE_W + RECIP_FRAC_W - TURN_W;

  assign shift_signed = 8'(GAIN_EXPONENT) - 8'(HALF_TABLE[b_half].exponent) - 8'(b_zeros);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_channel   <= b_channel;
    c_second    <= b_second;
    c_complete  <= b_complete;
    c_walk      <= b_walk;
    c_phi       <= b_phi;
    c_freq      <= TURN_W'(b_product >>> FREQ_DROP);
    c_gain      <= b_gain << b_zeros;
    c_shift     <= shift_signed[7] ? '0 : ((shift_signed[6:5] != '0) ? '1 : shift_signed[4:0]);
    c_numerator <= HALF_TABLE[b_half].numerator;
  end

  // ===========================================================================
  // Phase walk to the symbol of the load (stage D)
  // ===========================================================================

  logic                            d_valid;
  logic        [    CHANNEL_W-1:0] d_channel;
  logic        [      ANGLE_W-1:0] d_phi;
  logic        [       TURN_W-1:0] d_freq;
  logic                            d_second;
  logic                            d_complete;
  logic signed [TURN_W+WALK_W-1:0] d_walk;
  logic        [       GAIN_W-1:0] d_gain;
  logic        [              4:0] d_shift;
  logic        [        NUM_W-1:0] d_numerator;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    d_channel   <= c_channel;
    d_phi       <= c_phi;
    d_freq      <= c_freq;
    d_second    <= c_second;
    d_complete  <= c_complete;
    d_walk      <= $signed(c_freq) * c_walk;
    d_gain      <= c_gain;
    d_shift     <= c_shift;
    d_numerator <= c_numerator;
  end

  // The phase of a half sum belongs to its centre, (h - 1) / 2 symbols in, and
  // the product keeps its low bits, which is the walk modulo one turn.
  logic [TURN_W-1:0] d_theta;

  assign d_theta = {d_phi, {(TURN_W - ANGLE_W) {1'b0}}} - TURN_W'(d_walk >>> 1);

  // ===========================================================================
  // Second estimate (stage E)
  // ===========================================================================

  // The second estimate keeps the start pass's gain, so it leaves here with its
  // phase and frequency and skips the divider. The carrier turns the phasor.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_second_valid <= 1'b0;
    end else begin
      out_second_valid <= d_valid && d_second;
    end
  end

  always_ff @(posedge clk) begin
    out_second_channel  <= d_channel;
    out_second_phase    <= d_theta;
    out_second_freq     <= d_freq;
    out_second_complete <= d_complete;
  end

  // ===========================================================================
  // Reciprocal gain
  // ===========================================================================

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [TURN_W-1:0]    theta;
    logic [TURN_W-1:0]    freq;
    logic [4:0]           shift;
  } carry_t;

  carry_t             div_in;
  logic               div_valid;
  logic   [QUO_W-1:0] div_quotient;
  logic               div_saturated;
  logic   [QUO_W-1:0] gain_quotient;
  carry_t             div_carry;

  always_comb begin
    div_in.channel = d_channel;
    div_in.theta   = d_theta;
    div_in.freq    = d_freq;
    div_in.shift   = d_shift;
  end

  // The remainder is not needed.
  // verilator lint_off PINCONNECTEMPTY
  ftr_div #(
      .NUM_W (NUM_W),
      .DEN_W (GAIN_W),
      .QUO_W (QUO_W),
      .USER_W($bits(carry_t))
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (d_valid && !d_second),
      .numerator  (d_numerator),
      .denominator(d_gain),
      .in_user    (div_in),
      .out_valid  (div_valid),
      .quotient   (div_quotient),
      .remainder  (),
      .saturated  (div_saturated),
      .out_user   (div_carry)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Only a zero magnitude sum saturates the quotient. No signal gives a zero gain.
  assign gain_quotient = div_saturated ? '0 : div_quotient;

  // ===========================================================================
  // Phasor of the symbol of the load
  // ===========================================================================

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [TURN_W-1:0]    theta;
    logic [TURN_W-1:0]    freq;
    logic [SCALE_W-1:0]   scale;
    logic [4:0]           shift;
    logic [REAL_W-1:0]    slope_real;
  } result_t;

  logic        [ROTATE_ANGLE_W-1:0] rotate_angle;
  result_t                          rotate_in;
  result_t                          rotate_out;
  // The quotient stays below 11,586, so the rotated phasor stays below 2^15 and
  // the two CORDIC growth bits are never set.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [       SCALE_W+1:0] phasor_i;
  logic signed [       SCALE_W+1:0] phasor_q;
  // verilator lint_on UNUSEDSIGNAL

  assign rotate_angle = -div_carry.theta[TURN_W-1-:ROTATE_ANGLE_W];

  always_comb begin
    rotate_in.channel = div_carry.channel;
    rotate_in.theta   = div_carry.theta;
    rotate_in.freq    = div_carry.freq;
    rotate_in.scale   = gain_quotient;
    rotate_in.shift   = div_carry.shift;
    rotate_in.slope_real = real_delay_q[REAL_DELAY-1];
  end

  // The rotation leaves no angle to read.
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
      .in_x     (gain_quotient),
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

  // ===========================================================================
  // Start pass ranging sum
  // ===========================================================================

  // The derivative derotates like a symbol, by the phasor gain and shift, so the
  // sum of Re(conj(c) D) over the counted symbols is the real part times the
  // gain, shifted.
  logic                           range_valid_q;
  logic        [   CHANNEL_W-1:0] range_channel_q;
  logic signed [REAL_W+SCALE_W:0] range_product_q;
  logic        [             4:0] range_shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_valid_q   <= 1'b0;
      out_range_valid <= 1'b0;
    end else begin
      range_valid_q   <= out_valid;
      out_range_valid <= range_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    range_channel_q   <= rotate_out.channel;
    range_product_q   <= $signed(rotate_out.slope_real) * $signed({1'b0, rotate_out.scale});
    range_shift_q     <= rotate_out.shift;
    out_range_channel <= range_channel_q;
    out_range_sum     <= RANGE_SUM_W'(range_product_q >>> range_shift_q);
  end

endmodule
