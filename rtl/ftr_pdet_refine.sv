// =============================================================================
// ftr_pdet_refine.sv
// Detection decisions, parabolic refinement and record
// =============================================================================

module ftr_pdet_refine
  import ftr_pkg::*;
#(
    parameter  int CHANNELS     = 32,
    parameter  int POS_W        = 11,
    localparam int CH_W         = $clog2(CHANNELS),
    localparam int CORR_LOG2    = PDET_SAMPLE_W + $clog2(PDET_SYMS),
    localparam int HALF_W       = CORR_LOG2 + 1,
    localparam int SUM_W        = CORR_LOG2 + 2,
    localparam int MAG_W        = 2 * CORR_LOG2 + 2,
    localparam int ENERGY_SUM_W = 2 * PDET_SAMPLE_W + $clog2(PDET_SYMS)
) (
    input logic clk,
    input logic rst_n,

    // final context of a closing window
    input logic                           final_valid,
    input logic        [        CH_W-1:0] final_channel,
    input logic                           final_any,
    input logic                           final_best_valid,
    input logic                           final_edge,
    input logic        [       POS_W-1:0] final_pos,
    input logic        [       MAG_W-1:0] final_magnitude,
    input logic        [       MAG_W-1:0] final_left,
    input logic        [       MAG_W-1:0] final_right,
    input logic        [       MAG_W-1:0] final_second,
    input logic        [ENERGY_SUM_W-1:0] final_energy,
    input logic        [ENERGY_SUM_W-1:0] final_energy_max,
    input logic signed [       SUM_W-1:0] final_corr_i,
    input logic signed [       SUM_W-1:0] final_corr_q,
    input logic signed [      HALF_W-1:0] final_first_i,
    input logic signed [      HALF_W-1:0] final_first_q,
    input logic signed [      HALF_W-1:0] final_second_i,
    input logic signed [      HALF_W-1:0] final_second_q,

    // window parameters of the same channel
    input logic [IDX_W-1:0] window_start,
    input logic [     15:0] energy_thr,
    input logic [      7:0] collision_thr,

    output logic                 det_valid,
    output logic [CHANNEL_W-1:0] det_channel,
    output det_t                 det
);

  localparam int THR_W = 8;
  localparam int COLLISION_SCALE_LOG2 = 8;
  localparam int COLLISION_PRODUCT_W = THR_W + MAG_W;
  localparam int QUO_W = REFINE_W - 1;
  localparam int FRACTION_W = IDX_FRAC_W - 1;
  localparam int NUM_W = MAG_W + FRACTION_W;
  localparam int DEN_W = MAG_W + 1;
  localparam int DEN_FULL_W = MAG_W + 3;
  localparam int HALF_SAMPLE = 1 << (IDX_FRAC_W - 1);

  // ===========================================================================
  // Stage 1: differences, products and peak index
  // ===========================================================================

  logic                                  s1_valid;
  logic        [               CH_W-1:0] s1_channel;
  logic                                  s1_any;
  logic                                  s1_best_valid;
  logic                                  s1_edge;
  logic        [              MAG_W-1:0] s1_right;
  logic        [              MAG_W-1:0] s1_second;
  logic        [       ENERGY_SUM_W-1:0] s1_energy;
  logic        [       ENERGY_SUM_W-1:0] s1_energy_max;
  logic        [                   15:0] s1_energy_thr;
  logic signed [                MAG_W:0] s1_numerator;
  logic signed [         DEN_FULL_W-1:0] s1_partial;
  logic        [COLLISION_PRODUCT_W-1:0] s1_collision_product;
  logic        [              IDX_W-1:0] s1_index;
  logic signed [              SUM_W-1:0] s1_corr_i;
  logic signed [              SUM_W-1:0] s1_corr_q;
  logic signed [             HALF_W-1:0] s1_first_i;
  logic signed [             HALF_W-1:0] s1_first_q;
  logic signed [             HALF_W-1:0] s1_second_i;
  logic signed [             HALF_W-1:0] s1_second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= final_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_channel           <= final_channel;
    s1_any               <= final_any;
    s1_best_valid        <= final_best_valid;
    s1_edge              <= final_edge;
    s1_right             <= final_right;
    s1_second            <= final_second;
    s1_energy            <= final_energy;
    s1_energy_max        <= final_energy_max;
    s1_energy_thr        <= energy_thr;
    s1_numerator         <= signed'({1'b0, final_right}) - signed'({1'b0, final_left});
    s1_partial           <= signed'({2'b00, final_magnitude, 1'b0}) - signed'({3'b000, final_left});
    s1_collision_product <= collision_thr * final_magnitude;
    s1_index             <= window_start + IDX_W'(final_pos);
    s1_corr_i            <= final_corr_i;
    s1_corr_q            <= final_corr_q;
    s1_first_i           <= final_first_i;
    s1_first_q           <= final_first_q;
    s1_second_i          <= final_second_i;
    s1_second_q          <= final_second_q;
  end

  // ===========================================================================
  // Stage 2: decisions and divider operands
  // ===========================================================================

  typedef struct packed {
    logic [CH_W-1:0]          channel;
    logic                     found;
    logic                     no_energy;
    logic                     out_of_window;
    logic                     collision;
    logic                     at_edge;
    logic                     negative;
    logic                     tied;
    logic                     flat;
    logic [IDX_W-1:0]         index;
    logic signed [SUM_W-1:0]  corr_i;
    logic signed [SUM_W-1:0]  corr_q;
    logic signed [HALF_W-1:0] first_i;
    logic signed [HALF_W-1:0] first_q;
    logic signed [HALF_W-1:0] second_i;
    logic signed [HALF_W-1:0] second_q;
    logic [ENERGY_SUM_W-1:0]  energy;
    logic [DEN_W-1:0]         denominator;
  } payload_t;

  logic signed [DEN_FULL_W-1:0] full_denominator;
  logic                         energy_ok;
  logic                         energy_seen;
  logic                         strong_second;
  logic                         found;

  assign energy_ok = s1_energy >= ENERGY_SUM_W'(s1_energy_thr);
  assign energy_seen = s1_energy_max >= ENERGY_SUM_W'(s1_energy_thr);
  assign strong_second = {s1_second, COLLISION_SCALE_LOG2'(0)} > s1_collision_product;
  assign found = s1_best_valid && energy_ok;
  assign full_denominator = s1_partial - signed'({3'b000, s1_right});

  logic                 s2_valid;
  payload_t             s2_payload;
  logic     [MAG_W-1:0] s2_numerator;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_payload.channel       <= s1_channel;
    s2_payload.found         <= found;
    s2_payload.no_energy     <= !s1_any || !energy_seen;
    s2_payload.out_of_window <= found && s1_edge;
    s2_payload.collision     <= found && strong_second;
    s2_payload.at_edge       <= s1_edge;
    s2_payload.negative      <= s1_numerator < 0;
    s2_payload.tied          <= s1_numerator == 0;
    s2_payload.flat          <= full_denominator <= 0;
    s2_payload.index         <= s1_index;
    s2_payload.corr_i        <= s1_corr_i;
    s2_payload.corr_q        <= s1_corr_q;
    s2_payload.first_i       <= s1_first_i;
    s2_payload.first_q       <= s1_first_q;
    s2_payload.second_i      <= s1_second_i;
    s2_payload.second_q      <= s1_second_q;
    s2_payload.energy        <= s1_energy;
    s2_payload.denominator   <= DEN_W'(full_denominator);
    s2_numerator             <= MAG_W'((s1_numerator < 0) ? -s1_numerator : s1_numerator);
  end

  // ===========================================================================
  // Refinement
  // ===========================================================================

  // quotient = |right - left| * 4096 / (2 * best - left - right) is the fraction in 1/8192
  // sample, rounded to nearest by the remainder. A neighbour under the peak threshold can be larger
  // than the best position and leave the denominator zero or negative. The divider's answer is then
  // ignored and the fraction is clamped to half a sample toward the larger neighbour.

  logic                 quotient_valid;
  logic     [QUO_W-1:0] quotient;
  logic     [DEN_W-1:0] remainder;
  logic                 saturated;
  payload_t             result;

  ftr_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUO_W (QUO_W),
      .USER_W($bits(payload_t))
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s2_valid),
      .numerator  ({s2_numerator, FRACTION_W'(0)}),
      .denominator(s2_payload.denominator),
      .in_user    (s2_payload),
      .out_valid  (quotient_valid),
      .quotient   (quotient),
      .remainder  (remainder),
      .saturated  (saturated),
      .out_user   (result)
  );

  logic                       round_up;
  logic        [     QUO_W:0] rounded;
  logic signed [REFINE_W-1:0] refine;

  assign round_up = {remainder, 1'b0} >= {1'b0, result.denominator};
  assign rounded  = (QUO_W + 1)'(quotient) + (QUO_W + 1)'(round_up);

  always_comb begin
    if (result.at_edge || (result.flat && result.tied)) begin
      refine = '0;
    end else if (result.flat || saturated) begin
      refine = result.negative ? -REFINE_W'(HALF_SAMPLE) : REFINE_W'(HALF_SAMPLE - 1);
    end else if (result.negative) begin
      refine = (rounded > (QUO_W + 1)'(HALF_SAMPLE)) ? -REFINE_W'(HALF_SAMPLE) : -REFINE_W'(rounded);
    end else begin
      refine = (rounded >= (QUO_W + 1)'(HALF_SAMPLE)) ? REFINE_W'(HALF_SAMPLE - 1) : REFINE_W'(rounded);
    end
  end

  // ===========================================================================
  // Detection record
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_valid <= 1'b0;
    end else begin
      det_valid <= quotient_valid;
    end
  end

  always_ff @(posedge clk) begin
    det_channel       <= CHANNEL_W'(result.channel);
    det.found         <= result.found;
    det.no_energy     <= result.no_energy;
    det.out_of_window <= result.out_of_window;
    det.collision     <= result.collision;
    det.peak_index    <= result.index;
    det.refine        <= refine;
    det.corr.i        <= CORR_W'(result.corr_i);
    det.corr.q        <= CORR_W'(result.corr_q);
    det.corr_first.i  <= CORR_W'(result.first_i);
    det.corr_first.q  <= CORR_W'(result.first_q);
    det.corr_second.i <= CORR_W'(result.second_i);
    det.corr_second.q <= CORR_W'(result.second_q);
    det.energy        <= ENERGY_W'(result.energy);
  end

endmodule
