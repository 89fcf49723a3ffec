// =============================================================================
// tb_ftr_front.sv
// Timebase, ingest and filter across rate switches
// =============================================================================

module tb_ftr_front;
  import ftr_pkg::*;

  localparam int CHANNELS = 32;
  localparam int USED = 4;
  localparam int SYNC_SHIFT = 8;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam real CYCLE_TICKS = 2.0 / 75.0;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_tvalid = 1'b0;
  logic                   s_tready;
  logic  [2*SAMPLE_W-1:0] s_tdata = '0;
  logic  [   CHANNEL_W:0] s_tuser = '0;
  logic  [  CHANNELS-1:0] sym_strobe;
  logic  [  CHANNELS-1:0] minislot_strobe;
  string                  test_name = "front_rate";
  int                     errors = 0;
  int                     checked = 0;
  int                     converted = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (1)
  ) cfg ();
  ftr_nco_if nco ();
  ftr_ts_if ts ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_beat_if raw ();
  ftr_beat_if filtered ();
  ftr_ring_if ring[LANES] ();

  ftr_tbase #(
      .CHANNELS(CHANNELS)
  ) u_tbase (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .nco            (nco),
      .ts             (ts),
      .anchor         (anchor),
      .conv           (conv),
      .rate           (rate),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe)
  );

  ftr_ingest #(
      .CHANNELS(CHANNELS)
  ) u_ingest (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata (s_tdata),
      .s_tuser (s_tuser),
      .raw     (raw),
      .filtered(filtered),
      .anchor  (anchor),
      .level   (level),
      .ring0   (ring[0]),
      .ring1   (ring[1])
  );

  ftr_mf #(
      .CHANNELS(CHANNELS)
  ) u_mf (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rate    (rate),
      .raw     (raw),
      .filtered(filtered)
  );

  // ===========================================================================
  // Channelizer model
  // ===========================================================================

  // Sample n of a channel lies at instant t(n) in ticks and reaches the port once the timestamp
  // has passed t(n) plus the channel latency. After a switch at boundary b, samples lie at b plus
  // multiples of the new sample period, and the first of them carries sync.
  int                  k_now_model    [USED];
  int                  coef_model     [USED];
  longint              next_instant   [USED];
  longint              next_index     [USED];
  longint              switch_at      [USED];
  int                  switch_k       [USED];
  int                  switch_coef    [USED];
  longint              switch_index   [USED];
  int                  latency_ticks  [USED];
  int                  samples_i      [USED] [$];
  int                  samples_q      [USED] [$];
  int                  sample_set     [USED] [$];
  longint              instant_of     [USED] [longint];

  // timestamp in whole ticks, unwrapped
  longint              wraps = 0;
  logic   [TICK_W-1:0] last_tick = '0;
  bit                  running = 1'b0;

  always @(posedge clk) begin
    if (ts.now[FRAC_W+:TICK_W] < last_tick && !ts.jump) begin
      wraps += longint'(1) << TICK_W;
    end
    last_tick <= ts.now[FRAC_W+:TICK_W];
  end

  function automatic longint now_ticks();
    return wraps + longint'(ts.now[FRAC_W+:TICK_W]);
  endfunction

  // the next due sample of any channel, one per cycle
  always @(negedge clk) begin
    s_tvalid = 1'b0;
    if (rst_n && running) begin
      for (int c = 0; c < USED; c++) begin
        if (!s_tvalid && next_instant[c] + latency_ticks[c] <= now_ticks()) begin
          bit sync;
          int i;
          int q;
          sync = ((next_instant[c] % (64'd1 << SYNC_SHIFT)) == 0) ||
              (switch_at[c] >= 0 && next_instant[c] == switch_at[c]);
          if (switch_at[c] >= 0 && next_instant[c] == switch_at[c]) begin
            k_now_model[c]  = switch_k[c];
            coef_model[c]   = switch_coef[c];
            switch_index[c] = next_index[c];
            switch_at[c]    = -1;
          end
          i = int'($urandom_range(0, 40000)) - 20000;
          q = int'($urandom_range(0, 40000)) - 20000;
          samples_i[c].push_back(i);
          samples_q[c].push_back(q);
          sample_set[c].push_back(coef_model[c]);
          instant_of[c][next_index[c]] = next_instant[c];
          s_tvalid = 1'b1;
          s_tdata = {16'(q), 16'(i)};
          s_tuser = {sync, CHANNEL_W'(c)};
          next_index[c]++;
          next_instant[c] += longint'(1) << (k_now_model[c] - 1);
        end
      end
    end
  end

  // ===========================================================================
  // Filter check
  // ===========================================================================

  function automatic int fir(int c, longint n, bit part_q);
    longint sum;
    int     set;
    set = sample_set[c][n];
    sum = 0;
    for (int j = 0; j < MF_TAPS; j++) begin
      int m;
      int x;
      m = (j > 8) ? j - 8 : 8 - j;
      x = (n - j < 0) ? 0 : (part_q ? samples_q[c][n-j] : samples_i[c][n-j]);
      sum += longint'($signed(cfg.coef[set][m])) * longint'(x);
    end
    sum = (sum + 8192) >>> 14;
    if (sum > 32767) begin
      sum = 32767;
    end else if (sum < -32768) begin
      sum = -32768;
    end
    return int'(sum);
  endfunction

  always @(posedge clk) begin
    if (rst_n && filtered.valid) begin
      int     c;
      longint n;
      c = int'(filtered.beat.channel);
      n = longint'(filtered.beat.index);
      checked++;
      if (filtered.beat.iq.i !== 16'(fir(
              c, n, 1'b0
          )) || filtered.beat.iq.q !== 16'(fir(
              c, n, 1'b1
          ))) begin
        $error("ch %0d sample %0d (set %0d): filtered %h %h expected %h %h", c, n, sample_set[c][n],
               filtered.beat.iq.i, filtered.beat.iq.q, 16'(fir(c, n, 1'b0)), 16'(fir(c, n, 1'b1)));
        errors++;
      end
    end
    if (rst_n && anchor.slip) begin
      $error("sync slip on channel %0d", anchor.slip_channel);
      errors++;
    end
  end

  // ===========================================================================
  // Conversion check against the sample instants
  // ===========================================================================

  // The true index of tick t is found from the last sample at or before t.
  longint conv_expected[$];
  int     conv_channel [$];

  task automatic convert(int c, longint tick);
    longint n;
    longint period;
    longint last_instant;
    n = next_index[c] - 1;
    while (n > 0 && instant_of[c][n] > tick) begin
      n--;
    end
    last_instant = instant_of[c][n];
    period = (n + 1 < next_index[c]) ? instant_of[c][n+1] - last_instant :
        (longint'(1) << (k_now_model[c] - 1));
    conv_expected.push_back(
        (n * 8192 + ((tick - last_instant) * 8192) / period) & ((64'd1 << 45) - 1));
    conv_channel.push_back(c);
    @(negedge clk);
    conv.req_valid   = 1'b1;
    conv.req_channel = CHANNEL_W'(c);
    conv.req_tick    = TICK_W'(tick);
    @(negedge clk);
    conv.req_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && conv.resp_valid) begin
      longint expected;
      int     c;
      expected = conv_expected.pop_front();
      c = conv_channel.pop_front();
      converted++;
      if (!conv.resp_anchored || conv.resp_index != IDX_FIX_W'(expected)) begin
        $error("ch %0d: conversion %h anchored %b, expected %h", c, conv.resp_index,
               conv.resp_anchored, IDX_FIX_W'(expected));
        errors++;
      end
    end
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  task automatic request_rate(int c, int k, int coef, longint boundary);
    @(negedge clk);
    rate.req_valid    = 1'b1;
    rate.req_channel  = CHANNEL_W'(c);
    rate.req_k        = K_W'(k);
    rate.req_coef_set = COEF_SET_W'(coef);
    rate.req_boundary = TICK_W'(boundary);
    @(negedge clk);
    rate.req_valid = 1'b0;
  endtask

  // conversions of past sample instants only, so every answer is known
  task automatic convert_past(int count);
    repeat (count) begin
      int c;
      c = int'($urandom_range(0, USED - 1));
      convert(c, now_ticks() - 40 - longint'($urandom_range(0, 150)));
    end
  endtask

  // k_from and k_to per channel for each switch round
  int plan_k[3][USED] = '{'{1, 2, 5, 6}, '{2, 1, 6, 5}, '{3, 3, 4, 1}};

  initial begin
    longint start;
    void'($value$plusargs("test=%s", test_name));
    for (int set = 0; set < COEF_SETS; set++) begin
      for (int m = 0; m < MF_UNIQUE; m++) begin
        cfg.coef[set][m] = COEF_W'(int'($urandom_range(0, 8191)) - 4096);
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      cfg.chan[c]    = '0;
      cfg.latency[c] = '0;
    end
    cfg.sync_shift = SYNC_SHIFT_W'(SYNC_SHIFT);
    nco.correction = '0;
    nco.step = 1'b0;
    nco.step_amount = '0;
    conv.req_valid = 1'b0;
    conv.req_channel = '0;
    conv.req_tick = '0;
    rate.req_valid = 1'b0;
    rate.req_channel = '0;
    rate.req_k = '0;
    rate.req_coef_set = '0;
    rate.req_boundary = '0;
    rate.req_slack = SLACK_NONE;
    rate.req_open = '0;
    ring[0].req_valid = 1'b0;
    ring[0].req_channel = '0;
    ring[0].req_index = '0;
    ring[1].req_valid = 1'b0;
    ring[1].req_channel = '0;
    ring[1].req_index = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // time set just below the wrap, channels at their first rates
    start = 64'hFFFF_FE00;
    @(negedge clk);
    nco.step = 1'b1;
    nco.step_amount = {32'(start), 16'h0000};
    @(negedge clk);
    nco.step = 1'b0;
    repeat (5) @(posedge clk);
    for (int c = 0; c < USED; c++) begin
      latency_ticks[c] = 3 + 2 * c;
      cfg.latency[c] = 24'(latency_ticks[c] * 256);
      k_now_model[c] = plan_k[0][c];
      coef_model[c] = c % COEF_SETS;
      switch_at[c] = -1;
      next_instant[c] = ((now_ticks() >> 6) + 1) << 6;
      next_index[c] = 0;
      request_rate(c, k_now_model[c], coef_model[c], 0);
    end
    running = 1'b1;

    // anchored by the first sync beats, then switched twice
    repeat (75 * 600) @(posedge clk);
    convert_past(50);
    for (int round = 1; round < 3; round++) begin
      for (int c = 0; c < USED; c++) begin
        int k_max;
        k_max = (plan_k[round][c] > k_now_model[c]) ? plan_k[round][c] : k_now_model[c];
        switch_k[c] = plan_k[round][c];
        switch_coef[c] = (coef_model[c] + 1) % COEF_SETS;
        switch_at[c] = (((now_ticks() + 100 + 10 * c) >> (k_max - 1)) + 1) << (k_max - 1);
        request_rate(c, switch_k[c], switch_coef[c], switch_at[c]);
      end
      repeat (75 * 300) @(posedge clk);
      for (int c = 0; c < USED; c++) begin
        if (rate.k_now[c] != K_W'(k_now_model[c]) || rate.coef_now[c] != COEF_SET_W'(coef_model[c])
            || rate.switch_pending[c]) begin
          $error("ch %0d: rate %0d set %0d after the switch", c, rate.k_now[c], rate.coef_now[c]);
          errors++;
        end
      end
      convert_past(100);
    end
    repeat (20) @(posedge clk);

    if (checked == 0 || converted == 0 || conv_expected.size() != 0) begin
      $error("checked %0d filtered beats and %0d conversions", checked, converted);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s errors=%0d", test_name, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s watchdog", test_name);
    $finish;
  end

endmodule
