// =============================================================================
// ftr_tbase.sv
// Timestamp NCO, strobes, anchors and conversion
// =============================================================================

module ftr_tbase
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input  logic                                clk,
    input  logic                                rst_n,
           ftr_cfg_if.tbase_unit                cfg,
           ftr_nco_if.nco                       nco,
           ftr_ts_if.source                     ts,
           ftr_anchor_if.tbase                  anchor,
           ftr_conv_if.server                   conv,
           ftr_rate_if.tbase                    rate,
    output logic                 [CHANNELS-1:0] sym_strobe,
    output logic                 [CHANNELS-1:0] minislot_strobe
);

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  typedef logic [TS_W-1:0] time_t;

  // ===========================================================================
  // Channel settings
  // ===========================================================================

  logic [CHANNELS-1:0][MINISLOT_SHIFT_W-1:0] minislot_shift;
  logic [CHANNELS-1:0][                23:0] latency;
  logic [CHANNELS-1:0][                15:0] calibration;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      minislot_shift[c] = cfg.chan[c].minislot_shift;
      latency[c]        = cfg.latency[c];
      calibration[c]    = cfg.chan[c].calibration;
    end
  end

  // ===========================================================================
  // Timestamp NCO and jumps
  // ===========================================================================

  time_t               nco_time;
  logic  [ TICK_W-1:0] tick_b;
  logic                jump_b;
  time_t               now_c;
  logic                jump_c;
  time_t               jump_amount_c;
  logic  [ TICK_W-1:0] jump_tick_c;
  logic  [ FRAC_W-1:0] jump_frac_neg_c;
  logic  [EPOCH_W-1:0] epoch_c;

  ftr_tbase_nco u_nco (
      .clk            (clk),
      .rst_n          (rst_n),
      .correction     (nco.correction),
      .step           (nco.step),
      .step_amount    (nco.step_amount),
      .nco_time       (nco_time),
      .tick_b         (tick_b),
      .jump_b         (jump_b),
      .now_c          (now_c),
      .jump_c         (jump_c),
      .jump_amount_c  (jump_amount_c),
      .jump_tick_c    (jump_tick_c),
      .jump_frac_neg_c(jump_frac_neg_c),
      .epoch_c        (epoch_c)
  );

  assign ts.now         = now_c;
  assign ts.jump        = jump_c;
  assign ts.jump_amount = jump_amount_c;
  assign ts.epoch       = epoch_c;

  // ===========================================================================
  // Anchors and rate switches
  // ===========================================================================

  logic     [CHANNELS-1:0]                 cur_valid;
  logic     [CHANNELS-1:0][     IDX_W-1:0] cur_index;
  time_t    [CHANNELS-1:0]                 cur_bound;
  logic     [CHANNELS-1:0][       K_W-1:0] cur_k;
  logic     [CHANNELS-1:0]                 pend_valid;
  logic     [CHANNELS-1:0][     IDX_W-1:0] pend_index;
  time_t    [CHANNELS-1:0]                 pend_bound;
  logic     [CHANNELS-1:0][       K_W-1:0] pend_k;
  logic     [CHANNELS-1:0][COEF_SET_W-1:0] pend_coef;
  logic     [CHANNELS-1:0][       K_W-1:0] k_now;
  logic     [CHANNELS-1:0][COEF_SET_W-1:0] coef_now;
  logic     [CHANNELS-1:0]                 switch_reached;
  logic     [CHANNELS-1:0]                 switch_dropped;
  logic     [CHANNELS-1:0][     IDX_W-1:0] boundary_index;
  logic     [CHANNELS-1:0]                 boundary_recent;

  logic                                    sync_write;
  logic                                    sync_to_pending;
  logic                                    sync_slip;
  logic                                    sync_installed;
  logic                                    install;
  logic     [    CH_W-1:0]                 install_channel;
  logic     [    CH_W-1:0]                 sync_channel_last;
  logic     [   IDX_W-1:0]                 sync_index_last;
  logic     [   IDX_W-1:0]                 sync_delta;
  time_t                                   sync_bound_last;

  logic                                    rate_core_valid;
  logic     [    CH_W-1:0]                 rate_core_channel;
  time_t                                   rate_core_time;
  logic                                    rate_out_valid;
  idx_fix_t                                rate_out_index;
  logic                                    rate_out_anchored;
  logic                                    rate_out_pending;

  ftr_tbase_anchor #(
      .CHANNELS(CHANNELS)
  ) u_anchor (
      .clk              (clk),
      .rst_n            (rst_n),
      .nco_time         (nco_time),
      .tick_c           (now_c[FRAC_W+:TICK_W]),
      .jump_c           (jump_c),
      .jump_amount_c    (jump_amount_c),
      .jump_tick_c      (jump_tick_c),
      .jump_frac_neg_c  (jump_frac_neg_c),
      .latency          (latency),
      .horizon          (cfg.horizon),
      .req_valid        (rate.req_valid),
      .req_channel      (CH_W'(rate.req_channel)),
      .req_boundary     (rate.req_boundary),
      .req_k            (rate.req_k),
      .req_coef_set     (rate.req_coef_set),
      .req_slack        (rate.req_slack),
      .req_open         (rate.req_open),
      .sync_write       (sync_write),
      .sync_to_pending  (sync_to_pending),
      .sync_slip        (sync_slip),
      .sync_installed   (sync_installed),
      .sync_channel_last(sync_channel_last),
      .sync_index_last  (sync_index_last),
      .sync_delta       (sync_delta),
      .sync_bound_last  (sync_bound_last),
      .core_valid       (rate_core_valid),
      .core_channel     (rate_core_channel),
      .core_time        (rate_core_time),
      .core_out_index   (rate_out_index),
      .core_out_anchored(rate_out_anchored),
      .cur_valid        (cur_valid),
      .cur_index        (cur_index),
      .cur_bound        (cur_bound),
      .cur_k            (cur_k),
      .pend_valid       (pend_valid),
      .pend_index       (pend_index),
      .pend_bound       (pend_bound),
      .pend_k           (pend_k),
      .pend_coef        (pend_coef),
      .k_now            (k_now),
      .coef_now         (coef_now),
      .switch_reached   (switch_reached),
      .switch_dropped   (switch_dropped),
      .boundary_index   (boundary_index),
      .boundary_recent  (boundary_recent),
      .install          (install),
      .install_channel  (install_channel),
      .change           (anchor.change),
      .change_channel   (anchor.change_channel),
      .slip             (anchor.slip),
      .slip_channel     (anchor.slip_channel)
  );

  assign anchor.anchored      = cur_valid;
  assign rate.k_now           = k_now;
  assign rate.coef_now        = coef_now;
  assign rate.coef_next       = pend_coef;
  assign rate.switch_pending  = pend_valid;
  assign rate.switch_index    = pend_index;
  assign rate.switch_dropped  = switch_dropped;
  assign rate.boundary_index  = boundary_index;
  assign rate.boundary_recent = boundary_recent;

  // ===========================================================================
  // Symbol and minislot strobes
  // ===========================================================================

  ftr_tbase_strobe #(
      .CHANNELS(CHANNELS)
  ) u_strobe (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick_b         (tick_b),
      .jump_b         (jump_b),
      .tick_c         (now_c[FRAC_W+:TICK_W]),
      .k_now          (k_now),
      .pend_k         (pend_k),
      .switch_reached (switch_reached),
      .minislot_shift (minislot_shift),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe)
  );

  // ===========================================================================
  // Grant conversion
  // ===========================================================================

  logic             grant_core_valid;
  logic  [CH_W-1:0] grant_core_channel;
  time_t            grant_core_time;
  logic             grant_out_pending;

  ftr_tbase_grant #(
      .CHANNELS(CHANNELS)
  ) u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (conv.req_valid),
      .req_channel    (CH_W'(conv.req_channel)),
      .req_tick       (conv.req_tick),
      .calibration    (calibration),
      .jump_tick_c    (jump_tick_c),
      .jump_frac_neg_c(jump_frac_neg_c),
      .core_valid     (grant_core_valid),
      .core_channel   (grant_core_channel),
      .core_time      (grant_core_time),
      .resp_channel   (conv.resp_channel)
  );

  ftr_tbase_core #(
      .CHANNELS(CHANNELS)
  ) u_grant_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (grant_core_valid),
      .in_channel  (grant_core_channel),
      .in_time     (grant_core_time),
      .cur_valid   (cur_valid),
      .cur_index   (cur_index),
      .cur_bound   (cur_bound),
      .cur_k       (cur_k),
      .pend_valid  (pend_valid),
      .pend_index  (pend_index),
      .pend_bound  (pend_bound),
      .pend_k      (pend_k),
      .out_valid   (conv.resp_valid),
      .out_index   (conv.resp_index),
      .out_anchored(conv.resp_anchored),
      .out_pending (grant_out_pending)
  );

  // ===========================================================================
  // Sync beat checks
  // ===========================================================================

  logic                sync_core_valid;
  logic     [CH_W-1:0] sync_core_channel;
  time_t               sync_core_time;
  logic                sync_out_valid;
  idx_fix_t            sync_out_index;
  logic                sync_out_anchored;
  logic                sync_out_pending;

  ftr_tbase_sync #(
      .CHANNELS(CHANNELS)
  ) u_sync (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid       (anchor.sync_valid),
      .beat_channel     (CH_W'(anchor.sync_channel)),
      .beat_index       (anchor.sync_index),
      .now_c            (now_c),
      .jump_tick_c      (jump_tick_c),
      .jump_frac_neg_c  (jump_frac_neg_c),
      .sync_shift       (cfg.sync_shift),
      .latency          (latency),
      .pend_valid       (pend_valid),
      .pend_index       (pend_index),
      .boundary_recent  (boundary_recent),
      .boundary_index   (boundary_index),
      .install          (install),
      .install_channel  (install_channel),
      .core_valid       (sync_core_valid),
      .core_channel     (sync_core_channel),
      .core_time        (sync_core_time),
      .core_out_index   (sync_out_index),
      .core_out_anchored(sync_out_anchored),
      .core_out_pending (sync_out_pending),
      .sync_write       (sync_write),
      .sync_to_pending  (sync_to_pending),
      .sync_slip        (sync_slip),
      .sync_installed   (sync_installed),
      .sync_channel_last(sync_channel_last),
      .sync_index_last  (sync_index_last),
      .sync_delta       (sync_delta),
      .sync_bound_last  (sync_bound_last)
  );

  ftr_tbase_core #(
      .CHANNELS(CHANNELS)
  ) u_sync_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (sync_core_valid),
      .in_channel  (sync_core_channel),
      .in_time     (sync_core_time),
      .cur_valid   (cur_valid),
      .cur_index   (cur_index),
      .cur_bound   (cur_bound),
      .cur_k       (cur_k),
      .pend_valid  (pend_valid),
      .pend_index  (pend_index),
      .pend_bound  (pend_bound),
      .pend_k      (pend_k),
      .out_valid   (sync_out_valid),
      .out_index   (sync_out_index),
      .out_anchored(sync_out_anchored),
      .out_pending (sync_out_pending)
  );

  // ===========================================================================
  // Rate boundary conversion
  // ===========================================================================

  ftr_tbase_core #(
      .CHANNELS(CHANNELS)
  ) u_rate_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (rate_core_valid),
      .in_channel  (rate_core_channel),
      .in_time     (rate_core_time),
      .cur_valid   (cur_valid),
      .cur_index   (cur_index),
      .cur_bound   (cur_bound),
      .cur_k       (cur_k),
      .pend_valid  (pend_valid),
      .pend_index  (pend_index),
      .pend_bound  (pend_bound),
      .pend_k      (pend_k),
      .out_valid   (rate_out_valid),
      .out_index   (rate_out_index),
      .out_anchored(rate_out_anchored),
      .out_pending (rate_out_pending)
  );

  // The other cores' valids and the pending flags of grant and rate conversions go unread.
  logic unused_core_outputs;

  assign unused_core_outputs = ^{sync_out_valid, rate_out_valid, grant_out_pending, rate_out_pending};

endmodule
