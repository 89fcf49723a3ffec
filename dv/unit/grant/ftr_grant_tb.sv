// =============================================================================
// ftr_grant_tb.sv
// Grant unit testbench with behavioural neighbours
// =============================================================================

`timescale 1ns / 1ps

module ftr_grant_tb
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
);

  localparam int DEPTH = GRANT_DEPTH;
  localparam int LAST_OFFSET = 2 * PDET_SYMS - 2;
  localparam int EXTRA_SYMS = 40;
  localparam int MINISLOT_BASE = 6;
  localparam int CLOSE_BOUND = CHANNELS + 8;
  localparam int OPEN_LEAD = 256;

  typedef enum int {
    EXPECT_NORMAL,
    EXPECT_UNANCHORED,
    EXPECT_LATE,
    EXPECT_EARLY,
    EXPECT_INVALID
  } expect_e;

  typedef struct {
    logic [15:0] tag;
    logic [31:0] t_start;
    int          length;
    int          grant_class;
    int          profile;
    int          ir_window;
    expect_e     outcome;
  } grant_rec_t;

  typedef struct {
    logic [CHANNEL_W-1:0] channel;
    logic [31:0]          boundary;
    int                   k;
    int                   coef_set;
  } rate_rec_t;

  typedef struct {
    bit          valid;
    logic [31:0] n0;
    logic [31:0] b;
    int          k;
  } anchor_rec_t;

  typedef struct {
    int          channel;
    bit          apply;
    anchor_rec_t value;
  } change_rec_t;

  // ===========================================================================
  // Clock, reset and plusargs
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;

  string test_name;
  string report_name;
  int conv_latency;
  int ready_percent;
  int reset_cycles;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("watchdog after %0d cycles", cycle);
      $display("FAIL %s watchdog", report_name);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // ===========================================================================
  // Interfaces and DUT
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (1)
  ) cfg ();
  ftr_ts_if ts ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_win_if win ();
  ftr_job_if job0 ();
  ftr_job_if job1 ();
  ftr_done_if done ();

  logic                     s_tvalid;
  logic                     s_tready;
  logic [GRANT_TDATA_W-1:0] s_tdata;

  ftr_grant #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata (s_tdata),
      .cfg     (cfg),
      .ts      (ts),
      .anchor  (anchor),
      .conv    (conv),
      .rate    (rate),
      .level   (level),
      .win     (win),
      .job0    (job0),
      .job1    (job1),
      .done    (done)
  );

  // ===========================================================================
  // Configuration
  // ===========================================================================

  profile_t profiles[PROFILES];
  logic [15:0] horizon_samples = 16'd4000;
  logic [2:0] minislot_shift[CHANNELS] = '{default: 3'd0};
  int calibration_of[CHANNELS] = '{default: 0};
  logic [PRE_STORE_SYMS-1:0][1:0] preamble;

  task automatic set_profile(input int index, input int k, input int coef_set, input int pre,
                             input int post, input int pre_offset);
    profile_t p;
    p = '0;
    p.k = K_W'(k);
    p.modulation = MOD_QPSK;
    p.detector = TED_MMD;
    p.coef_set = COEF_SET_W'(coef_set);
    p.window_pre = WINDOW_SYM_W'(pre);
    p.window_post = WINDOW_SYM_W'(post);
    p.pre_offset = PRE_OFFSET_W'(pre_offset);
    p.pre_length = PRE_LEN_W'(32);
    p.energy_thr = 16'(100 + index);
    p.peak_thr = 8'(40 + index);
    p.collision_thr = 8'(60 + index);
    p.detector_gain = DETECTOR_GAIN_W'(1000 + index);
    p.range_gain = RANGE_GAIN_W'(2000 + index);
    p.range_slope = RANGE_SLOPE_W'(3000 + index);
    p.range_offset = RANGE_OFFSET_W'(-(100 + index));
    p.start_slope = RANGE_SLOPE_W'(4000 + index);
    p.start_offset = RANGE_OFFSET_W'(-(300 + index));
    profiles[index] = p;
  endtask

  initial begin
    for (int i = 0; i < PRE_STORE_SYMS; i++) begin
      preamble[i] = 2'((i * 7 + i / 5) % 4);
    end
    for (int i = 0; i < PROFILES; i++) begin
      set_profile(i, 1, 0, 4, 4, 0);
    end
    set_profile(0, 1, 0, 4, 4, 0);
    set_profile(1, 2, 1, 4, 4, 1000);
    set_profile(2, 6, 2, 2, 2, 37);
    set_profile(3, 0, 0, 4, 4, 0);
    set_profile(4, 1, 3, 4, 4, 200);
    set_profile(5, 5, 0, 4, 4, 64);
    set_profile(6, 1, 0, 4, 4, 0);
    profiles[6].pre_length = '0;
  end

  always_comb begin
    cfg.horizon = horizon_samples;
    cfg.deadline_margin = 16'd20;
    for (int p = 0; p < PROFILES; p++) begin
      cfg.profile[p] = profiles[p];
    end
    cfg.preamble = preamble;
    for (int c = 0; c < CHANNELS; c++) begin
      cfg.chan[c].minislot_shift = minislot_shift[c];
      cfg.chan[c].calibration = 16'(calibration_of[c]);
    end
  end

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  logic [31:0] tick;
  int residue;

  task automatic set_tick(input logic [31:0] value);
    tick = value;
    residue = 0;
  endtask

  initial begin
    tick = 32'd100000;
    residue = 0;
  end

  // 384 MHz is 75/2 of the tick rate
  always @(posedge clk) begin
    residue += 2;
    if (residue >= 75) begin
      residue -= 75;
      tick += 1;
    end
  end

  // Jumps move the timestamp, every anchor and every pending boundary in one cycle. The pulse is
  // set with the same blocking update as the tick, so the unit sees both in one cycle as from the
  // timebase.
  logic        jump_pulse = 1'b0;
  bit          jump_request = 1'b0;
  logic [31:0] jump_ticks;
  longint      jump_cycle = -100;
  int          jumps = 0;

  // Deadlines are held in ticks less every jump, so they stay on their samples.
  logic [31:0] jump_sum = '0;
  logic [31:0] previous_jump_sum = '0;

  task automatic request_jump(input logic [31:0] amount);
    jump_ticks   = amount;
    jump_request = 1'b1;
    @(posedge clk);
    while (jump_request) @(posedge clk);
  endtask

  assign ts.now.tick = tick;
  assign ts.now.frac = '0;
  assign ts.jump = jump_pulse;
  assign ts.jump_amount = {jump_ticks, 16'h0000};
  assign ts.epoch = EPOCH_W'(jumps);

  // ===========================================================================
  // Anchors, conversion and rate switches
  // ===========================================================================

  anchor_rec_t        anchors         [CHANNELS];
  bit                 pending         [CHANNELS];
  logic        [31:0] pending_boundary[CHANNELS];
  int                 pending_k       [CHANNELS];
  int                 k_now           [CHANNELS];
  int                 k_initial       [CHANNELS];
  change_rec_t        change_queue    [       $];

  function automatic logic [IDX_FIX_W-1:0] index_at(input anchor_rec_t a, input logic [31:0] t);
    logic signed [31:0] difference;
    logic signed [63:0] scaled;
    difference = $signed(t - a.b);
    scaled = 64'(difference) <<< (IDX_FRAC_W + 1 - a.k);
    return {a.n0, 13'd0} + IDX_FIX_W'(scaled);
  endfunction

  // anchor in effect at tick t, from a base anchor and the channel's pending switch at boundary
  function automatic anchor_rec_t anchor_after(input anchor_rec_t base, input int c,
                                               input logic [31:0] boundary, input logic [31:0] t);
    anchor_rec_t a;
    logic [IDX_FIX_W-1:0] at_boundary;
    a = base;
    if (pending[c] && $signed(t - boundary) >= 0) begin
      at_boundary = index_at(base, boundary);
      a.n0 = at_boundary[IDX_FIX_W-1:IDX_FRAC_W];
      a.b = boundary;
      a.k = pending_k[c];
    end
    return a;
  endfunction

  function automatic anchor_rec_t anchor_for(input int c, input logic [31:0] t);
    return anchor_after(anchors[c], c, pending_boundary[c], t);
  endfunction

  function automatic logic [IDX_FIX_W-1:0] convert(input int c, input logic [31:0] t);
    return index_at(anchor_for(c, t), t);
  endfunction

  // The previous anchor is kept for the few cycles in which the change event
  // has not reached the unit yet, so a window committed just before it is
  // accepted with either anchor.
  anchor_rec_t previous_anchors[CHANNELS];
  longint      anchor_cycle    [CHANNELS];

  always @(posedge clk) begin
    if (jump_request) begin
      tick += jump_ticks;
      previous_jump_sum = jump_sum;
      jump_sum += jump_ticks;
      for (int c = 0; c < CHANNELS; c++) begin
        previous_anchors[c] = anchors[c];
        anchors[c].b += jump_ticks;
        pending_boundary[c] += jump_ticks;
      end
      jump_cycle = cycle;
      jumps++;
      jump_request = 1'b0;
      jump_pulse = 1'b1;
    end else begin
      jump_pulse = 1'b0;
    end
  end

  // A move during traffic takes effect with its change event.
  task automatic move_anchor(input int c, input logic [31:0] n0);
    change_rec_t r;
    r.channel = c;
    r.apply = 1'b1;
    r.value = anchors[c];
    r.value.n0 = n0;
    change_queue.push_back(r);
  endtask

  task automatic set_anchor(input int c, input bit valid, input logic [31:0] n0,
                            input logic [31:0] b, input int k);
    previous_anchors[c] = anchors[c];
    anchor_cycle[c] = cycle;
    anchors[c].valid = valid;
    anchors[c].n0 = n0;
    anchors[c].b = b;
    anchors[c].k = k;
    k_now[c] = k;
    change_queue.push_back('{channel: c, apply: 1'b0, value: anchors[c]});
  endtask

  // conversion server with a fixed latency
  logic                 conv_valid_line   [16];
  logic [CHANNEL_W-1:0] conv_channel_line [16];
  logic [IDX_FIX_W-1:0] conv_index_line   [16];
  bit                   conv_anchored_line[16];

  always @(posedge clk) begin
    int c;
    for (int i = 15; i > 0; i--) begin
      conv_valid_line[i] = conv_valid_line[i-1];
      conv_channel_line[i] = conv_channel_line[i-1];
      conv_index_line[i] = conv_index_line[i-1];
      conv_anchored_line[i] = conv_anchored_line[i-1];
    end
    // the anchor is read when the request enters the pipeline
    c = int'(conv.req_channel);
    conv_valid_line[0] = rst_n && conv.req_valid;
    conv_channel_line[0] = conv.req_channel;
    conv_index_line[0] = convert(c, conv.req_tick);
    conv_anchored_line[0] = anchors[c].valid;
    conv.resp_valid    <= conv_valid_line[conv_latency-1];
    conv.resp_channel  <= conv_channel_line[conv_latency-1];
    conv.resp_index    <= conv_index_line[conv_latency-1];
    conv.resp_anchored <= conv_anchored_line[conv_latency-1];
  end

  // rate boundaries
  rate_rec_t expected_rates    [CHANNELS] [$];
  int        rate_requests = 0;
  int        rate_latency;
  rate_rec_t rate_arrivals     [       $];
  longint    rate_due          [       $];

  always @(posedge clk) begin
    int c;
    if (rst_n && rate.req_valid) begin
      rate_rec_t expect_rate;
      c = int'(rate.req_channel);
      rate_requests++;
      if (expected_rates[c].size() == 0) begin
        fail($sformatf("unexpected rate request channel %0d boundary %0d", c, rate.req_boundary));
      end else begin
        expect_rate = expected_rates[c].pop_front();
        if (expect_rate.channel != rate.req_channel || expect_rate.boundary != rate.req_boundary
            || expect_rate.k != int'(rate.req_k) || expect_rate.coef_set != int'(rate.req_coef_set))
        begin
          fail($sformatf(
               "rate request ch %0d at %0d k %0d set %0d, expected ch %0d at %0d k %0d set %0d",
               c,
               rate.req_boundary,
               rate.req_k,
               rate.req_coef_set,
               expect_rate.channel,
               expect_rate.boundary,
               expect_rate.k,
               expect_rate.coef_set
               ));
        end
      end
      if (pending[c]) begin
        fail($sformatf("rate request on channel %0d with a switch pending", c));
      end
      foreach (rate_arrivals[i]) begin
        if (rate_arrivals[i].channel == rate.req_channel) begin
          fail($sformatf("rate request on channel %0d before the previous one shows", c));
        end
      end
      expect_rate.channel = rate.req_channel;
      expect_rate.boundary = rate.req_boundary;
      expect_rate.k = int'(rate.req_k);
      expect_rate.coef_set = int'(rate.req_coef_set);
      rate_arrivals.push_back(expect_rate);
      rate_due.push_back(cycle + longint'(rate_latency));
    end
    // the switch shows as pending after the timebase latency
    while (rate_arrivals.size() > 0 && rate_due[0] <= cycle) begin
      rate_rec_t arrived;
      arrived = rate_arrivals.pop_front();
      void'(rate_due.pop_front());
      c = int'(arrived.channel);
      pending[c] = 1'b1;
      pending_boundary[c] = arrived.boundary;
      pending_k[c] = arrived.k;
      change_queue.push_back('{channel: c, apply: 1'b0, value: anchors[c]});
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (pending[ch] && $signed(tick - pending_boundary[ch]) >= 0) begin
        anchors[ch] = anchor_for(ch, tick);
        k_now[ch]   = pending_k[ch];
        pending[ch] = 1'b0;
        change_queue.push_back('{channel: ch, apply: 1'b0, value: anchors[ch]});
      end
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rate.k_now[ch] <= K_W'(k_now[ch]);
      rate.switch_pending[ch] <= pending[ch];
    end
    if (change_queue.size() > 0) begin
      change_rec_t r;
      r = change_queue.pop_front();
      c = r.channel;
      if (r.apply) begin
        previous_anchors[c] = anchors[c];
        anchor_cycle[c] = cycle;
        anchors[c] = r.value;
      end
      anchor.change <= 1'b1;
      anchor.change_channel <= CHANNEL_W'(c);
    end else begin
      anchor.change <= 1'b0;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      anchor.anchored[ch] <= anchors[ch].valid;
    end
  end

  assign rate.coef_now = '0;
  assign rate.switch_dropped = '0;
  assign rate.coef_next = '0;
  assign rate.switch_index = '0;
  assign rate.boundary_index = '0;
  assign rate.boundary_recent = '0;
  assign anchor.sync_valid = 1'b0;
  assign anchor.sync_channel = '0;
  assign anchor.sync_index = '0;
  assign anchor.slip = 1'b0;
  assign anchor.slip_channel = '0;

  // ===========================================================================
  // Ring write index
  // ===========================================================================

  bit stopped[CHANNELS];
  logic [31:0] write_index[CHANNELS];

  always @(posedge clk) begin
    logic [IDX_FIX_W-1:0] now_index;
    for (int c = 0; c < CHANNELS; c++) begin
      if (anchors[c].valid && !stopped[c]) begin
        now_index = index_at(anchors[c], tick);
        write_index[c] = now_index[IDX_FIX_W-1:IDX_FRAC_W] + 32'd1;
      end
      level.write_index[c] <= write_index[c];
    end
  end

  assign level.overflow = 1'b0;
  assign level.overflow_channel = '0;
  assign level.stray = 1'b0;

  // ===========================================================================
  // Expected outcomes
  // ===========================================================================

  grant_rec_t        expected_jobs   [CHANNELS] [$];
  grant_rec_t        expected_windows[CHANNELS] [$];
  bit                last_valid      [CHANNELS];
  logic       [31:0] last_end        [CHANNELS];
  int                last_k          [CHANNELS];
  int                last_coef       [CHANNELS];
  bit                coef_held       [CHANNELS];
  int                occupancy       [CHANNELS];
  int                granted = 0;
  int                reported = 0;

  // window sides in samples: W for initial ranging, the profile's symbols times 2 otherwise
  function automatic int pre_samples(input grant_rec_t g);
    return (g.grant_class == 2) ? g.ir_window : 2 * int'(profiles[g.profile].window_pre);
  endfunction

  function automatic int post_samples(input grant_rec_t g);
    return (g.grant_class == 2) ? g.ir_window : 2 * int'(profiles[g.profile].window_post);
  endfunction

  // samples to ticks, 2^(k-1) each
  function automatic longint sample_ticks(input longint samples, input int k);
    return (samples << k) >> 1;
  endfunction

  function automatic logic [31:0] deadline_of(input grant_rec_t g);
    int k;
    k = int'(profiles[g.profile].k);
    return g.t_start + 32'(sample_ticks(post_samples(g) + 2 * (g.length + EXTRA_SYMS), k))
        + 32'(cfg.deadline_margin);
  endfunction

  // rate boundary from the grants alone
  task automatic expect_rate(input int c, input grant_rec_t g);
    int k;
    int coef;
    int k_max;
    bit change;
    logic [31:0] b_start;
    logic [31:0] b_end;
    logic [31:0] a_end;
    longint gap;
    longint half;
    longint middle;
    longint cap;
    longint floor_end;
    longint step;
    longint lead;
    bit marked;
    rate_rec_t r;
    k = int'(profiles[g.profile].k);
    coef = int'(profiles[g.profile].coef_set);
    b_start = g.t_start - 32'(sample_ticks(pre_samples(g), k));
    b_end = g.t_start + 32'(sample_ticks(post_samples(g) + 2 * g.length, k));
    // A window start over 62 samples behind the timestamp or beyond the horizon plans nothing, but
    // the first grant still gives a channel without a rate its rate at once.
    lead = longint'($signed(b_start - tick));
    marked = (lead < -(longint'(62) << (k - 1))) || (lead > (longint'(horizon_samples) << (k - 1)));
    if (marked && (last_valid[c] || k_initial[c] != 0)) begin
      return;
    end
    if (last_valid[c]) begin
      a_end  = last_end[c];
      change = (k != last_k[c]) || (coef != last_coef[c]);
      k_max  = (k > last_k[c]) ? k : last_k[c];
    end else begin
      a_end  = b_start;
      change = (k != k_initial[c]) || (coef_held[c] && coef != last_coef[c]);
      k_max  = (k > k_initial[c]) ? k : k_initial[c];
    end
    if (change) begin
      // midpoint of the expected positions in 1/512 tick, calibration included
      // never before the previous grant's latest end
      gap = longint'($signed(b_start - a_end));
      // capped at the last grid point at or before the window start, never below the floor
      cap = 2 * (longint'(a_end) + gap) * 256 + 2 * longint'(calibration_of[c]);
      floor_end = 2 * longint'(a_end) * 256 + 2 * longint'(calibration_of[c]);
      if (gap < 0) begin
        gap = 0;
      end
      middle = 2 * longint'(a_end) * 256 + gap * 256 + 2 * longint'(calibration_of[c]);
      step = (longint'(1) << (k_max - 1)) * 512;
      half = (middle >= 0) ? (middle + step - 1) / step : -((-middle) / step);
      cap = (cap >= 0) ? cap / step : -((-cap + step - 1) / step);
      floor_end = (floor_end >= 0) ? (floor_end + step - 1) / step : -((-floor_end) / step);
      if (!last_valid[c] || cap < half) begin
        half = cap;
      end
      if (last_valid[c] && half < floor_end) begin
        half = floor_end;
      end
      r.channel = CHANNEL_W'(c);
      r.boundary = 32'(half * (longint'(1) << (k_max - 1)));
      r.k = k;
      r.coef_set = coef;
      expected_rates[c].push_back(r);
    end
    if (marked) begin
      k_initial[c] = k;
      last_coef[c] = coef;
      coef_held[c] = 1'b1;
      return;
    end
    last_valid[c] = 1'b1;
    last_end[c] = b_end;
    last_k[c] = k;
    last_coef[c] = coef;
  endtask

  // ===========================================================================
  // Grant source
  // ===========================================================================

  grant_t     grant_queue      [$];
  grant_rec_t grant_meta       [$];
  int         stall_cycles = 0;

  task automatic send_grant(input int c, input logic [15:0] tag, input logic [31:0] minislot,
                            input int length, input int grant_class, input int profile,
                            input int ir_window, input expect_e outcome);
    grant_t g;
    grant_rec_t r;
    int shift;
    g = '0;
    g.tag = tag;
    g.length = LENGTH_W'(length);
    g.minislot = minislot;
    g.channel = CHANNEL_FIELD_W'(c);
    g.profile = PROFILE_W'(profile);
    g.grant_class = grant_class_e'(grant_class);
    g.ir_window = IR_WINDOW_W'(ir_window);
    shift = MINISLOT_BASE + int'(cfg.chan[c%CHANNELS].minislot_shift);
    r.tag = tag;
    r.t_start = minislot << shift;
    r.length = length;
    r.grant_class = grant_class;
    r.profile = profile;
    r.ir_window = ir_window;
    r.outcome = outcome;
    grant_queue.push_back(g);
    grant_meta.push_back(r);
  endtask

  // first minislot at least lead ticks ahead (shift 6)
  function automatic logic [31:0] slot_ahead(input longint lead);
    return 32'(((longint'(tick) + lead) >> MINISLOT_BASE) + 1);
  endfunction

  longint release_cycle = -1;
  longint first_accept = -1;
  logic   rst_n_seen = 1'b0;

  always @(posedge clk) begin
    int c;
    rst_n_seen <= rst_n;
    if (rst_n && !rst_n_seen) begin
      release_cycle = cycle;
      first_accept  = -1;
    end
    if (s_tvalid && s_tready) begin
      grant_rec_t r;
      grant_t g;
      g = grant_t'(s_tdata);
      c = int'(g.channel) % CHANNELS;
      r = grant_meta.pop_front();
      void'(grant_queue.pop_front());
      if (first_accept < 0) begin
        first_accept = cycle;
      end
      if (occupancy[c] >= DEPTH) begin
        fail($sformatf("grant accepted into the full queue of channel %0d", c));
      end
      occupancy[c]++;
      granted++;
      expected_jobs[c].push_back(r);
      if (r.outcome == EXPECT_NORMAL) begin
        expected_windows[c].push_back(r);
      end
      if (r.outcome != EXPECT_INVALID) begin
        expect_rate(c, r);
      end
    end
    if (rst_n && s_tvalid && !s_tready) begin
      grant_t g;
      g = grant_t'(s_tdata);
      c = int'(g.channel) % CHANNELS;
      stall_cycles++;
      if (occupancy[c] != DEPTH) begin
        fail($sformatf("grant tready low with %0d entries on channel %0d", occupancy[c], c));
      end
    end
    if (grant_queue.size() > 0) begin
      s_tvalid <= 1'b1;
      s_tdata  <= grant_queue[0];
    end else begin
      s_tvalid <= 1'b0;
    end
  end

  // ===========================================================================
  // Correlator model
  // ===========================================================================

  bit                       window_open           [CHANNELS];
  logic     [         15:0] window_tag            [CHANNELS];
  logic     [         31:0] window_start          [CHANNELS];
  logic     [         31:0] window_stop           [CHANNELS];
  bit                       window_deadline_closed[CHANNELS];
  logic     [         31:0] window_deadline       [CHANNELS];
  longint                   close_cycle           [CHANNELS];
  logic     [IDX_FIX_W-1:0] opened_x              [CHANNELS] [$];
  profile_t                 opened_profile        [CHANNELS] [$];
  logic     [         31:0] opened_deadline       [CHANNELS] [$];
  bit                       stop_known            [CHANNELS];
  logic     [         31:0] last_stop             [CHANNELS];
  int                       det_queue             [       $];
  int                       deadline_closes = 0;
  longint                   det_cycle             [CHANNELS];
  int                       change_after_det      [CHANNELS];
  longint                   change_due            [CHANNELS];
  longint                   job_wait_max = 0;
  int                       opens = 0;

  function automatic logic [31:0] window_bounds(
      input int c, input grant_rec_t g, input logic [IDX_FIX_W-1:0] x, input bit want_start);
    logic [31:0] first;
    logic [31:0] start;
    logic [31:0] stop;
    first = x[IDX_FIX_W-1:IDX_FRAC_W] + 32'(x[IDX_FRAC_W-1:0] != 0);
    start = first - 32'(pre_samples(g)) + 32'(MF_DELAY);
    stop  = first + 32'(post_samples(g)) + 32'(MF_DELAY);
    if (stop_known[c] && $signed(start - last_stop[c]) < 0) begin
      start = last_stop[c];
    end
    if ($signed(stop - start) < 0) begin
      stop = start;
    end
    return want_start ? start : stop;
  endfunction

  task automatic check_open();
    int c;
    grant_rec_t g;
    logic [IDX_FIX_W-1:0] x;
    logic [31:0] first;
    logic [31:0] start;
    logic [31:0] stop;
    logic [31:0] opening;
    logic [31:0] boundary;
    profile_t p;
    bit placed_before_jump;
    c = int'(win.open_channel);
    opens++;
    if (window_open[c]) begin
      fail($sformatf("second window opened on channel %0d", c));
    end
    if (expected_windows[c].size() == 0) begin
      fail($sformatf("unexpected window on channel %0d", c));
      return;
    end
    g = expected_windows[c].pop_front();
    p = profiles[g.profile];
    x = convert(c, g.t_start);
    placed_before_jump = 1'b0;
    // The previous anchor still carries the channel's pending switch, at its boundary before
    // the jump if the window was placed before one.
    if ((cycle - anchor_cycle[c] <= 3 || cycle - jump_cycle <= 3)
        && win.open_stop != window_bounds(c, g, x, 1'b0)) begin
      placed_before_jump = cycle - jump_cycle <= 3;
      boundary = pending_boundary[c] - (placed_before_jump ? jump_sum - previous_jump_sum : '0);
      x = index_at(anchor_after(previous_anchors[c], c, boundary, g.t_start), g.t_start);
    end
    first = x[IDX_FIX_W-1:IDX_FRAC_W] + 32'(x[IDX_FRAC_W-1:0] != 0);
    start = first - 32'(pre_samples(g)) + 32'(MF_DELAY);
    stop  = first + 32'(post_samples(g)) + 32'(MF_DELAY);
    if (stop_known[c] && $signed(start - last_stop[c]) < 0) begin
      start = last_stop[c];
    end
    if ($signed(stop - start) < 0) begin
      stop = start;
    end
    opening = g.t_start - 32'(sample_ticks(pre_samples(g), int'(p.k))) - 32'(OPEN_LEAD);
    if ($signed(tick - opening) < 0) begin
      fail($sformatf("channel %0d tag %0d window opened at tick %0d, before its lead", c, g.tag,
                     tick));
    end
    if (win.open_start != start || win.open_stop != stop) begin
      fail($sformatf(
           "channel %0d tag %0d window [%0d, %0d), expected [%0d, %0d)",
           c,
           g.tag,
           win.open_start,
           win.open_stop,
           start,
           stop
           ));
    end
    for (int j = 0; j < PDET_SYMS; j++) begin
      if (win.open_reference[2*j+:2] != preamble[(int'(p.pre_offset)+j)%PRE_STORE_SYMS]) begin
        fail($sformatf("channel %0d tag %0d reference symbol %0d", c, g.tag, j));
        break;
      end
    end
    if (win.open_energy_thr != p.energy_thr || win.open_peak_thr != p.peak_thr
        || win.open_collision_thr != p.collision_thr) begin
      fail($sformatf("channel %0d tag %0d thresholds", c, g.tag));
    end
    opened_x[c].push_back(x);
    opened_profile[c].push_back(p);
    stop_known[c] = 1'b1;
    last_stop[c] = win.open_stop;
    window_open[c] = 1'b1;
    window_tag[c] = g.tag;
    window_start[c] = win.open_start;
    window_stop[c] = win.open_stop;
    window_deadline[c] = deadline_of(g) - (placed_before_jump ? previous_jump_sum : jump_sum);
    opened_deadline[c].push_back(window_deadline[c]);
    window_deadline_closed[c] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      win.det_valid <= 1'b0;
    end else begin
      if (win.open_valid) begin
        check_open();
      end
      if (win.close_valid) begin
        int c;
        c = int'(win.close_channel);
        if (window_open[c]) begin
          if ($signed(tick - jump_sum - window_deadline[c]) < 0) begin
            fail($sformatf("channel %0d closed before its deadline", c));
          end
          deadline_closes++;
          window_open[c] = 1'b0;
          window_deadline_closed[c] = 1'b1;
          close_cycle[c] = cycle;
          det_queue.push_back(c);
        end
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (window_open[c] && $signed(write_index[c] - window_stop[c] - 32'(LAST_OFFSET)) > 0) begin
          window_open[c] = 1'b0;
          close_cycle[c] = cycle;
          det_queue.push_back(c);
        end
        if (window_open[c] && $signed(tick - jump_sum - window_deadline[c]) > 0) begin
          if (close_cycle[c] < 0) begin
            close_cycle[c] = cycle;
          end
          if (cycle - close_cycle[c] > CLOSE_BOUND * 2) begin
            fail($sformatf(
                 "channel %0d window still open %0d cycles after its deadline",
                 c,
                 cycle - close_cycle[c]
                 ));
            window_open[c] = 1'b0;
          end
        end else if (window_open[c]) begin
          close_cycle[c] = -1;
        end
      end
      if (det_queue.size() > 0) begin
        int   c;
        det_t d;
        c = det_queue.pop_front();
        det_cycle[c] = cycle;
        if (change_after_det[c] > 0) begin
          change_due[c] = cycle + longint'(change_after_det[c]);
          change_after_det[c] = 0;
        end
        d = '0;
        d.found = 1'b1;
        d.peak_index = window_start[c] + 32'(window_tag[c] % 5);
        d.energy = ENERGY_W'(window_tag[c]);
        d.corr.i = CORR_W'(c);
        d.corr.q = CORR_W'(window_stop[c]);
        win.det_valid <= 1'b1;
        win.det_channel <= CHANNEL_W'(c);
        win.det <= d;
      end else begin
        win.det_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lanes and report path
  // ===========================================================================

  bit     outstanding         [CHANNELS];
  longint done_due            [CHANNELS];
  bit     hold_reports = 1'b0;
  int     jobs_seen = 0;
  int     skips_seen = 0;

  task automatic check_job(input int lane, input job_t j);
    int c;
    grant_rec_t g;
    logic [FLAGS_W-1:0] flags;
    logic [IDX_FIX_W-1:0] x;
    logic [31:0] deadline;
    profile_t snapshot;
    c = int'(j.channel);
    jobs_seen++;
    if (c % 2 != lane) begin
      fail($sformatf("job for channel %0d on lane %0d", c, lane));
    end
    if (outstanding[c]) begin
      fail($sformatf("second job on channel %0d before its report", c));
    end
    outstanding[c] = 1'b1;
    done_due[c] = cycle + 2 + longint'($urandom_range(30));
    if (expected_jobs[c].size() == 0) begin
      fail($sformatf("unexpected job channel %0d tag %0d", c, j.tag));
      return;
    end
    g = expected_jobs[c].pop_front();
    flags = '0;
    case (g.outcome)
      EXPECT_UNANCHORED: flags[FLAG_UNANCHORED] = 1'b1;
      EXPECT_LATE:       flags[FLAG_LATE] = 1'b1;
      EXPECT_EARLY:      flags[FLAG_EARLY] = 1'b1;
      EXPECT_INVALID:    flags[FLAG_INVALID] = 1'b1;
      default:           ;
    endcase
    if (j.tag != g.tag) begin
      fail($sformatf("channel %0d job tag %0d, expected %0d", c, j.tag, g.tag));
      return;
    end
    if (j.skip != (g.outcome != EXPECT_NORMAL) || j.flags != flags) begin
      fail($sformatf(
           "channel %0d tag %0d skip %0d flags %h, expected flags %h",
           c,
           g.tag,
           j.skip,
           j.flags,
           flags
           ));
    end
    if (int'(j.length) != g.length) begin
      fail($sformatf("channel %0d tag %0d length %0d", c, g.tag, j.length));
    end
    if (g.outcome == EXPECT_INVALID) begin
      return;
    end
    if (g.outcome == EXPECT_NORMAL && opened_profile[c].size() != 0) begin
      snapshot = opened_profile[c].pop_front();
    end else begin
      snapshot = profiles[g.profile];
    end
    if (j.profile != snapshot) begin
      fail($sformatf("channel %0d tag %0d profile snapshot", c, g.tag));
    end
    if (g.outcome == EXPECT_NORMAL) begin
      for (int i = 0; i < PDET_SYMS; i++) begin
        if (j.pre_reference[i] != preamble[(int'(snapshot.pre_offset)+i)%PRE_STORE_SYMS]) begin
          fail($sformatf("channel %0d tag %0d job reference symbol %0d", c, g.tag, i));
          break;
        end
      end
    end
    if (g.outcome == EXPECT_UNANCHORED) begin
      x = '0;
    end else if (g.outcome == EXPECT_NORMAL && opened_x[c].size() != 0) begin
      x = opened_x[c].pop_front();
    end else begin
      x = convert(c, g.t_start);
    end
    if (j.expected != x) begin
      fail($sformatf("channel %0d tag %0d expected index %h, model %h", c, g.tag, j.expected, x));
    end
    if (g.outcome == EXPECT_NORMAL && opened_deadline[c].size() != 0) begin
      deadline = opened_deadline[c].pop_front();
    end else begin
      deadline = deadline_of(g) - jump_sum;
      if (j.deadline != deadline && j.deadline == deadline_of(g) - previous_jump_sum) begin
        deadline = j.deadline;
      end
    end
    if (j.deadline != deadline) begin
      fail($sformatf("channel %0d tag %0d deadline %0d, model %0d", c, g.tag, j.deadline, deadline));
    end
    if (j.skip) begin
      skips_seen++;
      if (j.det != '0) begin
        fail($sformatf("channel %0d tag %0d skip job carries a record", c, g.tag));
      end
    end else if (cycle - det_cycle[c] > job_wait_max) begin
      job_wait_max = cycle - det_cycle[c];
    end
    if (!j.skip && (j.det.energy != ENERGY_W'(g.tag) || int'(j.det.corr.i) != c)) begin
      fail($sformatf("channel %0d tag %0d carries the record of tag %0d", c, g.tag, j.det.energy));
    end
  endtask

  always @(posedge clk) begin
    int due;
    if (!rst_n) begin
      job0.ready <= 1'b0;
      job1.ready <= 1'b0;
      done.valid <= 1'b0;
    end else begin
      if (done.valid) begin
        occupancy[int'(done.channel)]--;
      end
      if (job0.valid && job0.ready) begin
        check_job(0, job0.desc);
      end
      if (job1.valid && job1.ready) begin
        check_job(1, job1.desc);
      end
      job0.ready <= ($urandom_range(99) < ready_percent);
      job1.ready <= ($urandom_range(99) < ready_percent);
      due = -1;
      if (!hold_reports) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (due < 0 && outstanding[c] && done_due[c] <= cycle) begin
            due = c;
          end
        end
      end
      if (due >= 0) begin
        outstanding[due] = 1'b0;
        reported++;
        done.valid   <= 1'b1;
        done.channel <= CHANNEL_W'(due);
      end else begin
        done.valid <= 1'b0;
      end
    end
  end

  int accepted_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && done.accepted) begin
      accepted_pulses++;
    end
  end

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ticks(input int n);
    logic [31:0] target;
    target = tick + 32'(n);
    while ($signed(tick - target) < 0) @(posedge clk);
  endtask

  task automatic wait_idle(input longint limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = (grant_queue.size() != 0);
      for (int c = 0; c < CHANNELS; c++) begin
        busy = busy || (expected_jobs[c].size() != 0) || outstanding[c];
      end
      if (cycle - start > limit) begin
        fail("traffic did not drain");
        return;
      end
    end while (busy);
    wait_cycles(20);
  endtask

  task automatic model_reset();
    grant_queue.delete();
    grant_meta.delete();
    change_queue.delete();
    det_queue.delete();
    rate_arrivals.delete();
    rate_due.delete();
    for (int c = 0; c < CHANNELS; c++) begin
      k_now[c] = 0;
      expected_jobs[c].delete();
      expected_windows[c].delete();
      expected_rates[c].delete();
      opened_x[c].delete();
      opened_profile[c].delete();
      opened_deadline[c].delete();
      stop_known[c] = 1'b0;
      anchors[c].valid = 1'b0;
      pending[c] = 1'b0;
      outstanding[c] = 1'b0;
      occupancy[c] = 0;
      window_open[c] = 1'b0;
      last_valid[c] = 1'b0;
      coef_held[c] = 1'b0;
      k_initial[c] = k_now[c];
    end
  endtask

  task automatic anchor_all(input int k);
    for (int c = 0; c < CHANNELS; c++) begin
      set_anchor(c, 1'b1, 32'(c * 1000), tick & ~32'h3FF, k);
      k_initial[c] = k;
    end
  endtask

  task automatic finish_test();
    for (int c = 0; c < CHANNELS; c++) begin
      if (expected_jobs[c].size() != 0 || expected_windows[c].size() != 0) begin
        fail($sformatf("channel %0d has %0d grants without a job", c, expected_jobs[c].size()));
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (expected_rates[c].size() != 0) begin
        fail($sformatf("%0d rate requests missing on channel %0d", expected_rates[c].size(), c));
      end
    end
    if (u_dut.u_grant_chk.failures != 0) begin
      fail($sformatf("%0d assertion failures", u_dut.u_grant_chk.failures));
    end
    if (accepted_pulses != granted) begin
      fail($sformatf("%0d accepted pulses for %0d grants", accepted_pulses, granted));
    end
    $display("grants %0d jobs %0d skips %0d reports %0d windows %0d deadline closes %0d stalls %0d",
             granted, jobs_seen, skips_seen, reported, opens, deadline_closes, stall_cycles);
    if (errors == 0) begin
      $display("PASS %s", report_name);
    end else begin
      $display("FAIL %s %0d errors", report_name, errors);
    end
    $finish;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // One channel fills while its reports are held, so the port blocks a
  // grant for another channel queued behind it.
  task automatic run_fill();
    logic [31:0] slot;
    anchor_all(1);
    hold_reports = 1'b1;
    slot = slot_ahead(300);
    for (int n = 0; n < DEPTH + 4; n++) begin
      send_grant(3, 16'(100 + n), slot + 32'(2 * n), 40, 0, 0, 0, EXPECT_NORMAL);
    end
    send_grant(5, 16'd900, slot + 32'd50, 40, 0, 0, 0, EXPECT_NORMAL);
    wait_ticks(64 * 12);
    if (stall_cycles == 0) begin
      fail("grant port never blocked on a full queue");
    end
    hold_reports = 1'b0;
    wait_idle(2_000_000);
  endtask

  // skip outcomes between normal grants of the same channels
  task automatic run_skip();
    logic [31:0] slot;
    anchor_all(1);
    anchors[2].valid = 1'b0;
    set_anchor(2, 1'b0, 0, 0, 1);
    slot = slot_ahead(200);
    for (int c = 0; c < 4; c++) begin
      send_grant(c, 16'(c * 100 + 1), slot, 40, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_NORMAL);
      send_grant(c, 16'(c * 100 + 2), slot - 32'd100, 40, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_LATE);
      send_grant(c, 16'(c * 100 + 3), slot + 32'd2, 40, 3, 0, 0, EXPECT_INVALID);
      send_grant(c, 16'(c * 100 + 4), slot + 32'd2, 0, 0, 0, 0, EXPECT_INVALID);
      send_grant(c, 16'(c * 100 + 5), slot + 32'd2, 40, 2, 0, 0, EXPECT_INVALID);
      send_grant(c, 16'(c * 100 + 6), slot + 32'd2, 40, 0, 3, 0, EXPECT_INVALID);
      send_grant(c, 16'(c * 100 + 10), slot + 32'd2, 40, 0, 6, 0, EXPECT_INVALID);
      send_grant(c, 16'(c * 100 + 7), slot + 32'd2, 40, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_NORMAL);
      send_grant(c, 16'(c * 100 + 8), slot + 32'd400, 40, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_EARLY);
      send_grant(c, 16'(c * 100 + 9), slot + 32'd4, 40, 2, 0, 8,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_NORMAL);
      send_grant(c, 16'(c * 100 + 11), slot + 32'd4, 40, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_LATE);
      send_grant(c, 16'(c * 100 + 12), slot + 32'd6, 33, 0, 0, 0,
                 (c == 2) ? EXPECT_UNANCHORED : EXPECT_NORMAL);
    end
    send_grant(40, 16'd4000, slot + 32'd6, 40, 0, 0, 0, EXPECT_INVALID);
    wait_idle(2_000_000);
  endtask

  // windows and deadlines across the 2^32 tick wrap
  task automatic run_wrap();
    localparam logic [31:0] WrapSlot = 32'h0400_0000;
    localparam logic [31:0] WrapSlotWide = 32'h0100_0000;
    set_tick(32'hFFFF_FFFF - 32'd2000);
    minislot_shift[7] = 3'd2;
    wait_cycles(2);
    for (int c = 0; c < CHANNELS; c++) begin
      set_anchor(c, 1'b1, 32'hFFFF_FC00 + 32'(c), 32'hFFFF_FC00, (c % 2 == 0) ? 1 : 6);
      k_initial[c] = (c % 2 == 0) ? 1 : 6;
    end
    wait_cycles(4);
    send_grant(0, 16'd1, WrapSlot - 32'd1, 64, 2, 0, 64, EXPECT_NORMAL);
    send_grant(0, 16'd2, WrapSlot + 32'd6, 40, 0, 0, 0, EXPECT_NORMAL);
    send_grant(1, 16'd11, WrapSlot - 32'd1, 40, 0, 2, 0, EXPECT_NORMAL);
    send_grant(1, 16'd12, WrapSlot + 32'd60, 40, 0, 2, 0, EXPECT_NORMAL);
    send_grant(7, 16'd21, WrapSlotWide - 32'd1, 40, 0, 5, 0, EXPECT_NORMAL);
    send_grant(7, 16'd22, WrapSlotWide + 32'd7, 40, 0, 5, 0, EXPECT_NORMAL);
    wait_idle(4_000_000);
    if (tick > 32'h8000_0000) begin
      fail("run did not cross the tick wrap");
    end
  endtask

  // rate changes at the minimum guard in both directions
  task automatic run_rate();
    logic [31:0] slot;
    logic [31:0] t;
    anchor_all(1);
    slot = slot_ahead(300);
    t = slot;
    // k = 1 to 2 and back, 8-symbol guards: 56 + 8 symbols at k = 1, 40 + 8 at k = 2
    for (int n = 0; n < 6; n++) begin
      send_grant(4, 16'(n), t, (n % 2 == 0) ? 57 - n : 40, 0, (n % 2 == 0) ? 0 : 1, 0,
                 EXPECT_NORMAL);
      t += (n % 2 == 0) ? 32'd2 : 32'd3;
    end
    // coefficient set only
    send_grant(4, 16'd6, t, 56, 0, 4, 0, EXPECT_NORMAL);
    t += 32'd2;
    send_grant(4, 16'd7, t, 56, 0, 0, 0, EXPECT_NORMAL);
    t += 32'd2;
    // initial ranging with the widest window followed by another rate, windows clear of each other
    t += 32'd24;
    send_grant(4, 16'd8, t, 64, 2, 0, IR_WINDOW_MAX, EXPECT_NORMAL);
    t += 32'd24;
    send_grant(4, 16'd9, t, 40, 0, 1, 0, EXPECT_NORMAL);
    // k = 5 to 6 and back at 8-symbol guards, midpoints on the 32-tick grid, so a positive
    // calibration moves each boundary to the next grid point and a negative one keeps it
    calibration_of[8] = 64;
    calibration_of[9] = -300;
    for (int c = 8; c < 10; c++) begin
      send_grant(c, 16'(c * 100), slot + 32'd40, 48, 0, 5, 0, EXPECT_NORMAL);
      send_grant(c, 16'(c * 100 + 1), slot + 32'd72, 48, 0, 2, 0, EXPECT_NORMAL);
      send_grant(c, 16'(c * 100 + 2), slot + 32'd124, 48, 0, 5, 0, EXPECT_NORMAL);
    end
    // k = 5 and 6 on another channel
    send_grant(6, 16'd20, slot, 41, 0, 5, 0, EXPECT_NORMAL);
    send_grant(6, 16'd21, slot + 32'd60, 45, 0, 2, 0, EXPECT_NORMAL);
    send_grant(6, 16'd22, slot + 32'd120, 41, 0, 5, 0, EXPECT_NORMAL);
    wait_idle(8_000_000);
    if (rate_requests < 10) begin
      fail($sformatf("only %0d rate requests", rate_requests));
    end
  endtask

  // Anchor changes while the next entry waits behind an open window, one
  // change per channel at a delay that walks through the conversion.
  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (change_due[c] > 0 && cycle >= change_due[c]) begin
        change_due[c] = 0;
        move_anchor(c, anchors[c].n0 + 32'd5);
      end
    end
  end

  bit random_moves = 1'b0;

  always @(posedge clk) begin
    int c;
    if (random_moves && $urandom_range(299) == 0) begin
      c = $urandom_range(CHANNELS - 1);
      if (anchors[c].valid) begin
        move_anchor(c, anchors[c].n0 + 32'($urandom_range(7, 1)));
      end
    end
  end

  task automatic run_anchor();
    localparam int First = 10;
    localparam int Count = 20;
    logic [31:0] slot;
    anchor_all(1);
    slot = slot_ahead(700);
    for (int c = First; c < First + Count; c++) begin
      send_grant(c, 16'(c * 10), slot, 64, 2, 0, 400, EXPECT_NORMAL);
    end
    wait_ticks(200);
    if (opens != Count) begin
      fail($sformatf("%0d windows open before the anchor changes", opens));
    end
    for (int n = 0; n < Count; n++) begin
      send_grant(First + n, 16'((First + n) * 10 + 1), slot + 32'd16, 40, 0, 0, 0, EXPECT_NORMAL);
      wait_cycles(4 + n);
      move_anchor(First + n, anchors[First+n].n0 + 32'd3);
    end
    wait_idle(2_000_000);

    // a change while the next decision is in flight
    slot = slot_ahead(700);
    for (int n = 0; n < Count; n++) begin
      send_grant(First + n, 16'((First + n) * 10 + 2), slot, 64, 2, 0, 400, EXPECT_NORMAL);
      send_grant(First + n, 16'((First + n) * 10 + 3), slot + 32'd16, 40, 0, 0, 0, EXPECT_NORMAL);
      change_after_det[First+n] = 1 + n / 2;
    end
    wait_idle(2_000_000);
  endtask

  // All channels aligned at full rate: 56-symbol grants with 8-symbol guards.
  // Jumps while the next entry of each channel waits with its conversion
  // behind an open window, then jumps at random times in traffic.
  task automatic run_jump();
    localparam int Count = 8;
    logic [31:0] slot;
    logic [31:0] amount;
    anchor_all(1);
    slot = slot_ahead(700);
    for (int c = 0; c < Count; c++) begin
      send_grant(c, 16'(c * 10), slot, 64, 2, 0, 400, EXPECT_NORMAL);
      send_grant(c, 16'(c * 10 + 1), slot + 32'd16, 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_ticks(300);
    if (opens != Count) begin
      fail($sformatf("%0d windows open before the jump", opens));
    end
    request_jump(32'd37);
    wait_idle(2_000_000);

    slot = slot_ahead(700);
    for (int c = 0; c < Count; c++) begin
      send_grant(c, 16'(c * 10 + 2), slot, 64, 2, 0, 400, EXPECT_NORMAL);
      send_grant(c, 16'(c * 10 + 3), slot + 32'd16, 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_ticks(300);
    request_jump(-32'd29);
    wait_idle(2_000_000);

    // Single grants far enough ahead to be deferred, then a jump before their windows are due.
    // They open in the new time scale.
    slot = slot_ahead(1500);
    for (int c = 0; c < Count; c++) begin
      send_grant(c, 16'(c * 10 + 4), slot, 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_ticks(100);
    if (opens != 4 * Count) begin
      fail($sformatf("%0d windows open, expected the far grants deferred", opens));
    end
    request_jump(32'd300);
    wait_idle(2_000_000);

    // jumps at random times through back-to-back grants on every channel
    slot = slot_ahead(700);
    for (int n = 0; n < 6; n++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        send_grant(c, 16'(1000 + n * 100 + c), slot + 32'(2 * n), 40, 0, 0, 0, EXPECT_NORMAL);
      end
    end
    for (int n = 0; n < 12; n++) begin
      wait_cycles(200 + $urandom_range(600));
      amount = (n % 2 == 0) ? 32'($urandom_range(9, 1)) : -32'($urandom_range(9, 1));
      request_jump(amount);
    end
    wait_idle(2_000_000);
    if (jumps != 15) begin
      fail($sformatf("%0d jumps made", jumps));
    end
  endtask

  task automatic run_load();
    localparam int Bursts = 8;
    logic [31:0] slot;
    anchor_all(1);
    slot = slot_ahead(400);
    for (int n = 0; n < Bursts; n++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        send_grant(c, 16'(c * Bursts + n), slot + 32'(2 * n), 56, 0, 0, 0, EXPECT_NORMAL);
      end
    end
    wait_idle(2_000_000);
    $display("grant_job_wait_max %0d cycles", job_wait_max);
    if (job_wait_max > 256) begin
      fail($sformatf("a job waited %0d cycles after its record", job_wait_max));
    end
  endtask

  // Random grants on every channel: rates, classes, windows and lengths,
  // spaced so that each window opens before its first position is due.
  task automatic run_random();
    localparam int PerChannel = 6;
    int choices[5] = '{0, 1, 2, 4, 5};
    logic [31:0] next_slot[CHANNELS];
    int k_previous[CHANNELS];
    int span_previous[CHANNELS];
    horizon_samples = 16'd60000;
    anchor_all(1);
    random_moves = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      next_slot[c] = slot_ahead(400 + 64 * $urandom_range(20));
      span_previous[c] = 0;
      k_previous[c] = 1;
    end
    for (int n = 0; n < PerChannel; n++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        int profile;
        int grant_class;
        int window;
        int length;
        int k;
        longint gap;
        expect_e outcome;
        profile = choices[$urandom_range(4)];
        grant_class = $urandom_range(2);
        window = 1 + $urandom_range(63);
        length = PDET_SYMS + $urandom_range(99);
        outcome = EXPECT_NORMAL;
        if ($urandom_range(19) == 0) begin
          grant_class = 3;
          outcome = EXPECT_INVALID;
        end
        k = int'(profiles[profile].k);
        gap = (longint'(span_previous[c]) << k_previous[c])
            + (longint'((grant_class == 2) ? window + 4 : 8) << k);
        next_slot[c] += 32'((gap + 63) >> MINISLOT_BASE);
        send_grant(c, 16'(c * 64 + n), next_slot[c], length, grant_class, profile, window, outcome);
        if (outcome == EXPECT_NORMAL) begin
          k_previous[c] = k;
          span_previous[c] = length + ((grant_class == 2) ? window : 4) + 36;
        end
      end
    end
    wait_idle(8_000_000);
    random_moves = 1'b0;
    $display("grant_job_wait_max %0d cycles", job_wait_max);
  endtask

  // Profile rewrite while one grant is open and the next one waits: the open
  // grant keeps its snapshot, the waiting one takes the new fields.
  task automatic run_profile();
    logic [31:0] slot;
    anchor_all(1);
    slot = slot_ahead(700);
    for (int c = 20; c < 24; c++) begin
      send_grant(c, 16'(c * 10), slot, 64, 2, 0, 400, EXPECT_NORMAL);
      send_grant(c, 16'(c * 10 + 1), slot + 32'd16, 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_ticks(200);
    if (opens != 4) begin
      fail($sformatf("%0d windows open before the profile write", opens));
    end
    profiles[0].pre_offset = 10'd517;
    profiles[0].energy_thr = 16'd4321;
    profiles[0].peak_thr = 8'd99;
    profiles[0].collision_thr = 8'd77;
    profiles[0].detector = TED_ZCD;
    profiles[0].kp_data = 4'd3;
    profiles[0].detector_gain = DETECTOR_GAIN_W'(777);
    profiles[0].range_gain = RANGE_GAIN_W'(888);
    profiles[0].range_slope = RANGE_SLOPE_W'(999);
    profiles[0].range_offset = RANGE_OFFSET_W'(-555);
    profiles[0].start_slope = RANGE_SLOPE_W'(1111);
    profiles[0].start_offset = RANGE_OFFSET_W'(-666);
    wait_idle(2_000_000);
    if (opens != 8) begin
      fail($sformatf("%0d windows, expected 8", opens));
    end
  endtask

  // Samples of one channel stop with more grants than its queue holds: its
  // windows close at their deadlines, and the grants of another channel
  // queued behind it on the port get through.
  task automatic run_deadline();
    logic [31:0] slot;
    anchor_all(1);
    slot = slot_ahead(300);
    for (int n = 0; n < 3; n++) begin
      send_grant(6, 16'(n), slot + 32'(2 * n), 40, 0, 0, 0, EXPECT_NORMAL);
    end
    send_grant(6, 16'd3, slot + 32'd6, 40, 2, 0, 200, EXPECT_NORMAL);
    for (int n = 4; n < DEPTH + 2; n++) begin
      send_grant(6, 16'(n), slot + 32'(2 * n + 4), 40, 0, 0, 0, EXPECT_NORMAL);
    end
    for (int n = 0; n < 3; n++) begin
      send_grant(9, 16'(100 + n), slot + 32'(20 + 2 * n), 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_cycles(200);
    stopped[6] = 1'b1;
    wait_idle(4_000_000);
    if (deadline_closes != DEPTH + 2) begin
      fail($sformatf("%0d deadline closes, expected %0d", deadline_closes, DEPTH + 2));
    end
    if (stall_cycles == 0) begin
      fail("grant port never blocked on the stopped channel");
    end
  endtask

  // clk reset in mid-traffic, of 7 cycles or of one, then a grant in the first cycle after reset
  task automatic run_reset();
    logic [31:0] slot;
    anchor_all(1);
    slot = slot_ahead(300);
    for (int c = 0; c < 10; c++) begin
      for (int n = 0; n < 4; n++) begin
        if (c != 7) begin
          send_grant(c, 16'(c * 10 + n), slot + 32'(2 * n), 40, 0, 0, 0, EXPECT_NORMAL);
        end
      end
    end
    wait_ticks(64 * 2 + 300);
    if (reset_cycles == 1) begin
      // The one-cycle reset lands on an edge at which a lane holds a job that is not taken.
      int held_wait = 0;
      @(negedge clk);
      while (!(job0.valid && !job0.ready) && !(job1.valid && !job1.ready)) begin
        @(negedge clk);
        held_wait++;
        if (held_wait > 100_000) begin
          fail("no lane held a job for the one-cycle reset");
          break;
        end
      end
      rst_n = 1'b0;
    end else begin
      @(posedge clk);
      rst_n <= 1'b0;
    end
    @(posedge clk);
    if (reset_cycles == 1) begin
      // The grant is driven onto the port here as well, because the source would put it there
      // only a cycle after the reset.
      rst_n <= 1'b1;
      model_reset();
      send_grant(5, 16'd500, slot_ahead(300), 40, 0, 0, 0, EXPECT_UNANCHORED);
      s_tvalid <= 1'b1;
      s_tdata  <= grant_queue[0];
    end else begin
      model_reset();
      wait_cycles(4);
      send_grant(5, 16'd500, slot_ahead(300), 40, 0, 0, 0, EXPECT_UNANCHORED);
      wait_cycles(2);
      rst_n <= 1'b1;
    end
    wait_cycles(4);
    if (first_accept != release_cycle) begin
      fail($sformatf(
           "first grant after reset accepted in cycle %0d, reset ended in %0d",
           first_accept,
           release_cycle
           ));
    end
    wait_idle(200_000);
    anchor_all(1);
    slot = slot_ahead(300);
    for (int c = 0; c < 4; c++) begin
      send_grant(c, 16'(600 + c), slot, 40, 0, 0, 0, EXPECT_NORMAL);
    end
    wait_idle(2_000_000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "grant_skip";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("conv_latency=%d", conv_latency)) conv_latency = CONV_LATENCY;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("rate_latency=%d", rate_latency)) rate_latency = 6;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 7;
    if (conv_latency < 1 || conv_latency > 8) begin
      $display("FAIL %s conversion latency %0d", report_name, conv_latency);
      $finish;
    end
    // The models start from the state a reset leaves, because a random initial state also fills
    // the testbench's own variables.
    model_reset();
    for (int i = 0; i < 16; i++) begin
      conv_valid_line[i] = 1'b0;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      anchors[c] = '{valid: 1'b0, n0: '0, b: '0, k: 1};
      window_deadline_closed[c] = 1'b0;
      det_cycle[c] = 0;
      k_now[c] = 1;
      k_initial[c] = 1;
      stopped[c] = 1'b0;
      write_index[c] = '0;
      close_cycle[c] = -1;
      anchor_cycle[c] = -100;
      change_after_det[c] = 0;
      change_due[c] = 0;
    end
    s_tvalid = 1'b0;
    s_tdata = '0;
    win.det = '0;
    win.det_channel = '0;
    done.channel = '0;
    anchor.change_channel = '0;
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(4);
    case (test_name)
      "grant_fill":     run_fill();
      "grant_skip":     run_skip();
      "grant_wrap":     run_wrap();
      "grant_rate":     run_rate();
      "grant_deadline": run_deadline();
      "grant_anchor":   run_anchor();
      "grant_jump":     run_jump();
      "grant_profile":  run_profile();
      "grant_load":     run_load();
      "grant_random":   run_random();
      "grant_reset":    run_reset();
      default:          fail($sformatf("no test %s", test_name));
    endcase
    finish_test();
  end

endmodule
