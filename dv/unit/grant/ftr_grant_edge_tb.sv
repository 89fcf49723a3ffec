// =============================================================================
// ftr_grant_edge_tb.sv
// Grant unit after long idle and far-off grants
// =============================================================================

`timescale 1ns / 1ps

module ftr_grant_edge_tb;

  import ftr_pkg::*;

  localparam int CHANNELS = 4;
  localparam int WINDOW_SYMS = 4;
  localparam int HORIZON = 8192;
  localparam int SAMPLE_LAG = 50;
  localparam int GRANT_LEAD = 2000;
  localparam int DONE_DELAY = 20;
  localparam int IDLE_STEP = 1 << 24;
  localparam int INSTALL_MARGIN = 4;
  localparam int WATCHDOG = 400_000;
  localparam int FAR_LEAD = 200_000;
  localparam int FAR_LAG = -20_000;
  localparam int EDGE_STEP = 100;
  localparam int PROFILE_K1 = 0;
  localparam int PROFILE_K2 = 1;
  localparam int PROFILE_SET1 = 2;
  localparam int WINDOW_SAMPLES = 2 * WINDOW_SYMS;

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

  // Time runs one tick per cycle, and every channel's sample index follows it with a lag, the
  // channel latency. The anchor puts sample t at tick t whatever the rate, so x = t_start.
  logic [TICK_W-1:0] tick;
  logic [TICK_W-1:0] idle_skip;
  int                sample_lag = SAMPLE_LAG;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick <= 32'h0100_0000;
    end else begin
      tick <= tick + 1'b1 + idle_skip;
    end
  end

  assign ts.now.tick    = tick;
  assign ts.now.frac    = '0;
  assign ts.jump        = 1'b0;
  assign ts.jump_amount = '0;
  assign ts.epoch       = '0;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      level.write_index[c] = tick - IDX_W'(sample_lag);
    end
  end

  assign anchor.anchored       = '1;
  assign anchor.change         = 1'b0;
  assign anchor.change_channel = '0;

  always_ff @(posedge clk) begin
    conv.resp_valid    <= rst_n && conv.req_valid;
    conv.resp_channel  <= conv.req_channel;
    conv.resp_index    <= {conv.req_tick, IDX_FRAC_W'(0)};
    conv.resp_anchored <= 1'b1;
  end

  // A requested switch stays pending until its boundary has passed.
  logic [CHANNELS-1:0][TICK_W-1:0] boundary;
  logic [CHANNELS-1:0][   K_W-1:0] next_k;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate.switch_pending <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        rate.k_now[c] <= 3'd1;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (rate.switch_pending[c] && $signed(tick - boundary[c] - INSTALL_MARGIN) >= 0) begin
          rate.switch_pending[c] <= 1'b0;
          rate.k_now[c]          <= next_k[c];
        end
      end
      if (rate.req_valid) begin
        rate.switch_pending[rate.req_channel] <= 1'b1;
        boundary[rate.req_channel]            <= rate.req_boundary;
        next_k[rate.req_channel]              <= rate.req_k;
      end
    end
  end

  int rate_requests = 0;

  always @(posedge clk) begin
    if (rst_n && rate.req_valid) begin
      rate_requests++;
    end
  end

  assign rate.coef_now     = '0;
  assign rate.switch_dropped = '0;
  assign rate.coef_next    = '0;
  assign rate.switch_index = '0;
  assign rate.boundary_index = '0;
  assign rate.boundary_recent = '0;

  // ===========================================================================
  // Correlator: a record with nothing found once the window's last beat has passed
  // ===========================================================================

  logic                 open_pending;
  logic [CHANNEL_W-1:0] open_channel;
  logic [    IDX_W-1:0] open_last;
  logic [    IDX_W-1:0] beyond;

  assign beyond = level.write_index[open_channel] - open_last;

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

  assign win.det = '0;

  // ===========================================================================
  // Lanes and reports: every job is reported a few cycles after it is taken
  // ===========================================================================

  assign job0.ready = 1'b1;
  assign job1.ready = 1'b1;

  job_t        taken[$];
  int unsigned done_wait = 0;

  // The lane outputs are undefined until the first clock edge in reset, so no job is taken while
  // reset is asserted.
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
      cfg.profile[p].coef_set    = (p == PROFILE_SET1) ? COEF_SET_W'(1) : '0;
      cfg.profile[p].pre_length  = PRE_LEN_W'(PDET_SYMS);
      cfg.profile[p].window_pre  = WINDOW_SYM_W'(WINDOW_SYMS);
      cfg.profile[p].window_post = WINDOW_SYM_W'(WINDOW_SYMS);
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  int errors = 0;

  // One data grant, lead ticks ahead of now
  task automatic offer_on(input logic [15:0] tag, input int channel, input int profile,
                          input int lead);
    grant_t grant;
    grant             = '0;
    grant.tag         = tag;
    grant.length      = 16'd64;
    grant.minislot    = (tick + TICK_W'(lead)) >> 6;
    grant.channel     = CHANNEL_FIELD_W'(channel);
    grant.grant_class = CLASS_DATA;
    grant.profile     = PROFILE_W'(profile);
    @(negedge clk);
    s_tvalid = 1'b1;
    s_tdata  = GRANT_TDATA_W'(grant);
    do @(negedge clk); while (!s_tready);
    s_tvalid = 1'b0;
  endtask

  task automatic offer(input logic [15:0] tag, input int profile, input int lead);
    offer_on(tag, 0, profile, lead);
  endtask

  // A k = 1 grant whose window starts start_lead ticks ahead of ts_tick at its acceptance, one
  // or two cycles after the offer
  task automatic offer_start(input logic [15:0] tag, input int channel, input int start_lead);
    int lead;
    lead = start_lead + WINDOW_SAMPLES + 1;
    while (((tick + TICK_W'(lead)) & TICK_W'(63)) != '0) @(negedge clk);
    offer_on(tag, channel, PROFILE_K1, lead);
  endtask

  // Next job in grant order. flags 0 expects an opened window, any other value a grant reported
  // at once with exactly those flags.
  task automatic expect_job(input string what, input logic [15:0] tag,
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
    if (job.tag != tag) begin
      $error("%s: job for tag 0x%04h, expected 0x%04h", what, job.tag, tag);
      errors++;
    end else if (flags == '0 && job.skip) begin
      $error("%s: reported at once with flags 0x%04h, expected a window", what, job.flags);
      errors++;
    end else if (flags != '0 && (!job.skip || job.flags != flags)) begin
      $error("%s: skip %0d flags 0x%04h, expected flags 0x%04h", what, job.skip, job.flags, flags);
      errors++;
    end else begin
      $display("%s: tag 0x%04h as expected", what, tag);
    end
  endtask

  // Samples and time run ahead by IDLE_STEP per cycle, as a channel left without grants sees them.
  task automatic idle(input longint unsigned samples);
    longint unsigned passed = 0;
    @(negedge clk);
    while (passed < samples) begin
      idle_skip = TICK_W'(IDLE_STEP);
      passed += IDLE_STEP;
      @(negedge clk);
    end
    idle_skip = '0;
  endtask

  // A channel left without windows for 2^27 and for 2^31 samples is granted again.
  task automatic run_idle();
    offer(16'h0E01, PROFILE_K1, GRANT_LEAD);
    expect_job("first grant", 16'h0E01, '0);
    idle(64'd100_000_000);
    offer(16'h0E02, PROFILE_K1, GRANT_LEAD);
    expect_job("grant after 2^27 idle samples", 16'h0E02, '0);
    idle(64'h8000_0000 + 64'd10_000_000);
    offer(16'h0E03, PROFILE_K1, GRANT_LEAD);
    expect_job("grant after 2^31 idle samples", 16'h0E03, '0);
    offer(16'h0E04, PROFILE_K1, GRANT_LEAD);
    expect_job("next grant", 16'h0E04, '0);
  endtask

  // A grant at another rate 200,000 ticks ahead, beyond the horizon, sits between two grants
  // of the channel. It is reported early, and the rate boundaries either side of it lie about
  // 100,000 ticks ahead, after the third grant's burst, so that grant keeps the channel's rate
  // and is searched as usual.
  task automatic run_early_rate();
    offer(16'h0F01, PROFILE_K1, GRANT_LEAD);
    offer(16'h0F02, PROFILE_K2, FAR_LEAD);
    offer(16'h0F03, PROFILE_K1, GRANT_LEAD + 400);
    expect_job("grant before the far one", 16'h0F01, '0);
    expect_job("far grant at another rate", 16'h0F02, FLAGS_W'(1 << FLAG_EARLY));
    expect_job("grant after the far one", 16'h0F03, '0);
    expect_no_switch();
  endtask

  // A grant with another coefficient set whose window started 20,000 ticks ago sits between two
  // grants of the channel. It is reported late and plans no boundary, so the channel keeps its
  // profile through both bursts.
  task automatic run_late_rate();
    offer(16'h1001, PROFILE_K1, GRANT_LEAD);
    offer(16'h1002, PROFILE_SET1, FAR_LAG);
    offer(16'h1003, PROFILE_K1, GRANT_LEAD + 400);
    expect_job("grant before the late one", 16'h1001, '0);
    expect_job("late grant with another set", 16'h1002, FLAGS_W'(1 << FLAG_LATE));
    expect_job("grant after the late one", 16'h1003, '0);
    expect_no_switch();
  endtask

  // Two grants behind a first one, their window starts 100 ticks outside and inside the horizon
  // when they are planned. Both are well inside it when the first window has closed. The outer one
  // is still reported early, and the inner one opens its window.
  task automatic run_horizon_edge();
    int reach;
    reach = HORIZON + 2 * WINDOW_SYMS;
    offer(16'h1101, PROFILE_K1, GRANT_LEAD);
    offer(16'h1102, PROFILE_K1, reach + EDGE_STEP);
    offer(16'h1103, PROFILE_K1, reach - EDGE_STEP);
    expect_job("first grant", 16'h1101, '0);
    expect_job("grant just outside the horizon", 16'h1102, FLAGS_W'(1 << FLAG_EARLY));
    expect_job("grant just inside the horizon", 16'h1103, '0);
    expect_no_switch();
  endtask

  // Grants whose window starts lie 100 to 160 ticks inside the horizon at acceptance, on channels
  // whose samples trail the timestamp by 150 to 300 ticks. At the head of the window queue, long
  // before the opening, the latency and the opening lead put the first position beyond the
  // horizon, but at the opening it lies about 264 + latency samples above the write index, so each
  // grant opens its window. With a horizon of 400 the last grant is still beyond it at the
  // opening and is reported early.
  task automatic run_horizon_latency();
    int lags[4] = '{150, 220, 260, 300};
    int horizons[4] = '{800, 996, 900, 1200};
    int insides[4] = '{100, 130, 120, 160};
    for (int n = 0; n < 4; n++) begin
      sample_lag = lags[n];
      cfg.horizon = 16'(horizons[n]);
      offer_start(16'(16'h1200 + n), 2 * (n % 2), horizons[n] - insides[n]);
      expect_job($sformatf("grant %0d ticks inside a horizon of %0d at latency %0d", insides[n],
                           horizons[n], lags[n]), 16'(16'h1200 + n), '0);
    end
    cfg.horizon = 16'd400;
    offer_start(16'h1204, 0, 300);
    expect_job("grant beyond the horizon at the opening", 16'h1204, FLAGS_W'(1 << FLAG_EARLY));
    cfg.horizon = 16'(HORIZON);
    offer_start(16'h1205, 2, 1000);
    expect_job("grant after the early one", 16'h1205, '0);
    expect_no_switch();
  endtask

  // Every grant of these cases runs at the profile in effect, so no switch is requested.
  task automatic expect_no_switch();
    if (rate_requests != 0) begin
      $error("%0d rate switches requested, expected none", rate_requests);
      errors++;
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "grant_idle";
    s_tvalid  = 1'b0;
    s_tdata   = '0;
    idle_skip = '0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      "grant_idle":       run_idle();
      "grant_early_rate": run_early_rate();
      "grant_late_rate":  run_late_rate();
      "grant_horizon_edge": run_horizon_edge();
      "grant_horizon_latency": run_horizon_latency();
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
