// =============================================================================
// ftr_pdet_corr.sv
// Multiplierless preamble correlation and magnitude
// =============================================================================

module ftr_pdet_corr
  import ftr_pkg::*;
#(
    localparam int PAIR_W   = 2 * PDET_SAMPLE_W,
    localparam int ROW_W    = PDET_SYMS * PAIR_W,
    localparam int CORR_LOG2 = PDET_SAMPLE_W + $clog2(PDET_SYMS),
    localparam int HALF_W   = CORR_LOG2 + 1,
    localparam int SUM_W    = CORR_LOG2 + 2,
    localparam int MAG_W    = 2 * CORR_LOG2 + 2
) (
    input  logic                          clk,
    input  logic        [      ROW_W-1:0] in_row,
    input  logic        [2*PDET_SYMS-1:0] in_reference,
    output logic signed [      SUM_W-1:0] corr_i,
    output logic signed [      SUM_W-1:0] corr_q,
    output logic signed [     HALF_W-1:0] first_i,
    output logic signed [     HALF_W-1:0] first_q,
    output logic signed [     HALF_W-1:0] second_i,
    output logic signed [     HALF_W-1:0] second_q,
    output logic        [      MAG_W-1:0] magnitude
);

  localparam int TERM_W = PDET_SAMPLE_W + 2;
  localparam int GROUP = 4;
  localparam int GROUPS = PDET_SYMS / GROUP;
  localparam int HALF_GROUPS = GROUPS / 2;
  localparam int PART_W = TERM_W + $clog2(GROUP);
  localparam int SQUARE_W = 2 * CORR_LOG2 + 1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PART_W-1:0] part_t;

  // |corr| <= 2^CORR_LOG2, so the square fits SQUARE_W bits
  function automatic logic [SQUARE_W-1:0] square(input logic signed [SUM_W-1:0] value);
    logic signed [SQUARE_W-1:0] wide;
    wide = SQUARE_W'(value);
    return wide * wide;
  endfunction

  // ===========================================================================
  // Terms
  // ===========================================================================

  // conj(ref) * sample for a reference point (a + jb), a and b = +-1:
  // real = a*I + b*Q, imaginary = a*Q - b*I.

  term_t [PDET_SYMS-1:0] term_i;
  term_t [PDET_SYMS-1:0] term_q;
  term_t [PDET_SYMS-1:0] s4_term_i;
  term_t [PDET_SYMS-1:0] s4_term_q;

  always_comb begin
    for (int slot = 0; slot < PDET_SYMS; slot++) begin
      term_t sample_i;
      term_t sample_q;
      logic  i_negative;
      logic  q_negative;
      sample_i = TERM_W'($signed(in_row[slot*PAIR_W+:PDET_SAMPLE_W]));
      sample_q = TERM_W'($signed(in_row[slot*PAIR_W+PDET_SAMPLE_W+:PDET_SAMPLE_W]));
      i_negative = in_reference[2*slot];
      q_negative = in_reference[2*slot+1];
      term_i[slot] = (i_negative ? -sample_i : sample_i) + (q_negative ? -sample_q : sample_q);
      term_q[slot] = (i_negative ? -sample_q : sample_q) - (q_negative ? -sample_i : sample_i);
    end
  end

  always_ff @(posedge clk) begin
    s4_term_i <= term_i;
    s4_term_q <= term_q;
  end

  // ===========================================================================
  // Adder tree
  // ===========================================================================

  part_t [GROUPS-1:0] s5_part_i;
  part_t [GROUPS-1:0] s5_part_q;

  // two adder levels per stage on these narrow sums
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      s5_part_i[group] <= (PART_W'(s4_term_i[GROUP*group]) + PART_W'(s4_term_i[GROUP*group+1]))
          + (PART_W'(s4_term_i[GROUP*group+2]) + PART_W'(s4_term_i[GROUP*group+3]));
      s5_part_q[group] <= (PART_W'(s4_term_q[GROUP*group]) + PART_W'(s4_term_q[GROUP*group+1]))
          + (PART_W'(s4_term_q[GROUP*group+2]) + PART_W'(s4_term_q[GROUP*group+3]));
    end
  end

  logic signed [HALF_W-1:0] s6_first_i;
  logic signed [HALF_W-1:0] s6_first_q;
  logic signed [HALF_W-1:0] s6_second_i;
  logic signed [HALF_W-1:0] s6_second_q;

  function automatic logic signed [HALF_W-1:0] half_sum(input part_t [HALF_GROUPS-1:0] parts);
    return (HALF_W'(parts[0]) + HALF_W'(parts[1])) + (HALF_W'(parts[2]) + HALF_W'(parts[3]));
  endfunction

  always_ff @(posedge clk) begin
    s6_first_i  <= half_sum(s5_part_i[HALF_GROUPS-1:0]);
    s6_first_q  <= half_sum(s5_part_q[HALF_GROUPS-1:0]);
    s6_second_i <= half_sum(s5_part_i[GROUPS-1:HALF_GROUPS]);
    s6_second_q <= half_sum(s5_part_q[GROUPS-1:HALF_GROUPS]);
  end

  // ===========================================================================
  // Correlation and magnitude
  // ===========================================================================

  logic signed [SUM_W-1:0] s7_corr_i;
  logic signed [SUM_W-1:0] s7_corr_q;
  logic signed [HALF_W-1:0] s7_first_i;
  logic signed [HALF_W-1:0] s7_first_q;
  logic signed [HALF_W-1:0] s7_second_i;
  logic signed [HALF_W-1:0] s7_second_q;

  logic signed [SUM_W-1:0] s8_corr_i;
  logic signed [SUM_W-1:0] s8_corr_q;
  logic signed [HALF_W-1:0] s8_first_i;
  logic signed [HALF_W-1:0] s8_first_q;
  logic signed [HALF_W-1:0] s8_second_i;
  logic signed [HALF_W-1:0] s8_second_q;
  logic [SQUARE_W-1:0] s8_square_i;
  logic [SQUARE_W-1:0] s8_square_q;

  always_ff @(posedge clk) begin
    s7_corr_i   <= SUM_W'(s6_first_i) + SUM_W'(s6_second_i);
    s7_corr_q   <= SUM_W'(s6_first_q) + SUM_W'(s6_second_q);
    s7_first_i  <= s6_first_i;
    s7_first_q  <= s6_first_q;
    s7_second_i <= s6_second_i;
    s7_second_q <= s6_second_q;
  end

  always_ff @(posedge clk) begin
    s8_square_i <= square(s7_corr_i);
    s8_square_q <= square(s7_corr_q);
    s8_corr_i   <= s7_corr_i;
    s8_corr_q   <= s7_corr_q;
    s8_first_i  <= s7_first_i;
    s8_first_q  <= s7_first_q;
    s8_second_i <= s7_second_i;
    s8_second_q <= s7_second_q;
  end

  always_ff @(posedge clk) begin
    magnitude <= MAG_W'(s8_square_i) + MAG_W'(s8_square_q);
    corr_i    <= s8_corr_i;
    corr_q    <= s8_corr_q;
    first_i   <= s8_first_i;
    first_q   <= s8_first_q;
    second_i  <= s8_second_i;
    second_q  <= s8_second_q;
  end

endmodule
