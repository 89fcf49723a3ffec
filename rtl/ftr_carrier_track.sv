// =============================================================================
// ftr_carrier_track.sv
// Carrier phase tracking on data and held preamble
// =============================================================================

module ftr_carrier_track
  import ftr_pkg::*;
#(
    parameter  int LANE_CHANNELS = 16,
    parameter  int HALF_W        = 5,
    localparam int LC_W          = $clog2(LANE_CHANNELS),
    localparam int TURN_W        = 32,
    localparam int SCALE_W       = 16
) (
    input logic clk,
    input logic rst_n,

    // job start
    input logic                    start_take,
    input logic [        LC_W-1:0] start_lc,
    input logic [GAIN_SHIFT_W-1:0] start_kc_phase,
    input logic [GAIN_SHIFT_W-1:0] start_kc_freq,
    input logic                    start_line,

    // held pick, seven cycles ahead of its interpolants
    input logic            pick_valid,
    input logic [LC_W-1:0] pick_lc,

    // derotated symbol in C4 with its context
    input logic                                  symbol_valid,
    input logic  [         LC_W-1:0]             symbol_lc,
    input logic                                  symbol_start_pass,
    input logic                                  symbol_held,
    input logic                                  symbol_preamble,
    input logic                                  symbol_zero,
    input logic                                  symbol_track,
    input qpsk_t                                 symbol_pre_symbol,
    input iq_t                                   symbol_on_time,
    input logic  [       TURN_W-1:0]             symbol_theta,
    input logic  [       TURN_W-1:0]             symbol_freq,
    input logic  [      SCALE_W-1:0]             symbol_scale,
    input logic  [ GAIN_SHIFT_W-1:0]             symbol_kc_phase,
    input logic  [ GAIN_SHIFT_W-1:0]             symbol_kc_freq,
    input logic  [       TURN_W-1:0]             symbol_issue_phase,
    input logic  [LANE_CHANNELS-1:0][HALF_W-1:0] half,

    // phase and frequency update (U1)
    output logic              update_valid,
    output logic [  LC_W-1:0] update_lc,
    output logic              update_held,
    output logic [TURN_W-1:0] update_theta,
    output logic [TURN_W-1:0] update_freq,

    // held block correction (A2)
    output logic              add_valid,
    output logic [  LC_W-1:0] add_lc,
    output logic [TURN_W-1:0] add_phase,
    output logic [TURN_W-1:0] add_freq,

    // next phasor
    output logic            rotate_valid,
    output logic [LC_W-1:0] rotate_lc,
    output iq_t             rotate_phasor
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int ERROR_W = SAMPLE_W + 1;
  localparam int ROTATE_ANGLE_W = 20;
  localparam int ROTATE_ITERATIONS = 14;
  localparam int PASS_INDEX_W = 6;
  localparam int HALF_MAX = 16;

  // Phase error of a QPSK decision is about 11585 per radian. Shifted up by 15
  // it is about half a unit of 2^-32 turn per radian before the loop gain.
  localparam int PHASE_ERROR_SHIFT = 15;

  // Held preamble tracking sums the errors of blocks of five held symbols and
  // applies block k after the pick of the last symbol of block k + 1. Five
  // picks at least three cycles apart outlast the 13 cycles from a pick to its
  // error, so the delay does not depend on the lane's load.
  localparam int BLOCK = 5;
  localparam int BLOCK_SLOT_W = 3;
  localparam int BLOCK_SUM_W = ERROR_W + 3;

  // Held preamble gains. The block loop is stable at twice the nominal
  // detector gain only for KC_PHASE 3 or 4 with KC_FREQ from 2 KC_PHASE + 1 to
  // 2 KC_PHASE + 3, so the profile's gains are clamped to that range. GAIN_OFF
  // on the phase term switches the held tracking off.
  localparam logic [GAIN_SHIFT_W-1:0] HELD_PHASE_MIN = GAIN_SHIFT_W'(3);
  localparam logic [GAIN_SHIFT_W-1:0] HELD_PHASE_MAX = GAIN_SHIFT_W'(4);

  // Line correction of a preamble longer than 33 symbols. The errors of held
  // symbols 0 to 11 and 12 to 23 form two half sums, and the line through
  // them is added at the pick of symbol 28, so that symbols 29 and up take
  // it. Each error is weighted as it is summed, in 2^-32 turn with e / 11,585
  // read as radians: the phase at symbol 29 is (47 H2 - 23 H1) / 288 and the
  // frequency (H2 - H1) / 144.
  localparam int LINE_HALF = 12;
  localparam int LINE_PICK = 28;
  localparam int PICK_INDEX_W = 5;
  localparam logic signed [TURN_W-1:0] LINE_PHASE_FIRST = -TURN_W'(4712);
  localparam logic signed [TURN_W-1:0] LINE_PHASE_SECOND = TURN_W'(9629);
  localparam logic signed [TURN_W-1:0] LINE_FREQ_STEP = TURN_W'(410);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef struct packed {
    logic                    parity;
    logic [BLOCK_SLOT_W-1:0] slot;
  } block_count_t;

  // Written out because a bare '0 in a conditional would make the shift logical.
  function automatic logic signed [TURN_W-1:0] gain_shift(input logic signed [TURN_W-1:0] value,
                                                          input logic [GAIN_SHIFT_W-1:0] gain);
    if (gain == GAIN_OFF) begin
      return '0;
    end
    return value >>> gain;
  endfunction

  // Slot within the block of five, and the parity of the block
  function automatic block_count_t block_step(input block_count_t count);
    block_count_t next;
    next = count;
    if (count.slot == BLOCK_SLOT_W'(BLOCK - 1)) begin
      next.slot   = '0;
      next.parity = !count.parity;
    end else begin
      next.slot = count.slot + BLOCK_SLOT_W'(1);
    end
    return next;
  endfunction

  // ===========================================================================
  // Context
  // ===========================================================================

  logic         [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  held_kc_phase;
  logic         [LANE_CHANNELS-1:0][GAIN_SHIFT_W-1:0]                  held_kc_freq;
  logic         [LANE_CHANNELS-1:0][PASS_INDEX_W-1:0]                  held_index;
  block_count_t [LANE_CHANNELS-1:0]                                    pick_count;
  block_count_t [LANE_CHANNELS-1:0]                                    derot_count;
  logic signed  [LANE_CHANNELS-1:0][             1:0][BLOCK_SUM_W-1:0] block_sum;
  logic         [LANE_CHANNELS-1:0]                                    line_on;
  logic         [LANE_CHANNELS-1:0][PICK_INDEX_W-1:0]                  pick_index;
  logic signed  [LANE_CHANNELS-1:0][      TURN_W-1:0]                  line_phase;
  logic signed  [LANE_CHANNELS-1:0][      TURN_W-1:0]                  line_freq;

  // ===========================================================================
  // Held gains of a new job
  // ===========================================================================

  logic         [ GAIN_SHIFT_W-1:0]                                    start_held_phase;
  logic         [ GAIN_SHIFT_W-1:0]                                    start_held_freq;

  always_comb begin
    logic [GAIN_SHIFT_W-1:0] phase_gain;
    logic [GAIN_SHIFT_W-1:0] freq_gain;
    logic [GAIN_SHIFT_W-1:0] freq_min;
    phase_gain = start_kc_phase;
    freq_gain  = start_kc_freq;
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
    if (start_kc_phase == GAIN_OFF) begin
      start_held_phase = GAIN_OFF;
      start_held_freq  = GAIN_OFF;
    end else begin
      start_held_phase = phase_gain;
      start_held_freq  = freq_gain;
    end
  end

  // ===========================================================================
  // Phase error (stage U1)
  // ===========================================================================

  logic                           u1_parity;
  logic signed [     ERROR_W-1:0] u1_error;
  logic        [      TURN_W-1:0] u1_issue;
  logic        [      TURN_W-1:0] u1_theta;
  logic        [      TURN_W-1:0] u1_freq;
  logic        [     SCALE_W-1:0] u1_scale;
  logic        [GAIN_SHIFT_W-1:0] u1_kc_phase;
  logic        [GAIN_SHIFT_W-1:0] u1_kc_freq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= symbol_valid && !symbol_start_pass;
    end
  end

  // Im(y * conj(d)), with d the hard decision on each axis, or on a held
  // symbol its known preamble symbol. Held symbols below 2h give no error,
  // because the start pass already spans them.
  qpsk_t                     reference;
  logic                      held_tracked;
  logic                      held_line;
  logic signed [ERROR_W-1:0] symbol_error;

  assign reference = symbol_held ? symbol_pre_symbol
      : {symbol_on_time.q[SAMPLE_W-1], symbol_on_time.i[SAMPLE_W-1]};
  assign held_tracked = symbol_held
      && (held_index[symbol_lc] >= PASS_INDEX_W'({half[symbol_lc], 1'b0}));
  assign held_line = symbol_held && (held_index[symbol_lc] < PASS_INDEX_W'(2 * LINE_HALF));
  assign symbol_error = (reference[0] ? -ERROR_W'(symbol_on_time.q) : ERROR_W'(symbol_on_time.q))
      - (reference[1] ? -ERROR_W'(symbol_on_time.i) : ERROR_W'(symbol_on_time.i));

  always_ff @(posedge clk) begin
    update_lc <= symbol_lc;
    update_held <= symbol_held;
    u1_issue <= symbol_issue_phase;
    u1_parity <= derot_count[symbol_lc].parity;
    u1_theta <= symbol_theta;
    u1_freq <= symbol_freq;
    u1_scale <= symbol_scale;
    u1_kc_phase <= symbol_kc_phase;
    u1_kc_freq <= symbol_kc_freq;
    if ((held_tracked || (symbol_track && !symbol_preamble && !symbol_held)) && !symbol_zero) begin
      u1_error <= symbol_error;
    end else begin
      u1_error <= '0;
    end
  end

  logic signed [TURN_W-1:0] phase_error;
  logic signed [TURN_W-1:0] phase_step;
  logic signed [TURN_W-1:0] freq_step;

  assign phase_error  = TURN_W'(u1_error) <<< PHASE_ERROR_SHIFT;
  assign phase_step   = gain_shift(phase_error, u1_kc_phase);
  assign freq_step    = gain_shift(phase_error, u1_kc_freq);
  assign update_freq  = u1_freq + freq_step;
  // The tracked symbol leaves the issue phase to the loop symbols. Blocks not
  // yet applied are dropped.
  assign update_theta = update_held ? u1_issue : u1_theta + u1_freq + phase_step;

  // ===========================================================================
  // Line sums (stage L1 weight, sum in the next cycle)
  // ===========================================================================

  logic                      u1_line;
  logic                      u1_line_second;
  logic signed [ERROR_W-1:0] u1_line_error;
  logic                      line_valid;
  logic        [   LC_W-1:0] line_lc;
  logic signed [ TURN_W-1:0] line_phase_term;
  logic signed [ TURN_W-1:0] line_freq_term;
  logic signed [ TURN_W-1:0] line_phase_first;
  logic signed [ TURN_W-1:0] line_phase_second;
  logic signed [ TURN_W-1:0] line_freq_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u1_line    <= 1'b0;
      line_valid <= 1'b0;
    end else begin
      u1_line    <= symbol_valid && held_line;
      line_valid <= u1_line;
    end
  end

  always_ff @(posedge clk) begin
    u1_line_second <= (held_index[symbol_lc] >= PASS_INDEX_W'(LINE_HALF));
    u1_line_error  <= (line_on[symbol_lc] && !symbol_zero) ? symbol_error : '0;
  end

  assign line_phase_first  = TURN_W'(u1_line_error) * LINE_PHASE_FIRST;
  assign line_phase_second = TURN_W'(u1_line_error) * LINE_PHASE_SECOND;
  assign line_freq_product = TURN_W'(u1_line_error) * LINE_FREQ_STEP;

  always_ff @(posedge clk) begin
    line_lc         <= update_lc;
    line_phase_term <= u1_line_second ? line_phase_second : line_phase_first;
    line_freq_term  <= u1_line_second ? line_freq_product : -line_freq_product;
  end

  // ===========================================================================
  // Held block correction (stages A1 read and shift, A2 add)
  // ===========================================================================

  // The line is read at a pick that never reads a block, so both share the add.
  logic                     apply_valid;
  logic                     apply_line;
  logic        [  LC_W-1:0] apply_lc;
  logic                     apply_parity;
  logic signed [TURN_W-1:0] apply_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      apply_line  <= 1'b0;
      add_valid   <= 1'b0;
    end else begin
      apply_valid <= pick_valid && (pick_count[pick_lc].slot == BLOCK_SLOT_W'(BLOCK - 1));
      apply_line  <= pick_valid && line_on[pick_lc]
          && (pick_index[pick_lc] == PICK_INDEX_W'(LINE_PICK));
      add_valid <= apply_valid || apply_line;
    end
  end

  assign apply_error = TURN_W'(block_sum[apply_lc][apply_parity]) <<< PHASE_ERROR_SHIFT;

  always_ff @(posedge clk) begin
    apply_lc     <= pick_lc;
    apply_parity <= !pick_count[pick_lc].parity;
    add_lc       <= apply_lc;
    if (apply_line) begin
      add_phase <= line_phase[apply_lc];
      add_freq  <= line_freq[apply_lc];
    end else begin
      add_phase <= gain_shift(apply_error, held_kc_phase[apply_lc]);
      add_freq  <= gain_shift(apply_error, held_kc_freq[apply_lc]);
    end
  end

  // ===========================================================================
  // Phasor rotation (stage U2 and the CORDIC)
  // ===========================================================================

  logic                      u2_valid;
  logic [          LC_W-1:0] u2_lc;
  logic [       SCALE_W-1:0] u2_scale;
  logic [ROTATE_ANGLE_W-1:0] u2_theta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
    end else begin
      u2_valid <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    u2_lc    <= update_lc;
    u2_scale <= u1_scale;
    u2_theta <= update_theta[TURN_W-1-:ROTATE_ANGLE_W];
  end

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

  assign rotate_phasor = '{q: SAMPLE_W'(rotate_q), i: SAMPLE_W'(rotate_i)};

  // ===========================================================================
  // Context update
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      pick_count[pick_lc] <= block_step(pick_count[pick_lc]);
      if (pick_index[pick_lc] != '1) begin
        pick_index[pick_lc] <= pick_index[pick_lc] + PICK_INDEX_W'(1);
      end
    end

    // A missing symbol of the first 24 leaves the line out.
    if (symbol_valid && held_line && symbol_zero) begin
      line_on[symbol_lc] <= 1'b0;
    end

    if (line_valid) begin
      line_phase[line_lc] <= line_phase[line_lc] + line_phase_term;
      line_freq[line_lc]  <= line_freq[line_lc] + line_freq_term;
    end

    if (symbol_valid && symbol_held) begin
      if (held_index[symbol_lc] != PASS_INDEX_W'(2 * HALF_MAX)) begin
        held_index[symbol_lc] <= held_index[symbol_lc] + PASS_INDEX_W'(1);
      end
      derot_count[symbol_lc] <= block_step(derot_count[symbol_lc]);
    end

    if (update_valid && update_held) begin
      block_sum[update_lc][u1_parity] <= block_sum[update_lc][u1_parity] + BLOCK_SUM_W'(u1_error);
    end

    if (apply_valid) begin
      block_sum[apply_lc][apply_parity] <= '0;
    end

    if (start_take) begin
      held_kc_phase[start_lc] <= start_held_phase;
      held_kc_freq[start_lc]  <= start_held_freq;
      held_index[start_lc]    <= '0;
      derot_count[start_lc]   <= '0;
      pick_count[start_lc]    <= '0;
      block_sum[start_lc]     <= '0;
      pick_index[start_lc]    <= '0;
      line_on[start_lc]       <= start_line && (start_kc_phase != GAIN_OFF);
      line_phase[start_lc]    <= '0;
      line_freq[start_lc]     <= '0;
    end
  end

endmodule
