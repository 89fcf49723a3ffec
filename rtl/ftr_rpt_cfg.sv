// =============================================================================
// ftr_rpt_cfg.sv
// Configuration registers and their outputs
// =============================================================================

module ftr_rpt_cfg
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic                  write_valid,
    // Every register is a whole word, so addr[1:0] is not decoded.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [APB_ADDR_W-1:0] addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] wdata,
    input  logic [           3:0] strb,
    output logic                  hit,
    output logic [APB_DATA_W-1:0] rdata,

    // commands and configuration
    output logic    stats_clear,
    ftr_cfg_if.regs cfg
);

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int WORD_W = APB_DATA_W;
  localparam int PRE_WORDS = PRE_STORE_SYMS * 2 / WORD_W;
  localparam int PRE_INDEX_W = $clog2(PRE_WORDS);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // block control, offsets within page 0x00
  localparam logic [7:0] OFS_CTRL = 8'h10;
  localparam logic [7:0] OFS_JUMP_LO = 8'h14;
  localparam logic [7:0] OFS_JUMP_HI = 8'h18;
  localparam logic [7:0] OFS_JUMP_CMD = 8'h1C;

  // pages and areas
  localparam logic [7:0] PAGE_BLOCK = 8'h00;
  localparam logic [7:0] PAGE_SERVO = 8'h01;
  localparam logic [7:0] PAGE_LINK = 8'h02;
  localparam logic [6:0] AREA_CHAN = 7'h02;
  localparam logic [5:0] AREA_PROF = 6'h02;
  localparam logic [7:0] PAGE_COEF = 8'h0C;
  localparam logic [7:0] PAGE_PRE = 8'h10;

  // word counts
  localparam int SERVO_WORDS = 6;
  localparam int BURST_WORDS = 3;
  localparam logic [7:0] OFS_BURST = 8'h40;
  localparam int LINK_WORDS = 2;
  localparam int CHAN_WORDS = 3;

  // profile words
  localparam int PROF_MODE = 0;
  localparam int PROF_PREAMBLE = 1;
  localparam int PROF_WINDOW = 2;
  localparam int PROF_DETECT = 3;
  localparam int PROF_LOOP = 4;
  localparam int PROF_CARRIER = 5;
  localparam int PROF_GAINS = 6;
  localparam int PROF_RANGING = 7;
  localparam int PROF_START = 8;
  localparam int PROF_WORDS = 9;

  // masks and reset values
  localparam logic [WORD_W-1:0] CTRL_MASK = 32'h0000_0011;
  localparam logic [WORD_W-1:0] CTRL_RESET = 32'h0000_0001;
  localparam int CTRL_SERVO_ENABLE = 0;
  localparam int CTRL_PREFERRED_LINK = 4;
  localparam int CTRL_STATS_CLEAR = 8;
  localparam logic [WORD_W-1:0] JUMP_HI_MASK = 32'h0000_FFFF;

  localparam logic [SERVO_WORDS-1:0][WORD_W-1:0] SERVO_MASK = {
    32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  localparam logic [SERVO_WORDS-1:0][WORD_W-1:0] SERVO_RESET = {
    32'h0000_0FBB, 32'h0000_4040, 32'h0000_D683, 32'h0020_0000, 32'h0000_029F, 32'h0005_1EB8
  };

  localparam logic [BURST_WORDS-1:0][WORD_W-1:0] BURST_MASK = {
    32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_071F
  };
  localparam logic [BURST_WORDS-1:0][WORD_W-1:0] BURST_RESET = {
    32'h0000_0100, 32'h0000_2000, 32'h0000_060A
  };

  localparam logic [LINK_WORDS-1:0][WORD_W-1:0] LINK_MASK = {32'hFFFF_FFFF, 32'h0000_FF01};
  localparam logic [LINK_WORDS-1:0][WORD_W-1:0] LINK_RESET = {32'h0000_0000, 32'h0000_0401};

  localparam logic [CHAN_WORDS-1:0][WORD_W-1:0] CHAN_MASK = {
    32'h0000_FFFF, 32'h00FF_FFFF, 32'h0000_0071
  };
  localparam logic [CHAN_WORDS-1:0][WORD_W-1:0] CHAN_RESET = {
    32'h0000_0000, 32'h0000_0000, 32'h0000_0001
  };

  typedef struct packed {
    logic [WORD_W-1:0] mask;
    logic [WORD_W-1:0] reset;
  } word_spec_t;

  // PROF_START resets to the PROF_RANGING constants, because the two sums agree for the reset
  // preamble of 32 symbols. K of PROF_MODE is set per profile by profile_reset.
  localparam word_spec_t PROF_SPEC[PROF_WORDS] = '{
      PROF_MODE: '{32'h0000_3737, 32'h0000_0010},
      PROF_PREAMBLE: '{32'h01FF_03FF, 32'h0020_0000},
      PROF_WINDOW: '{32'h0000_FFFF, 32'h0000_0404},
      PROF_DETECT: '{32'hFFFF_FFFF, 32'h8080_0100},
      PROF_LOOP: '{32'h0000_FFFF, 32'h0000_9573},
      PROF_CARRIER: '{32'h0000_00FF, 32'h0000_0083},
      PROF_GAINS: '{32'hFFFF_FFFF, {RANGE_GAIN_RESET, DETECTOR_GAIN_RESET}},
      PROF_RANGING: '{32'hFFFF_FFFF, {RANGE_OFFSET_RESET, RANGE_SLOPE_RESET}},
      PROF_START: '{32'hFFFF_FFFF, {RANGE_OFFSET_RESET, RANGE_SLOPE_RESET}}
  };

  // Root-raised-cosine sets of unit energy, centre tap first.
  localparam logic [MF_UNIQUE-1:0][COEF_W-1:0] COEF_ROLLOFF_25 = {
    16'sd246, -16'sd212, -16'sd435, 16'sd757, 16'sd615, -16'sd1973, -16'sd744, 16'sd7205, 16'sd12379
  };
  localparam logic [MF_UNIQUE-1:0][COEF_W-1:0] COEF_ROLLOFF_50 = {
    -16'sd117, 16'sd124, 16'sd35, -16'sd174, 16'sd492, -16'sd869, -16'sd1229, 16'sd6704, 16'sd13169
  };
  localparam logic [MF_UNIQUE-1:0][COEF_W-1:0] COEF_ROLLOFF_100 = {
    -16'sd58, 16'sd76, -16'sd103, 16'sd149, -16'sd234, 16'sd421, -16'sd983, 16'sd4917, 16'sd14751
  };
  localparam logic [COEF_SETS-1:0][MF_UNIQUE-1:0][COEF_W-1:0] COEF_RESET = {
    COEF_ROLLOFF_25, COEF_ROLLOFF_100, COEF_ROLLOFF_50, COEF_ROLLOFF_25
  };

  // Ranging lags of the same sets, LAG_1 in the low half of word 0
  localparam int LAG_WORDS = RANGE_LAGS / 2;
  localparam logic [3:0] LAG_FIRST = 4'(MF_UNIQUE);
  localparam logic [LAG_WORDS-1:0][WORD_W-1:0] LAG_ROLLOFF_25 = {
    {-16'sd8, -16'sd52}, {16'sd171, -16'sd391}, {16'sd760, -16'sd1374}, {16'sd2830, -16'sd10140}
  };
  localparam logic [LAG_WORDS-1:0][WORD_W-1:0] LAG_ROLLOFF_50 = {
    {-16'sd1, -16'sd23}, {-16'sd18, 16'sd158}, {-16'sd141, -16'sd575}, {16'sd2681, -16'sd10281}
  };
  localparam logic [LAG_WORDS-1:0][WORD_W-1:0] LAG_ROLLOFF_100 = {
    {16'sd0, 16'sd3}, {16'sd13, 16'sd50}, {-16'sd30, -16'sd82}, {-16'sd342, -16'sd7773}
  };
  localparam logic [COEF_SETS-1:0][LAG_WORDS-1:0][WORD_W-1:0] LAG_RESET = {
    LAG_ROLLOFF_25, LAG_ROLLOFF_100, LAG_ROLLOFF_50, LAG_ROLLOFF_25
  };

  // preamble reset, maximum-length sequence of 1 + D^6 + D^7
  localparam int PRBS_SEED_BITS = 7;
  localparam int PRBS_TAP_NEAR = 6;
  localparam int PRBS_TAP_FAR = 7;

  function automatic logic [PRE_WORDS-1:0][WORD_W-1:0] preamble_reset();
    logic [PRE_WORDS*WORD_W-1:0] bits;
    bits = '0;
    for (int n = 0; n < PRE_WORDS * WORD_W; n++) begin
      if (n < PRBS_SEED_BITS) begin
        bits[n] = 1'b1;
      end else begin
        bits[n] = bits[n-PRBS_TAP_NEAR] ^ bits[n-PRBS_TAP_FAR];
      end
    end
    return bits;
  endfunction

  function automatic logic [PROF_WORDS-1:0][WORD_W-1:0] profile_reset(input int profile);
    logic [PROF_WORDS-1:0][WORD_W-1:0] words;
    for (int w = 0; w < PROF_WORDS; w++) begin
      words[w] = PROF_SPEC[w].reset;
    end
    words[PROF_MODE][K_W-1:0] = K_W'((profile % K_MAX) + K_MIN);
    return words;
  endfunction

  function automatic profile_t profile_fields(input logic [PROF_WORDS-1:0][WORD_W-1:0] words);
    profile_t f;
    f.k             = words[PROF_MODE][2:0];
    f.modulation    = modulation_e'(words[PROF_MODE][5:4]);
    f.detector      = ted_e'(words[PROF_MODE][10:8]);
    f.coef_set      = words[PROF_MODE][13:12];
    f.pre_offset    = words[PROF_PREAMBLE][9:0];
    f.pre_length    = words[PROF_PREAMBLE][24:16];
    f.window_pre    = words[PROF_WINDOW][7:0];
    f.window_post   = words[PROF_WINDOW][15:8];
    f.energy_thr    = words[PROF_DETECT][15:0];
    f.peak_thr      = words[PROF_DETECT][23:16];
    f.collision_thr = words[PROF_DETECT][31:24];
    f.kp_pre        = words[PROF_LOOP][3:0];
    f.ki_pre        = words[PROF_LOOP][7:4];
    f.kp_data       = words[PROF_LOOP][11:8];
    f.ki_data       = words[PROF_LOOP][15:12];
    f.kc_phase      = words[PROF_CARRIER][3:0];
    f.kc_freq       = words[PROF_CARRIER][7:4];
    f.detector_gain = words[PROF_GAINS][15:0];
    f.range_gain    = words[PROF_GAINS][31:16];
    f.range_slope   = words[PROF_RANGING][15:0];
    f.range_offset  = words[PROF_RANGING][31:16];
    f.start_slope   = words[PROF_START][15:0];
    f.start_offset  = words[PROF_START][31:16];
    return f;
  endfunction

  localparam logic [PRE_WORDS-1:0][WORD_W-1:0] PRE_RESET = preamble_reset();

  function automatic logic [WORD_W-1:0] merge(
      input logic [WORD_W-1:0] old, input logic [WORD_W-1:0] data, input logic [3:0] byte_enable,
      input logic [WORD_W-1:0] mask);
    logic [WORD_W-1:0] enable;
    enable = {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}}
        & mask;
    return (old & ~enable) | (data & enable);
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [            7:0] page;
  logic [            7:0] offset;
  logic                   in_block;
  logic                   in_servo;
  logic                   in_burst;
  logic                   in_link;
  logic                   in_chan;
  logic                   in_prof;
  logic                   in_coef;
  logic                   in_lag;
  logic                   in_pre;
  logic [            2:0] servo_sel;
  logic [            1:0] burst_sel;
  logic                   link_index;
  logic [            2:0] link_sel;
  logic [  CHANNEL_W-1:0] chan_index;
  logic [            1:0] chan_sel;
  logic [  PROFILE_W-1:0] prof_index;
  logic [            3:0] prof_sel;
  logic [ COEF_SET_W-1:0] coef_set;
  logic [            3:0] coef_index;
  logic [            3:0] lag_index;
  logic [PRE_INDEX_W-1:0] pre_index;

  assign page = addr[15:8];
  assign offset = {addr[7:2], 2'b00};
  assign servo_sel = offset[4:2];
  assign burst_sel = offset[3:2];
  assign link_index = addr[5];
  assign link_sel = addr[4:2];
  assign chan_index = addr[8:4];
  assign chan_sel = addr[3:2];
  assign prof_index = addr[9:6];
  assign prof_sel = addr[5:2];
  assign coef_set = addr[7:6];
  assign coef_index = addr[5:2];
  assign lag_index = coef_index - LAG_FIRST;
  assign pre_index = addr[PRE_INDEX_W+1:2];

  assign in_block = (page == PAGE_BLOCK)
      && (offset == OFS_CTRL || offset == OFS_JUMP_LO || offset == OFS_JUMP_HI
          || offset == OFS_JUMP_CMD);
  assign in_servo = (page == PAGE_SERVO) && (offset < 8'(4 * SERVO_WORDS));
  assign in_burst = (page == PAGE_SERVO) && (offset >= OFS_BURST)
      && (offset < OFS_BURST + 8'(4 * BURST_WORDS));
  assign in_link = (page == PAGE_LINK) && (addr[7:6] == 2'd0) && ({1'b0, link_index} < 2'(LINKS))
      && (link_sel < 3'(LINK_WORDS));
  assign in_chan = (addr[15:9] == AREA_CHAN) && ({1'b0, chan_index} < 6'(CHANNELS))
      && (chan_sel < 2'(CHAN_WORDS));
  assign in_prof = (addr[15:10] == AREA_PROF) && ({1'b0, prof_sel} < 5'(PROF_WORDS));
  assign in_coef = (page == PAGE_COEF) && (coef_index < 4'(MF_UNIQUE));
  assign in_lag = (page == PAGE_COEF) && (coef_index >= LAG_FIRST) && (lag_index < 4'(LAG_WORDS));
  assign in_pre = (page == PAGE_PRE);

  assign hit = in_block || in_servo || in_burst || in_link || in_chan || in_prof || in_coef
      || in_lag || in_pre;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [     WORD_W-1:0]                             ctrl_word;
  logic [     WORD_W-1:0]                             jump_lo;
  logic [     WORD_W-1:0]                             jump_hi;
  logic [SERVO_WORDS-1:0][    WORD_W-1:0]             servo_word;
  logic [BURST_WORDS-1:0][    WORD_W-1:0]             burst_word;
  logic [      LINKS-1:0][LINK_WORDS-1:0][WORD_W-1:0] link_word;
  logic [   CHANNELS-1:0][CHAN_WORDS-1:0][WORD_W-1:0] chan_word;
  logic [   PROFILES-1:0][PROF_WORDS-1:0][WORD_W-1:0] prof_word;
  logic [  COEF_SETS-1:0][ MF_UNIQUE-1:0][COEF_W-1:0] coef_word;
  logic [  COEF_SETS-1:0][ LAG_WORDS-1:0][WORD_W-1:0] lag_word;
  logic [  PRE_WORDS-1:0][    WORD_W-1:0]             pre_word;

  // block control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_word <= CTRL_RESET;
      jump_lo   <= '0;
      jump_hi   <= '0;
    end else if (write_valid && in_block) begin
      case (offset)
        OFS_CTRL:    ctrl_word <= merge(ctrl_word, wdata, strb, CTRL_MASK);
        OFS_JUMP_LO: jump_lo <= merge(jump_lo, wdata, strb, '1);
        OFS_JUMP_HI: jump_hi <= merge(jump_hi, wdata, strb, JUMP_HI_MASK);
        default:     ;
      endcase
    end
  end

  // servo and burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      servo_word <= SERVO_RESET;
      burst_word <= BURST_RESET;
    end else begin
      for (int w = 0; w < SERVO_WORDS; w++) begin
        if (write_valid && in_servo && servo_sel == 3'(w)) begin
          servo_word[w] <= merge(servo_word[w], wdata, strb, SERVO_MASK[w]);
        end
      end
      for (int w = 0; w < BURST_WORDS; w++) begin
        if (write_valid && in_burst && burst_sel == 2'(w)) begin
          burst_word[w] <= merge(burst_word[w], wdata, strb, BURST_MASK[w]);
        end
      end
    end
  end

  // links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        link_word[l] <= LINK_RESET;
      end
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        for (int w = 0; w < LINK_WORDS; w++) begin
          if (write_valid && in_link && link_index == 1'(l) && link_sel == 3'(w)) begin
            link_word[l][w] <= merge(link_word[l][w], wdata, strb, LINK_MASK[w]);
          end
        end
      end
    end
  end

  // channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        chan_word[c] <= CHAN_RESET;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int w = 0; w < CHAN_WORDS; w++) begin
          if (write_valid && in_chan && chan_index == CHANNEL_W'(c) && chan_sel == 2'(w)) begin
            chan_word[c][w] <= merge(chan_word[c][w], wdata, strb, CHAN_MASK[w]);
          end
        end
      end
    end
  end

  // profiles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROFILES; p++) begin
        prof_word[p] <= profile_reset(p);
      end
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        for (int w = 0; w < PROF_WORDS; w++) begin
          if (write_valid && in_prof && prof_index == PROFILE_W'(p) && prof_sel == 4'(w)) begin
            prof_word[p][w] <= merge(prof_word[p][w], wdata, strb, PROF_SPEC[w].mask);
          end
        end
      end
    end
  end

  // coefficients
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_word <= COEF_RESET;
    end else begin
      for (int s = 0; s < COEF_SETS; s++) begin
        for (int n = 0; n < MF_UNIQUE; n++) begin
          if (write_valid && in_coef && coef_set == COEF_SET_W'(s) && coef_index == 4'(n)) begin
            coef_word[s][n] <= COEF_W'(merge(WORD_W'(coef_word[s][n]), wdata, strb, '1));
          end
        end
      end
    end
  end

  // ranging lags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_word <= LAG_RESET;
    end else begin
      for (int s = 0; s < COEF_SETS; s++) begin
        for (int w = 0; w < LAG_WORDS; w++) begin
          if (write_valid && in_lag && coef_set == COEF_SET_W'(s) && lag_index == 4'(w)) begin
            lag_word[s][w] <= merge(lag_word[s][w], wdata, strb, '1);
          end
        end
      end
    end
  end

  // preamble store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_word <= PRE_RESET;
    end else begin
      for (int w = 0; w < PRE_WORDS; w++) begin
        if (write_valid && in_pre && pre_index == PRE_INDEX_W'(w)) begin
          pre_word[w] <= merge(pre_word[w], wdata, strb, '1);
        end
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  logic jump_go;
  logic clear_go;

  assign jump_go = write_valid && in_block && (offset == OFS_JUMP_CMD) && strb[0] && wdata[0];
  assign clear_go = write_valid && in_block && (offset == OFS_CTRL) && strb[1]
      && wdata[CTRL_STATS_CLEAR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.jump_valid <= 1'b0;
      stats_clear    <= 1'b0;
    end else begin
      cfg.jump_valid <= jump_go;
      stats_clear    <= clear_go;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // Views padded to powers of two, so a read index can never pass the end of an array.
  localparam int SERVO_SLOTS = 8;
  localparam int BURST_SLOTS = 4;
  localparam int CHAN_SLOTS = 4;
  localparam int PROF_SLOTS = 16;
  localparam int COEF_SLOTS = 16;

  logic [SERVO_SLOTS-1:0][    WORD_W-1:0]             servo_view;
  logic [BURST_SLOTS-1:0][    WORD_W-1:0]             burst_view;
  logic [   CHANNELS-1:0][CHAN_SLOTS-1:0][WORD_W-1:0] chan_view;
  logic [   PROFILES-1:0][PROF_SLOTS-1:0][WORD_W-1:0] prof_view;
  logic [  COEF_SETS-1:0][COEF_SLOTS-1:0][COEF_W-1:0] coef_view;
  logic [ LINK_WORDS-1:0][    WORD_W-1:0]             link_view;

  assign servo_view = {{(SERVO_SLOTS - SERVO_WORDS) {WORD_W'(0)}}, servo_word};
  assign burst_view = {{(BURST_SLOTS - BURST_WORDS) {WORD_W'(0)}}, burst_word};

  if (LINKS > 1) begin : g_link_view
    assign link_view = link_word[link_index];
  end else begin : g_link_view_single
    assign link_view = link_word[0];
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan_view
    assign chan_view[c] = {{(CHAN_SLOTS - CHAN_WORDS) {WORD_W'(0)}}, chan_word[c]};
  end

  for (genvar p = 0; p < PROFILES; p++) begin : g_prof_view
    assign prof_view[p] = {{(PROF_SLOTS - PROF_WORDS) {WORD_W'(0)}}, prof_word[p]};
  end

  for (genvar s = 0; s < COEF_SETS; s++) begin : g_coef_view
    assign coef_view[s] = {{(COEF_SLOTS - MF_UNIQUE) {COEF_W'(0)}}, coef_word[s]};
  end

  always_comb begin
    rdata = '0;
    if (in_block) begin
      case (offset)
        OFS_CTRL:    rdata = ctrl_word & CTRL_MASK;
        OFS_JUMP_LO: rdata = jump_lo;
        OFS_JUMP_HI: rdata = jump_hi;
        default:     rdata = '0;
      endcase
    end else if (in_servo) begin
      rdata = servo_view[servo_sel];
    end else if (in_burst) begin
      rdata = burst_view[burst_sel];
    end else if (in_link) begin
      rdata = link_view[link_sel[0]];
    end else if (in_chan) begin
      rdata = chan_view[chan_index[CH_W-1:0]][chan_sel];
    end else if (in_prof) begin
      rdata = prof_view[prof_index][prof_sel];
    end else if (in_coef) begin
      rdata = WORD_W'(coef_view[coef_set][coef_index]);
    end else if (in_lag) begin
      rdata = lag_word[coef_set][lag_index[1:0]];
    end else if (in_pre) begin
      rdata = pre_word[pre_index];
    end
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================

  assign cfg.jump_amount = {jump_hi[TS_W-WORD_W-1:0], jump_lo};

  assign cfg.servo.servo_enable = ctrl_word[CTRL_SERVO_ENABLE];
  assign cfg.servo.preferred_link = ctrl_word[CTRL_PREFERRED_LINK];
  assign cfg.servo.step_threshold = servo_word[0];
  assign cfg.servo.lock_threshold = servo_word[1];
  assign cfg.servo.slew_limit = servo_word[2];
  assign cfg.servo.kp_acquire = servo_word[3][3:0];
  assign cfg.servo.ki_acquire = servo_word[3][7:4];
  assign cfg.servo.kp_track = servo_word[3][11:8];
  assign cfg.servo.ki_track = servo_word[3][15:12];
  assign cfg.servo.freq_exchanges = servo_word[4][7:0];
  assign cfg.servo.lock_exchanges = servo_word[4][15:8];
  assign cfg.delay_margin = servo_word[5];

  assign cfg.sync_shift = burst_word[0][4:0];
  assign cfg.pdet_shift = burst_word[0][10:8];
  assign cfg.horizon = burst_word[1][15:0];
  assign cfg.deadline_margin = burst_word[2][15:0];

  for (genvar l = 0; l < LINKS; l++) begin : g_link_cfg
    assign cfg.link[l].enable      = link_word[l][0][0];
    assign cfg.link[l].down_frames = link_word[l][0][15:8];
    assign cfg.asymmetry[l]        = link_word[l][1];
  end

  // ENABLE of a channel is kept for read-back only and has no output.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan_cfg
    assign cfg.chan[c].minislot_shift = chan_word[c][0][6:4];
    assign cfg.chan[c].calibration    = chan_word[c][2][15:0];
    assign cfg.latency[c]             = chan_word[c][1][23:0];
  end

  for (genvar p = 0; p < PROFILES; p++) begin : g_prof_cfg
    assign cfg.profile[p] = profile_fields(prof_word[p]);
  end

  assign cfg.coef     = coef_word;
  assign cfg.lag      = lag_word;
  assign cfg.preamble = pre_word;

endmodule
