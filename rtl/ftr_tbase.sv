// =============================================================================
// ftr_tbase.sv
// Timestamp NCO, strobes, anchors and conversion
// =============================================================================

module ftr_tbase
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
           ftr_cfg_if.unit                    cfg,
           ftr_nco_if.nco                     nco,
           ftr_ts_if.source                   ts,
           ftr_anchor_if.tbase                anchor,
           ftr_conv_if.server                 conv,
           ftr_rate_if.tbase                  rate,
    output logic               [CHANNELS-1:0] sym_strobe,
    output logic               [CHANNELS-1:0] minislot_strobe
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int STROBE_BITS = 6 + (2 ** MINISLOT_SHIFT_W) - 1;
  localparam int STROBE_SEL_W = $clog2(STROBE_BITS + 1);
  localparam int LATENCY_FRAC_W = 8;
  localparam int LATENCY_TOP = 32;
  localparam int HALF_SAMPLE = 1 << (IDX_FRAC_W - 1);

  // Rate of a channel that has had no rate request since reset
  localparam logic [K_W-1:0] K_UNSET = '0;

  localparam int SYNC_SHIFT_MAX = 30;

  // Ingest presents a sync beat this many cycles after its port cycle.
  localparam int SYNC_STAMP_DELAY = 2;

  // A pending rate switch is installed this many ticks after its boundary plus the channel
  // latency, so every old-rate sample has passed coefficient selection in the MF by then.
  localparam int INSTALL_MARGIN_TICKS = 4;

  // conversion users
  localparam int USE_GRANT = 0;
  localparam int USE_SYNC = 1;
  localparam int USE_RATE = 2;
  localparam int USES = 3;

  typedef logic [TS_W-1:0] time_t;

  localparam int RESIDUES = 2 ** TS_RESIDUE_W;

  // floor(r x 65536 / 75), padded to the full residue range
  function automatic logic [RESIDUES-1:0][FRAC_W-1:0] frac_table();
    for (int r = 0; r < RESIDUES; r++) begin
      frac_table[r] = (r < TS_RESIDUE_MOD) ? FRAC_W'((r * (2 ** FRAC_W)) / TS_RESIDUE_MOD) : '0;
    end
  endfunction

  localparam logic [RESIDUES-1:0][FRAC_W-1:0] FRAC_TABLE = frac_table();

  // ===========================================================================
  // Timestamp NCO
  // ===========================================================================

  // The NCO itself never jumps. Jumps accumulate in jump_total and are added at the output, so
  // anchors kept in NCO time move with every jump without being rewritten.
  logic        [      TICK_W-1:0] nco_tick;
  logic        [TS_RESIDUE_W-1:0] nco_residue;
  logic        [      FINE_W-1:0] nco_fine;
  logic signed [      FINE_W+1:0] fine_sum;
  logic        [TS_RESIDUE_W-1:0] residue_next;
  logic                           residue_carry;
  logic signed [             2:0] tick_delta;
  logic        [      TICK_W-1:0] tick_less;
  logic        [      TICK_W-1:0] tick_more;
  logic        [      TICK_W-1:0] tick_more_two;
  logic        [      TICK_W-1:0] tick_next;
  logic        [        FRAC_W:0] frac_sum;
  time_t                          nco_time;
  time_t                          jump_total;
  logic        [      TICK_W-1:0] nco_tick_more;
  logic        [        FRAC_W:0] out_frac_sum;
  logic                           jump_a;
  time_t                          jump_amount_a;

  assign fine_sum = $signed({2'b00, nco_fine}) + (FINE_W + 2)'(nco.correction);

  always_comb begin
    residue_carry = (nco_residue >= TS_RESIDUE_W'(TS_RESIDUE_MOD - TS_RESIDUE_STEP));
    if (residue_carry) begin
      residue_next = nco_residue + TS_RESIDUE_W'(TS_RESIDUE_STEP) - TS_RESIDUE_W'(TS_RESIDUE_MOD);
    end else begin
      residue_next = nco_residue + TS_RESIDUE_W'(TS_RESIDUE_STEP);
    end

    tick_delta = {2'b00, residue_carry};
    if (fine_sum[FINE_W+1]) begin
      tick_delta = tick_delta - 3'sd1;
    end else if (fine_sum[FINE_W]) begin
      tick_delta = tick_delta + 3'sd1;
    end
  end

  // The tick candidates are formed beside the fine-phase add and chosen by its carry, so the
  // tick update is not a second carry chain behind the first.
  assign tick_less     = nco_tick - 1'b1;
  assign tick_more     = nco_tick + 1'b1;
  assign tick_more_two = nco_tick + TICK_W'(2);

  always_comb begin
    case (tick_delta)
      -3'sd1:  tick_next = tick_less;
      3'sd1:   tick_next = tick_more;
      3'sd2:   tick_next = tick_more_two;
      default: tick_next = nco_tick;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_tick      <= '0;
      nco_residue   <= '0;
      nco_fine      <= '0;
      jump_total    <= '0;
      jump_a        <= 1'b0;
      jump_amount_a <= '0;
    end else begin
      nco_tick    <= tick_next;
      nco_residue <= residue_next;
      nco_fine    <= fine_sum[FINE_W-1:0];
      jump_a      <= nco.step;
      if (nco.step) begin
        jump_total    <= jump_total + nco.step_amount;
        jump_amount_a <= nco.step_amount;
      end

    end
  end

  // NCO time in 32.16
  assign frac_sum = {1'b0, FRAC_TABLE[nco_residue]} + {1'b0, nco_fine[FINE_W-1-:FRAC_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_time <= '0;
    end else begin
      nco_time <= {frac_sum[FRAC_W] ? tick_more : nco_tick, frac_sum[FRAC_W-1:0]};
    end
  end

  // NCO tick plus one, for the carry-select sum below
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_tick_more <= TICK_W'(1);
    end else begin
      nco_tick_more <= frac_sum[FRAC_W] ? tick_more_two : tick_more;
    end
  end

  // The 48-bit output sum is split at the fraction, with both tick sums formed in parallel and
  // chosen by the fraction carry.
  logic [TICK_W-1:0] out_tick;
  logic [TICK_W-1:0] out_tick_more;

  assign out_frac_sum  = {1'b0, nco_time[FRAC_W-1:0]} + {1'b0, jump_total[FRAC_W-1:0]};
  assign out_tick      = nco_time[FRAC_W+:TICK_W] + jump_total[FRAC_W+:TICK_W];
  assign out_tick_more = nco_tick_more + jump_total[FRAC_W+:TICK_W];

  // ===========================================================================
  // Timestamp output and jumps
  // ===========================================================================

  time_t                         now_b;
  time_t                         jump_total_b;
  logic                          jump_b;
  time_t                         jump_amount_b;
  time_t                         now_c;
  logic  [           TICK_W-1:0] jump_tick_c;
  logic  [           FRAC_W-1:0] jump_frac_neg_c;
  logic                          jump_c;
  time_t                         jump_amount_c;
  logic  [          EPOCH_W-1:0] epoch_c;
  logic                          time_set;
  logic                          tick_advance;
  logic  [(2**STROBE_SEL_W)-1:0] crossed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_b           <= '0;
      jump_total_b    <= '0;
      jump_b          <= 1'b0;
      jump_amount_b   <= '0;
      now_c           <= '0;
      jump_tick_c     <= '0;
      jump_frac_neg_c <= '0;
      jump_c          <= 1'b0;
      jump_amount_c   <= '0;
      epoch_c         <= '0;
      time_set        <= 1'b0;
    end else begin
      now_b <= {out_frac_sum[FRAC_W] ? out_tick_more : out_tick, out_frac_sum[FRAC_W-1:0]};
      jump_total_b <= jump_total;
      jump_b <= jump_a;
      jump_amount_b <= jump_amount_a;
      now_c <= now_b;
      jump_tick_c <= jump_total_b[FRAC_W+:TICK_W] + TICK_W'(|jump_total_b[FRAC_W-1:0]);
      jump_frac_neg_c <= FRAC_W'(0) - jump_total_b[FRAC_W-1:0];
      jump_c <= jump_b;
      jump_amount_c <= jump_amount_b;
      if (jump_b) begin
        epoch_c  <= epoch_c + 1'b1;
        time_set <= 1'b1;
      end
    end
  end

  assign ts.now         = now_c;
  assign ts.jump        = jump_c;
  assign ts.jump_amount = jump_amount_c;
  assign ts.epoch       = epoch_c;

  // ===========================================================================
  // Symbol and minislot strobes
  // ===========================================================================

  // The timestamp advances by less than one tick per cycle, so a crossing of 2^j is a tick
  // change onto a tick whose low j bits are zero.
  assign tick_advance   = !jump_b && (now_b[TS_W-1-:TICK_W] != now_c[TS_W-1-:TICK_W]);

  always_comb begin
    crossed = '0;
    for (int j = 1; j <= STROBE_BITS; j++) begin
      crossed[j] = tick_advance && (now_b[FRAC_W+:TICK_W] & ((TICK_W'(1) << j) - 1'b1)) == '0;
    end
  end

  logic  [CHANNELS-1:0][K_W-1:0] k_now;
  logic  [CHANNELS-1:0][K_W-1:0] pend_k;
  logic  [CHANNELS-1:0]          pend_valid;
  time_t [CHANNELS-1:0]          pend_bound;
  logic  [CHANNELS-1:0]          switch_reached;

  // The strobes take the new rate at the boundary itself, while k_now follows only at the later
  // install. switch_reached is registered beside now_b, and NCO time reaches a boundary held in NCO
  // time in the cycle whose timestamp crosses it. The 48-bit compare is split into a tick
  // difference and a fraction compare to keep one 32-bit carry chain in the stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_reached <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [TICK_W-1:0] tick_diff;
        logic              tick_equal;
        logic              frac_behind;
        tick_diff   = nco_time[FRAC_W+:TICK_W] - pend_bound[c][FRAC_W+:TICK_W];
        tick_equal  = nco_time[FRAC_W+:TICK_W] == pend_bound[c][FRAC_W+:TICK_W];
        frac_behind = nco_time[FRAC_W-1:0] < pend_bound[c][FRAC_W-1:0];
        switch_reached[c] <= pend_valid[c] && !tick_diff[TICK_W-1] && !(tick_equal && frac_behind);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_strobe      <= '0;
      minislot_strobe <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [K_W-1:0] k_strobe;
        k_strobe = switch_reached[c] ? pend_k[c] : k_now[c];
        sym_strobe[c] <= (k_strobe >= K_W'(K_MIN)) && (k_strobe <= K_W'(K_MAX)) &&
            crossed[STROBE_SEL_W'(k_strobe)];
        minislot_strobe[c] <= crossed[STROBE_SEL_W'(6)+STROBE_SEL_W'(cfg.chan[c].minislot_shift)];
      end
    end
  end

  // ===========================================================================
  // Anchor tables
  // ===========================================================================

  // Current anchor, pending anchor of a scheduled rate switch, and the profile in effect. Every
  // boundary is held in NCO time.
  logic  [CHANNELS-1:0]                 cur_valid;
  logic  [CHANNELS-1:0][     IDX_W-1:0] cur_index;
  time_t [CHANNELS-1:0]                 cur_bound;
  logic  [CHANNELS-1:0][       K_W-1:0] cur_k;
  logic  [CHANNELS-1:0][     IDX_W-1:0] pend_index;
  logic  [CHANNELS-1:0][COEF_SET_W-1:0] pend_coef;
  logic  [CHANNELS-1:0][    TICK_W-1:0] pend_install;
  logic  [CHANNELS-1:0][COEF_SET_W-1:0] coef_now;

  // Index of the last installed boundary, which bounds the windows opened after it. It is
  // dropped 2^29 ticks after the install, before a modular index compare could wrap.
  logic  [CHANNELS-1:0][     IDX_W-1:0] boundary_index;
  logic  [CHANNELS-1:0]                 boundary_recent;

  assign anchor.anchored     = cur_valid;
  assign rate.k_now          = k_now;
  assign rate.coef_now       = coef_now;
  assign rate.coef_next      = pend_coef;
  assign rate.switch_pending = pend_valid;
  assign rate.switch_index   = pend_index;

  // ===========================================================================
  // Conversion cores
  // ===========================================================================

  // Three copies of idx(t) for grant conversions, sync checks and rate boundaries. Each takes
  // a time in NCO time and gives a 32.13 index three cycles later. A time at or after a pending
  // boundary is converted with the pending anchor.
  logic     [USES-1:0]           core_valid;
  logic     [USES-1:0][CH_W-1:0] core_channel;
  time_t    [USES-1:0]           core_time;
  logic     [USES-1:0]           core_out_valid;
  idx_fix_t [USES-1:0]           core_out_index;
  logic     [USES-1:0]           core_out_anchored;
  logic     [USES-1:0]           core_out_pending;

  for (genvar u = 0; u < USES; u++) begin : g_core
    logic                 valid_1;
    logic                 valid_2;
    time_t                cur_diff_1;
    time_t                pend_diff_1;
    logic     [IDX_W-1:0] cur_index_1;
    logic     [IDX_W-1:0] pend_index_1;
    logic     [  K_W-1:0] cur_k_1;
    logic     [  K_W-1:0] pend_k_1;
    logic                 cur_valid_1;
    logic                 pend_valid_1;
    logic                 use_pending;
    time_t                diff_sel;
    logic     [  K_W-1:0] k_sel;
    logic     [      3:0] shift;
    logic     [IDX_W-1:0] index_2;
    idx_fix_t             step_2;
    logic                 anchored_2;
    logic                 pending_2;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_1           <= 1'b0;
        valid_2           <= 1'b0;
        core_out_valid[u] <= 1'b0;
      end else begin
        valid_1           <= core_valid[u];
        valid_2           <= valid_1;
        core_out_valid[u] <= valid_2;
      end
    end

    // anchor differences
    always_ff @(posedge clk) begin
      cur_diff_1   <= core_time[u] - cur_bound[core_channel[u]];
      pend_diff_1  <= core_time[u] - pend_bound[core_channel[u]];
      cur_index_1  <= cur_index[core_channel[u]];
      pend_index_1 <= pend_index[core_channel[u]];
      cur_k_1      <= cur_k[core_channel[u]];
      pend_k_1     <= pend_k[core_channel[u]];
      cur_valid_1  <= cur_valid[core_channel[u]];
      pend_valid_1 <= pend_valid[core_channel[u]];
    end

    // anchor choice and scaling by 2^-(k-1)
    always_comb begin
      use_pending = pend_valid_1 && !pend_diff_1[TS_W-1];
      diff_sel    = use_pending ? pend_diff_1 : cur_diff_1;
      k_sel       = use_pending ? pend_k_1 : cur_k_1;
      if (k_sel < K_W'(K_MIN)) begin
        shift = 4'(K_MIN + FRAC_W - IDX_FRAC_W - 1);
      end else if (k_sel > K_W'(K_MAX)) begin
        shift = 4'(K_MAX + FRAC_W - IDX_FRAC_W - 1);
      end else begin
        shift = 4'(k_sel) + 4'(FRAC_W - IDX_FRAC_W - 1);
      end
    end

    always_ff @(posedge clk) begin
      index_2    <= use_pending ? pend_index_1 : cur_index_1;
      step_2     <= IDX_FIX_W'($signed(diff_sel) >>> shift);
      anchored_2 <= use_pending || (cur_valid_1 && (cur_k_1 != K_UNSET));
      pending_2  <= use_pending;
    end

    // index sum
    always_ff @(posedge clk) begin
      core_out_index[u]    <= {index_2, IDX_FRAC_W'(0)} + step_2;
      core_out_anchored[u] <= anchored_2;
      core_out_pending[u]  <= pending_2;
    end
  end

  // ===========================================================================
  // Grant conversion
  // ===========================================================================

  logic                               grant_valid_1;
  logic  [        CH_W-1:0]           grant_channel_1;
  time_t                              grant_time_1;
  time_t                              grant_calibration_1;
  time_t                              grant_calibrated;
  logic  [CONV_LATENCY-2:0][CH_W-1:0] grant_channel_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_1 <= 1'b0;
    end else begin
      grant_valid_1 <= conv.req_valid;
    end
  end

  // Expected start in NCO time, then the calibration in 1/256 tick. The calibration is selected
  // in the first stage and added in the second, so neither stage has a mux in front of its add.
  always_ff @(posedge clk) begin
    grant_channel_1     <= CH_W'(conv.req_channel);
    grant_time_1        <= {conv.req_tick - jump_tick_c, jump_frac_neg_c};
    grant_calibration_1 <= TS_W'($signed({cfg.chan[CH_W'(conv.req_channel)].calibration, 8'h00}));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_valid[USE_GRANT] <= 1'b0;
    end else begin
      core_valid[USE_GRANT] <= grant_valid_1;
    end
  end

  // The calibration spans bits 23:8 and is sign-extended above, so the upper bits only step by
  // one either way. They are chosen from precomputed steps by the carry of the lower sum.
  localparam int CAL_TOP = 24;

  logic [       CAL_TOP:0] calibrated_low;
  logic [TS_W-CAL_TOP-1:0] calibrated_high;

  assign calibrated_low = {1'b0, grant_time_1[CAL_TOP-1:0]}
      + {1'b0, grant_calibration_1[CAL_TOP-1:0]};

  always_comb begin
    case ({
      grant_calibration_1[TS_W-1], calibrated_low[CAL_TOP]
    })
      2'b01:   calibrated_high = grant_time_1[TS_W-1:CAL_TOP] + 1'b1;
      2'b10:   calibrated_high = grant_time_1[TS_W-1:CAL_TOP] - 1'b1;
      default: calibrated_high = grant_time_1[TS_W-1:CAL_TOP];
    endcase
  end

  assign grant_calibrated = {calibrated_high, calibrated_low[CAL_TOP-1:0]};

  always_ff @(posedge clk) begin
    core_channel[USE_GRANT] <= grant_channel_1;
    core_time[USE_GRANT]    <= grant_calibrated;
    grant_channel_pipe      <= {grant_channel_pipe[CONV_LATENCY-3:0], grant_channel_1};
  end

  assign conv.resp_valid    = core_out_valid[USE_GRANT];
  assign conv.resp_channel  = CHANNEL_W'(grant_channel_pipe[CONV_LATENCY-2]);
  assign conv.resp_index    = core_out_index[USE_GRANT];
  assign conv.resp_anchored = core_out_anchored[USE_GRANT];

  // ===========================================================================
  // Sync beat checks
  // ===========================================================================

  // Stamp and jump total of the port cycle of each sync beat
  time_t [SYNC_STAMP_DELAY-1:0] stamp_pipe;
  time_t [SYNC_STAMP_DELAY-1:0] stamp_jump_pipe;

  always_ff @(posedge clk) begin
    stamp_pipe      <= {stamp_pipe[SYNC_STAMP_DELAY-2:0], now_c};
    stamp_jump_pipe <= {stamp_jump_pipe[SYNC_STAMP_DELAY-2:0], {jump_tick_c, jump_frac_neg_c}};
  end

  localparam int SYNC_STAGES = 7;

  logic  [       SYNC_STAGES:1]            sync_valid;
  logic  [       SYNC_STAGES:1][ CH_W-1:0] sync_channel;
  logic  [       SYNC_STAGES:1][IDX_W-1:0] sync_index;
  time_t                                   sync_time_1;
  logic  [          TICK_W-1:0]            sync_time_2;
  logic  [       LATENCY_TOP:0]            sync_low;
  logic  [TS_W-LATENCY_TOP-1:0]            sync_high;
  time_t                                   sync_jump_1;
  time_t                                   sync_jump_2;
  time_t [       SYNC_STAGES:3]            sync_bound;
  logic  [          TICK_W-1:0]            sync_mask;
  time_t                                   sync_half;
  logic  [     LATENCY_TOP-1:0]            sync_latency_1;
  logic  [           IDX_W-1:0]            sync_rounded;
  logic                                    sync_anchored;
  logic                                    sync_pending;
  logic                                    sync_write;
  logic                                    sync_to_pending;
  logic                                    sync_slip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_valid <= '0;
    end else begin
      sync_valid <= {sync_valid[SYNC_STAGES-1:1], anchor.sync_valid && time_set};
    end
  end

  always_ff @(posedge clk) begin
    sync_channel <= {sync_channel[SYNC_STAGES-1:1], CH_W'(anchor.sync_channel)};
    sync_index   <= {sync_index[SYNC_STAGES-1:1], anchor.sync_index};
  end

  // Rounding constants of SYNC_SHIFT, registered so that no shifter sits in front of an add. A
  // shift of 31 is taken as 30, because a sync interval of 2^31 ticks would wrap t - B.
  logic [SYNC_SHIFT_W-1:0] sync_shift;

  assign sync_shift = (cfg.burst.sync_shift > SYNC_SHIFT_W'(SYNC_SHIFT_MAX)) ?
      SYNC_SHIFT_W'(SYNC_SHIFT_MAX) : cfg.burst.sync_shift;

  always_ff @(posedge clk) begin
    sync_mask <= {TICK_W{1'b1}} << int'(sync_shift);
    sync_half <= TS_W'(1) << (FRAC_W + int'(sync_shift) - 1);
  end

  // T + half a step, minus latency, then down to a multiple of 2^S (ties round up). The latency
  // is selected in the first stage and subtracted in the second. It spans bits 31:8, so the bits
  // above take only the borrow, chosen between two precomputed values.
  assign sync_low = {1'b0, sync_time_1[LATENCY_TOP-1:0]} - {1'b0, sync_latency_1[LATENCY_TOP-1:0]};
  assign sync_high = sync_low[LATENCY_TOP] ? sync_time_1[TS_W-1:LATENCY_TOP] - 1'b1
                                           : sync_time_1[TS_W-1:LATENCY_TOP];


  always_ff @(posedge clk) begin
    sync_time_1 <= stamp_pipe[SYNC_STAMP_DELAY-1] + sync_half;
    sync_latency_1 <= LATENCY_TOP'({
      cfg.chan[CH_W'(anchor.sync_channel)].latency, LATENCY_FRAC_W'(0)
    });
    sync_jump_1 <= stamp_jump_pipe[SYNC_STAMP_DELAY-1];
    sync_time_2 <= {sync_high, sync_low[LATENCY_TOP-1:FRAC_W]};
    sync_jump_2 <= sync_jump_1;
    sync_bound <= {
      sync_bound[SYNC_STAGES-1:3],
      (sync_time_2 & sync_mask) - sync_jump_2[FRAC_W+:TICK_W],
      sync_jump_2[FRAC_W-1:0]
    };
  end

  // B in NCO time into the core
  assign core_valid[USE_SYNC]   = sync_valid[3];
  assign core_channel[USE_SYNC] = sync_channel[3];
  assign core_time[USE_SYNC]    = sync_bound[3];

  // predicted index, rounded to the nearest sample
  always_ff @(posedge clk) begin
    sync_rounded  <= IDX_W'((core_out_index[USE_SYNC] + IDX_FIX_W'(HALF_SAMPLE)) >> IDX_FRAC_W);
    sync_anchored <= core_out_anchored[USE_SYNC];
    sync_pending  <= core_out_pending[USE_SYNC];
  end

  // The first new-rate sample after a switch carries sync but sits on the rate boundary rather
  // than on a multiple of 2^S, so a beat at the switch index, pending or installed, is taken as
  // confirmation.
  always_comb begin
    logic confirm;
    confirm = (pend_valid[sync_channel[SYNC_STAGES]] &&
        (sync_index[SYNC_STAGES] == pend_index[sync_channel[SYNC_STAGES]])) ||
        (boundary_recent[sync_channel[SYNC_STAGES]] &&
        (sync_index[SYNC_STAGES] == boundary_index[sync_channel[SYNC_STAGES]]));
    sync_write = sync_valid[SYNC_STAGES] && !confirm &&
        !(sync_anchored && (sync_rounded == sync_index[SYNC_STAGES]));
    sync_to_pending = sync_pending;
    sync_slip = sync_write && sync_anchored;
  end

  // ===========================================================================
  // Rate boundaries
  // ===========================================================================

  localparam int RATE_STAGES = 5;

  logic  [       RATE_STAGES:1]                 rate_valid;
  logic  [       RATE_STAGES:1][      CH_W-1:0] rate_channel;
  logic  [       RATE_STAGES:1][       K_W-1:0] rate_k;
  logic  [       RATE_STAGES:1][COEF_SET_W-1:0] rate_coef;
  logic  [       RATE_STAGES:1][    TICK_W-1:0] rate_slack;
  logic  [       RATE_STAGES:1][    TICK_W-1:0] rate_open;
  time_t [       RATE_STAGES:1]                 rate_bound;
  logic  [     LATENCY_TOP-1:0]                 rate_latency_1;
  logic  [       LATENCY_TOP:0]                 rate_low;
  logic  [TS_W-LATENCY_TOP-1:0]                 rate_high;
  logic  [          TICK_W-1:0]                 rate_late;
  logic  [       RATE_STAGES:3][    TICK_W-1:0] rate_install;
  logic  [           IDX_W-1:0]                 rate_switch_index;
  logic                                         rate_anchored;

  // A jump after a boundary's conversion to NCO time is applied at its write. One in the write
  // cycle itself reaches the written switch through the shift of pending switches. A request
  // that arrives with ts.jump was planned before the jump, so it is converted with the previous
  // jump total and shifted like the others.
  logic  [       RATE_STAGES:1]                 rate_jumped;
  logic  [          TICK_W-1:0]                 rate_jump_tick;
  logic  [          FRAC_W-1:0]                 rate_jump_frac_neg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_valid  <= '0;
      rate_jumped <= '0;
    end else begin
      rate_valid  <= {rate_valid[RATE_STAGES-1:1], rate.req_valid};
      rate_jumped <= {rate_jumped[RATE_STAGES-1:1] | {(RATE_STAGES - 1) {jump_c}}, jump_c};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_jump_tick     <= '0;
      rate_jump_frac_neg <= '0;
    end else begin
      rate_jump_tick     <= jump_tick_c;
      rate_jump_frac_neg <= jump_frac_neg_c;
    end
  end

  always_ff @(posedge clk) begin
    rate_channel <= {rate_channel[RATE_STAGES-1:1], CH_W'(rate.req_channel)};
    rate_k <= {rate_k[RATE_STAGES-1:1], rate.req_k};
    rate_coef <= {rate_coef[RATE_STAGES-1:1], rate.req_coef_set};
    rate_slack <= {rate_slack[RATE_STAGES-1:1], rate.req_slack};
    rate_open <= {rate_open[RATE_STAGES-1:1], rate.req_open};
    rate_bound <= {
      rate_bound[RATE_STAGES-1:1],
      {
        rate.req_boundary - (jump_c ? rate_jump_tick : jump_tick_c),
        jump_c ? rate_jump_frac_neg : jump_frac_neg_c
      }
    };
    rate_latency_1 <= LATENCY_TOP'({cfg.chan[CH_W'(rate.req_channel)].latency, LATENCY_FRAC_W'(0)});
    rate_late <= {rate_high, rate_low[LATENCY_TOP-1:FRAC_W]};
    rate_install <= {rate_install[RATE_STAGES-1:3], rate_late + TICK_W'(INSTALL_MARGIN_TICKS)};
  end

  // boundary plus latency, the upper bits taking only the carry
  assign rate_low = {1'b0, rate_bound[1][LATENCY_TOP-1:0]} + {1'b0, rate_latency_1};
  assign rate_high = rate_low[LATENCY_TOP] ? rate_bound[1][TS_W-1:LATENCY_TOP] + 1'b1
                                           : rate_bound[1][TS_W-1:LATENCY_TOP];

  assign core_valid[USE_RATE] = rate_valid[1];
  assign core_channel[USE_RATE] = rate_channel[1];
  assign core_time[USE_RATE] = rate_bound[1];

  always_ff @(posedge clk) begin
    rate_switch_index <= IDX_W'((core_out_index[USE_RATE] + IDX_FIX_W'(HALF_SAMPLE)) >> IDX_FRAC_W);
    rate_anchored <= core_out_anchored[USE_RATE];
  end

  // ===========================================================================
  // Switch installation
  // ===========================================================================

  logic boundary_old;

  assign rate.boundary_index  = boundary_index;
  assign rate.boundary_recent = boundary_recent;

  // One channel is checked per cycle, which delays an install by at most CHANNELS cycles.
  logic [    CH_W-1:0] scan_channel;
  logic                install;
  logic [  TICK_W-1:0] install_wait;
  logic [CHANNELS-1:0] settling;

  assign install_wait = nco_time[FRAC_W+:TICK_W] - pend_install[scan_channel];
  assign install = pend_valid[scan_channel] && !install_wait[TICK_W-1] && !settling[scan_channel];
  assign boundary_old = !pend_valid[scan_channel]
      && (install_wait[TICK_W-1:BOUNDARY_EXPIRY_BIT] == 3'b001);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_channel <= '0;
    end else if (scan_channel == CH_W'(CHANNELS - 1)) begin
      scan_channel <= '0;
    end else begin
      scan_channel <= scan_channel + 1'b1;
    end
  end

  // ===========================================================================
  // Boundaries across a jump
  // ===========================================================================

  // A boundary not yet reached keeps its tick value across a jump, like the window of the grant
  // after it. It moves by the whole number of current-rate samples nearest to -J, so the pending
  // anchor stays on a sample instant, but never before its floor, pend_slack ticks earlier, which
  // protects the burst before it. The floor is compared one cycle after the shift is due and the
  // shift applied in the next, from registered amounts, to keep one carry chain per stage.
  logic                            jump_d;
  logic [     K_MAX:0][ IDX_W-1:0] jump_samples;
  logic [     K_MAX:0][TICK_W-1:0] jump_ticks;
  logic                            rate_shift;

  logic [CHANNELS-1:0][TICK_W-1:0] pend_slack;
  logic [CHANNELS-1:0][TICK_W-1:0] pend_open;
  logic [CHANNELS-1:0]             open_later;
  logic [  TICK_W-1:0]             tick_before;
  logic [  TICK_W-1:0]             jump_from;
  logic [CHANNELS-1:0]             shift_due;
  logic [CHANNELS-1:0]             shift_apply;
  logic [CHANNELS-1:0]             shift_floor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_d <= 1'b0;
    end else begin
      jump_d <= jump_c;
    end
  end

  always_ff @(posedge clk) begin
    jump_samples <= '0;
    jump_ticks   <= '0;
    for (int k = K_MIN; k <= K_MAX; k++) begin
      logic signed [TICK_W+1:0] halves;
      logic signed [TICK_W-1:0] samples;
      halves  = (TICK_W + 2)'($signed(jump_amount_c) >>> (FRAC_W + k - 2));
      samples = TICK_W'((halves + 'sd1) >>> 1);
      jump_samples[k] <= IDX_W'(samples);
      jump_ticks[k]   <= TICK_W'(samples) << (k - 1);
    end
  end

  assign rate_shift = rate_jumped[RATE_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_apply <= '0;
    end else begin
      shift_apply <= shift_due;
    end
  end

  // The floor belongs to the grant before the boundary. Before that grant's opening tick a jump
  // moves its window in samples, so the floor then keeps its tick like the boundary, and the
  // shift is not limited by it.
  always_ff @(posedge clk) begin
    tick_before <= now_c[FRAC_W+:TICK_W];
    if (jump_c) begin
      jump_from <= tick_before;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [TICK_W-1:0] open_wait;
      open_wait = jump_from - pend_open[c];
      open_later[c]  <= open_wait[TICK_W-1];
      shift_floor[c] <= $signed(jump_ticks[cur_k[c]]) > $signed(pend_slack[c]);
    end
  end

  // ===========================================================================
  // Boundaries left behind or pushed out by a jump
  // ===========================================================================

  // After its shift a boundary is checked against t_J, the timestamp of the first cycle that
  // includes the jump. One at or before t_J is moved on by whole grid steps to t_J + NOTICE, so
  // the channelizer can still switch there. One beyond the horizon is dropped, so a backward
  // jump does not hold the channel's planning for the length of the jump.
  time_t                            nco_b;
  time_t                            nco_c;
  time_t                            jump_nco;
  logic  [  TICK_W-1:0]             jump_notice;
  logic  [     K_MAX:0][TICK_W-1:0] jump_reach;

  logic  [CHANNELS-1:0]             check_due;
  logic  [CHANNELS-1:0]             check_ready;
  logic  [CHANNELS-1:0][TICK_W-1:0] check_behind;
  logic  [CHANNELS-1:0][TICK_W-1:0] check_ahead;
  logic  [CHANNELS-1:0]             check_frac_up;
  logic  [CHANNELS-1:0]             check_frac_low;
  logic  [CHANNELS-1:0]             move_left;
  logic  [CHANNELS-1:0]             move_drop;
  logic  [CHANNELS-1:0][TICK_W-1:0] move_ticks;
  logic  [CHANNELS-1:0]             switch_dropped;

  assign rate.switch_dropped = switch_dropped;

  always_ff @(posedge clk) begin
    nco_b <= nco_time;
    nco_c <= nco_b;
    if (jump_c) begin
      jump_nco <= nco_c;
    end
    jump_notice <= jump_nco[FRAC_W+:TICK_W] + TICK_W'(NOTICE_TICKS);
    jump_reach  <= '0;
    for (int k = K_MIN; k <= K_MAX; k++) begin
      jump_reach[k] <= TICK_W'(cfg.burst.horizon) << (k - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_due   <= '0;
      check_ready <= '0;
      move_left   <= '0;
      move_drop   <= '0;
    end else begin
      check_due   <= shift_apply;
      check_ready <= check_due;
      for (int c = 0; c < CHANNELS; c++) begin
        logic left;
        left = ($signed(check_behind[c]) > $signed(TICK_W'(NOTICE_TICKS))) ||
            ((check_behind[c] == TICK_W'(NOTICE_TICKS)) && !check_frac_low[c]);
        move_left[c] <= check_ready[c] && left;
        move_drop[c] <= check_ready[c] && !left && ($signed(
            check_ahead[c]
        ) > $signed(
            jump_reach[pend_k[c]]
        ));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic [K_W-1:0] grid_k;
      logic [TICK_W-1:0] grid_mask;
      check_behind[c]   <= jump_notice - pend_bound[c][FRAC_W+:TICK_W];
      check_ahead[c]    <= pend_bound[c][FRAC_W+:TICK_W] - jump_nco[FRAC_W+:TICK_W];
      check_frac_up[c]  <= jump_nco[FRAC_W-1:0] > pend_bound[c][FRAC_W-1:0];
      check_frac_low[c] <= jump_nco[FRAC_W-1:0] < pend_bound[c][FRAC_W-1:0];
      grid_k = (pend_k[c] > cur_k[c]) ? pend_k[c] : cur_k[c];
      grid_mask = (TICK_W'(1) << (grid_k - K_W'(1))) - TICK_W'(1);
      move_ticks[c] <= (check_behind[c] + TICK_W'(check_frac_up[c]) + grid_mask) & ~grid_mask;
    end
  end

  // No install while a jump is still being applied to the channel's switch
  assign settling = shift_due | shift_apply | check_due | check_ready | move_left | move_drop;

  // ===========================================================================
  // Anchor updates
  // ===========================================================================

  logic [CHANNELS-1:0] change_flags;
  logic                change_found;
  logic [    CH_W-1:0] change_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid       <= '0;
      pend_valid      <= '0;
      k_now           <= '0;
      coef_now        <= '0;
      shift_due       <= '0;
      boundary_recent <= '0;
      switch_dropped  <= '0;
    end else begin
      if (boundary_old) begin
        boundary_recent[scan_channel] <= 1'b0;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        logic sync_here;
        logic rate_here;
        logic install_here;
        sync_here    = sync_write && (sync_channel[SYNC_STAGES] == CH_W'(c));
        rate_here    = rate_valid[RATE_STAGES] && (rate_channel[RATE_STAGES] == CH_W'(c));
        install_here = install && (scan_channel == CH_W'(c));

        // jump before the boundary, stopped at the floor
        shift_due[c] <= jump_d && pend_valid[c] && !switch_reached[c];
        if (shift_apply[c]) begin
          logic [TICK_W-1:0] shift_ticks;
          logic [ IDX_W-1:0] shift_samples;
          if (shift_floor[c] && !open_later[c]) begin
            shift_ticks   = pend_slack[c];
            shift_samples = IDX_W'(pend_slack[c] >> (cur_k[c] - K_W'(1)));
          end else begin
            shift_ticks   = jump_ticks[cur_k[c]];
            shift_samples = jump_samples[cur_k[c]];
          end
          pend_bound[c] <= {pend_bound[c][FRAC_W+:TICK_W] - shift_ticks, pend_bound[c][FRAC_W-1:0]};
          pend_index[c] <= pend_index[c] - shift_samples;
          pend_install[c] <= pend_install[c] - shift_ticks;
          if (!open_later[c]) begin
            pend_slack[c] <= pend_slack[c] - shift_ticks;
          end
        end

        // left behind, or beyond the horizon
        switch_dropped[c] <= move_drop[c] && !rate_here;
        if (move_left[c]) begin
          pend_bound[c] <= {
            pend_bound[c][FRAC_W+:TICK_W] + move_ticks[c], pend_bound[c][FRAC_W-1:0]
          };
          pend_index[c] <= pend_index[c] + IDX_W'(move_ticks[c] >> (cur_k[c] - K_W'(1)));
          pend_install[c] <= pend_install[c] + move_ticks[c];
          pend_slack[c] <= pend_slack[c] + move_ticks[c];
        end
        if (move_drop[c]) begin
          pend_valid[c] <= 1'b0;
        end

        // sync beat: current or pending anchor
        if (sync_here && !install_here) begin
          if (sync_to_pending) begin
            pend_index[c] <= sync_index[SYNC_STAGES];
            pend_bound[c] <= sync_bound[SYNC_STAGES];
          end else begin
            cur_valid[c] <= 1'b1;
            cur_index[c] <= sync_index[SYNC_STAGES];
            cur_bound[c] <= sync_bound[SYNC_STAGES];
            cur_k[c]     <= k_now[c];
          end
        end

        // pending switch becomes current
        if (install_here) begin
          boundary_index[c]  <= pend_index[c];
          boundary_recent[c] <= 1'b1;
          cur_valid[c]       <= 1'b1;
          cur_index[c]       <= pend_index[c];
          cur_bound[c]       <= pend_bound[c];
          cur_k[c]           <= pend_k[c];
          k_now[c]           <= pend_k[c];
          coef_now[c]        <= pend_coef[c];
          pend_valid[c]      <= 1'b0;
        end

        // A request on a channel without a usable anchor takes effect at once. An anchor taken
        // before the first request keeps its n and B and gets the new rate.
        if (rate_here) begin
          // A request converted before a jump and written after it takes the jump's shift
          // through the same floor compare as the pending switches.
          if (rate_anchored) begin
            pend_valid[c]   <= 1'b1;
            pend_k[c]       <= rate_k[RATE_STAGES];
            pend_coef[c]    <= rate_coef[RATE_STAGES];
            pend_index[c]   <= rate_switch_index;
            pend_bound[c]   <= rate_bound[RATE_STAGES];
            pend_install[c] <= rate_install[RATE_STAGES];
            pend_slack[c]   <= rate_slack[RATE_STAGES];
            pend_open[c]    <= rate_open[RATE_STAGES];
            shift_due[c]    <= rate_shift;
          end else begin
            k_now[c]      <= rate_k[RATE_STAGES];
            coef_now[c]   <= rate_coef[RATE_STAGES];
            cur_k[c]      <= rate_k[RATE_STAGES];
            pend_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Anchor events
  // ===========================================================================

  // Changes of several channels can meet in one cycle, so they are flagged per channel and
  // reported one per cycle.
  always_comb begin
    change_found = 1'b0;
    change_first = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (change_flags[c]) begin
        change_found = 1'b1;
        change_first = CH_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_flags          <= '0;
      anchor.change         <= 1'b0;
      anchor.change_channel <= '0;
      anchor.slip           <= 1'b0;
      anchor.slip_channel   <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (change_found && change_first == CH_W'(c)) begin
          change_flags[c] <= 1'b0;
        end
        if ((sync_write && sync_channel[SYNC_STAGES] == CH_W'(c)) ||
            (rate_valid[RATE_STAGES] && rate_channel[RATE_STAGES] == CH_W'(c))) begin
          change_flags[c] <= 1'b1;
        end
      end
      anchor.change         <= change_found;
      anchor.change_channel <= CHANNEL_W'(change_first);
      anchor.slip           <= sync_slip;
      anchor.slip_channel   <= CHANNEL_W'(sync_channel[SYNC_STAGES]);
    end
  end

endmodule
