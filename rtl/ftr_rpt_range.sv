// =============================================================================
// ftr_rpt_range.sv
// Ranging arithmetic and report assembly
// =============================================================================

module ftr_rpt_range
  import ftr_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // summaries from the lanes
    ftr_sum_if.rpt sum0,
    ftr_sum_if.rpt sum1,

    // report port
    output logic                m_tvalid,
    input  logic                m_tready,
    output logic [REPORT_W-1:0] m_tdata,

    // report accepted at the port
    output logic                 sent_valid,
    output logic [CHANNEL_W-1:0] sent_channel,
    output logic [  FLAGS_W-1:0] sent_flags
);

  // The matched filter keeps the raw sample index, so its 8-sample group delay (MF_DELAY) is removed
  // from the peak index here and only here.
  localparam int FIX_W = IDX_FIX_W;
  localparam int SHIFT_MAX = K_MAX - K_MIN;
  localparam int OFFSET_FRAC_DROP = 5;
  localparam int WIDE_W = FIX_W + SHIFT_MAX;
  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);

  // ===========================================================================
  // Lane arbitration
  // ===========================================================================

  logic                 running;
  logic     [OCC_W-1:0] occupancy;
  logic                 room;
  logic                 pick_lane1;
  logic                 last_lane1;
  logic                 accept;
  summary_t             summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign room       = running && (occupancy < OCC_W'(FIFO_DEPTH));
  assign pick_lane1 = sum1.valid && (!sum0.valid || !last_lane1);
  assign sum0.ready = room && !pick_lane1;
  assign sum1.ready = room && pick_lane1;
  assign accept     = room && (sum0.valid || sum1.valid);
  assign summary    = pick_lane1 ? sum1.summary : sum0.summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_lane1 <= 1'b0;
    end else if (accept) begin
      last_lane1 <= pick_lane1;
    end
  end

  // ===========================================================================
  // Stage 1: integer and fraction parts apart
  // ===========================================================================

  // The difference is formed as whole samples and a small signed fraction, so no stage carries an
  // add over more than 32 bits. The fraction's carry joins the whole samples in stage 3.
  localparam int FRAC_SUM_W = 18;

  typedef struct packed {
    logic [CHANNEL_W-1:0]    channel;
    logic [TAG_W-1:0]        tag;
    logic [FLAGS_W-1:0]      flags;
    logic signed [CFO_W-1:0] cfo;
    logic [POWER_W-1:0]      power;
    logic [MER_W-1:0]        mer;
  } carry_t;

  logic        [           4:0] stage_valid;
  carry_t                       s1_carry;
  carry_t                       s2_carry;
  carry_t                       s3_carry;
  carry_t                       s4_carry;
  logic        [       K_W-1:0] s1_k;
  logic        [       K_W-1:0] s2_k;
  logic        [       K_W-1:0] s3_k;

  logic        [     IDX_W-1:0] s1_peak;
  logic        [     IDX_W-1:0] s1_expected_whole;
  logic signed [FRAC_SUM_W-1:0] s1_fraction;
  logic        [IDX_FRAC_W-1:0] s1_expected_fraction;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[3:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    s1_carry <= '{
        channel: summary.channel,
        tag: summary.tag,
        flags: summary.flags,
        cfo: summary.cfo,
        power: summary.power,
        mer: summary.mer
    };
    s1_k <= summary.k;
    s1_peak <= summary.peak_index - IDX_W'(MF_DELAY);
    s1_expected_whole <= summary.expected[FIX_W-1:IDX_FRAC_W];
    s1_fraction <= FRAC_SUM_W'(summary.refine) + FRAC_SUM_W'(summary.correction);
    s1_expected_fraction <= summary.expected[IDX_FRAC_W-1:0];
  end

  // ===========================================================================
  // Stage 2: arrival minus expected, per part
  // ===========================================================================

  logic        [     IDX_W-1:0] s2_whole;
  logic signed [FRAC_SUM_W-1:0] s2_fraction;

  always_ff @(posedge clk) begin
    s2_carry    <= s1_carry;
    s2_k        <= s1_k;
    s2_whole    <= s1_peak - s1_expected_whole;
    s2_fraction <= s1_fraction - FRAC_SUM_W'({1'b0, s1_expected_fraction});
  end

  // ===========================================================================
  // Stage 3: fraction carry into the whole samples
  // ===========================================================================

  logic signed [FIX_W-1:0] s3_difference;

  always_ff @(posedge clk) begin
    s3_carry      <= s2_carry;
    s3_k          <= s2_k;
    s3_difference <= {s2_whole + IDX_W'(s2_fraction >>> IDX_FRAC_W), s2_fraction[IDX_FRAC_W-1:0]};
  end

  // ===========================================================================
  // Stage 4: scale to 1/256 tick
  // ===========================================================================

  logic        [       2:0] s3_shift;
  logic signed [WIDE_W-1:0] s4_scaled;

  always_comb begin
    if (s3_k <= K_W'(K_MIN)) begin
      s3_shift = '0;
    end else if (s3_k >= K_W'(K_MAX)) begin
      s3_shift = 3'(SHIFT_MAX);
    end else begin
      s3_shift = 3'(s3_k - K_W'(K_MIN));
    end
  end

  always_ff @(posedge clk) begin
    s4_carry  <= s3_carry;
    s4_scaled <= (WIDE_W'(s3_difference) <<< s3_shift) >>> OFFSET_FRAC_DROP;
  end

  // ===========================================================================
  // Stage 5: saturation and record
  // ===========================================================================

  localparam logic [OFFSET_W-1:0] OFFSET_MAX = {1'b0, {(OFFSET_W - 1) {1'b1}}};
  localparam logic [OFFSET_W-1:0] OFFSET_MIN = {1'b1, {(OFFSET_W - 1) {1'b0}}};

  // The offset fits when every bit above it repeats its sign, which needs no comparator.
  logic                          found;
  logic                          negative;
  logic    [WIDE_W-OFFSET_W-1:0] upper;
  logic                          fits;
  logic                          too_high;
  logic                          too_low;
  report_t                       s5_report;

  assign found    = s4_carry.flags[FLAG_FOUND];
  assign negative = s4_scaled[WIDE_W-1];
  assign upper    = s4_scaled[WIDE_W-2:OFFSET_W-1];
  assign fits     = negative ? (&upper) : !(|upper);
  assign too_high = !fits && !negative;
  assign too_low  = !fits && negative;

  always_ff @(posedge clk) begin
    s5_report.reserved <= '0;
    s5_report.tag <= s4_carry.tag;
    s5_report.channel <= CHANNEL_FIELD_W'(s4_carry.channel);
    s5_report.flags <= s4_carry.flags;
    if (found) begin
      s5_report.flags[FLAG_OUT_OF_WINDOW] <= s4_carry.flags[FLAG_OUT_OF_WINDOW] || too_high || too_low;
      s5_report.cfo <= s4_carry.cfo;
      s5_report.power <= s4_carry.power;
      s5_report.mer <= s4_carry.mer;
      if (too_high) begin
        s5_report.offset <= OFFSET_MAX;
      end else if (too_low) begin
        s5_report.offset <= OFFSET_MIN;
      end else begin
        s5_report.offset <= s4_scaled[OFFSET_W-1:0];
      end
    end else begin
      s5_report.cfo    <= '0;
      s5_report.power  <= '0;
      s5_report.mer    <= '0;
      s5_report.offset <= '0;
    end
  end

  // ===========================================================================
  // Report FIFO and port
  // ===========================================================================

  logic                            fifo_in_ready;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic                            sent;

  ftr_fifo #(
      .WIDTH(REPORT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[4]),
      .in_ready (fifo_in_ready),
      .in_data  (s5_report),
      .out_valid(m_tvalid),
      .out_ready(m_tready),
      .out_data (m_tdata),
      .count    (fifo_count)
  );

  assign sent = m_tvalid && m_tready;

  // Occupancy counts summaries in the pipeline and the FIFO, so a FIFO push is never refused.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(accept) - OCC_W'(sent);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid <= 1'b0;
    end else begin
      sent_valid <= sent;
    end
  end

  always_ff @(posedge clk) begin
    sent_channel <= CHANNEL_W'(m_tdata[TAG_W+:CHANNEL_W]);
    sent_flags   <= m_tdata[TAG_W+CHANNEL_FIELD_W+:FLAGS_W];
  end

  logic unused_fifo;
  assign unused_fifo = ^{fifo_in_ready, fifo_count};

endmodule
