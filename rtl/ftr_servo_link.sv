// =============================================================================
// ftr_servo_link.sv
// Servo exchange averages and failover bias per link
// =============================================================================

module ftr_servo_link
  import ftr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jump,

    // exchanges from the delay units
    input logic [LINKS_MAX-1:0]           x_valid,
    input logic [LINKS_MAX-1:0]           x_clean,
    input logic [LINKS_MAX-1:0]           x_up,
    input logic [LINKS_MAX-1:0][TS_W-1:0] x_offset,
    input logic [LINKS_MAX-1:0][TS_W-1:0] x_delay,

    // sequencer side
    input  logic [   LINK_W-1:0] active,
    input  logic [LINKS_MAX-1:0] consume,
    output logic [LINKS_MAX-1:0] ready,
    output logic [LINKS_MAX-1:0] fresh,
    output logic [LINKS_MAX-1:0] current,
    output logic [LINKS_MAX-1:0] settled,
    output logic [     TS_W-1:0] active_offset,
    output logic [     TS_W-1:0] active_delay,
    output logic [     TS_W-1:0] active_ema,
    output logic [     TS_W-1:0] active_lead
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int EMA_SHIFT = 4;
  localparam int HALF_W = TS_W / 2;
  localparam int EMA_LOW_W = HALF_W + EMA_SHIFT;
  localparam int FRESH_CYCLES = 16 * CYCLES_PER_EXCHANGE;
  localparam int AGE_W = $clog2(FRESH_CYCLES + 1);
  localparam int SETTLE_EXCHANGES = 8;
  localparam int SETTLE_W = $clog2(SETTLE_EXCHANGES + 1);

  // ===========================================================================
  // Filtered offset per link
  // ===========================================================================

  logic signed [          TS_W-1:0] link_offset_q  [LINKS_MAX];
  logic        [          TS_W-1:0] link_delay_q   [LINKS_MAX];
  logic signed [          TS_W-1:0] ema_q          [LINKS_MAX];
  logic        [       EMA_LOW_W:0] ema_diff_low_q [LINKS_MAX];
  logic        [TS_W-EMA_LOW_W-1:0] ema_diff_high_q[LINKS_MAX];
  logic        [          HALF_W:0] ema_low_q      [LINKS_MAX];
  logic        [        HALF_W-1:0] ema_low_ahead  [LINKS_MAX];
  logic                             ema_valid_q    [LINKS_MAX];
  logic        [               1:0] ema_stage_q    [LINKS_MAX];
  logic                             ready_q        [LINKS_MAX];
  logic        [         AGE_W-1:0] age_q          [LINKS_MAX];
  logic                             up_q           [LINKS_MAX];
  logic        [      SETTLE_W-1:0] settle_q       [LINKS_MAX];

  for (genvar l = 0; l < LINKS_MAX; l++) begin : g_link
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        up_q[l] <= 1'b0;
      end else begin
        up_q[l] <= x_up[l];
      end
    end

    // The average restarts when the link comes up, so offsets from before an outage do not enter
    // a later failover or return bias.
    always_ff @(posedge clk) begin
      if (!rst_n || jump || (x_up[l] && !up_q[l])) begin
        ema_valid_q[l] <= 1'b0;
        ema_stage_q[l] <= '0;
        ready_q[l]     <= 1'b0;
        settle_q[l]    <= '0;
      end else begin
        ema_stage_q[l] <= {ema_stage_q[l][0], x_valid[l] && x_clean[l]};
        if (ema_stage_q[l][1]) begin
          ema_valid_q[l] <= 1'b1;
          ready_q[l]     <= 1'b1;
          if (settle_q[l] != SETTLE_W'(SETTLE_EXCHANGES)) begin
            settle_q[l] <= settle_q[l] + 1'b1;
          end
        end else if (consume[l]) begin
          ready_q[l] <= 1'b0;
        end
      end
    end

    // The difference starts on the exchange itself, one cycle ahead of the rest of the filter.
    // This holds because the delay unit never presents exchanges closer than three cycles apart.
    always_ff @(posedge clk) begin
      if (x_valid[l] && x_clean[l]) begin
        link_offset_q[l]  <= x_offset[l];
        link_delay_q[l]   <= x_delay[l];
        ema_diff_low_q[l] <= {1'b0, x_offset[l][EMA_LOW_W-1:0]} - {1'b0, ema_q[l][EMA_LOW_W-1:0]};
      end

      // high half of the difference, low half of the average
      if (ema_stage_q[l][0]) begin
        ema_diff_high_q[l] <= link_offset_q[l][TS_W-1:EMA_LOW_W] - ema_q[l][TS_W-1:EMA_LOW_W] -
            ema_diff_low_q[l][EMA_LOW_W];
        if (ema_valid_q[l]) begin
          ema_low_q[l] <= {1'b0, ema_q[l][HALF_W-1:0]} +
              {1'b0, ema_diff_low_q[l][EMA_LOW_W-1:EMA_SHIFT]};
        end else begin
          ema_low_q[l] <= {1'b0, link_offset_q[l][HALF_W-1:0]};
        end
      end

      // high half of the average, both halves written together
      if (ema_stage_q[l][1]) begin
        ema_q[l][HALF_W-1:0] <= ema_low_q[l][HALF_W-1:0];
        if (ema_valid_q[l]) begin
          ema_q[l][TS_W-1:HALF_W] <= ema_q[l][TS_W-1:HALF_W] +
              HALF_W'($signed(ema_diff_high_q[l])) + ema_low_q[l][HALF_W];
        end else begin
          ema_q[l][TS_W-1:HALF_W] <= link_offset_q[l][TS_W-1:HALF_W];
        end
      end
    end

    assign ema_low_ahead[l] = ema_stage_q[l][1] ? ema_low_q[l][HALF_W-1:0] : ema_q[l][HALF_W-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_q[l] <= AGE_W'(FRESH_CYCLES);
      end else if (x_valid[l] && x_clean[l]) begin
        age_q[l] <= '0;
      end else if (age_q[l] != AGE_W'(FRESH_CYCLES)) begin
        age_q[l] <= age_q[l] + 1'b1;
      end
    end

    // In the cycle the link comes up, the average from before the outage can still count as fresh
    // until the restart clears it, so that cycle is masked.
    assign ready[l]   = ready_q[l];
    assign fresh[l]   = ema_valid_q[l] && (age_q[l] != AGE_W'(FRESH_CYCLES));
    assign current[l] = x_up[l] && up_q[l] && fresh[l];
    assign settled[l] = settle_q[l] == SETTLE_W'(SETTLE_EXCHANGES);
  end

  assign active_offset = link_offset_q[active];
  assign active_delay  = link_delay_q[active];
  assign active_ema    = ema_q[active];

  // ===========================================================================
  // Link change bias
  // ===========================================================================

  // Both differences of the link averages are formed in halves, the low half from the value that
  // the average will hold in the next cycle, so the result matches a one-cycle subtraction.
  logic [HALF_W:0] link_diff_low_q[LINKS_MAX];
  logic [HALF_W-1:0] link_diff_low_held_q[LINKS_MAX];
  logic [HALF_W-1:0] link_diff_high_q[LINKS_MAX];
  logic [LINK_W-1:0] active_held_q;

  for (genvar l = 0; l < LINKS_MAX; l++) begin : g_link_diff
    localparam int OTHER = LINKS_MAX - 1 - l;

    always_ff @(posedge clk) begin
      link_diff_low_q[l] <= {1'b0, ema_low_ahead[OTHER]} - {1'b0, ema_low_ahead[l]};
      link_diff_low_held_q[l] <= link_diff_low_q[l][HALF_W-1:0];
      link_diff_high_q[l]  <= ema_q[OTHER][TS_W-1:HALF_W] - ema_q[l][TS_W-1:HALF_W] -
          link_diff_low_q[l][HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    active_held_q <= active;
  end

  // average of the active link minus that of the other
  assign active_lead = {link_diff_high_q[~active_held_q], link_diff_low_held_q[~active_held_q]};

endmodule
