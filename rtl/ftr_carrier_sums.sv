// =============================================================================
// ftr_carrier_sums.sv
// Preamble half sums for the carrier estimates
// =============================================================================

module ftr_carrier_sums
  import ftr_pkg::*;
#(
    parameter  int LANE          = 0,
    parameter  int LANE_CHANNELS = 16,
    parameter  int SUM_W         = 22,
    parameter  int HALF_W        = 5,
    parameter  int WALK_W        = 7,
    localparam int LC_W          = $clog2(LANE_CHANNELS)
) (
    input logic clk,
    input logic rst_n,

    // job start
    input logic                        start_take,
    input logic        [     LC_W-1:0] start_lc,
    input logic        [   HALF_W-1:0] start_half,
    input logic                        start_preset,
    input logic        [PRE_LEN_W-1:0] start_pre_length,
    input logic signed [    SUM_W-1:0] start_first_i,
    input logic signed [    SUM_W-1:0] start_first_q,
    input logic signed [    SUM_W-1:0] start_second_i,
    input logic signed [    SUM_W-1:0] start_second_q,

    // symbol in C1
    input logic             symbol_valid,
    input logic  [LC_W-1:0] symbol_lc,
    input logic             symbol_start_pass,
    input logic             symbol_start_last,
    input logic             symbol_second,
    input logic             symbol_second_last,
    input logic             symbol_zero,
    input qpsk_t            symbol_pre_symbol,
    input iq_t              symbol_soft,
    input iq_t              symbol_derivative,

    output logic [LANE_CHANNELS-1:0][HALF_W-1:0] half,

    // launch to the estimator
    output logic                        launch_valid,
    output logic        [CHANNEL_W-1:0] launch_channel,
    output logic        [   HALF_W-1:0] launch_half,
    output logic                        launch_second,
    output logic signed [   WALK_W-1:0] launch_walk,
    output logic                        launch_first_present,
    output logic                        launch_second_present,
    output logic signed [    SUM_W-1:0] launch_first_i,
    output logic signed [    SUM_W-1:0] launch_first_q,
    output logic signed [    SUM_W-1:0] launch_second_i,
    output logic signed [    SUM_W-1:0] launch_second_q,
    output logic signed [    SUM_W-1:0] launch_slope_first_i,
    output logic signed [    SUM_W-1:0] launch_slope_first_q,
    output logic signed [    SUM_W-1:0] launch_slope_second_i,
    output logic signed [    SUM_W-1:0] launch_slope_second_q
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int TERM_W = SAMPLE_W + 1;
  localparam int PASS_INDEX_W = 6;

  // ===========================================================================
  // Context
  // ===========================================================================

  logic        [LANE_CHANNELS-1:0]                   preset;
  logic        [LANE_CHANNELS-1:0][   PRE_LEN_W-1:0] pre_length;
  logic        [LANE_CHANNELS-1:0]                   first_present;
  logic        [LANE_CHANNELS-1:0]                   second_present;
  logic        [LANE_CHANNELS-1:0][PASS_INDEX_W-1:0] pass_index;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] first_i;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] first_q;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] second_i;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] second_q;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] slope_first_i;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] slope_first_q;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] slope_second_i;
  logic signed [LANE_CHANNELS-1:0][       SUM_W-1:0] slope_second_q;

  // ===========================================================================
  // Terms (stage C2)
  // ===========================================================================

  // The start pass fills S1, S2, B1 and B2 at t0. The last 2h held symbols
  // refill S1 and S2 at t0 + e0 for the second estimate, and the tracked symbol,
  // the last of them, launches it.
  // conj(c) s with c = +-1 +-j takes sign changes and one add per axis.
  logic                                              term_valid;
  logic                                              term_add;
  logic                                              term_start;
  logic                                              term_launch;
  logic                                              term_second;
  logic                                              term_zero;
  logic        [         LC_W-1:0]                   term_lc;
  logic signed [       TERM_W-1:0]                   term_i;
  logic signed [       TERM_W-1:0]                   term_q;
  logic signed [       TERM_W-1:0]                   slope_term_i;
  logic signed [       TERM_W-1:0]                   slope_term_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= symbol_valid && (symbol_start_pass || symbol_second || symbol_second_last);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TERM_W-1:0] soft_i;
    logic signed [TERM_W-1:0] soft_q;
    logic signed [TERM_W-1:0] slope_i;
    logic signed [TERM_W-1:0] slope_q;
    soft_i  = TERM_W'(symbol_soft.i);
    soft_q  = TERM_W'(symbol_soft.q);
    slope_i = TERM_W'(symbol_derivative.i);
    slope_q = TERM_W'(symbol_derivative.q);
    term_add <= symbol_start_pass || symbol_second;
    term_start <= symbol_start_pass;
    term_launch <= symbol_start_last || symbol_second_last;
    term_second <= symbol_second_last;
    term_zero <= symbol_zero;
    term_lc <= symbol_lc;
    term_i <= (symbol_pre_symbol[0] ? -soft_i : soft_i) + (symbol_pre_symbol[1] ? -soft_q : soft_q);
    term_q <= (symbol_pre_symbol[0] ? -soft_q : soft_q) - (symbol_pre_symbol[1] ? -soft_i : soft_i);
    slope_term_i <= (symbol_pre_symbol[0] ? -slope_i : slope_i)
        + (symbol_pre_symbol[1] ? -slope_q : slope_q);
    slope_term_q <= (symbol_pre_symbol[0] ? -slope_q : slope_q)
        - (symbol_pre_symbol[1] ? -slope_i : slope_i);
  end

  // ===========================================================================
  // Sums (stage C3)
  // ===========================================================================

  // Read, add and write in one stage, so terms of one channel may come in
  // consecutive cycles. A one-symbol pass adds its symbol to both halves.
  logic                    in_first;
  logic                    in_second;
  logic                    pass_end;
  logic signed [SUM_W-1:0] first_i_next;
  logic signed [SUM_W-1:0] first_q_next;
  logic signed [SUM_W-1:0] second_i_next;
  logic signed [SUM_W-1:0] second_q_next;

  assign in_first = term_add && !preset[term_lc]
      && (pass_index[term_lc] < PASS_INDEX_W'(half[term_lc]));
  assign in_second = term_add && !preset[term_lc]
      && ((!in_first && (pass_index[term_lc] < PASS_INDEX_W'({half[term_lc], 1'b0})))
          || (term_start && term_launch && (pass_index[term_lc] == '0)));
  assign pass_end = term_valid && term_launch && term_start;
  assign first_i_next = first_i[term_lc] + (in_first ? SUM_W'(term_i) : '0);
  assign first_q_next = first_q[term_lc] + (in_first ? SUM_W'(term_q) : '0);
  assign second_i_next = second_i[term_lc] + (in_second ? SUM_W'(term_i) : '0);
  assign second_q_next = second_q[term_lc] + (in_second ? SUM_W'(term_q) : '0);

  // Derivative sums over the start symbols that enter the ranging sums (n < L - 1)
  logic                    in_ranging;
  logic signed [SUM_W-1:0] slope_first_i_next;
  logic signed [SUM_W-1:0] slope_first_q_next;
  logic signed [SUM_W-1:0] slope_second_i_next;
  logic signed [SUM_W-1:0] slope_second_q_next;

  assign in_ranging = term_start && !preset[term_lc]
      && ((PRE_LEN_W + 1)'(pass_index[term_lc]) + (PRE_LEN_W + 1)'(1) < (PRE_LEN_W + 1)'(pre_length[term_lc]));
  assign slope_first_i_next = slope_first_i[term_lc]
      + ((in_first && in_ranging) ? SUM_W'(slope_term_i) : '0);
  assign slope_first_q_next = slope_first_q[term_lc]
      + ((in_first && in_ranging) ? SUM_W'(slope_term_q) : '0);
  assign slope_second_i_next = slope_second_i[term_lc]
      + ((in_second && !in_first && in_ranging) ? SUM_W'(slope_term_i) : '0);
  assign slope_second_q_next = slope_second_q[term_lc]
      + ((in_second && !in_first && in_ranging) ? SUM_W'(slope_term_q) : '0);

  // ===========================================================================
  // Launch
  // ===========================================================================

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
    launch_walk <= term_second ? -WALK_W'(3 * half[term_lc] + HALF_W'(1))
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
  // Context update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (start_take) begin
      half[start_lc] <= start_half;
      preset[start_lc] <= start_preset;
      first_present[start_lc] <= start_preset;
      pre_length[start_lc] <= start_pre_length;
      slope_first_i[start_lc] <= '0;
      slope_first_q[start_lc] <= '0;
      slope_second_i[start_lc] <= '0;
      slope_second_q[start_lc] <= '0;
      second_present[start_lc] <= start_preset;
      pass_index[start_lc] <= '0;
      first_i[start_lc] <= start_first_i;
      first_q[start_lc] <= start_first_q;
      second_i[start_lc] <= start_second_i;
      second_q[start_lc] <= start_second_q;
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
  end

endmodule
