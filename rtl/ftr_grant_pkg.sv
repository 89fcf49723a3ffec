// =============================================================================
// ftr_grant_pkg.sv
// Grant queue entry layout and constants
// =============================================================================

package ftr_grant_pkg;
  import ftr_pkg::*;

  // ===========================================================================
  // Queue geometry
  // ===========================================================================

  localparam int SLOT_W = GRANT_PTR_W;
  localparam int PTR_W = GRANT_PTR_W + 1;

  // Each entry takes two RAM words, selected by the top address bit.
  localparam logic WORD_ENTRY = 1'b0;
  localparam logic WORD_DET = 1'b1;

  // ===========================================================================
  // Window and deadline rules
  // ===========================================================================

  localparam int MINISLOT_BASE_SHIFT = 6;
  localparam int LAST_SAMPLE_OFFSET = PDET_SPAN - 2;
  localparam int OPEN_MARGIN = 8;
  localparam int DEADLINE_EXTRA_SYMS = 40;
  localparam int WINDOW_SAMPLE_W = IR_WINDOW_W;
  localparam int SAMPLE_TOTAL_W = LENGTH_W + 2;
  localparam int RATE_HOLD = 8;

  // A window is opened no earlier than this many ticks before its nominal start, so that a jump
  // before then still moves it. The lead covers the full calibration range of 128 ticks.
  localparam int OPEN_LEAD_TICKS = 256;

  // ===========================================================================
  // Entry layout
  // ===========================================================================

  // written when the grant is accepted
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [LENGTH_W-1:0]     length;
    logic [TICK_W-1:0]       t_start;
    grant_class_e            grant_class;
    logic [PROFILE_W-1:0]    profile;
    logic [IR_WINDOW_W-1:0]  ir_window;
    logic                    invalid;
    logic [K_W-1:0]          k;
    logic [COEF_SET_W-1:0]   coef_set;
    logic [WINDOW_SYM_W-1:0] window_pre;
    logic [WINDOW_SYM_W-1:0] window_post;
    logic [TICK_W-1:0]       accepted;
  } queued_t;

  // rewritten whole when the window pointer passes the entry
  typedef struct packed {
    queued_t               grant;
    profile_t              profile;
    idx_fix_t              expected;
    logic [TICK_W-1:0]     deadline;
    logic                  skip;
    logic [FLAGS_W-1:0]    flags;
    qpsk_t [PDET_SYMS-1:0] pre_reference;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam int DET_W = $bits(det_t);
  localparam int WORD_W = (ENTRY_W > DET_W) ? ENTRY_W : DET_W;

  // ===========================================================================
  // RAM port users
  // ===========================================================================

  typedef enum logic [3:0] {
    ACCESS_NONE      = 4'd0,
    ACCESS_ENQUEUE   = 4'd1,
    ACCESS_DET       = 4'd2,
    ACCESS_WRITEBACK = 4'd3,
    ACCESS_JOB_ENTRY = 4'd4,
    ACCESS_JOB_DET   = 4'd5,
    ACCESS_DECIDE    = 4'd6,
    ACCESS_CONVERT   = 4'd7,
    ACCESS_RATE      = 4'd8
  } access_e;

  typedef enum logic [1:0] {
    CONV_IDLE   = 2'd0,
    CONV_WAIT   = 2'd1,
    CONV_READY  = 2'd2,
    CONV_DECIDE = 2'd3
  } conv_state_e;

endpackage
