// =============================================================================
// ftr_tbase_anchor.sv
// Channel anchors, rate switches and their jumps
// =============================================================================

module ftr_tbase_anchor
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic     [      TS_W-1:0]                 nco_time,
    input  logic     [    TICK_W-1:0]                 tick_c,
    input  logic                                      jump_c,
    input  logic     [      TS_W-1:0]                 jump_amount_c,
    input  logic     [    TICK_W-1:0]                 jump_tick_c,
    input  logic     [    FRAC_W-1:0]                 jump_frac_neg_c,
    input  logic     [  CHANNELS-1:0][          23:0] latency,
    input  logic     [          15:0]                 horizon,
    input  logic                                      req_valid,
    input  logic     [      CH_W-1:0]                 req_channel,
    input  logic     [    TICK_W-1:0]                 req_boundary,
    input  logic     [       K_W-1:0]                 req_k,
    input  logic     [COEF_SET_W-1:0]                 req_coef_set,
    input  logic     [    TICK_W-1:0]                 req_slack,
    input  logic     [    TICK_W-1:0]                 req_open,
    input  logic                                      sync_write,
    input  logic                                      sync_to_pending,
    input  logic                                      sync_slip,
    input  logic                                      sync_installed,
    input  logic     [      CH_W-1:0]                 sync_channel_last,
    input  logic     [     IDX_W-1:0]                 sync_index_last,
    input  logic     [     IDX_W-1:0]                 sync_delta,
    input  logic     [      TS_W-1:0]                 sync_bound_last,
    output logic                                      core_valid,
    output logic     [      CH_W-1:0]                 core_channel,
    output logic     [      TS_W-1:0]                 core_time,
    input  idx_fix_t                                  core_out_index,
    input  logic                                      core_out_anchored,
    output logic     [  CHANNELS-1:0]                 cur_valid,
    output logic     [  CHANNELS-1:0][     IDX_W-1:0] cur_index,
    output logic     [  CHANNELS-1:0][      TS_W-1:0] cur_bound,
    output logic     [  CHANNELS-1:0][       K_W-1:0] cur_k,
    output logic     [  CHANNELS-1:0]                 pend_valid,
    output logic     [  CHANNELS-1:0][     IDX_W-1:0] pend_index,
    output logic     [  CHANNELS-1:0][      TS_W-1:0] pend_bound,
    output logic     [  CHANNELS-1:0][       K_W-1:0] pend_k,
    output logic     [  CHANNELS-1:0][COEF_SET_W-1:0] pend_coef,
    output logic     [  CHANNELS-1:0][       K_W-1:0] k_now,
    output logic     [  CHANNELS-1:0][COEF_SET_W-1:0] coef_now,
    output logic     [  CHANNELS-1:0]                 switch_reached,
    output logic     [  CHANNELS-1:0]                 switch_dropped,
    output logic     [  CHANNELS-1:0][     IDX_W-1:0] boundary_index,
    output logic     [  CHANNELS-1:0]                 boundary_recent,
    output logic                                      install,
    output logic     [      CH_W-1:0]                 install_channel,
    output logic                                      change,
    output logic     [ CHANNEL_W-1:0]                 change_channel,
    output logic                                      slip,
    output logic     [ CHANNEL_W-1:0]                 slip_channel
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  typedef logic [TS_W-1:0] time_t;

  localparam int LATENCY_FRAC_W = 8;
  localparam int LATENCY_TOP = 32;

  // A pending rate switch is installed this many ticks after its boundary plus the channel
  // latency, so every old-rate sample has passed coefficient selection in the MF by then. The
  // install tick is rounded up. Rounded down, the switch could be installed up to a tick early,
  // and the later grant's window could then open before the sync beat that arrives at that
  // instant has been taken.
  localparam int INSTALL_MARGIN_TICKS = 4;

  // Every boundary is held in NCO time.
  logic [CHANNELS-1:0][TICK_W-1:0] pend_install;

  // ===========================================================================
  // Boundary reached
  // ===========================================================================

  // switch_reached is registered beside now_b, and NCO time reaches a boundary held in NCO time in
  // the cycle whose timestamp crosses it. The 48-bit compare is split into a tick difference and a
  // fraction compare to keep one 32-bit carry chain in the stage.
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
  logic                                         rate_late_fraction;
  logic  [       RATE_STAGES:3][    TICK_W-1:0] rate_install;
  logic  [           IDX_W-1:0]                 rate_switch_index;
  logic                                         rate_anchored;

  // sync beat that slipped the current anchor
  logic                                         slip_current;

  assign slip_current = sync_slip && !sync_to_pending && !sync_installed;

  // A jump after a boundary's conversion to NCO time is applied at its write. One in the write
  // cycle itself reaches the written switch through the shift of pending switches. A request
  // that arrives with ts.jump was planned before the jump, so it is converted with the previous
  // jump total and shifted like the others.
  logic [RATE_STAGES:1] rate_jumped;
  logic [   TICK_W-1:0] rate_jump_tick;
  logic [   FRAC_W-1:0] rate_jump_frac_neg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_valid  <= '0;
      rate_jumped <= '0;
    end else begin
      rate_valid  <= {rate_valid[RATE_STAGES-1:1], req_valid};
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
    rate_channel <= {rate_channel[RATE_STAGES-1:1], req_channel};
    rate_k <= {rate_k[RATE_STAGES-1:1], req_k};
    rate_coef <= {rate_coef[RATE_STAGES-1:1], req_coef_set};
    rate_slack <= {rate_slack[RATE_STAGES-1:1], req_slack};
    rate_open <= {rate_open[RATE_STAGES-1:1], req_open};
    rate_bound <= {
      rate_bound[RATE_STAGES-1:1],
      {
        req_boundary - (jump_c ? rate_jump_tick : jump_tick_c),
        jump_c ? rate_jump_frac_neg : jump_frac_neg_c
      }
    };
    rate_latency_1 <= LATENCY_TOP'({latency[req_channel], LATENCY_FRAC_W'(0)});
    rate_late <= {rate_high, rate_low[LATENCY_TOP-1:FRAC_W]};
    rate_late_fraction <= |rate_low[FRAC_W-1:0];
    rate_install <= {
      rate_install[RATE_STAGES-1:3],
      rate_late + TICK_W'(INSTALL_MARGIN_TICKS) + TICK_W'(rate_late_fraction)
    };
  end

  // boundary plus latency, the upper bits taking only the carry
  assign rate_low = {1'b0, rate_bound[1][LATENCY_TOP-1:0]} + {1'b0, rate_latency_1};
  assign rate_high = rate_low[LATENCY_TOP] ? rate_bound[1][TS_W-1:LATENCY_TOP] + 1'b1
                                           : rate_bound[1][TS_W-1:LATENCY_TOP];

  assign core_valid = rate_valid[1];
  assign core_channel = rate_channel[1];
  assign core_time = rate_bound[1];

  // A slip of the request's channel between the anchor read in stage 1 and the write in stage 5
  // has moved the anchor that n_R was taken from. Slips in stages 1 to 3 are summed beside the
  // request and added with the rounding, and one in stage 4 is held for the written switch.
  logic [RATE_STAGES-1:2][IDX_W-1:0] rate_slip;
  logic [RATE_STAGES-2:1]            rate_slip_here;

  always_comb begin
    for (int s = 1; s <= RATE_STAGES - 2; s++) begin
      rate_slip_here[s] = slip_current && rate_valid[s] && (rate_channel[s] == sync_channel_last);
    end
  end

  always_ff @(posedge clk) begin
    rate_slip[2] <= rate_slip_here[1] ? sync_delta : '0;
    for (int s = 3; s <= RATE_STAGES - 1; s++) begin
      rate_slip[s] <= rate_slip_here[s-1] ? rate_slip[s-1] + sync_delta : rate_slip[s-1];
    end
  end

  // nearest sample, a tie rounded up, plus the slips
  always_ff @(posedge clk) begin
    rate_switch_index <= core_out_index[IDX_FRAC_W+:IDX_W] + rate_slip[RATE_STAGES-1] +
        IDX_W'(core_out_index[IDX_FRAC_W-1]);
    rate_anchored <= core_out_anchored;
  end

  // ===========================================================================
  // Switch installation
  // ===========================================================================

  // The index of the last installed boundary bounds the windows opened after it. It is dropped
  // 2^29 ticks after the install, before a modular index compare could wrap.
  logic                boundary_old;

  // One channel is checked per cycle, which delays an install by at most CHANNELS cycles.
  logic [    CH_W-1:0] scan_channel;
  logic [  TICK_W-1:0] install_wait;
  logic [CHANNELS-1:0] settling;

  assign install_wait = nco_time[FRAC_W+:TICK_W] - pend_install[scan_channel];
  assign install = pend_valid[scan_channel] && !install_wait[TICK_W-1] && !settling[scan_channel];
  assign install_channel = scan_channel;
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
  // shift applied in the next, from registered amounts, to keep one carry chain per stage. Every
  // rate code has an entry, so a channel without a valid rate reads a zero shift rather than past
  // the end of the table.
  logic                            jump_d;
  logic [  2**K_W-1:0][ IDX_W-1:0] jump_samples;
  logic [  2**K_W-1:0][TICK_W-1:0] jump_ticks;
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
    tick_before <= tick_c;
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
  // jump does not hold the channel's planning for the length of the jump. The reach table has an
  // entry for every rate code, like the shift tables.
  time_t                            nco_b;
  time_t                            nco_c;
  time_t                            jump_nco;
  logic  [  TICK_W-1:0]             jump_notice;
  logic  [  2**K_W-1:0][TICK_W-1:0] jump_reach;

  logic  [CHANNELS-1:0]             check_due;
  logic  [CHANNELS-1:0]             check_ready;
  logic  [CHANNELS-1:0][TICK_W-1:0] check_behind;
  logic  [CHANNELS-1:0][TICK_W-1:0] check_ahead;
  logic  [CHANNELS-1:0]             check_frac_up;
  logic  [CHANNELS-1:0]             check_frac_low;
  logic  [CHANNELS-1:0]             move_left;
  logic  [CHANNELS-1:0]             move_drop;
  logic  [CHANNELS-1:0][TICK_W-1:0] move_ticks;

  always_ff @(posedge clk) begin
    nco_b <= nco_time;
    nco_c <= nco_b;
    if (jump_c) begin
      jump_nco <= nco_c;
    end
    jump_notice <= jump_nco[FRAC_W+:TICK_W] + TICK_W'(NOTICE_TICKS);
    jump_reach  <= '0;
    for (int k = K_MIN; k <= K_MAX; k++) begin
      jump_reach[k] <= TICK_W'(horizon) << (k - 1);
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
      logic [   K_W-1:0] grid_k;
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

  // ===========================================================================
  // Slips carried to the pending switch
  // ===========================================================================

  // A slip of the current anchor moves the channel's pending switch by the same number of
  // samples, so the first new-rate sample still confirms the boundary. Where a jump's shift, a
  // move past the jump or a rate write reaches that switch in the same cycle, the move is held
  // per channel and added in the next cycle that is free. A held move is added before a new one
  // of its channel, which then waits a cycle.
  logic                           carry_new;
  logic [CHANNELS-1:0]            carry_held;
  logic [CHANNELS-1:0][IDX_W-1:0] carry_amount;
  logic [   IDX_W-1:0]            carry_sum;
  logic [CHANNELS-1:0]            carry_here;
  logic [CHANNELS-1:0]            carry_met;
  logic [CHANNELS-1:0]            carry_apply;

  // A switch installed in the beat's own cycle has already copied pend_index, so a carry then
  // reaches only the stale copy. The install is left out of the condition to keep it off the
  // install path. A request in stage 4 is about to be written, so its slip is held for it.
  assign carry_new = slip_current && (pend_valid[sync_channel_last] ||
      (rate_valid[RATE_STAGES] && rate_anchored &&
      (rate_channel[RATE_STAGES] == sync_channel_last)) ||
      (rate_valid[RATE_STAGES-1] && core_out_anchored &&
      (rate_channel[RATE_STAGES-1] == sync_channel_last)));

  // second slip of a channel while its switch is met
  assign carry_sum = carry_amount[sync_channel_last] + sync_delta;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      carry_here[c] = carry_new && (sync_channel_last == CH_W'(c));
      carry_met[c] = shift_apply[c] || move_left[c] ||
          (rate_valid[RATE_STAGES] && (rate_channel[RATE_STAGES] == CH_W'(c))) ||
          (rate_valid[RATE_STAGES-1] && (rate_channel[RATE_STAGES-1] == CH_W'(c)));
      carry_apply[c] = (carry_held[c] || carry_here[c]) && !carry_met[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_held <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        carry_held[c] <= (carry_here[c] && (carry_held[c] || carry_met[c])) ||
            (carry_held[c] && carry_met[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (carry_here[c] && carry_held[c] && carry_met[c]) begin
        carry_amount[c] <= carry_sum;
      end else if (carry_here[c]) begin
        carry_amount[c] <= sync_delta;
      end
    end
  end

  // no install while a jump or a held slip is still being applied to the channel's switch
  assign settling = shift_due | shift_apply | check_due | check_ready | move_left | move_drop |
      carry_held;

  // ===========================================================================
  // Anchor updates
  // ===========================================================================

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
        sync_here    = sync_write && (sync_channel_last == CH_W'(c));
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

        // Sync beat, after any install since its anchor read. A beat read against the pending
        // anchor then moves the new current anchor, and n_R stays on the boundary. One read
        // against the replaced anchor is only counted.
        if (sync_here) begin
          if (sync_to_pending && (sync_installed || install_here)) begin
            cur_index[c] <= sync_index_last;
            cur_bound[c] <= sync_bound_last;
          end else if (sync_to_pending) begin
            pend_index[c] <= sync_index_last;
            pend_bound[c] <= sync_bound_last;
          end else if (!sync_installed && !install_here) begin
            cur_valid[c] <= 1'b1;
            cur_index[c] <= sync_index_last;
            cur_bound[c] <= sync_bound_last;
            cur_k[c]     <= k_now[c];
          end
        end

        // slip carried to the pending switch
        if (carry_apply[c]) begin
          pend_index[c] <= pend_index[c] + (carry_held[c] ? carry_amount[c] : sync_delta);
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

  logic [CHANNELS-1:0] change_flags;
  logic                change_found;
  logic [    CH_W-1:0] change_first;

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
      change_flags   <= '0;
      change         <= 1'b0;
      change_channel <= '0;
      slip           <= 1'b0;
      slip_channel   <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (change_found && change_first == CH_W'(c)) begin
          change_flags[c] <= 1'b0;
        end
        if ((sync_write && sync_channel_last == CH_W'(c)) ||
            (rate_valid[RATE_STAGES] && rate_channel[RATE_STAGES] == CH_W'(c))) begin
          change_flags[c] <= 1'b1;
        end
      end
      change         <= change_found;
      change_channel <= CHANNEL_W'(change_first);
      slip           <= sync_slip;
      slip_channel   <= CHANNEL_W'(sync_channel_last);
    end
  end

endmodule
