// =============================================================================
// ftr_grant_decide.sv
// Profile snapshot, window placement and skip decision
// =============================================================================

module ftr_grant_decide
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  logic     [          CH_W-1:0]            in_channel,
    input  logic     [        SLOT_W-1:0]            in_slot,
    input  queued_t                                  in_grant,
    input  idx_fix_t                                 in_expected,
    input  logic                                     in_anchored,
    input  logic                                     in_early,
    input  logic                                     in_late,
    input  profile_t [      PROFILES-1:0]            profiles,
    input  logic     [PRE_STORE_SYMS-1:0][      1:0] preamble,
    input  logic     [      CHANNELS-1:0][IDX_W-1:0] write_index,
    input  logic     [      CHANNELS-1:0]            last_valid,
    input  logic     [      CHANNELS-1:0][IDX_W-1:0] last_stop,
    input  logic     [      CHANNELS-1:0][IDX_W-1:0] boundary_index,
    input  logic     [      CHANNELS-1:0]            boundary_recent,
    input  logic     [              15:0]            horizon,
    input  logic     [              15:0]            deadline_margin,
    input  logic     [        TICK_W-1:0]            now,
    output logic                                     out_valid,
    output logic     [          CH_W-1:0]            out_channel,
    output logic     [        SLOT_W-1:0]            out_slot,
    output entry_t                                   out_entry,
    output logic     [         IDX_W-1:0]            out_start,
    output logic     [         IDX_W-1:0]            out_stop,
    output logic     [   2*PDET_SYMS-1:0]            out_reference,
    output logic                                     out_due,
    output logic                                     out_settled,
    output logic     [        TICK_W-1:0]            out_open_tick
);

  localparam int COARSE_SYMS = 2 * PDET_SYMS;
  localparam int COARSE_BLOCKS = PRE_STORE_SYMS / PDET_SYMS;
  localparam int BLOCK_W = $clog2(COARSE_BLOCKS);
  localparam int OFFSET_FINE_W = $clog2(PDET_SYMS);
  localparam int TICKS_W = SAMPLE_TOTAL_W + K_MAX + 1;
  localparam logic signed [IDX_W-1:0] LATE_LIMIT = IDX_W'(OPEN_MARGIN - LAST_SAMPLE_OFFSET);

  // ===========================================================================
  // Stage 1: profile snapshot and window size
  // ===========================================================================

  profile_t                       live;
  profile_t                       snapshot;
  logic     [WINDOW_SAMPLE_W-1:0] pre_samples;
  logic     [WINDOW_SAMPLE_W-1:0] post_samples;

  assign live = profiles[in_grant.profile];

  // Rate and window fields stay as read when the grant was queued, because the
  // rate boundary was already scheduled from them.
  always_comb begin
    snapshot             = live;
    snapshot.k           = in_grant.k;
    snapshot.coef_set    = in_grant.coef_set;
    snapshot.window_pre  = in_grant.window_pre;
    snapshot.window_post = in_grant.window_post;
  end

  always_comb begin
    if (in_grant.grant_class == CLASS_INITIAL) begin
      pre_samples  = in_grant.ir_window;
      post_samples = in_grant.ir_window;
    end else begin
      pre_samples  = WINDOW_SAMPLE_W'(in_grant.window_pre) << 1;
      post_samples = WINDOW_SAMPLE_W'(in_grant.window_post) << 1;
    end
  end

  logic                         s1_valid;
  logic   [           CH_W-1:0] s1_channel;
  logic   [         SLOT_W-1:0] s1_slot;
  entry_t                       s1_entry;
  logic                         s1_anchored;
  logic   [WINDOW_SAMPLE_W-1:0] s1_pre_samples;
  logic   [WINDOW_SAMPLE_W-1:0] s1_post_samples;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  entry_t placed;

  always_comb begin
    placed                   = '0;
    placed.grant             = in_grant;
    placed.grant.invalid     = in_grant.invalid || (live.pre_length == '0);
    placed.profile           = snapshot;
    placed.expected          = in_anchored ? in_expected : '0;
    // marks from the rate stage ride in the flags until the decision
    placed.flags[FLAG_EARLY] = in_early;
    placed.flags[FLAG_LATE]  = in_late;
  end

  always_ff @(posedge clk) begin
    s1_channel      <= in_channel;
    s1_slot         <= in_slot;
    s1_entry        <= placed;
    s1_anchored     <= in_anchored;
    s1_pre_samples  <= pre_samples;
    s1_post_samples <= post_samples;
  end

  // ===========================================================================
  // Stage 2: first position, deadline span, coarse reference block
  // ===========================================================================

  logic [BLOCK_W-1:0] block;
  logic [COARSE_SYMS-1:0][1:0] coarse;

  assign block = s1_entry.profile.pre_offset[PRE_OFFSET_W-1-:BLOCK_W];

  // Two consecutive blocks, wrapping at the end of the store
  always_comb begin
    for (int j = 0; j < COARSE_SYMS; j++) begin
      coarse[j] = preamble[{block+BLOCK_W'(j>>OFFSET_FINE_W), OFFSET_FINE_W'(j)}];
    end
  end

  logic                              s2_valid;
  logic   [           CH_W-1:0]      s2_channel;
  logic   [         SLOT_W-1:0]      s2_slot;
  entry_t                            s2_entry;
  logic                              s2_anchored;
  logic   [WINDOW_SAMPLE_W-1:0]      s2_pre_samples;
  logic   [WINDOW_SAMPLE_W-1:0]      s2_post_samples;
  logic   [          IDX_W-1:0]      s2_first;
  logic   [ SAMPLE_TOTAL_W-1:0]      s2_samples;
  logic   [    COARSE_SYMS-1:0][1:0] s2_coarse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // first whole sample at or after the expected index
  always_ff @(posedge clk) begin
    s2_channel <= s1_channel;
    s2_slot <= s1_slot;
    s2_entry <= s1_entry;
    s2_anchored <= s1_anchored;
    s2_pre_samples <= s1_pre_samples;
    s2_post_samples <= s1_post_samples;
    s2_first        <= s1_entry.expected[IDX_FIX_W-1:IDX_FRAC_W]
                       + IDX_W'(|s1_entry.expected[IDX_FRAC_W-1:0]);
    s2_samples      <= (SAMPLE_TOTAL_W'(s1_entry.grant.length) << 1)
                       + SAMPLE_TOTAL_W'(s1_post_samples)
                       + SAMPLE_TOTAL_W'(2 * DEADLINE_EXTRA_SYMS);
    s2_coarse <= coarse;
  end

  // ===========================================================================
  // Stage 3: window bounds, deadline span in ticks, reference symbols
  // ===========================================================================

  logic [OFFSET_FINE_W-1:0] fine;
  logic [  2*PDET_SYMS-1:0] reference;

  assign fine = s2_entry.profile.pre_offset[OFFSET_FINE_W-1:0];

  always_comb begin
    for (int j = 0; j < PDET_SYMS; j++) begin
      reference[2*j+:2] = s2_coarse[int'(fine)+j];
    end
  end

  logic                     s3_valid;
  logic   [       CH_W-1:0] s3_channel;
  logic   [     SLOT_W-1:0] s3_slot;
  entry_t                   s3_entry;
  logic                     s3_anchored;
  logic   [      IDX_W-1:0] s3_start;
  logic   [      IDX_W-1:0] s3_stop;
  logic   [     TICK_W-1:0] s3_span;
  logic   [     TICK_W-1:0] s3_lead;
  logic   [2*PDET_SYMS-1:0] s3_reference;

  // A sample is 2^(k-1) ticks. The span is shifted by k and halved to keep the
  // deadline of an invalid grant with k = 0 defined.
  logic   [    TICKS_W-1:0] span_ticks;

  assign span_ticks = (TICKS_W'(s2_samples) << s2_entry.grant.k) >> 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  // Positions count filtered samples, which carry the raw index, so the
  // matched filter delay is added to both bounds.
  always_ff @(posedge clk) begin
    s3_channel <= s2_channel;
    s3_slot <= s2_slot;
    s3_entry <= s2_entry;
    s3_anchored <= s2_anchored;
    s3_start <= s2_first + IDX_W'(MF_DELAY) - IDX_W'(s2_pre_samples);
    s3_stop <= s2_first + IDX_W'(MF_DELAY) + IDX_W'(s2_post_samples);
    s3_span <= TICK_W'(span_ticks);
    s3_lead      <= TICK_W'(TICKS_W'(s2_pre_samples) << (s2_entry.grant.k - 1'b1))
                    + TICK_W'(OPEN_LEAD_TICKS);
    s3_reference <= reference;
  end

  // ===========================================================================
  // Stage 4: overlap with the previous window, deadline
  // ===========================================================================

  logic                     s4_valid;
  logic   [       CH_W-1:0] s4_channel;
  logic   [     SLOT_W-1:0] s4_slot;
  entry_t                   s4_entry;
  logic                     s4_anchored;
  logic   [      IDX_W-1:0] s4_start;
  logic   [      IDX_W-1:0] s4_stop;
  logic                     s4_overlap;
  logic   [      IDX_W-1:0] s4_last_stop;
  logic   [     TICK_W-1:0] s4_deadline;
  logic   [     TICK_W-1:0] s4_open_tick;
  logic   [2*PDET_SYMS-1:0] s4_reference;

  logic   [      IDX_W-1:0] behind_last;
  logic   [      IDX_W-1:0] cut;
  logic   [      IDX_W-1:0] start_behind_cut;
  logic   [      IDX_W-1:0] last_behind_cut;

  assign behind_last = s3_start - last_stop[s3_channel];

  // No position may reach back across the last installed rate boundary.
  logic             s4_cut_valid;
  logic [IDX_W-1:0] s4_cut;
  logic             s4_start_behind_cut;
  logic             s4_last_behind_cut;

  // The channel's write index is taken here, a stage ahead of the ring distance, to keep its
  // channel mux off the stage 5 subtract. It is then one cycle old when the distance is formed.
  logic [IDX_W-1:0] s4_write_index;

  assign cut              = boundary_index[s3_channel] + IDX_W'(MF_DELAY);
  assign start_behind_cut = s3_start - boundary_index[s3_channel] - IDX_W'(MF_DELAY);
  assign last_behind_cut  = last_stop[s3_channel] - boundary_index[s3_channel] - IDX_W'(MF_DELAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_channel          <= s3_channel;
    s4_slot             <= s3_slot;
    s4_entry            <= s3_entry;
    s4_anchored         <= s3_anchored;
    s4_start            <= s3_start;
    s4_stop             <= s3_stop;
    s4_overlap          <= last_valid[s3_channel] && behind_last[IDX_W-1];
    s4_last_stop        <= last_stop[s3_channel];
    s4_cut_valid        <= boundary_recent[s3_channel];
    s4_cut              <= cut;
    s4_start_behind_cut <= start_behind_cut[IDX_W-1];
    s4_last_behind_cut  <= last_behind_cut[IDX_W-1];
    s4_write_index      <= write_index[s3_channel];
    s4_deadline         <= s3_entry.grant.t_start + s3_span;
    s4_open_tick        <= s3_entry.grant.t_start - s3_lead;
    s4_reference        <= s3_reference;
  end

  // ===========================================================================
  // Stage 5: window bounds after the overlap rule, distance to the ring
  // ===========================================================================

  logic                     s5_valid;
  logic   [       CH_W-1:0] s5_channel;
  logic   [     SLOT_W-1:0] s5_slot;
  entry_t                   s5_entry;
  logic                     s5_anchored;
  logic   [      IDX_W-1:0] s5_start;
  logic   [      IDX_W-1:0] s5_stop;
  logic   [      IDX_W-1:0] s5_lead;
  logic   [     TICK_W-1:0] s5_deadline;
  logic   [     TICK_W-1:0] s5_open_tick;
  logic   [2*PDET_SYMS-1:0] s5_reference;

  logic                     s5_cut;
  logic                     s5_cut_empty;

  logic   [      IDX_W-1:0] start;
  logic   [      IDX_W-1:0] length_left;
  logic                     cut_start;

  // An overlapping window starts where the previous one ended and is empty
  // when nothing of it is left. A window cut at a rate boundary with nothing left is late.
  assign cut_start = s4_cut_valid && (s4_overlap ? s4_last_behind_cut : s4_start_behind_cut);
  assign start = cut_start ? s4_cut : (s4_overlap ? s4_last_stop : s4_start);
  assign length_left = s4_stop - start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_channel   <= s4_channel;
    s5_slot      <= s4_slot;
    s5_entry     <= s4_entry;
    s5_anchored  <= s4_anchored;
    s5_start     <= start;
    s5_stop      <= length_left[IDX_W-1] ? start : s4_stop;
    s5_cut       <= cut_start;
    s5_cut_empty <= cut_start && (length_left[IDX_W-1] || length_left == '0);
    s5_lead      <= start - s4_write_index;
    s5_deadline  <= s4_deadline;
    s5_open_tick <= s4_open_tick;
    s5_reference <= s4_reference;
  end

  // ===========================================================================
  // Stage 6: skip decision
  // ===========================================================================

  logic late;
  logic early;
  logic [FLAGS_W-1:0] flags;

  // A grant marked when it passed the rate stage keeps its mark whatever its window start has
  // become, because no rate boundary was planned for it.
  assign late  = ($signed(s5_lead) < LATE_LIMIT) || s5_entry.flags[FLAG_LATE] || s5_cut_empty;
  assign early = ($signed(s5_lead) > $signed({16'd0, horizon})) || s5_entry.flags[FLAG_EARLY];

  always_comb begin
    flags = '0;
    if (s5_entry.grant.invalid) begin
      flags[FLAG_INVALID] = 1'b1;
    end else if (!s5_anchored) begin
      flags[FLAG_UNANCHORED] = 1'b1;
    end else if (late) begin
      flags[FLAG_LATE] = 1'b1;
    end else if (early) begin
      flags[FLAG_EARLY] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s5_valid;
    end
  end

  // The margin is a register field, so it is taken a cycle late to keep its input port off the
  // deadline adder.
  logic   [15:0] margin_q;
  entry_t        decided;

  always_ff @(posedge clk) begin
    margin_q <= deadline_margin;
  end

  always_comb begin
    decided                           = s5_entry;
    decided.deadline                  = s5_deadline + TICK_W'(margin_q);
    decided.skip                      = |flags;
    decided.flags                     = flags;
    decided.flags[FLAG_OUT_OF_WINDOW] = s5_cut && !(|flags);
    decided.pre_reference             = s5_reference;
  end

  always_ff @(posedge clk) begin
    out_channel   <= s5_channel;
    out_slot      <= s5_slot;
    out_entry     <= decided;
    out_start     <= s5_start;
    out_stop      <= s5_stop;
    out_reference <= s5_reference;
    out_open_tick <= s5_open_tick;
  end

  // opening time reached, modular
  logic [TICK_W-1:0] open_wait;

  assign open_wait = now - s5_open_tick;

  // Outcomes that stand before the opening time. The window tests against the write index and the
  // rate boundary are judged only at the opening, so any other decision made before it is deferred.
  always_ff @(posedge clk) begin
    out_due <= !open_wait[TICK_W-1];
    out_settled <= s5_entry.grant.invalid || !s5_anchored || s5_entry.flags[FLAG_LATE]
        || s5_entry.flags[FLAG_EARLY];
  end

endmodule
