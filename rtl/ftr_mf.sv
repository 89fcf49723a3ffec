// =============================================================================
// ftr_mf.sv
// Time-multiplexed symmetric RRC matched filter
// =============================================================================

module ftr_mf
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic              clk,
    input logic              rst_n,
          ftr_cfg_if.mf_unit cfg,
          ftr_rate_if.mf     rate,
          ftr_beat_if.rx     raw,
          ftr_beat_if.tx     filtered
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int CENTER = MF_TAPS / 2;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int PRODUCT_W = PAIR_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 4;
  localparam int ROUND_HALF = 1 << (COEF_W - 3);
  localparam int COEF_FRAC_W = COEF_W - 2;
  localparam int HISTORY_W = MF_HISTORY * 2 * SAMPLE_W;
  localparam int PARTS = 2;
  localparam int LATENCY = 8;

  // The context is addressed as a full 128-row macro tile, because the RAM wrapper takes a whole
  // tile address from the port. The rows above CHANNELS are never used.
  localparam int CONTEXT_DEPTH = (CHANNELS > 128) ? CHANNELS : 128;
  localparam int CONTEXT_ADDR_W = $clog2(CONTEXT_DEPTH);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef iq_t [MF_HISTORY-1:0] history_t;

  localparam sum_t SAMPLE_MAX = SUM_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam sum_t SAMPLE_MIN = -SUM_W'(2 ** (SAMPLE_W - 1));

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  logic  [LATENCY:1] valid;
  beat_t [LATENCY:1] beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-1:1], raw.valid};
    end
  end

  always_ff @(posedge clk) begin
    beat <= {beat[LATENCY-1:1], raw.beat};
  end

  // ===========================================================================
  // Coefficient set
  // ===========================================================================

  // Beats at or after the switch index of a pending rate switch take the next set.
  logic  [      CH_W-1:0] raw_channel;
  logic  [     IDX_W-1:0] switch_distance;
  logic  [COEF_SET_W-1:0] set_1;
  coef_t [ MF_UNIQUE-1:0] coef_2;

  assign raw_channel = CH_W'(raw.beat.channel);
  assign switch_distance = raw.beat.index - rate.switch_index[raw_channel];

  always_ff @(posedge clk) begin
    if (rate.switch_pending[raw_channel] && !switch_distance[IDX_W-1]) begin
      set_1 <= rate.coef_next[raw_channel];
    end else begin
      set_1 <= rate.coef_now[raw_channel];
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < MF_UNIQUE; m++) begin
      coef_2[m] <= cfg.coef[set_1][m];
    end
  end

  // ===========================================================================
  // History context
  // ===========================================================================

  // Read in the beat cycle, written back one cycle later. A beat of the channel written in the
  // previous cycle reads stale data, so it takes the history from the bypass register instead.
  logic     [ CHANNELS-1:0] context_valid;
  logic     [HISTORY_W-1:0] context_rdata;
  history_t                 history_1;
  history_t                 history_next;
  history_t                 history_bypass;
  logic                     bypass_1;
  logic     [     CH_W-1:0] channel_1;

  assign channel_1 = CH_W'(beat[1].channel);

  ftr_ram_2p #(
      .DEPTH(CONTEXT_DEPTH),
      .WIDTH(HISTORY_W)
  ) u_context (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (valid[1]),
      .waddr(CONTEXT_ADDR_W'(channel_1)),
      .wdata(history_next),
      .re   (raw.valid),
      .raddr(CONTEXT_ADDR_W'(raw_channel)),
      .rdata(context_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_valid <= '0;
      bypass_1      <= 1'b0;
    end else begin
      if (valid[1]) begin
        context_valid[channel_1] <= 1'b1;
      end
      bypass_1 <= raw.valid && valid[1] && (raw_channel == channel_1);
    end
  end

  always_comb begin
    if (bypass_1) begin
      history_1 = history_bypass;
    end else if (context_valid[channel_1]) begin
      history_1 = context_rdata;
    end else begin
      history_1 = '0;
    end
    history_next = {history_1[MF_HISTORY-2:0], beat[1].iq};
  end

  always_ff @(posedge clk) begin
    history_bypass <= history_next;
  end

  // ===========================================================================
  // Symmetric pre-add
  // ===========================================================================

  // Window s[j] = x[n - j]: the new sample, then the history newest first.
  pair_t [PARTS-1:0][MF_UNIQUE-1:0] pair_2;

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      for (int m = 0; m < MF_UNIQUE; m++) begin
        sample_t early;
        sample_t late;
        early = (CENTER - m == 0) ? tap_sample(beat[1].iq, part) :
            tap_sample(history_1[CENTER-m-1], part);
        late = tap_sample(history_1[CENTER+m-1], part);
        if (m == 0) begin
          pair_2[part][m] <= PAIR_W'(late);
        end else begin
          pair_2[part][m] <= PAIR_W'(early) + PAIR_W'(late);
        end
      end
    end
  end

  function automatic sample_t tap_sample(iq_t value, int part);
    return (part == 0) ? value.i : value.q;
  endfunction

  // ===========================================================================
  // Multiply and adder tree
  // ===========================================================================

  product_t [PARTS-1:0][MF_UNIQUE-1:0] product_3;
  sum_t     [PARTS-1:0][          4:0] sum_4;
  sum_t     [PARTS-1:0][          2:0] sum_5;
  sum_t     [PARTS-1:0][          1:0] sum_6;
  sum_t     [PARTS-1:0]                sum_7;
  sample_t  [PARTS-1:0]                out_8;

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      for (int m = 0; m < MF_UNIQUE; m++) begin
        product_3[part][m] <= pair_2[part][m] * coef_2[m];
      end

      for (int m = 0; m < 4; m++) begin
        sum_4[part][m] <= SUM_W'(product_3[part][2*m]) + SUM_W'(product_3[part][2*m+1]);
      end
      sum_4[part][4] <= SUM_W'(product_3[part][MF_UNIQUE-1]);

      sum_5[part][0] <= sum_4[part][0] + sum_4[part][1];
      sum_5[part][1] <= sum_4[part][2] + sum_4[part][3];
      sum_5[part][2] <= sum_4[part][4];

      sum_6[part][0] <= sum_5[part][0] + sum_5[part][1];
      sum_6[part][1] <= sum_5[part][2];

      sum_7[part] <= sum_6[part][0] + sum_6[part][1];
    end
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      sum_t scaled;
      scaled = (sum_7[part] + SUM_W'(ROUND_HALF)) >>> COEF_FRAC_W;
      if (scaled > SAMPLE_MAX) begin
        out_8[part] <= sample_t'(SAMPLE_MAX);
      end else if (scaled < SAMPLE_MIN) begin
        out_8[part] <= sample_t'(SAMPLE_MIN);
      end else begin
        out_8[part] <= SAMPLE_W'(scaled);
      end
    end
  end

  assign filtered.valid        = valid[LATENCY];
  assign filtered.beat.channel = beat[LATENCY].channel;
  assign filtered.beat.sync    = beat[LATENCY].sync;
  assign filtered.beat.index   = beat[LATENCY].index;
  assign filtered.beat.iq.i    = out_8[0];
  assign filtered.beat.iq.q    = out_8[1];

endmodule
