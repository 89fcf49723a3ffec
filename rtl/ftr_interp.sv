// =============================================================================
// ftr_interp.sv
// Demodulator scheduler, ring prefetch and Farrow front end
// =============================================================================

module ftr_interp
  import ftr_pkg::*;
#(
    parameter int LANE     = 0,
    parameter int CHANNELS = 32
) (
    input logic                  clk,
    input logic                  rst_n,
          ftr_cfg_if.interp_unit cfg,
          ftr_ts_if.sink         ts,
          ftr_level_if.reader    level,
          ftr_job_if.lane        job,
          ftr_ring_if.reader     ring,
          ftr_farrow_if.interp   farrow,
          ftr_loop_if.interp     loop,
          ftr_rate_if.interp     rate
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANE_CHANNELS = CHANNELS / LANES;
  localparam int LC_W = $clog2(LANE_CHANNELS);
  localparam int WORD_W = IDX_W - 1;
  localparam int POS_FRAC_W = 24;
  localparam int MU_W = 14;
  localparam int STEP_W = 32;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;

  // Farrow span is x[n-4] .. x[n+5]. The next base is at most n+3, so the
  // prefetch runs up to sample n+8 while the current symbol is in the loop.
  localparam int SPAN_BEFORE = 4;
  localparam int SPAN_AFTER = 5;
  localparam int SPAN = SPAN_BEFORE + SPAN_AFTER + 1;

  // Only preamble symbols that enter the ranging sums need the derivative.
  // The others wait for the soft value nodes alone, up to sample n+3, which
  // keeps the last symbol of a burst from waiting for two more samples.
  localparam int VALUE_AFTER = 3;

  // The start offset can move the base back by a sample, so the prefetch of a
  // job begins a word before the span of its first symbol. The buffer then
  // holds exactly the eight words from b - 6 to b + 8.
  localparam int OFFSET_REACH = 2;

  // Raw read span around the base
  localparam int FILTER_REACH = MF_TAPS - 1;
  localparam int SLOPE_BEFORE = FILTER_REACH + SPAN_BEFORE;
  localparam int VALUE_BEFORE = FILTER_REACH + 2;

  // Lower limit margin
  localparam int LOWER_MARGIN = 9;

  // Start pass of at most 32 symbols, two halves of h
  localparam int HALF_MAX = 16;
  localparam int REF_INDEX_W = $clog2(PDET_SYMS);
  localparam int PASS_W = 6;

  // After a free pick the channel waits two cycles for its count and base. The
  // tracked symbol waits five, one more than ted needs before it reads the
  // ranging sum that must hold the symbol before it.
  localparam int HOLD_OFF_W = 3;
  localparam int FREE_HOLD_OFF = 2;
  localparam int TRACKED_HOLD_OFF = 5;

  localparam int SYMBOL_CREDITS = 512;
  localparam int SUMMARY_CREDITS = 4;
  localparam int CREDIT_W = 10;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic                 first;
    logic                 last;
    logic                 preamble;
    logic                 pre_last;
    logic                 zero;
    qpsk_t                pre_symbol;
    logic [FLAGS_W-1:0]   flags;
    logic                 held;
    logic                 free;
    logic                 start_pass;
    logic                 start_last;
    logic                 second;
    logic                 second_last;
  } token_t;

  localparam int TOKEN_W = $bits(token_t);

  // A ring word holds two samples, so the low bit of a sample index is not needed.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WORD_W-1:0] word_of(input logic [IDX_W-1:0] sample);
    return sample[IDX_W-1:1];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [CHANNEL_W-1:0] global_channel(input logic [LC_W-1:0] lc);
    return CHANNEL_W'({lc, LANE[0]});
  endfunction

  // ===========================================================================
  // Channel context
  // ===========================================================================

  logic [LANE_CHANNELS-1:0]                                         active;
  logic [LANE_CHANNELS-1:0]                                         started;
  logic [LANE_CHANNELS-1:0]                                         in_flight;
  logic [LANE_CHANNELS-1:0]                                         zero_mode;
  logic [LANE_CHANNELS-1:0]                                         generation;
  logic [LANE_CHANNELS-1:0]                                         truncated;
  logic [LANE_CHANNELS-1:0]                                         deadline_hit;
  logic [LANE_CHANNELS-1:0]                                         boundary_hit;
  logic [LANE_CHANNELS-1:0]                                         pre_zeroed;
  logic [LANE_CHANNELS-1:0][       IDX_W-1:0]                       base;
  logic [LANE_CHANNELS-1:0][  POS_FRAC_W-1:0]                       mu;
  logic [LANE_CHANNELS-1:0][    LENGTH_W-1:0]                       count;
  logic [LANE_CHANNELS-1:0][    LENGTH_W-1:0]                       length;
  logic [LANE_CHANNELS-1:0][   PRE_LEN_W-1:0]                       pre_length;
  logic [LANE_CHANNELS-1:0][PRE_OFFSET_W-1:0]                       pre_offset;
  logic [LANE_CHANNELS-1:0][   PDET_SYMS-1:0][1:0]                  pre_reference;
  logic [LANE_CHANNELS-1:0][      TICK_W-1:0]                       deadline;
  logic [LANE_CHANNELS-1:0][      WORD_W-1:0]                       rcv_word;
  logic [LANE_CHANNELS-1:0][       SLOTS-1:0][1:0][$bits(iq_t)-1:0] buffer;
  logic [LANE_CHANNELS-1:0][       SLOTS-1:0]                       bad;
  logic [LANE_CHANNELS-1:0]                                         in_start;
  logic [LANE_CHANNELS-1:0]                                         second_step;
  logic [LANE_CHANNELS-1:0]                                         resume_wait;
  logic [LANE_CHANNELS-1:0][      PASS_W-1:0]                       pass_length;
  logic [LANE_CHANNELS-1:0][    LENGTH_W-1:0]                       held_count;
  logic [LANE_CHANNELS-1:0][       IDX_W-1:0]                       start_base;
  logic [LANE_CHANNELS-1:0][  HOLD_OFF_W-1:0]                       hold_off;

  // ===========================================================================
  // Job accept
  // ===========================================================================

  logic                                                             job_take;
  logic                                                             job_skip;
  logic [         LC_W-1:0]                                         job_lc;
  logic [        IDX_W-1:0]                                         job_base;
  logic [   POS_FRAC_W-1:0]                                         job_mu;
  logic [        IDX_W-1:0]                                         job_first_sample;
  logic                                                             start_pending;
  job_t                                                             start_job_q;
  logic [     CREDIT_W-1:0]                                         symbol_credits;
  logic [     CREDIT_W-1:0]                                         summary_credits;

  assign job_lc = job.desc.channel[LC_W:1];
  assign job_skip = job.desc.skip || (job.desc.length == '0);
  assign job.ready = rst_n && !start_pending && !active[job_lc]
      && (!job_skip || (summary_credits > CREDIT_W'(1)));
  assign job_take = job.valid && job.ready;

  // Start from the refined peak, or from the expected index plus the MF delay
  // when nothing was found. The fraction of a negative refine is its low bits.
  always_comb begin
    if (job.desc.det.found) begin
      job_base = job.desc.det.peak_index + {IDX_W{job.desc.det.refine[REFINE_W-1]}};
      job_mu   = {job.desc.det.refine[IDX_FRAC_W-1:0], {(POS_FRAC_W - IDX_FRAC_W) {1'b0}}};
    end else begin
      job_base = job.desc.expected[IDX_FIX_W-1:IDX_FRAC_W] + IDX_W'(MF_DELAY);
      job_mu   = {job.desc.expected[IDX_FRAC_W-1:0], {(POS_FRAC_W - IDX_FRAC_W) {1'b0}}};
    end
    job_first_sample = job_base - IDX_W'(SPAN_BEFORE + OFFSET_REACH);
  end

  // Start pass over 2h preamble symbols, h = min(L' / 2, 16), L' = min(L, N),
  // and a single symbol for L' of 0 or 1. The preamble issues held at its start
  // when the loop holds it (a found burst with L >= 2) or never runs (no
  // detection).
  logic [LENGTH_W-1:0] job_pre_symbols;
  logic [  PASS_W-1:0] job_pass_length;
  logic [LENGTH_W-1:0] job_held_count;
  logic                job_held;
  logic                job_second;

  always_comb begin
    job_pre_symbols = LENGTH_W'(job.desc.profile.pre_length);
    if (job.desc.length < job_pre_symbols) begin
      job_pre_symbols = job.desc.length;
    end
    if (job_pre_symbols > LENGTH_W'(2 * HALF_MAX - 1)) begin
      job_pass_length = PASS_W'(2 * HALF_MAX);
    end else if (job_pre_symbols < LENGTH_W'(2)) begin
      job_pass_length = PASS_W'(1);
    end else begin
      job_pass_length = {job_pre_symbols[PASS_W-1:1], 1'b0};
    end
    job_held = !job.desc.det.found || (job.desc.profile.pre_length > PRE_LEN_W'(1));
    job_held_count = job_held ? job_pre_symbols : '0;
    job_second = job.desc.det.found && (job_held_count >= LENGTH_W'(2))
        && (job.desc.length > job_held_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
    end else if (job_take) begin
      start_pending <= 1'b1;
    end else if (farrow.start_ready) begin
      start_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      start_job_q      <= job.desc;
      start_job_q.skip <= job_skip;
    end
  end

  assign farrow.start_valid = start_pending;
  assign farrow.start_job   = start_job_q;

  // ===========================================================================
  // Deadline time
  // ===========================================================================

  // Job deadlines come from the grant unit as timestamp ticks less every jump since reset. The
  // same total is kept here, so a jump leaves every active job on the same samples.
  logic [TICK_W-1:0] deadline_now;
  logic [TICK_W-1:0] time_now_tick;
  logic              time_jump;
  ts_t               time_jump_amount;
  logic [TICK_W-1:0] time_jump_tick;
  logic              unused_time;

  ftr_deadline_time u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts          (ts),
      .now_tick    (time_now_tick),
      .jump_now    (time_jump),
      .jump_amount (time_jump_amount),
      .jump_tick   (time_jump_tick),
      .deadline_now(deadline_now)
  );

  assign unused_time = ^{time_now_tick, time_jump_amount, time_jump_tick};

  // Hold after a jump
  // The timebase shifts a pending switch to its floor three cycles after the jump and moves it on
  // three cycles later, and a request written just after the jump does the same up to five
  // cycles later. The stand-in upper limit could then cut a symbol at the floor, so no symbol is
  // issued until the pending index has settled.
  localparam int JUMP_HOLD = 12;
  localparam int JUMP_HOLD_W = 4;

  logic [JUMP_HOLD_W-1:0] jump_hold;
  logic                   jump_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_hold  <= '0;
      jump_quiet <= 1'b1;
    end else begin
      if (time_jump) begin
        jump_hold <= JUMP_HOLD_W'(JUMP_HOLD - 1);
      end else if (jump_hold != '0) begin
        jump_hold <= jump_hold - JUMP_HOLD_W'(1);
      end
      jump_quiet <= !time_jump && (jump_hold <= JUMP_HOLD_W'(1));
    end
  end

  // ===========================================================================
  // Channel state views
  // ===========================================================================

  logic [LANE_CHANNELS-1:0] issue_ready_q;
  logic [LANE_CHANNELS-1:0] next_last_q;
  logic [LANE_CHANNELS-1:0] next_tracked_q;
  logic [LANE_CHANNELS-1:0] free_q;
  logic [LANE_CHANNELS-1:0] start_q;
  logic [LANE_CHANNELS-1:0] expire_q;

  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_view
    logic [IDX_W-1:1] write_index;
    logic [IDX_W-1:1] write_index_q;
    logic             write_stable;
    logic [IDX_W-1:0] have_room;
    logic [IDX_W-1:0] have_values;
    logic [IDX_W-1:0] written_ahead;
    logic [      3:0] written_needed;
    logic             slope_needed;
    logic             missing;
    logic             unwritten;
    logic             late;
    logic             running;

    assign write_index = level.write_index[2*lc+LANE][IDX_W-1:1];

    // The written words are compared from a register, which keeps the subtraction off the input
    // port. A job expires only while the port still equals that register, so a word written in
    // the last cycle never counts as unwritten.
    always_ff @(posedge clk) begin
      write_index_q <= write_index;
    end

    assign write_stable = (write_index == write_index_q);

    // every word up to sample base + 5 received
    assign have_room = {rcv_word[lc], 1'b0} - base[lc] - IDX_W'(SPAN_AFTER + 2)
        + IDX_W'(!base[lc][0]);

    // every word up to sample base + 3 received
    assign have_values = {rcv_word[lc], 1'b0} - base[lc] - IDX_W'(VALUE_AFTER + 2)
        + IDX_W'(!base[lc][0]);

    // Only words not yet written to the ring can expire at the deadline. A job
    // held back by the output ports waits for the prefetch of written words.
    assign written_ahead = {write_index_q, 1'b0} - base[lc];
    assign written_needed = (slope_needed ? 4'(SPAN_AFTER + 2) : 4'(VALUE_AFTER + 2))
        - 4'(!base[lc][0]);
    assign unwritten = $signed(written_ahead) < $signed({{(IDX_W - 4) {1'b0}}, written_needed});

    // Start-pass symbols of the ranging set sum their derivative as well.
    assign slope_needed = (count[lc] + LENGTH_W'(1)) < LENGTH_W'(pre_length[lc]);
    assign missing = slope_needed ? have_room[IDX_W-1] : have_values[IDX_W-1];

    assign late = ($signed(deadline_now - deadline[lc]) >= 0);
    assign running = active[lc] && (in_start[lc] || started[lc]) && !in_flight[lc]
        && !resume_wait[lc];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        issue_ready_q[lc]  <= 1'b0;
        expire_q[lc]       <= 1'b0;
        next_last_q[lc]    <= 1'b0;
        next_tracked_q[lc] <= 1'b0;
        free_q[lc]         <= 1'b0;
        start_q[lc]        <= 1'b0;
      end else begin
        issue_ready_q[lc] <= running && (hold_off[lc] == '0) && (zero_mode[lc] || !missing);
        expire_q[lc] <= running && !zero_mode[lc] && missing && unwritten && late && write_stable;
        next_last_q[lc] <= !in_start[lc] && (count[lc] == length[lc] - LENGTH_W'(1));
        next_tracked_q[lc] <= !in_start[lc] && (count[lc] + LENGTH_W'(2) == held_count[lc]);
        free_q[lc] <= !in_start[lc] && (count[lc] + LENGTH_W'(1) < held_count[lc]);
        start_q[lc] <= in_start[lc];
      end
    end
  end

  // ===========================================================================
  // Rate boundaries
  // ===========================================================================

  // Installed boundaries and job limits
  logic [LANE_CHANNELS-1:0]            switch_pending_q;
  logic [LANE_CHANNELS-1:0]            switch_pending_late;
  logic [LANE_CHANNELS-1:0]            switch_dropped_q;
  logic [LANE_CHANNELS-1:0][IDX_W-1:0] switch_index_q;
  logic [LANE_CHANNELS-1:0]            boundary_recent_q;
  logic [LANE_CHANNELS-1:0]            installed;
  logic [LANE_CHANNELS-1:0][IDX_W-1:0] last_index;
  logic [LANE_CHANNELS-1:0]            last_valid;
  logic [LANE_CHANNELS-1:0][IDX_W-1:0] previous_index;
  logic [LANE_CHANNELS-1:0]            previous_valid;
  logic [LANE_CHANNELS-1:0][IDX_W-1:0] lower_index;
  logic [LANE_CHANNELS-1:0]            lower_valid;
  logic [LANE_CHANNELS-1:0][IDX_W-1:0] upper_index;
  logic [LANE_CHANNELS-1:0]            upper_valid;

  // Input registers. Once the switch is installed the index is taken from the boundary, because
  // a slip carried in the install cycle moves the stale pending index after its copy.
  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_rate
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        switch_pending_q[lc] <= 1'b0;
        switch_pending_late[lc] <= 1'b0;
        switch_dropped_q[lc] <= 1'b0;
        boundary_recent_q[lc] <= 1'b0;
      end else begin
        switch_pending_q[lc] <= rate.switch_pending[2*lc+LANE];
        switch_pending_late[lc] <= switch_pending_q[lc];
        switch_dropped_q[lc] <= rate.switch_dropped[2*lc+LANE];
        boundary_recent_q[lc] <= rate.boundary_recent[2*lc+LANE];
      end
      switch_index_q[lc] <= rate.switch_pending[2*lc+LANE] ? rate.switch_index[2*lc+LANE]
          : rate.boundary_index[2*lc+LANE];
    end
  end

  assign installed = switch_pending_late & ~switch_pending_q & ~switch_dropped_q;

  // Installed boundaries
  always_ff @(posedge clk) begin
    for (int lc = 0; lc < LANE_CHANNELS; lc++) begin
      if (!rst_n || !boundary_recent_q[lc]) begin
        last_valid[lc]     <= 1'b0;
        previous_valid[lc] <= 1'b0;
      end else if (installed[lc]) begin
        last_valid[lc]     <= 1'b1;
        previous_valid[lc] <= last_valid[lc];
      end
      if (installed[lc]) begin
        last_index[lc]     <= switch_index_q[lc];
        previous_index[lc] <= last_index[lc];
      end
    end
  end

  // Job limits, three stages after the take
  localparam int CLASSIFY_STAGES = 3;

  logic [CLASSIFY_STAGES-1:0]           classify_valid_q;
  logic [CLASSIFY_STAGES-1:0][LC_W-1:0] classify_lc_q;
  logic [          IDX_W-1:0]           classify_base_q;
  logic [       LENGTH_W-1:0]           classify_length_q;
  logic [          IDX_W-1:0]           classify_end_q;
  logic [          IDX_W-1:0]           classify_last_q;
  logic                                 classify_last_valid_q;
  logic [          IDX_W-1:0]           classify_previous_q;
  logic                                 classify_previous_valid_q;
  logic [          IDX_W-1:0]           classify_behind;
  logic                                 classify_lower;
  logic                                 classify_open;
  logic [           LC_W-1:0]           classify_open_lc;
  logic                                 classify_apply;
  logic [           LC_W-1:0]           classify_apply_lc;
  logic [          IDX_W-1:0]           classify_lower_index;
  logic                                 classify_lower_valid;
  logic                                 classify_upper_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      classify_valid_q <= '0;
    end else begin
      classify_valid_q <= {classify_valid_q[CLASSIFY_STAGES-2:0], job_take && !job_skip};
    end
  end

  assign classify_behind = classify_end_q - classify_last_q;

  always_ff @(posedge clk) begin
    classify_lc_q <= {classify_lc_q[CLASSIFY_STAGES-2:0], job_lc};
    classify_base_q <= start_base[classify_lc_q[0]];
    classify_length_q <= length[classify_lc_q[0]];
    classify_end_q <= classify_base_q + IDX_W'({classify_length_q, 1'b0}) - IDX_W'(LOWER_MARGIN);
    classify_last_q <= last_index[classify_lc_q[1]];
    classify_last_valid_q <= last_valid[classify_lc_q[1]];
    classify_previous_q <= previous_index[classify_lc_q[1]];
    classify_previous_valid_q <= previous_valid[classify_lc_q[1]];
  end

  // The history is read in the second stage. Installs from the cycle after that
  // read on are caught by the upper limit, which opens a stage earlier.
  assign classify_lower       = !classify_behind[IDX_W-1];
  assign classify_open        = classify_valid_q[0];
  assign classify_open_lc     = classify_lc_q[0];
  assign classify_apply       = classify_valid_q[CLASSIFY_STAGES-1];
  assign classify_apply_lc    = classify_lc_q[CLASSIFY_STAGES-1];
  assign classify_lower_index = classify_lower ? classify_last_q : classify_previous_q;
  assign classify_lower_valid = classify_lower ? classify_last_valid_q : classify_previous_valid_q;
  assign classify_upper_last  = !classify_lower && classify_last_valid_q;

  // The upper limit is the first boundary installed after the lower one. Until then the pending
  // switch, which can still move with a jump, stands in for it, and in the install cycle the
  // installed index does, so that no read goes without a limit.
  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_limit
    logic open_here;
    logic apply_here;
    logic catch_install;

    assign open_here     = classify_open && (classify_open_lc == LC_W'(lc));
    assign apply_here    = classify_apply && (classify_apply_lc == LC_W'(lc));
    assign catch_install = installed[lc] && !upper_valid[lc];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lower_valid[lc] <= 1'b0;
      end else if (apply_here) begin
        lower_valid[lc] <= classify_lower_valid;
      end
      if (apply_here) begin
        lower_index[lc] <= classify_lower_index;
      end

      if (!rst_n || open_here) begin
        upper_valid[lc] <= 1'b0;
      end else if ((apply_here && classify_upper_last) || catch_install) begin
        upper_valid[lc] <= 1'b1;
      end
      if (apply_here && classify_upper_last) begin
        upper_index[lc] <= classify_last_q;
      end else if (catch_install) begin
        upper_index[lc] <= switch_index_q[lc];
      end
    end
  end

  // ===========================================================================
  // Symbol issue
  // ===========================================================================

  logic                     issue_valid_q;
  logic [         LC_W-1:0] issue_lc_q;
  logic [LANE_CHANNELS-1:0] issue_mask;
  logic [LANE_CHANNELS-1:0] issue_request;
  logic [           LC_W:0] issue_pick;
  logic [           LC_W:0] output_pick;
  logic [           LC_W:0] start_pick;
  logic [         LC_W-1:0] start_head_q;
  logic                     issue_take;
  logic                     issue_last;
  logic                     issue_output;

  always_comb begin
    issue_mask = '1;
    if (issue_valid_q) begin
      issue_mask[issue_lc_q] = 1'b0;
    end
    issue_request = issue_ready_q & issue_mask & ~expire_q & {LANE_CHANNELS{jump_quiet}};
    if (summary_credits == '0) begin
      issue_request = issue_request & ~next_last_q;
    end
    if (symbol_credits == '0) begin
      issue_request = issue_request & start_q;
    end
  end

  // Output symbols go first, because the symbol port is the narrowest point at
  // full load. Start-pass symbols fill the gaps, one channel's pass at a time
  // in turn, so that estimates land early and one by one instead of all at the
  // end of every pass.
  ftr_interp_pick #(
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_output_pick (
      .request (issue_request & ~start_q),
      .previous(issue_lc_q),
      .pick    (output_pick)
  );

  ftr_interp_pick #(
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_start_pick (
      .request (issue_request & start_q),
      .previous(start_head_q),
      .pick    (start_pick)
  );

  assign issue_pick   = output_pick[LC_W] ? output_pick : start_pick;
  assign issue_take   = issue_pick[LC_W];
  assign issue_last   = next_last_q[issue_pick[LC_W-1:0]];
  assign issue_output = issue_take && !start_q[issue_pick[LC_W-1:0]];

  always_ff @(posedge clk) begin
    for (int lc = 0; lc < LANE_CHANNELS; lc++) begin
      if (!rst_n) begin
        hold_off[lc] <= '0;
      end else if (issue_take && (issue_pick[LC_W-1:0] == LC_W'(lc))) begin
        hold_off[lc] <= next_tracked_q[lc] ? HOLD_OFF_W'(TRACKED_HOLD_OFF - 1)
            : HOLD_OFF_W'(FREE_HOLD_OFF - 1);
      end else if (hold_off[lc] != '0) begin
        hold_off[lc] <= hold_off[lc] - HOLD_OFF_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_lc_q    <= '0;
    end else begin
      issue_valid_q <= issue_take;
      if (issue_take) begin
        issue_lc_q <= issue_pick[LC_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Credits for the detector's output FIFOs
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_credits  <= CREDIT_W'(SYMBOL_CREDITS);
      summary_credits <= CREDIT_W'(SUMMARY_CREDITS);
    end else begin
      symbol_credits <= symbol_credits - CREDIT_W'(issue_output) + CREDIT_W'(loop.symbol_credit);
      summary_credits <= summary_credits - CREDIT_W'(issue_take && issue_last)
          - CREDIT_W'(job_take && job_skip) + CREDIT_W'(loop.summary_credit);
    end
  end

  // ===========================================================================
  // Read and align (stage 2)
  // ===========================================================================

  logic   [             3:0]                                   read_base;
  logic   [             3:0]                                   read_start;
  logic   [      SLOT_W-1:0]                                   read_rotate;
  logic                                                        read_odd;
  logic   [       SLOTS-1:0][            1:0][$bits(iq_t)-1:0] read_words;
  logic   [     2*SLOTS-1:0][$bits(iq_t)-1:0]                  read_samples;
  logic   [        SPAN/2:0]                                   read_bad;
  logic                                                        read_missing;
  logic                                                        read_bound;
  logic                                                        read_slope;
  logic                                                        read_pass;
  logic                                                        read_held;
  logic                                                        read_free;
  logic                                                        read_second;
  logic                                                        read_second_last;
  logic                                                        read_pass_end;
  logic   [PRE_OFFSET_W-1:0]                                   read_ref_index;
  logic                                                        read_ref_held;
  qpsk_t                                                       read_ref_symbol;
  iq_t    [        SPAN-1:0]                                   align_samples;
  token_t                                                      read_token;

  assign read_base   = base[issue_lc_q][3:0];
  assign read_start  = read_base - 4'(SPAN_BEFORE);
  assign read_rotate = read_start[3:1];
  assign read_odd    = read_start[0];

  always_comb begin
    for (int w = 0; w < SLOTS; w++) begin
      read_words[w] = buffer[issue_lc_q][SLOT_W'(w)+read_rotate];
    end
    for (int w = 0; w <= SPAN / 2; w++) begin
      read_bad[w] = bad[issue_lc_q][SLOT_W'(w)+read_rotate];
    end
    read_samples = read_words;
    for (int s = 0; s < SPAN; s++) begin
      align_samples[s] = read_odd ? iq_t'(read_samples[s+1]) : iq_t'(read_samples[s]);
    end
  end

  // Values use samples 2 .. 7 of the aligned span, which sit in words 1 .. 3,
  // and also in word 4 for an odd start.
  assign read_pass = in_start[issue_lc_q];
  assign read_pass_end = read_pass
      && (count[issue_lc_q] == LENGTH_W'(pass_length[issue_lc_q]) - LENGTH_W'(1));
  assign read_held = !read_pass && (count[issue_lc_q] < held_count[issue_lc_q]);
  assign read_free = read_held && (count[issue_lc_q] + LENGTH_W'(1) < held_count[issue_lc_q]);

  // The last 2h held symbols feed the second carrier estimate, and the tracked
  // symbol launches it.
  assign read_second = read_held && second_step[issue_lc_q]
      && (count[issue_lc_q] + LENGTH_W'(pass_length[issue_lc_q]) >= held_count[issue_lc_q]);
  assign read_second_last = read_held && second_step[issue_lc_q] && !read_free;
  assign read_slope = (count[issue_lc_q] + LENGTH_W'(1)) < LENGTH_W'(pre_length[issue_lc_q]);
  assign read_missing = read_slope ? ((|read_bad[SPAN/2-1:0]) || (read_odd && read_bad[SPAN/2]))
      : ((|read_bad[3:1]) || (read_odd && read_bad[4]));

  // Read span against the limits
  logic [IDX_W-1:0] read_lower;
  logic [IDX_W-1:0] read_upper;
  logic [IDX_W-1:0] lower_slope_behind;
  logic [IDX_W-1:0] lower_value_behind;
  logic [IDX_W-1:0] upper_slope_ahead;
  logic [IDX_W-1:0] upper_value_ahead;
  logic             read_upper_valid;
  logic             read_below;
  logic             read_above;

  assign read_lower = lower_index[issue_lc_q];
  assign read_upper = upper_valid[issue_lc_q] ? upper_index[issue_lc_q]
      : switch_index_q[issue_lc_q];
  assign read_upper_valid = upper_valid[issue_lc_q] || switch_pending_q[issue_lc_q]
      || installed[issue_lc_q];

  assign lower_slope_behind = base[issue_lc_q] - read_lower - IDX_W'(SLOPE_BEFORE);
  assign lower_value_behind = base[issue_lc_q] - read_lower - IDX_W'(VALUE_BEFORE);
  assign upper_slope_ahead = read_upper - base[issue_lc_q] - IDX_W'(SPAN_AFTER + 1);
  assign upper_value_ahead = read_upper - base[issue_lc_q] - IDX_W'(VALUE_AFTER + 1);

  assign read_below = lower_valid[issue_lc_q]
      && (read_slope ? lower_slope_behind[IDX_W-1] : lower_value_behind[IDX_W-1]);
  assign read_above = read_upper_valid
      && (read_slope ? upper_slope_ahead[IDX_W-1] : upper_value_ahead[IDX_W-1]);
  assign read_bound = read_below || read_above;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_head_q <= '0;
    end else if (issue_valid_q && read_pass_end) begin
      start_head_q <= issue_lc_q;
    end
  end

  // Preamble symbols 0 to 31 come from the copy taken at the window head, so a
  // store write after that point does not reach them. Later symbols read the store.
  assign read_ref_index = pre_offset[issue_lc_q] + PRE_OFFSET_W'(count[issue_lc_q]);
  assign read_ref_held = (count[issue_lc_q] < LENGTH_W'(PDET_SYMS));
  assign read_ref_symbol = read_ref_held
      ? pre_reference[issue_lc_q][count[issue_lc_q][REF_INDEX_W-1:0]]
      : cfg.preamble[read_ref_index];

  always_comb begin
    read_token.channel = global_channel(issue_lc_q);
    read_token.first = !read_pass && (count[issue_lc_q] == '0);
    read_token.last = !read_pass && (count[issue_lc_q] == length[issue_lc_q] - LENGTH_W'(1));
    read_token.preamble = !read_pass && (count[issue_lc_q] < LENGTH_W'(pre_length[issue_lc_q]));
    read_token.pre_last = !read_pass
        && (count[issue_lc_q] == LENGTH_W'(pre_length[issue_lc_q]) - LENGTH_W'(1))
        && (pre_length[issue_lc_q] != '0);
    read_token.held = read_held;
    read_token.free = read_free;
    read_token.start_pass = read_pass;
    read_token.start_last = read_pass_end;
    read_token.second = read_second;
    read_token.second_last = read_second_last;
    read_token.zero = zero_mode[issue_lc_q] || read_missing;
    read_token.pre_symbol = read_ref_symbol;
    read_token.flags = '0;
    read_token.flags[FLAG_OUT_OF_WINDOW] = pre_zeroed[issue_lc_q];
    read_token.flags[FLAG_TRUNCATED] = truncated[issue_lc_q] || read_token.zero;
    read_token.flags[FLAG_DEADLINE] = deadline_hit[issue_lc_q];
    read_token.flags[FLAG_BOUNDARY] = boundary_hit[issue_lc_q];
  end

  logic              farrow_in_valid;
  iq_t    [SPAN-1:0] farrow_in_samples;
  logic   [MU_W-1:0] farrow_in_mu;
  token_t            farrow_in_token;
  logic              farrow_in_bound;
  logic              farrow_in_above;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      farrow_in_valid <= 1'b0;
      farrow_in_bound <= 1'b0;
    end else begin
      farrow_in_valid <= issue_valid_q;
      farrow_in_bound <= issue_valid_q && read_bound;
    end
  end

  always_ff @(posedge clk) begin
    farrow_in_samples <= read_token.zero ? '0 : align_samples;
    farrow_in_mu      <= mu[issue_lc_q][POS_FRAC_W-1-:MU_W];
    farrow_in_token   <= read_token;
    farrow_in_above   <= read_above;
  end

  // Boundary zeroing, a cycle late
  iq_t    [SPAN-1:0] farrow_samples;
  token_t            farrow_token;
  logic   [LC_W-1:0] bound_lc;

  assign bound_lc = farrow_in_token.channel[LC_W:1];
  assign farrow_samples = farrow_in_bound ? '0 : farrow_in_samples;

  always_comb begin
    farrow_token = farrow_in_token;
    if (farrow_in_bound) begin
      farrow_token.zero = 1'b1;
      farrow_token.flags[FLAG_TRUNCATED] = 1'b1;
      farrow_token.flags[FLAG_BOUNDARY] = 1'b1;
      if (farrow_in_token.start_pass || farrow_in_token.preamble) begin
        farrow_token.flags[FLAG_OUT_OF_WINDOW] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Ring prefetch
  // ===========================================================================

  ftr_interp_fetch #(
      .LANE    (LANE),
      .CHANNELS(CHANNELS)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .level        (level),
      .ring         (ring),
      .active       (active),
      .zero_mode    (zero_mode),
      .generation   (generation),
      .base         (base),
      .start_write  (job_take && !job_skip),
      .start_lc     (job_lc),
      .start_word   (word_of(job_first_sample)),
      .restart_write(issue_valid_q && read_pass_end),
      .restart_lc   (issue_lc_q),
      .restart_word (word_of(start_base[issue_lc_q] - IDX_W'(SPAN_BEFORE + OFFSET_REACH))),
      .rcv_word     (rcv_word),
      .buffer       (buffer),
      .bad          (bad)
  );

  // ===========================================================================
  // Farrow (stages 3 to 8)
  // ===========================================================================

  logic   farrow_out_valid;
  token_t farrow_out_token;

  ftr_interp_farrow #(
      .MU_W  (MU_W),
      .USER_W(TOKEN_W)
  ) u_farrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (farrow_in_valid),
      .in_samples    (farrow_samples),
      .in_mu         (farrow_in_mu),
      .in_user       (farrow_token),
      .out_valid     (farrow_out_valid),
      .out_on_time   (farrow.on_time),
      .out_mid       (farrow.mid),
      .out_derivative(farrow.derivative),
      .out_soft      (farrow.soft_symbol),
      .out_user      (farrow_out_token)
  );

  assign farrow.valid        = farrow_out_valid;
  assign farrow.channel      = farrow_out_token.channel;
  assign farrow.first        = farrow_out_token.first;
  assign farrow.last         = farrow_out_token.last;
  assign farrow.preamble     = farrow_out_token.preamble;
  assign farrow.pre_last     = farrow_out_token.pre_last;
  assign farrow.zero         = farrow_out_token.zero;
  assign farrow.pre_symbol   = farrow_out_token.pre_symbol;
  assign farrow.flags        = farrow_out_token.flags;
  assign farrow.held         = farrow_out_token.held;
  assign farrow.free         = farrow_out_token.free;
  assign farrow.start_pass   = farrow_out_token.start_pass;
  assign farrow.start_last   = farrow_out_token.start_last;
  assign farrow.second       = farrow_out_token.second;
  assign farrow.second_last  = farrow_out_token.second_last;

  // The carrier turns the phasor of a held symbol while the Farrow runs.
  assign farrow.held_valid   = issue_valid_q && read_held;
  assign farrow.held_channel = global_channel(issue_lc_q);

  // ===========================================================================
  // Loop write-back
  // ===========================================================================

  // Fraction first, carry at the base write
  logic                         back_valid_q;
  logic [             LC_W-1:0] back_lc_q;
  logic [       POS_FRAC_W-1:0] back_mu_q;
  logic                         back_carry_q;
  logic [STEP_W-POS_FRAC_W-1:0] back_advance_q;
  logic [         POS_FRAC_W:0] back_fraction;
  logic [             LC_W-1:0] loop_lc;

  assign loop_lc = loop.channel[LC_W:1];
  assign back_fraction = {1'b0, mu[loop_lc]} + {1'b0, loop.step[POS_FRAC_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_valid_q <= 1'b0;
    end else begin
      back_valid_q <= loop.valid && !loop.free;
    end
  end

  always_ff @(posedge clk) begin
    back_lc_q      <= loop_lc;
    back_mu_q      <= back_fraction[POS_FRAC_W-1:0];
    back_carry_q   <= back_fraction[POS_FRAC_W];
    back_advance_q <= loop.step[STEP_W-1:POS_FRAC_W];
  end

  // ===========================================================================
  // Start offset
  // ===========================================================================

  // The output pass starts at t0 plus the start pass timing estimate, and its
  // symbols may issue from the next cycle. The offset is split as the step is.
  logic                         offset_valid_q;
  logic [             LC_W-1:0] offset_lc_q;
  logic [       POS_FRAC_W-1:0] offset_mu_q;
  logic                         offset_carry_q;
  logic [STEP_W-POS_FRAC_W-1:0] offset_advance_q;
  logic [         POS_FRAC_W:0] offset_fraction;
  logic [             LC_W-1:0] offset_lc;

  assign offset_lc = loop.start_channel[LC_W:1];
  assign offset_fraction = {1'b0, mu[offset_lc]} + {1'b0, loop.start_offset[POS_FRAC_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= loop.start_valid;
    end
  end

  always_ff @(posedge clk) begin
    offset_lc_q      <= offset_lc;
    offset_mu_q      <= offset_fraction[POS_FRAC_W-1:0];
    offset_carry_q   <= offset_fraction[POS_FRAC_W];
    offset_advance_q <= loop.start_offset[STEP_W-1:POS_FRAC_W];
  end

  // ===========================================================================
  // Context update
  // ===========================================================================

  logic [LC_W-1:0] resume_lc;

  assign resume_lc = farrow.resume_channel[LC_W:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= '0;
      in_start     <= '0;
      resume_wait  <= '0;
      started      <= '0;
      in_flight    <= '0;
      zero_mode    <= '0;
      generation   <= '0;
      truncated    <= '0;
      deadline_hit <= '0;
      boundary_hit <= '0;
      pre_zeroed   <= '0;
    end else begin
      // job start
      if (job_take && !job_skip) begin
        active[job_lc]       <= 1'b1;
        in_start[job_lc]     <= 1'b1;
        resume_wait[job_lc]  <= 1'b0;
        started[job_lc]      <= 1'b0;
        in_flight[job_lc]    <= 1'b0;
        zero_mode[job_lc]    <= 1'b0;
        truncated[job_lc]    <= 1'b0;
        deadline_hit[job_lc] <= 1'b0;
        boundary_hit[job_lc] <= 1'b0;
        pre_zeroed[job_lc]   <= 1'b0;
        generation[job_lc]   <= !generation[job_lc];
      end

      if (offset_valid_q) begin
        started[offset_lc_q] <= 1'b1;
      end

      // issue and read; start-pass and free symbols leave nothing in flight
      if (issue_take && !start_q[issue_pick[LC_W-1:0]] && !free_q[issue_pick[LC_W-1:0]]) begin
        in_flight[issue_pick[LC_W-1:0]] <= 1'b1;
      end
      if (issue_valid_q && read_missing && !zero_mode[issue_lc_q]) begin
        truncated[issue_lc_q] <= 1'b1;
      end

      // Samples across a rate boundary. Past the upper limit the rest of the output
      // pass is zero, and start-pass symbols are zeroed one by one.
      if (farrow_in_bound) begin
        truncated[bound_lc]    <= 1'b1;
        boundary_hit[bound_lc] <= 1'b1;
        if (farrow_in_token.start_pass || farrow_in_token.preamble) begin
          pre_zeroed[bound_lc] <= 1'b1;
        end
        if (farrow_in_above && !farrow_in_token.start_pass) begin
          zero_mode[bound_lc] <= 1'b1;
        end
      end

      // The first loop symbol waits for the second carrier estimate.
      if (issue_valid_q && read_second_last) begin
        resume_wait[issue_lc_q] <= 1'b1;
      end
      if (farrow.resume_valid) begin
        resume_wait[resume_lc] <= 1'b0;
      end

      // end of the start pass, output from t0 with a new prefetch
      if (issue_valid_q && read_pass_end) begin
        in_start[issue_lc_q]   <= 1'b0;
        generation[issue_lc_q] <= !generation[issue_lc_q];
      end

      // samples missing at the deadline
      for (int lc = 0; lc < LANE_CHANNELS; lc++) begin
        if (expire_q[lc] && active[lc] && !in_flight[lc] && !zero_mode[lc]) begin
          zero_mode[lc]    <= 1'b1;
          truncated[lc]    <= 1'b1;
          deadline_hit[lc] <= 1'b1;
        end
      end

      // write-back ends the symbol, the last one ends the job
      if (back_valid_q) begin
        in_flight[back_lc_q] <= 1'b0;
        if (count[back_lc_q] == length[back_lc_q]) begin
          active[back_lc_q] <= 1'b0;
        end
      end
    end
  end

  // Context fields in flops without reset; active qualifies every use.
  always_ff @(posedge clk) begin
    if (job_take && !job_skip) begin
      base[job_lc]          <= job_base;
      mu[job_lc]            <= job_mu;
      count[job_lc]         <= '0;
      length[job_lc]        <= job.desc.length;
      pass_length[job_lc]   <= job_pass_length;
      held_count[job_lc]    <= job_held_count;
      second_step[job_lc]   <= job_second;
      start_base[job_lc]    <= job_base;
      pre_length[job_lc]    <= job.desc.profile.pre_length;
      pre_offset[job_lc]    <= job.desc.profile.pre_offset;
      pre_reference[job_lc] <= job.desc.pre_reference;
      deadline[job_lc]      <= job.desc.deadline;
    end

    if (issue_valid_q) begin
      count[issue_lc_q] <= count[issue_lc_q] + LENGTH_W'(1);
      if (read_pass || read_free) begin
        base[issue_lc_q] <= base[issue_lc_q] + IDX_W'(2);
      end
    end

    // These writes come last and win over the issue above.
    if (issue_valid_q && read_pass_end) begin
      count[issue_lc_q] <= '0;
      base[issue_lc_q]  <= start_base[issue_lc_q];
    end

    if (offset_valid_q) begin
      mu[offset_lc_q] <= offset_mu_q;
      base[offset_lc_q] <= base[offset_lc_q] + IDX_W'($signed(
          offset_advance_q
      )) + IDX_W'(offset_carry_q);
    end

    if (back_valid_q) begin
      mu[back_lc_q]   <= back_mu_q;
      base[back_lc_q] <= base[back_lc_q] + IDX_W'(back_advance_q) + IDX_W'(back_carry_q);
    end
  end

endmodule
