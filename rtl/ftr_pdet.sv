// =============================================================================
// ftr_pdet.sv
// Shared multiplierless preamble correlator
// =============================================================================

module ftr_pdet
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                clk,
    input logic                rst_n,
          ftr_cfg_if.pdet_unit cfg,
          ftr_beat_if.rx       filtered,
          ftr_win_if.pdet      win
);

  localparam int CH_W = $clog2(CHANNELS);
  localparam int PAIR_W = 2 * PDET_SAMPLE_W;
  localparam int ROW_W = PDET_SYMS * PAIR_W;
  localparam int WINDOW_MAX = 2 * IR_WINDOW_MAX;
  localparam int POS_W = $clog2(WINDOW_MAX);
  localparam int CORR_LOG2 = PDET_SAMPLE_W + $clog2(PDET_SYMS);
  localparam int HALF_W = CORR_LOG2 + 1;
  localparam int SUM_W = CORR_LOG2 + 2;
  localparam int MAG_W = 2 * CORR_LOG2 + 2;
  localparam int ENERGY_SUM_W = 2 * PDET_SAMPLE_W + $clog2(PDET_SYMS);
  localparam int THR_W = 8;
  localparam int ENERGY_THR_W = 16;
  localparam int PARAM_W = IDX_W + ENERGY_THR_W + THR_W;
  localparam int PEAK_SCALE_LOG2 = 2;
  localparam int PEAK_PRODUCT_W = THR_W + ENERGY_SUM_W;

  // Beat index of the sample that completes a position, and of the last position's beat.
  localparam logic [IDX_W-1:0] FIRST_OFFSET = IDX_W'(PDET_SPAN - 2);
  localparam logic [IDX_W-1:0] END_OFFSET = IDX_W'(PDET_SPAN - 3);

  // Stage numbers: beats are registered in stage 1, windows are checked in stage 2, the sample
  // row is ready in stage 3 and the position's magnitude and energy in stage 9, where the peak
  // context is updated.
  localparam int ROW_STAGE = 3;
  localparam int TRACK_STAGE = 9;
  localparam int ENERGY_STAGE = 7;

  localparam logic signed [SAMPLE_W-1:0] NARROW_MAX = (1 <<< (PDET_SAMPLE_W - 1)) - 1;
  localparam logic signed [SAMPLE_W-1:0] NARROW_MIN = -(1 <<< (PDET_SAMPLE_W - 1));

  function automatic logic [PDET_SAMPLE_W-1:0] narrow(input logic signed [SAMPLE_W-1:0] value,
                                                      input logic [2:0] shift);
    logic signed [SAMPLE_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > NARROW_MAX) begin
      return NARROW_MAX[PDET_SAMPLE_W-1:0];
    end else if (shifted < NARROW_MIN) begin
      return NARROW_MIN[PDET_SAMPLE_W-1:0];
    end
    return shifted[PDET_SAMPLE_W-1:0];
  endfunction

  // ===========================================================================
  // Interface signals
  // ===========================================================================

  logic            open_valid;
  logic [CH_W-1:0] open_channel;
  logic            close_valid;
  logic [CH_W-1:0] close_channel;
  logic            beat_valid;
  logic [CH_W-1:0] beat_channel;

  // Requests for channels beyond the build are ignored.
  assign open_valid    = win.open_valid && (int'(win.open_channel) < CHANNELS);
  assign open_channel  = win.open_channel[CH_W-1:0];
  assign close_valid   = win.close_valid && (int'(win.close_channel) < CHANNELS);
  assign close_channel = win.close_channel[CH_W-1:0];
  assign beat_valid    = filtered.valid;
  assign beat_channel  = filtered.beat.channel[CH_W-1:0];

  // ===========================================================================
  // Stage 1: narrowed beat
  // ===========================================================================

  logic              s1_valid;
  logic [  CH_W-1:0] s1_channel;
  logic [ IDX_W-1:0] s1_index;
  logic [PAIR_W-1:0] s1_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_channel <= beat_channel;
    s1_index <= filtered.beat.index;
    s1_sample <= {
      narrow(filtered.beat.iq.q, cfg.pdet_shift), narrow(filtered.beat.iq.i, cfg.pdet_shift)
    };
  end

  // ===========================================================================
  // Window state
  // ===========================================================================

  // A window covers the beats from first (start + 62) to last (stop + 61) of its channel.
  logic [CHANNELS-1:0]            window_open;
  logic [CHANNELS-1:0]            window_fresh;
  logic [CHANNELS-1:0]            deadline_pending;
  logic [CHANNELS-1:0][IDX_W-1:0] window_first;
  logic [CHANNELS-1:0][IDX_W-1:0] window_last;

  logic [   IDX_W-1:0]            offset;
  logic [   IDX_W-1:0]            beyond;

  assign offset = s1_index - window_first[s1_channel];
  assign beyond = s1_index - window_last[s1_channel];

  // ===========================================================================
  // Stage 2: window check and deadline tokens
  // ===========================================================================

  logic             s2_valid;
  logic [ CH_W-1:0] s2_channel;
  logic [POS_W-1:0] s2_pos;
  logic             s2_in_range;
  logic             s2_at_end;
  logic             s2_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // A window opened in this cycle was not yet seen by the offsets above.
  always_ff @(posedge clk) begin
    s2_channel  <= s1_channel;
    s2_pos      <= offset[POS_W-1:0];
    s2_in_range <= !offset[IDX_W-1] && (beyond[IDX_W-1] || (beyond == '0));
    s2_at_end   <= !beyond[IDX_W-1];
    s2_stale    <= open_valid && (open_channel == s1_channel);
  end

  logic            s2_open;
  logic            s2_update;
  logic            s2_close;
  logic            token_take;
  logic [CH_W-1:0] token_channel;
  logic            deadline_accept;

  assign s2_open = s2_valid && window_open[s2_channel] && !s2_stale;
  assign s2_update = s2_open && s2_in_range;
  assign s2_close = s2_open && s2_at_end;

  // A deadline close of a window that the beat in stage 2 ends anyway is the same close.
  assign deadline_accept = close_valid && window_open[close_channel]
      && !(s2_close && (s2_channel == close_channel));

  // lowest pending channel
  always_comb begin
    token_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (deadline_pending[channel]) begin
        token_channel = CH_W'(channel);
      end
    end
  end

  // A token needs the peak context port, so it waits for a stage 2 slot without a window beat.
  assign token_take = !(s2_update || s2_close) && (deadline_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open      <= '0;
      window_fresh     <= '0;
      deadline_pending <= '0;
    end else begin
      if (s2_update) begin
        window_fresh[s2_channel] <= 1'b0;
      end
      if (s2_close) begin
        window_open[s2_channel] <= 1'b0;
      end
      if (token_take) begin
        deadline_pending[token_channel] <= 1'b0;
      end
      if (deadline_accept) begin
        window_open[close_channel]      <= 1'b0;
        deadline_pending[close_channel] <= 1'b1;
      end
      if (open_valid) begin
        window_open[open_channel]  <= 1'b1;
        window_fresh[open_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) begin
      window_first[open_channel] <= win.open_start + FIRST_OFFSET;
      window_last[open_channel]  <= win.open_stop + END_OFFSET;
    end
  end

  // ===========================================================================
  // Event pipeline to the peak tracker
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic             update;
    logic             close;
    logic             fresh;
    logic [CH_W-1:0]  channel;
    logic [POS_W-1:0] pos;
  } event_t;

  event_t entry;
  event_t [TRACK_STAGE:ROW_STAGE] events;

  always_comb begin
    entry = '0;
    if (s2_update || s2_close) begin
      entry.valid   = 1'b1;
      entry.update  = s2_update;
      entry.close   = s2_close;
      entry.fresh   = window_fresh[s2_channel];
      entry.channel = s2_channel;
      entry.pos     = s2_pos;
    end else if (token_take) begin
      entry.valid   = 1'b1;
      entry.close   = 1'b1;
      entry.fresh   = window_fresh[token_channel];
      entry.channel = token_channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= {events[TRACK_STAGE-1:ROW_STAGE], entry};
    end
  end

  // ===========================================================================
  // History, reference and correlation
  // ===========================================================================

  logic [       ROW_W-1:0] row;
  logic [ENERGY_SUM_W-1:0] energy;
  logic [ 2*PDET_SYMS-1:0] reference;
  logic [ 2*PDET_SYMS-1:0] s3_reference;
  logic [       THR_W-1:0] peak_thr;

  ftr_pdet_hist #(
      .CHANNELS(CHANNELS)
  ) u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_row   ({s1_channel, s1_index[0]}),
      .in_sample(s1_sample),
      .row      (row),
      .energy   (energy)
  );

  // Reference symbols and peak threshold are written at the open, before any beat of the window
  // can read them.
  ftr_ram_2p #(
      .DEPTH(CHANNELS),
      .WIDTH(2 * PDET_SYMS + THR_W)
  ) u_reference (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (open_valid),
      .waddr(open_channel),
      .wdata({win.open_peak_thr, win.open_reference}),
      .re   (s1_valid),
      .raddr(s1_channel),
      .rdata({peak_thr, reference})
  );

  always_ff @(posedge clk) begin
    s3_reference <= reference;
  end

  logic signed [ SUM_W-1:0] corr_i;
  logic signed [ SUM_W-1:0] corr_q;
  logic signed [HALF_W-1:0] first_i;
  logic signed [HALF_W-1:0] first_q;
  logic signed [HALF_W-1:0] second_i;
  logic signed [HALF_W-1:0] second_q;
  logic        [ MAG_W-1:0] magnitude;

  ftr_pdet_corr u_corr (
      .clk         (clk),
      .in_row      (row),
      .in_reference(s3_reference),
      .corr_i      (corr_i),
      .corr_q      (corr_q),
      .first_i     (first_i),
      .first_q     (first_q),
      .second_i    (second_i),
      .second_q    (second_q),
      .magnitude   (magnitude)
  );

  logic [TRACK_STAGE:ENERGY_STAGE+1][ENERGY_SUM_W-1:0] energy_delay;

  always_ff @(posedge clk) begin
    energy_delay <= {energy_delay[TRACK_STAGE-1:ENERGY_STAGE+1], energy};
  end

  // ===========================================================================
  // Threshold per position
  // ===========================================================================

  // |corr|^2 * 4 > peak_thr * energy: the normalized correlation |corr|^2 / (64 * energy) is
  // above peak_thr / 256.
  logic [TRACK_STAGE-1:ROW_STAGE][THR_W-1:0] peak_thr_delay;
  logic [     PEAK_PRODUCT_W-1:0]            peak_product;
  logic                                      above;

  always_ff @(posedge clk) begin
    peak_thr_delay <= {peak_thr_delay[TRACK_STAGE-2:ROW_STAGE], peak_thr};
    peak_product   <= peak_thr_delay[TRACK_STAGE-1] * energy_delay[TRACK_STAGE-1];
  end

  assign above = {magnitude, PEAK_SCALE_LOG2'(0)} > (MAG_W + PEAK_SCALE_LOG2)'(peak_product);

  // ===========================================================================
  // Peak tracking
  // ===========================================================================

  logic                           final_valid;
  logic        [        CH_W-1:0] final_channel;
  logic                           final_any;
  logic                           final_best_valid;
  logic                           final_edge;
  logic        [       POS_W-1:0] final_pos;
  logic        [       MAG_W-1:0] final_magnitude;
  logic        [       MAG_W-1:0] final_left;
  logic        [       MAG_W-1:0] final_right;
  logic        [       MAG_W-1:0] final_second;
  logic        [ENERGY_SUM_W-1:0] final_energy;
  logic        [ENERGY_SUM_W-1:0] final_energy_max;
  logic signed [       SUM_W-1:0] final_corr_i;
  logic signed [       SUM_W-1:0] final_corr_q;
  logic signed [      HALF_W-1:0] final_first_i;
  logic signed [      HALF_W-1:0] final_first_q;
  logic signed [      HALF_W-1:0] final_second_i;
  logic signed [      HALF_W-1:0] final_second_q;

  ftr_pdet_track #(
      .CHANNELS(CHANNELS),
      .POS_W   (POS_W)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_valid      (events[TRACK_STAGE-1].valid),
      .read_channel    (events[TRACK_STAGE-1].channel),
      .event_valid     (events[TRACK_STAGE].valid),
      .event_update    (events[TRACK_STAGE].update),
      .event_close     (events[TRACK_STAGE].close),
      .event_fresh     (events[TRACK_STAGE].fresh),
      .event_channel   (events[TRACK_STAGE].channel),
      .event_pos       (events[TRACK_STAGE].pos),
      .above           (above),
      .magnitude       (magnitude),
      .energy          (energy_delay[TRACK_STAGE]),
      .corr_i          (corr_i),
      .corr_q          (corr_q),
      .first_i         (first_i),
      .first_q         (first_q),
      .second_i        (second_i),
      .second_q        (second_q),
      .final_valid     (final_valid),
      .final_channel   (final_channel),
      .final_any       (final_any),
      .final_best_valid(final_best_valid),
      .final_edge      (final_edge),
      .final_pos       (final_pos),
      .final_magnitude (final_magnitude),
      .final_left      (final_left),
      .final_right     (final_right),
      .final_second    (final_second),
      .final_energy    (final_energy),
      .final_energy_max(final_energy_max),
      .final_corr_i    (final_corr_i),
      .final_corr_q    (final_corr_q),
      .final_first_i   (final_first_i),
      .final_first_q   (final_first_q),
      .final_second_i  (final_second_i),
      .final_second_q  (final_second_q)
  );

  // ===========================================================================
  // Window parameters for the close
  // ===========================================================================

  logic [PARAM_W-1:0] params;
  logic [IDX_W-1:0] param_start;
  logic [ENERGY_THR_W-1:0] param_energy_thr;
  logic [THR_W-1:0] param_collision_thr;

  ftr_ram_2p #(
      .DEPTH(CHANNELS),
      .WIDTH(PARAM_W)
  ) u_params (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (open_valid),
      .waddr(open_channel),
      .wdata({win.open_start, win.open_energy_thr, win.open_collision_thr}),
      .re   (events[TRACK_STAGE].valid && events[TRACK_STAGE].close),
      .raddr(events[TRACK_STAGE].channel),
      .rdata(params)
  );

  assign {param_start, param_energy_thr, param_collision_thr} = params;

  // ===========================================================================
  // Refinement and detection record
  // ===========================================================================

  logic                 det_valid;
  logic [CHANNEL_W-1:0] det_channel;
  det_t                 det;

  ftr_pdet_refine #(
      .CHANNELS(CHANNELS),
      .POS_W   (POS_W)
  ) u_refine (
      .clk             (clk),
      .rst_n           (rst_n),
      .final_valid     (final_valid),
      .final_channel   (final_channel),
      .final_any       (final_any),
      .final_best_valid(final_best_valid),
      .final_edge      (final_edge),
      .final_pos       (final_pos),
      .final_magnitude (final_magnitude),
      .final_left      (final_left),
      .final_right     (final_right),
      .final_second    (final_second),
      .final_energy    (final_energy),
      .final_energy_max(final_energy_max),
      .final_corr_i    (final_corr_i),
      .final_corr_q    (final_corr_q),
      .final_first_i   (final_first_i),
      .final_first_q   (final_first_q),
      .final_second_i  (final_second_i),
      .final_second_q  (final_second_q),
      .window_start    (param_start),
      .energy_thr      (param_energy_thr),
      .collision_thr   (param_collision_thr),
      .det_valid       (det_valid),
      .det_channel     (det_channel),
      .det             (det)
  );

  assign win.det_valid   = det_valid;
  assign win.det_channel = det_channel;
  assign win.det         = det;

endmodule
