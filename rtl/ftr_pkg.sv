// =============================================================================
// ftr_pkg.sv
// Shared widths, fields and constants
// =============================================================================

package ftr_pkg;

  // ===========================================================================
  // Build limits
  // ===========================================================================

  localparam int CHANNELS_MAX = 32;
  localparam int CHANNEL_W = 5;
  localparam int CHANNEL_FIELD_W = 8;
  localparam int LINKS_MAX = 2;
  localparam int LINK_W = 1;
  localparam int PROFILES = 16;
  localparam int PROFILE_W = 4;
  localparam int GRANT_DEPTH = 16;
  localparam int GRANT_PTR_W = 4;
  localparam int RING_SAMPLES = 2304;
  localparam int RING_WORDS = RING_SAMPLES / 2;
  localparam int RING_BANKS = 4;
  localparam int RING_GUARD = 64;
  localparam int LANES = 2;

  // fixed latencies in clk cycles
  localparam int CONV_LATENCY = 5;
  localparam int RING_READ_LATENCY = 4;
  localparam int INGEST_SYNC_DELAY = 2;
  localparam int MF_LATENCY = 8;

  // ===========================================================================
  // Clocking and timestamp
  // ===========================================================================

  // 384 MHz core clock is 75/2 of the 10.24 MHz tick.
  localparam int TS_RESIDUE_MOD = 75;
  localparam int TS_RESIDUE_STEP = 2;
  localparam int TS_RESIDUE_W = 7;
  localparam int TICK_W = 32;
  localparam int FRAC_W = 16;
  localparam int TS_W = TICK_W + FRAC_W;
  localparam int FINE_W = 40;
  localparam int NCO_CORR_W = 32;
  localparam int EPOCH_W = 4;
  localparam int CYCLES_PER_EXCHANGE = 6144;

  typedef struct packed {
    logic [TICK_W-1:0] tick;
    logic [FRAC_W-1:0] frac;
  } ts_t;

  // ===========================================================================
  // Symbol rates and sample index
  // ===========================================================================

  localparam int K_W = 3;
  localparam int K_MIN = 1;
  localparam int K_MAX = 6;
  localparam int MINISLOT_SHIFT_W = 3;
  localparam int SYNC_SHIFT_W = 5;
  localparam int IDX_W = 32;
  localparam int IDX_FRAC_W = 13;
  localparam int IDX_FIX_W = IDX_W + IDX_FRAC_W;

  // Sample index in 1/8192 sample, modulo 2^32 samples
  typedef logic [IDX_FIX_W-1:0] idx_fix_t;

  // ===========================================================================
  // Rate boundaries
  // ===========================================================================

  // A boundary lies at least NOTICE ticks after its grant's acceptance. A grant whose boundary is
  // less than PLAN_LEAD ticks ahead of the timestamp when it is planned is late.
  localparam int NOTICE_TICKS = 128;
  localparam int PLAN_LEAD_TICKS = 64;

  // The kept end of a channel's last grant expires 2^30 ticks behind the timestamp, and the index
  // of an installed boundary 2^29 ticks after it, well before a signed difference wraps.
  localparam int RATE_EXPIRY_BIT = 30;
  localparam int BOUNDARY_EXPIRY_BIT = 29;

  // slack of a boundary that has no floor
  localparam logic [TICK_W-1:0] SLACK_NONE = TICK_W'(2 ** RATE_EXPIRY_BIT);

  // ===========================================================================
  // Samples
  // ===========================================================================

  localparam int SAMPLE_W = 16;
  localparam int PDET_SAMPLE_W = 8;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } iq_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic                 sync;
    logic [IDX_W-1:0]     index;
    iq_t                  iq;
  } beat_t;

  // ===========================================================================
  // Matched filter
  // ===========================================================================

  localparam int MF_TAPS = 17;
  localparam int MF_UNIQUE = 9;
  localparam int MF_HISTORY = 16;
  localparam int MF_DELAY = 8;
  localparam int COEF_W = 16;
  localparam int COEF_SETS = 4;
  localparam int COEF_SET_W = 2;

  // ===========================================================================
  // Preamble and correlator
  // ===========================================================================

  localparam int PRE_STORE_SYMS = 1024;
  localparam int PRE_OFFSET_W = 10;
  localparam int PRE_MAX_SYMS = 256;
  localparam int PRE_LEN_W = 9;
  localparam int PDET_SYMS = 32;
  localparam int PDET_SPAN = 2 * PDET_SYMS;
  localparam int CORR_SUM_W = 16;
  localparam int ENERGY_W = 24;
  localparam int REFINE_W = 14;
  localparam int IR_WINDOW_MAX = 1024;
  localparam int IR_WINDOW_W = 11;
  localparam int WINDOW_SYM_W = 8;

  // QPSK reference symbol as {q_negative, i_negative}
  typedef logic [1:0] qpsk_t;

  // ===========================================================================
  // Grants
  // ===========================================================================

  localparam int TAG_W = 16;
  localparam int LENGTH_W = 16;
  localparam int MINISLOT_W = 32;
  localparam int GRANT_TDATA_W = 96;

  typedef enum logic [1:0] {
    CLASS_DATA     = 2'd0,
    CLASS_PERIODIC = 2'd1,
    CLASS_INITIAL  = 2'd2,
    CLASS_RESERVED = 2'd3
  } grant_class_e;

  typedef struct packed {
    logic [4:0]                 reserved_hi;
    logic [IR_WINDOW_W-1:0]     ir_window;
    logic [1:0]                 reserved_lo;
    grant_class_e               grant_class;
    logic [PROFILE_W-1:0]       profile;
    logic [CHANNEL_FIELD_W-1:0] channel;
    logic [MINISLOT_W-1:0]      minislot;
    logic [LENGTH_W-1:0]        length;
    logic [TAG_W-1:0]           tag;
  } grant_t;

  typedef enum logic [2:0] {
    ENTRY_FREE     = 3'd0,
    ENTRY_QUEUED   = 3'd1,
    ENTRY_OPEN     = 3'd2,
    ENTRY_DETECTED = 3'd3,
    ENTRY_DEMOD    = 3'd4,
    ENTRY_REPORTED = 3'd5
  } entry_state_e;

  // ===========================================================================
  // Profiles
  // ===========================================================================

  typedef enum logic [1:0] {
    MOD_BPSK  = 2'd0,
    MOD_QPSK  = 2'd1,
    MOD_QAM16 = 2'd2,
    MOD_QAM64 = 2'd3
  } modulation_e;

  typedef enum logic [2:0] {
    TED_ZCD  = 3'd0,
    TED_MZCD = 3'd1,
    TED_ELD  = 3'd2,
    TED_MELD = 3'd3,
    TED_MMD  = 3'd4
  } ted_e;

  // Loop gains are powers of two, 2^-shift; GAIN_OFF disables the term.
  localparam int GAIN_SHIFT_W = 4;
  localparam logic [GAIN_SHIFT_W-1:0] GAIN_OFF = 4'hF;

  // Ranging constants of the pulse and preamble, in the units of the register map
  localparam int DETECTOR_GAIN_W = 16;
  localparam int RANGE_GAIN_W = 16;
  localparam int RANGE_SLOPE_W = 16;
  localparam int RANGE_SLOPE_FRAC_W = 6;
  localparam int RANGE_OFFSET_W = 16;
  localparam int RANGE_OFFSET_FRAC_W = 10;

  // Curvature lags of a coefficient set's pulse, p''(2k) / p''(0) in Q1.14 for k = 1 to 8
  localparam int RANGE_LAGS = 8;
  localparam int RANGE_LAG_W = 16;
  localparam int RANGE_LAG_FRAC_W = 14;

  typedef logic [RANGE_LAGS-1:0][RANGE_LAG_W-1:0] lag_set_t;

  // Reset values for roll-off 0.25 (coefficient set 0), ZCD and the reset preamble
  localparam logic [DETECTOR_GAIN_W-1:0] DETECTOR_GAIN_RESET = 16'd19036;
  localparam logic [RANGE_GAIN_W-1:0] RANGE_GAIN_RESET = 16'd21791;
  localparam logic [RANGE_SLOPE_W-1:0] RANGE_SLOPE_RESET = 16'd1658;
  localparam logic signed [RANGE_OFFSET_W-1:0] RANGE_OFFSET_RESET = -16'sd546;

  typedef struct packed {
    logic [K_W-1:0]                   k;
    modulation_e                      modulation;
    ted_e                             detector;
    logic [COEF_SET_W-1:0]            coef_set;
    logic [WINDOW_SYM_W-1:0]          window_pre;
    logic [WINDOW_SYM_W-1:0]          window_post;
    logic [PRE_OFFSET_W-1:0]          pre_offset;
    logic [PRE_LEN_W-1:0]             pre_length;
    logic [15:0]                      energy_thr;
    logic [7:0]                       peak_thr;
    logic [7:0]                       collision_thr;
    logic [GAIN_SHIFT_W-1:0]          kp_pre;
    logic [GAIN_SHIFT_W-1:0]          ki_pre;
    logic [GAIN_SHIFT_W-1:0]          kp_data;
    logic [GAIN_SHIFT_W-1:0]          ki_data;
    logic [GAIN_SHIFT_W-1:0]          kc_phase;
    logic [GAIN_SHIFT_W-1:0]          kc_freq;
    logic [DETECTOR_GAIN_W-1:0]       detector_gain;
    logic [RANGE_GAIN_W-1:0]          range_gain;
    logic [RANGE_SLOPE_W-1:0]         range_slope;
    logic signed [RANGE_OFFSET_W-1:0] range_offset;
    // start pass, first min(L - 1, 32) symbols
    logic [RANGE_SLOPE_W-1:0]         start_slope;
    logic signed [RANGE_OFFSET_W-1:0] start_offset;
  } profile_t;

  // ===========================================================================
  // Detection record
  // ===========================================================================

  localparam int CORR_W = 24;

  typedef struct packed {
    logic signed [CORR_W-1:0] q;
    logic signed [CORR_W-1:0] i;
  } corr_t;

  typedef struct packed {
    logic                       found;
    logic                       no_energy;
    logic                       out_of_window;
    logic                       collision;
    logic [IDX_W-1:0]           peak_index;
    logic signed [REFINE_W-1:0] refine;
    corr_t                      corr;
    corr_t                      corr_first;
    corr_t                      corr_second;
    logic [ENERGY_W-1:0]        energy;
  } det_t;

  // ===========================================================================
  // Report flags and record
  // ===========================================================================

  localparam int FLAGS_W = 16;
  localparam int FLAG_FOUND = 0;
  localparam int FLAG_NO_ENERGY = 1;
  localparam int FLAG_OUT_OF_WINDOW = 2;
  localparam int FLAG_COLLISION = 3;
  localparam int FLAG_TRUNCATED = 4;
  localparam int FLAG_LATE = 5;
  localparam int FLAG_EARLY = 6;
  localparam int FLAG_UNANCHORED = 7;
  localparam int FLAG_INVALID = 8;
  localparam int FLAG_DEADLINE = 9;
  localparam int FLAG_BOUNDARY = 10;

  localparam int OFFSET_W = 24;
  localparam int CFO_W = 16;
  localparam int POWER_W = 16;
  localparam int MER_W = 16;
  localparam int REPORT_W = 128;

  typedef struct packed {
    logic [15:0]                reserved;
    logic [MER_W-1:0]           mer;
    logic [POWER_W-1:0]         power;
    logic signed [CFO_W-1:0]    cfo;
    logic signed [OFFSET_W-1:0] offset;
    logic [FLAGS_W-1:0]         flags;
    logic [CHANNEL_FIELD_W-1:0] channel;
    logic [TAG_W-1:0]           tag;
  } report_t;

  // ===========================================================================
  // Demodulator jobs and summaries
  // ===========================================================================

  typedef struct packed {
    logic [CHANNEL_W-1:0]  channel;
    logic [TAG_W-1:0]      tag;
    logic [LENGTH_W-1:0]   length;
    logic                  skip;
    logic [FLAGS_W-1:0]    flags;
    idx_fix_t              expected;
    logic [TICK_W-1:0]     deadline;
    profile_t              profile;
    det_t                  det;
    qpsk_t [PDET_SYMS-1:0] pre_reference;
  } job_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]       channel;
    logic [TAG_W-1:0]           tag;
    logic [K_W-1:0]             k;
    logic [FLAGS_W-1:0]         flags;
    idx_fix_t                   expected;
    logic [IDX_W-1:0]           peak_index;
    logic signed [REFINE_W-1:0] refine;
    logic signed [15:0]         correction;
    logic signed [CFO_W-1:0]    cfo;
    logic [POWER_W-1:0]         power;
    logic [MER_W-1:0]           mer;
  } summary_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [TAG_W-1:0]     tag;
    logic                 first;
    logic                 last;
    iq_t                  iq;
  } symbol_t;

  // ===========================================================================
  // Timing link
  // ===========================================================================

  // Bit period is 18.75 cycles, kept as 75/4.
  localparam int LINK_BIT_NUM = 75;
  localparam int LINK_BIT_DEN = 4;
  localparam int LINK_PHASE_W = 6;
  localparam logic [31:0] LINK_DELIMITER = 32'h1ACF_FC1D;
  localparam logic [31:0] LINK_CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] LINK_CRC_INIT = 32'hFFFF_FFFF;
  localparam int LINK_SEQ_W = 16;
  localparam int LINK_TOD_W = 48;
  localparam int LINK_SERVER_BITS = 240;
  localparam int LINK_CLIENT_BITS = 96;

  typedef enum logic [7:0] {
    FRAME_SERVER = 8'h01,
    FRAME_CLIENT = 8'h02
  } frame_type_e;

  typedef struct packed {
    logic [LINK_SEQ_W-1:0] seq;
    ts_t                   t1;
    ts_t                   t4;
    logic [LINK_TOD_W-1:0] tod;
    logic [7:0]            status;
  } server_frame_t;

  // ===========================================================================
  // Servo
  // ===========================================================================

  typedef enum logic [2:0] {
    SERVO_FREE     = 3'd0,
    SERVO_STEP     = 3'd1,
    SERVO_FREQ     = 3'd2,
    SERVO_PHASE    = 3'd3,
    SERVO_LOCKED   = 3'd4,
    SERVO_HOLDOVER = 3'd5
  } servo_state_e;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  localparam int IRQ_W = 8;
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_UNLOCK = 1;
  localparam int IRQ_HOLDOVER = 2;
  localparam int IRQ_FAILOVER = 3;
  localparam int IRQ_LINK_DOWN = 4;
  localparam int IRQ_JUMP = 5;
  localparam int IRQ_OVERFLOW = 6;
  localparam int IRQ_SYNC_SLIP = 7;

  // ===========================================================================
  // Register interface
  // ===========================================================================

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [MINISLOT_SHIFT_W-1:0] minislot_shift;
    logic signed [15:0]          calibration;
  } chan_cfg_t;

  typedef struct packed {
    logic [7:0] down_frames;
    logic       enable;
  } link_cfg_t;

  typedef struct packed {
    logic signed [31:0] asymmetry;
    logic [31:0]        delay_margin;
  } delay_cfg_t;

  typedef struct packed {
    logic                    servo_enable;
    logic [LINK_W-1:0]       preferred_link;
    logic [31:0]             step_threshold;
    logic [31:0]             lock_threshold;
    logic [31:0]             slew_limit;
    logic [GAIN_SHIFT_W-1:0] kp_acquire;
    logic [GAIN_SHIFT_W-1:0] ki_acquire;
    logic [GAIN_SHIFT_W-1:0] kp_track;
    logic [GAIN_SHIFT_W-1:0] ki_track;
    logic [7:0]              freq_exchanges;
    logic [7:0]              lock_exchanges;
  } servo_cfg_t;

endpackage
