// =============================================================================
// ftr_grant_rate_boundary.sv
// Rate boundary arithmetic on the sample grid
// =============================================================================

module ftr_grant_rate_boundary
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  jump,
    input  logic                  in_valid,
    input  logic                  in_jumped,
    input  logic [      CH_W-1:0] in_channel,
    input  logic                  in_plan,
    input  logic                  in_first,
    input  logic                  in_bounded,
    input  logic                  in_kept,
    input  logic                  in_early,
    input  logic                  in_late,
    input  logic [       K_W-1:0] in_k,
    input  logic [       K_W-1:0] in_k_max,
    input  logic [COEF_SET_W-1:0] in_coef_set,
    input  logic [    TICK_W-1:0] in_base,
    input  logic [    TICK_W-1:0] in_start,
    input  logic [    TICK_W-1:0] in_gap,
    input  logic [    TICK_W-1:0] in_notice,
    input  logic [    TICK_W-1:0] in_end,
    input  logic [    TICK_W-1:0] in_open,
    input  logic                  in_opened,
    input  logic [    TICK_W-1:0] in_previous_open,
    input  logic [    TICK_W-1:0] in_jump_total,
    input  logic [          15:0] in_calibration,
    output logic                  out_valid,
    output logic                  out_jumped,
    output logic [      CH_W-1:0] out_channel,
    output logic                  out_plan,
    output logic                  out_first,
    output logic                  out_bounded,
    output logic                  out_kept,
    output logic                  out_early,
    output logic                  out_late,
    output logic [       K_W-1:0] out_k,
    output logic [COEF_SET_W-1:0] out_coef_set,
    output logic [    TICK_W-1:0] out_boundary,
    output logic [    TICK_W-1:0] out_floor,
    output logic [    TICK_W-1:0] out_end_kept,
    output logic [    TICK_W-1:0] out_end_tick,
    output logic [    TICK_W-1:0] out_open,
    output logic                  out_opened,
    output logic [    TICK_W-1:0] out_previous_open
);

  localparam int FRACTION_W = 18;
  localparam int WHOLE_W = FRACTION_W - 8;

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
  logic                         widen;

  assign widen = in_kept && !in_gap[TICK_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_channel <= in_channel;
    s4_jumped <= in_jumped || jump;
    s4_plan <= in_plan;
    s4_first <= in_first;
    s4_bounded <= in_bounded;
    s4_kept <= in_kept;
    s4_early <= in_early;
    s4_late <= in_late;
    s4_k <= in_k;
    s4_coef_set <= in_coef_set;
    s4_base <= in_base;
    s4_half <= widen ? {1'b0, in_gap[TICK_W-1:1]} : '0;
    s4_mask <= (TICK_W'(1) << (in_k_max - K_W'(1))) - TICK_W'(1);
    s4_notice <= in_notice;
    s4_end_kept <= in_end - in_jump_total;
    s4_end_tick <= in_end;
    s4_open <= in_open;
    s4_opened <= in_opened;
    s4_previous_open <= in_previous_open;
    s4_fraction <= FRACTION_W'($signed(
        in_calibration
    )) + ((widen && in_gap[0]) ? FRACTION_W'(128) : FRACTION_W'(0));
    s4_calibration_up <= WHOLE_W'($signed(in_calibration) >>> 8) + WHOLE_W'(|in_calibration[7:0]);
    s4_cap <= in_start + TICK_W'($signed(in_calibration) >>> 8);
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
  logic [TICK_W-1:0] notice_ahead;
  logic [TICK_W-1:0] middle_less_cap;
  logic [TICK_W-1:0] capped;
  logic              notice_over_capped;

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
      out_valid <= 1'b0;
    end else begin
      out_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_channel       <= s7_channel;
    out_jumped        <= s7_jumped || jump;
    out_plan          <= s7_plan;
    out_first         <= s7_first;
    out_bounded       <= s7_bounded;
    out_kept          <= s7_kept;
    out_early         <= s7_early;
    out_late          <= s7_late;
    out_k             <= s7_k;
    out_coef_set      <= s7_coef_set;
    out_boundary      <= notice_over_capped ? s7_notice : capped;
    out_floor         <= s7_floor;
    out_end_kept      <= s7_end_kept;
    out_end_tick      <= s7_end_tick;
    out_open          <= s7_open;
    out_opened        <= s7_opened;
    out_previous_open <= s7_previous_open;
  end

endmodule
