// =============================================================================
// ftr_grant_rate_tb.sv
// Grant unit rate boundaries after idle gaps and jumps
// =============================================================================

`timescale 1ns / 1ps

module ftr_grant_rate_tb;

  import ftr_pkg::*;

  localparam int CHANNELS = 4;
  localparam int WINDOW_SYMS = 4;
  localparam int WIDE_SYMS = 64;
  localparam int LENGTH = 64;
  localparam int HORIZON = 8192;
  localparam int SAMPLE_LAG = 50;
  localparam int GRANT_LEAD = 2000;
  localparam int DONE_DELAY = 20;
  localparam int IDLE_STEP = 1 << 24;
  localparam int INSTALL_MARGIN = 4;
  localparam int WATCHDOG = 400_000;
  localparam int PROFILE_SET0 = 0;
  localparam int PROFILE_SET1 = 1;
  localparam int PROFILE_WIDE1 = 2;
  localparam int PROFILE_K2 = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = !clk;

  logic                     s_tvalid;
  logic                     s_tready;
  logic [GRANT_TDATA_W-1:0] s_tdata;

  ftr_cfg_if #(.CHANNELS(CHANNELS)) cfg ();
  ftr_ts_if ts ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_win_if win ();
  ftr_job_if job0 ();
  ftr_job_if job1 ();
  ftr_done_if done ();

  ftr_grant #(
      .CHANNELS(CHANNELS)
  ) dut (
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
  // Timebase and ring models
  // ===========================================================================

  // Time runs one tick per cycle. Sample n of every channel lies at tick n plus the whole ticks of
  // every jump, which is exact at k = 1, so x is t_start less those ticks.
  logic [TICK_W-1:0] tick;
  logic [TICK_W-1:0] idle_skip;
  logic [TICK_W-1:0] jump_ticks;
  logic              jump_now;
  ts_t               jump_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick       <= 32'h0100_0000;
      jump_ticks <= '0;
    end else if (jump_now) begin
      tick       <= tick + 1'b1 + jump_value.tick;
      jump_ticks <= jump_ticks + jump_value.tick;
    end else begin
      tick <= tick + 1'b1 + idle_skip;
    end
  end

  logic jump_seen;

  always_ff @(posedge clk) begin
    jump_seen <= rst_n && jump_now;
  end

  assign ts.now.tick    = tick;
  assign ts.now.frac    = '0;
  assign ts.jump        = jump_seen;
  assign ts.jump_amount = jump_value;
  assign ts.epoch       = '0;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      level.write_index[c] = tick - jump_ticks - IDX_W'(SAMPLE_LAG);
    end
  end

  assign anchor.anchored       = '1;
  assign anchor.change         = 1'b0;
  assign anchor.change_channel = '0;

  always_ff @(posedge clk) begin
    conv.resp_valid    <= rst_n && conv.req_valid;
    conv.resp_channel  <= conv.req_channel;
    conv.resp_index    <= {conv.req_tick - jump_ticks, IDX_FRAC_W'(0)};
    conv.resp_anchored <= 1'b1;
  end

  // A requested switch stays pending until its boundary has passed, and its index then bounds the
  // windows after it.
  logic   [CHANNELS-1:0][TICK_W-1:0] boundary;
  logic   [CHANNELS-1:0][   K_W-1:0] next_k;

  logic   [CHANNELS-1:0]             drop_switch;

  longint                            request_tick    [$];
  longint                            request_slack   [$];
  int                                rate_requests = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate.switch_pending  <= '0;
      rate.switch_dropped  <= '0;
      rate.boundary_recent <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        rate.k_now[c] <= 3'd1;
      end
    end else begin
      // a switch dropped after a jump, as the test commands it
      rate.switch_dropped <= drop_switch & rate.switch_pending;
      rate.switch_pending <= rate.switch_pending & ~drop_switch;
      for (int c = 0; c < CHANNELS; c++) begin
        if (rate.switch_pending[c] && $signed(tick - boundary[c] - INSTALL_MARGIN) >= 0) begin
          rate.switch_pending[c]  <= 1'b0;
          rate.k_now[c]           <= next_k[c];
          rate.boundary_index[c]  <= boundary[c] - jump_ticks;
          rate.boundary_recent[c] <= 1'b1;
        end
      end
      if (rate.req_valid) begin
        rate.switch_pending[rate.req_channel] <= 1'b1;
        boundary[rate.req_channel]            <= rate.req_boundary;
        next_k[rate.req_channel]              <= rate.req_k;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rate.req_valid) begin
      rate_requests++;
      request_tick.push_back(longint'(rate.req_boundary));
      request_slack.push_back(longint'(rate.req_slack));
      if ($signed(rate.req_boundary - tick) < 0) begin
        $error("boundary %0d requested behind the timestamp %0d", rate.req_boundary, tick);
        errors++;
      end
    end
  end

  assign rate.coef_now     = '0;
  assign rate.coef_next    = '0;
  assign rate.switch_index = '0;

  // ===========================================================================
  // Correlator: a record with nothing found once the window's last beat has passed
  // ===========================================================================

  logic                 open_pending;
  logic [CHANNEL_W-1:0] open_channel;
  logic [    IDX_W-1:0] open_last;
  logic [    IDX_W-1:0] beyond;
  longint               open_starts  [$];
  longint               open_stops   [$];

  assign beyond = level.write_index[0] - open_last;

  always_ff @(posedge clk) begin
    win.det_valid <= 1'b0;
    if (!rst_n) begin
      open_pending <= 1'b0;
    end else if (win.open_valid) begin
      open_pending <= 1'b1;
      open_channel <= win.open_channel;
      open_last    <= win.open_stop + IDX_W'(2 * PDET_SYMS);
    end else if (open_pending && !beyond[IDX_W-1]) begin
      open_pending    <= 1'b0;
      win.det_valid   <= 1'b1;
      win.det_channel <= open_channel;
    end
  end

  always @(posedge clk) begin
    if (rst_n && win.open_valid) begin
      open_starts.push_back(longint'(win.open_start));
      open_stops.push_back(longint'(win.open_stop));
    end
  end

  assign win.det = '0;

  // ===========================================================================
  // Lanes and reports: every job is reported a few cycles after it is taken
  // ===========================================================================

  assign job0.ready = 1'b1;
  assign job1.ready = 1'b1;

  job_t        taken[$];
  int unsigned done_wait = 0;

  // The lanes start from random state, so a job offered before reset has been seen is ignored.
  always @(posedge clk) begin
    done.valid <= 1'b0;
    if (!rst_n) begin
      done_wait <= 0;
    end else if (job0.valid && job0.ready) begin
      taken.push_back(job0.desc);
      done_wait    <= DONE_DELAY;
      done.channel <= job0.desc.channel;
    end else if (done_wait == 1) begin
      done.valid <= 1'b1;
      done_wait  <= 0;
    end else if (done_wait != 0) begin
      done_wait <= done_wait - 1;
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  initial begin
    cfg.horizon         = 16'(HORIZON);
    cfg.deadline_margin = 16'd256;
    cfg.preamble        = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      cfg.chan[c] = '0;
    end
    for (int p = 0; p < PROFILES; p++) begin
      cfg.profile[p]             = '0;
      cfg.profile[p].k           = (p == PROFILE_K2) ? 3'd2 : 3'd1;
      cfg.profile[p].coef_set    = (p == PROFILE_SET1 || p == PROFILE_WIDE1) ? COEF_SET_W'(1) : '0;
      cfg.profile[p].pre_length  = PRE_LEN_W'(PDET_SYMS);
      cfg.profile[p].window_pre  = WINDOW_SYM_W'((p == PROFILE_WIDE1) ? WIDE_SYMS : WINDOW_SYMS);
      cfg.profile[p].window_post = WINDOW_SYM_W'((p == PROFILE_WIDE1) ? WIDE_SYMS : WINDOW_SYMS);
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  int     errors = 0;
  longint accepted_tick;

  function automatic int window_samples(input int profile);
    return 2 * ((profile == PROFILE_WIDE1) ? WIDE_SYMS : WINDOW_SYMS);
  endfunction

  // One data grant on channel 0 that starts at t_start, a multiple of 64 ticks. The acceptance
  // tick is kept for the expected boundary.
  task automatic offer_at(input logic [15:0] tag, input int profile, input logic [31:0] t_start);
    grant_t grant;
    grant             = '0;
    grant.tag         = tag;
    grant.length      = 16'(LENGTH);
    grant.minislot    = t_start >> 6;
    grant.channel     = '0;
    grant.grant_class = CLASS_DATA;
    grant.profile     = PROFILE_W'(profile);
    @(negedge clk);
    s_tvalid = 1'b1;
    s_tdata  = GRANT_TDATA_W'(grant);
    @(posedge clk);
    while (!s_tready) @(posedge clk);
    accepted_tick = longint'(tick);
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  // start of the first minislot at least lead ticks ahead
  function automatic logic [31:0] slot_after(input int lead);
    return ((tick + TICK_W'(lead) + 32'd63) >> 6) << 6;
  endfunction

  task automatic wait_tick(input logic [31:0] target);
    while ($signed(tick - target) < 0) @(negedge clk);
  endtask

  task automatic expect_job(input string what, input logic [15:0] tag, input bit skip,
                            input logic [FLAGS_W-1:0] flags);
    job_t job;
    int   cycles = 0;
    while (taken.size() == 0) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("%s: no job for tag 0x%04h within %0d cycles", what, tag, WATCHDOG);
        errors++;
        return;
      end
    end
    job = taken.pop_front();
    if (job.tag != tag || job.skip != skip || job.flags != flags) begin
      $error("%s: tag 0x%04h skip %0d flags 0x%04h, expected tag 0x%04h skip %0d flags 0x%04h",
             what, job.tag, job.skip, job.flags, tag, skip, flags);
      errors++;
    end else begin
      $display("%s: tag 0x%04h skip %0d flags 0x%04h as expected", what, tag, skip, flags);
    end
  endtask

  task automatic expect_request(input string what, input longint tick_expected,
                                input longint slack_expected);
    int cycles = 0;
    while (request_tick.size() == 0) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("%s: no rate request", what);
        errors++;
        return;
      end
    end
    if (request_tick[0] != (tick_expected & 64'hFFFF_FFFF)
        || request_slack[0] != (slack_expected & 64'hFFFF_FFFF)) begin
      $error("%s: boundary %0d slack %0d, expected %0d slack %0d", what, request_tick[0],
             request_slack[0], tick_expected & 64'hFFFF_FFFF, slack_expected & 64'hFFFF_FFFF);
      errors++;
    end else begin
      $display("%s: boundary %0d slack %0d as expected", what, request_tick[0], request_slack[0]);
    end
    void'(request_tick.pop_front());
    void'(request_slack.pop_front());
  endtask

  task automatic expect_window(input string what, input longint start, input longint stop);
    int cycles = 0;
    while (open_starts.size() == 0) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("%s: no window", what);
        errors++;
        return;
      end
    end
    if (open_starts[0] != (start & 64'hFFFF_FFFF) || open_stops[0] != (stop & 64'hFFFF_FFFF)) begin
      $error("%s: window [%0d, %0d), expected [%0d, %0d)", what, open_starts[0], open_stops[0],
             start & 64'hFFFF_FFFF, stop & 64'hFFFF_FFFF);
      errors++;
    end else begin
      $display("%s: window [%0d, %0d) as expected", what, open_starts[0], open_stops[0]);
    end
    void'(open_starts.pop_front());
    void'(open_stops.pop_front());
  endtask

  task automatic expect_no_request(input string what);
    if (request_tick.size() != 0) begin
      $error("%s: %0d unexpected rate requests", what, request_tick.size());
      errors++;
    end
  endtask

  // Samples and time run ahead by IDLE_STEP per cycle, as a channel left without grants sees them.
  task automatic idle(input longint unsigned ticks);
    longint unsigned passed = 0;
    @(negedge clk);
    while (passed < ticks) begin
      idle_skip = TICK_W'(IDLE_STEP);
      passed += IDLE_STEP;
      @(negedge clk);
    end
    idle_skip = '0;
    repeat (40) @(negedge clk);
  endtask

  task automatic jump(input ts_t amount);
    @(negedge clk);
    jump_value = amount;
    jump_now   = 1'b1;
    @(negedge clk);
    jump_now = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // latest possible end of a grant, in ticks at k = 1
  function automatic longint latest_end(input logic [31:0] t_start, input int profile);
    return longint'(t_start) + window_samples(profile) + 2 * LENGTH;
  endfunction

  // First grant on set 0, then set 1 after an idle gap of 100,000 ticks. The midpoint lies far
  // behind, so the boundary is NOTICE after the acceptance. It lands inside the wide window of
  // the second grant, which is cut there and has out of window set.
  task automatic run_notice();
    logic [31:0] t_first;
    logic [31:0] t_second;
    t_first = slot_after(GRANT_LEAD);
    offer_at(16'h2001, PROFILE_SET0, t_first);
    expect_job("first grant", 16'h2001, 1'b0, '0);
    expect_window("first window", longint'(t_first) - 8 + MF_DELAY, longint'(t_first) + 8 + MF_DELAY);
    idle(100_000);
    t_second = slot_after(GRANT_LEAD);
    wait_tick(t_second - 32'd100);
    offer_at(16'h2002, PROFILE_WIDE1, t_second);
    expect_request("boundary after idle gap", accepted_tick + NOTICE_TICKS,
                   accepted_tick + NOTICE_TICKS - latest_end(t_first, PROFILE_SET0));
    expect_job("grant cut at its boundary", 16'h2002, 1'b0, FLAGS_W'(1 << FLAG_OUT_OF_WINDOW));
    expect_window("cut window", accepted_tick + NOTICE_TICKS + MF_DELAY,
                  longint'(t_second) + 2 * WIDE_SYMS + MF_DELAY);
    offer_at(16'h2003, PROFILE_WIDE1, slot_after(GRANT_LEAD));
    expect_job("next grant at the new set", 16'h2003, 1'b0, '0);
    expect_no_request("next grant at the new set");
  endtask

  // The second grant is accepted 20 ticks before its start. Its boundary, NOTICE after the
  // acceptance, lies beyond its window, so it is reported late but still switches the channel.
  task automatic run_no_room();
    logic [31:0] t_first;
    logic [31:0] t_second;
    t_first = slot_after(GRANT_LEAD);
    offer_at(16'h2101, PROFILE_SET0, t_first);
    expect_job("first grant", 16'h2101, 1'b0, '0);
    t_second = slot_after(GRANT_LEAD);
    wait_tick(t_second - 32'd20);
    offer_at(16'h2102, PROFILE_SET1, t_second);
    expect_request("boundary beyond the window", accepted_tick + NOTICE_TICKS,
                   accepted_tick + NOTICE_TICKS - latest_end(t_first, PROFILE_SET0));
    expect_job("grant with no position left", 16'h2102, 1'b1, FLAGS_W'(1 << FLAG_LATE));
    offer_at(16'h2103, PROFILE_SET1, slot_after(GRANT_LEAD));
    expect_job("next grant at the new set", 16'h2103, 1'b0, '0);
    expect_no_request("next grant at the new set");
  endtask

  // The second grant starts one minislot after the first, before the first's latest end. Its
  // boundary is that end, and its wide window is cut there.
  task automatic run_floor();
    logic [31:0] t_first;
    longint      end_first;
    t_first = slot_after(GRANT_LEAD);
    end_first = latest_end(t_first, PROFILE_SET0);
    offer_at(16'h2201, PROFILE_SET0, t_first);
    offer_at(16'h2202, PROFILE_WIDE1, t_first + 32'd64);
    expect_request("boundary at the first grant's end", end_first, 0);
    expect_job("first grant", 16'h2201, 1'b0, '0);
    expect_job("grant cut at the first grant's end", 16'h2202, 1'b0,
               FLAGS_W'(1 << FLAG_OUT_OF_WINDOW));
    expect_window("first window", longint'(t_first) - 8 + MF_DELAY, longint'(t_first) + 8 + MF_DELAY);
    expect_window("cut window", end_first + MF_DELAY,
                  longint'(t_first) + 64 + 2 * WIDE_SYMS + MF_DELAY);
  endtask

  // A jump of +300.5 ticks after the first grant is planned, but before its opening tick, leaves
  // its kept end on its tick value, because the grant's window is then read in the new scale. With
  // opened set the jump comes after the opening tick and moves the kept end by 301 ticks, so the
  // midpoint to the second grant moves by half of that.
  task automatic run_jump_end(input bit opened);
    logic [31:0] t_first;
    logic [31:0] t_second;
    longint      end_first;
    longint      start_second;
    longint      middle;
    t_first = slot_after(GRANT_LEAD);
    end_first = latest_end(t_first, PROFILE_SET0);
    offer_at(16'h2301, PROFILE_SET0, t_first);
    repeat (100) @(negedge clk);
    if (opened) begin
      wait_tick(t_first - 32'd8 - 32'd256 + 32'd4);
    end
    jump('{tick: 32'd300, frac: 16'h8000});
    if (opened) begin
      end_first += 301;
    end
    t_second = t_first + 32'd1024;
    start_second = longint'(t_second) - 8;
    middle = end_first + (start_second - end_first + 1) / 2;
    offer_at(16'h2302, PROFILE_SET1, t_second);
    expect_request("midpoint after a jump", middle, middle - end_first);
    expect_job("first grant", 16'h2301, 1'b0, '0);
    expect_job("second grant", 16'h2302, 1'b0, '0);
  endtask

  // The kept end expires once it lies 2^30 ticks behind. After idle gaps of 1.25 x 2^30 and of
  // 2.25 x 2^30 ticks the next grant with another set has its boundary at its own window start,
  // as a grant without an earlier one, and opens its window.
  task automatic run_expiry();
    logic [31:0] t_start;
    offer_at(16'h2401, PROFILE_SET0, slot_after(GRANT_LEAD));
    expect_job("first grant", 16'h2401, 1'b0, '0);
    idle(64'd1_342_177_280);
    t_start = slot_after(GRANT_LEAD);
    offer_at(16'h2402, PROFILE_SET1, t_start);
    expect_request("boundary after 1.25 x 2^30 ticks", longint'(t_start) - 8, SLACK_NONE);
    expect_job("grant after 1.25 x 2^30 ticks", 16'h2402, 1'b0, '0);
    idle(64'd2_415_919_104);
    t_start = slot_after(GRANT_LEAD);
    offer_at(16'h2403, PROFILE_SET0, t_start);
    expect_request("boundary after 2.25 x 2^30 ticks", longint'(t_start) - 8, SLACK_NONE);
    expect_job("grant after 2.25 x 2^30 ticks", 16'h2403, 1'b0, '0);
  endtask

  // Time runs ahead to the target tick, in idle steps and one last step of the remainder.
  task automatic idle_to(input longint target);
    longint left;
    @(negedge clk);
    left = longint'($signed(TICK_W'(target) - tick));
    while (left > IDLE_STEP) begin
      idle_skip = TICK_W'(IDLE_STEP);
      @(negedge clk);
      left = longint'($signed(TICK_W'(target) - tick));
    end
    if (left > 1) begin
      idle_skip = TICK_W'(left - 1);
      @(negedge clk);
    end
    idle_skip = '0;
    repeat (40) @(negedge clk);
  endtask

  // With a calibration of +0.25 tick and no earlier grant, a first grant at k = 2 has its
  // boundary on the last grid point at or before its window start, not on the next one, so the
  // window is not cut.
  task automatic run_cap();
    logic [31:0] t_start;
    t_start = slot_after(GRANT_LEAD);
    offer_at(16'h2501, PROFILE_K2, t_start);
    expect_request("boundary capped at the window start", longint'(t_start) - 16, SLACK_NONE);
    expect_job("grant at its window start", 16'h2501, 1'b0, '0);
  endtask

  // The kept end counts for a grant accepted 2^30 - 2,500 ticks after it, whose boundary is then
  // NOTICE after the acceptance, and not for one accepted 2^30 + 100 ticks after the next end.
  task automatic run_expiry_accept();
    logic [31:0] t_first;
    logic [31:0] t_second;
    logic [31:0] t_third;
    longint      end_first;
    longint      end_second;
    t_first = slot_after(GRANT_LEAD);
    end_first = latest_end(t_first, PROFILE_SET0);
    offer_at(16'h2601, PROFILE_SET0, t_first);
    expect_job("first grant", 16'h2601, 1'b0, '0);
    idle_to(end_first + (64'd1 << 30) - 2500);
    t_second = slot_after(GRANT_LEAD);
    end_second = latest_end(t_second, PROFILE_SET1);
    offer_at(16'h2602, PROFILE_SET1, t_second);
    expect_request("kept end 2^30 - 2,500 ticks back", accepted_tick + NOTICE_TICKS,
                   accepted_tick + NOTICE_TICKS - end_first);
    expect_job("grant with the kept end", 16'h2602, 1'b0, '0);
    idle_to(end_second + (64'd1 << 30) + 100);
    t_third = slot_after(GRANT_LEAD);
    offer_at(16'h2603, PROFILE_SET0, t_third);
    expect_request("kept end 2^30 + 100 ticks back", longint'(t_third) - 8, SLACK_NONE);
    expect_job("grant after the expiry", 16'h2603, 1'b0, '0);
  endtask

  // The timebase drops the second grant's switch, as after a backward jump past the horizon. The
  // grant is reported early, and the third grant, on the same set, is compared with the set
  // still in effect and gets a boundary of its own.
  task automatic run_drop();
    logic [31:0] t_first;
    logic [31:0] t_second;
    logic [31:0] t_third;
    longint      end_first;
    longint      middle;
    t_first = slot_after(GRANT_LEAD);
    offer_at(16'h2701, PROFILE_SET0, t_first);
    expect_job("first grant", 16'h2701, 1'b0, '0);
    t_second = slot_after(GRANT_LEAD);
    end_first = latest_end(t_first, PROFILE_SET0);
    middle = end_first + (longint'(t_second) - 8 - end_first + 1) / 2;
    offer_at(16'h2702, PROFILE_SET1, t_second);
    expect_request("switch to be dropped", middle, middle - end_first);
    repeat (20) @(negedge clk);
    drop_switch[0] = 1'b1;
    @(negedge clk);
    drop_switch[0] = 1'b0;
    expect_job("grant of the dropped switch", 16'h2702, 1'b1, FLAGS_W'(1 << FLAG_EARLY));
    t_third = slot_after(GRANT_LEAD);
    offer_at(16'h2703, PROFILE_SET1, t_third);
    expect_request("boundary against the set in effect", longint'(t_third) - 8, SLACK_NONE);
    expect_job("grant after the drop", 16'h2703, 1'b0, '0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "grant_rate_notice";
    s_tvalid   = 1'b0;
    s_tdata    = '0;
    idle_skip  = '0;
    jump_now   = 1'b0;
    jump_value = '0;
    drop_switch = '0;
    if (test == "grant_rate_cap") begin
      cfg.chan[0].calibration = 16'sd64;
    end
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      "grant_rate_notice":  run_notice();
      "grant_rate_no_room": run_no_room();
      "grant_rate_floor":   run_floor();
      "grant_rate_jump":    run_jump_end(1'b0);
      "grant_rate_jump_open": run_jump_end(1'b1);
      "grant_rate_expiry":  run_expiry();
      "grant_rate_cap":     run_cap();
      "grant_rate_expiry_accept": run_expiry_accept();
      "grant_rate_drop":    run_drop();
      default: begin
        $error("no test %s", test);
        errors++;
      end
    endcase

    if (errors == 0) begin
      $display("PASS %s", test);
    end else begin
      $display("FAIL %s %0d errors", test, errors);
    end
    $finish;
  end

endmodule
