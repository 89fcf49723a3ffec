// =============================================================================
// tb_ftr_tbase.sv
// Timebase tests against a behavioural model
// =============================================================================

module tb_ftr_tbase;
  import ftr_pkg::*;

  localparam int CHANNELS = 32;
  localparam int CH_W = $clog2(CHANNELS);
  localparam int CONV_LATENCY = 5;
  localparam int SYNC_PORT_DELAY = 2;
  localparam int SYNC_SHIFT = 8;
  localparam int INSTALL_MARGIN_TICKS = 4;
  localparam longint TICK_UNITS = 64'd65536;
  localparam longint FINE_ONE = 64'd1 << 40;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic  [CHANNELS-1:0] sym_strobe;
  logic  [CHANNELS-1:0] minislot_strobe;
  string                test_name;
  int                   errors = 0;
  int                   checks = 0;

  always #1 clk = ~clk;

  typedef struct {
    bit     valid;
    longint index;
    longint bound;
    int     k;
    longint slack;
    longint open;
  } anchor_t;

  anchor_t                         cur_model          [CHANNELS];
  anchor_t                         pend_model         [CHANNELS];
  int                              latency            [CHANNELS];
  int                              calibration        [CHANNELS];
  int                              slips_seen         [CHANNELS];
  int                              changes_seen       [CHANNELS];
  int                              writes_expected    [CHANNELS];
  int                              moves_expected     [CHANNELS];
  int                              drops_expected     [CHANNELS];
  int                              drops_seen         [CHANNELS];
  bit                              installed_valid    [CHANNELS];
  longint                          installed_index    [CHANNELS];
  bit                              sync_expect_change;
  logic    [CHANNELS-1:0][K_W-1:0] k_previous;

  // conversion requests, checked as they return
  int                              conv_channel_queue [       $];
  longint                          conv_expected_queue[       $];
  bit                              conv_anchored_queue[       $];
  int                              conv_sent_cycle    [       $];
  int                              conv_checked = 0;

  // ===========================================================================
  // Device under test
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

  ftr_tbase #(
      .CHANNELS(CHANNELS)
  ) dut (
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

  // ===========================================================================
  // Timestamp model
  // ===========================================================================

  // Exact NCO state after m cycles with a running correction sum, as in the specification:
  // whole ticks, residue 2m mod 75 and a 40-bit fine phase.
  function automatic longint nco_value(longint m, longint correction_sum);
    longint tick;
    longint residue;
    longint fine;
    longint fine_ticks;
    fine_ticks = correction_sum >>> 40;
    fine = correction_sum - (fine_ticks << 40);
    tick = (2 * m) / 75 + fine_ticks;
    residue = (2 * m) % 75;
    return tick * TICK_UNITS + (residue * TICK_UNITS) / 75 + (fine >> 24);
  endfunction

  longint model_cycles = 0;
  longint correction_sum = 0;
  longint model_jump = 0;
  longint lag = -1;
  longint model_history[$];
  logic [TS_W-1:0] seen_now[$];
  logic seen_jump[$];
  logic [TS_W-1:0] seen_jump_amount[$];
  logic [TS_W-1:0] previous_now;
  logic previous_valid = 1'b0;
  int step_cycles = -1;
  logic [TS_W-1:0] step_sent;
  logic [EPOCH_W-1:0] epoch_model = '0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      seen_now.push_back(ts.now);
      seen_jump.push_back(ts.jump);
      seen_jump_amount.push_back(ts.jump_amount);
      check_strobes();
      if (anchor.slip) begin
        slips_seen[anchor.slip_channel]++;
      end
      if (anchor.change) begin
        changes_seen[anchor.change_channel]++;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (rate.switch_dropped[c]) begin
          drops_seen[c]++;
        end
      end
      if (ts.jump) begin
        for (int c = 0; c < CHANNELS; c++) begin
          cur_model[c].bound  = cur_model[c].bound + longint'(ts.jump_amount);
          pend_model[c].bound = pend_model[c].bound + longint'(ts.jump_amount);
          // A boundary not yet reached keeps its tick value, to the nearest sample, but never
          // moves before its floor.
          if (pend_model[c].valid && cur_model[c].k >= K_MIN && $signed(
                  TS_W'(longint'(seen_now[seen_now.size()-2]) - pend_model[c].bound
                        + longint'(ts.jump_amount))
              ) < 0) begin
            longint samples;
            bit     opened;
            samples = (longint'($signed(TS_W'(ts.jump_amount))) +
                       (longint'(1) << (14 + cur_model[c].k))) >>> (15 + cur_model[c].k);
            // before the opening tick of the grant ahead the floor keeps its tick as well
            opened = $signed(TICK_W'((seen_now[seen_now.size()-2] >> 16) - pend_model[c].open)) >=
                0;
            if (opened && (samples << (15 + cur_model[c].k)) > pend_model[c].slack) begin
              samples = pend_model[c].slack >>> (15 + cur_model[c].k);
            end
            pend_model[c].index = pend_model[c].index - samples;
            pend_model[c].bound = pend_model[c].bound - (samples << (15 + cur_model[c].k));
            if (opened) begin
              pend_model[c].slack = pend_model[c].slack - (samples << (15 + cur_model[c].k));
            end
            model_left_or_far(c);
          end
        end
      end
      if (anchor.sync_valid) begin
        model_sync(int'(anchor.sync_channel), longint'(anchor.sync_index), sync_expect_change);
      end
      if (conv.req_valid) begin
        model_convert(int'(conv.req_channel), conv.req_tick);
      end
      if (rate.req_valid) begin
        writes_expected[rate.req_channel]++;
      end
      if (rate.req_valid && !model_anchored(int'(rate.req_channel))) begin
        cur_model[rate.req_channel].k = int'(rate.req_k);
      end

      // latency of the output, from the first nonzero timestamp
      if (lag < 0 && ts.now != '0) begin
        lag = model_cycles - 1;
      end

      if (ts.jump) begin
        if (step_cycles < 0 || ts.jump_amount != step_sent) begin
          $error("jump without command or wrong amount %h", ts.jump_amount);
          errors++;
        end
        model_jump  = model_jump + longint'(ts.jump_amount);
        epoch_model = epoch_model + 1'b1;
        step_cycles = -1;
      end else if (step_cycles >= 0) begin
        step_cycles++;
        if (step_cycles > 6) begin
          $error("jump not applied within 6 cycles");
          errors++;
          step_cycles = -1;
        end
      end

      if (lag >= 0) begin
        logic [TS_W-1:0] expected;
        expected = TS_W'(model_history[model_cycles-lag] + model_jump);
        checks++;
        if (ts.now !== expected || ts.epoch !== epoch_model) begin
          $error("cycle %0d: now %h expected %h epoch %0d/%0d", cycle, ts.now, expected, ts.epoch,
                 epoch_model);
          errors++;
        end
      end

      // never backwards except at a jump
      if (lag >= 0 && previous_valid && !ts.jump && $signed(ts.now - previous_now) <= 0) begin
        $error("timestamp did not advance: %h after %h", ts.now, previous_now);
        errors++;
      end
      previous_now   = ts.now;
      previous_valid = 1'b1;

      if (nco.step) begin
        step_cycles = 0;
        step_sent   = nco.step_amount;
      end
      model_history.push_back(nco_value(model_cycles, correction_sum));
      correction_sum = correction_sum + longint'(nco.correction);
      model_cycles++;
    end else begin
      // a clk reset clears the timebase and every anchor
      model_history.delete();
      model_cycles   = 0;
      correction_sum = 0;
      model_jump     = 0;
      lag            = -1;
      epoch_model    = '0;
      previous_valid = 1'b0;
      step_cycles    = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        cur_model[c]       = '{default: 0};
        pend_model[c]      = '{default: 0};
        changes_seen[c]    = 0;
        writes_expected[c] = 0;
        k_previous[c]      = '0;
      end
      conv_channel_queue.delete();
      conv_expected_queue.delete();
      conv_anchored_queue.delete();
      conv_sent_cycle.delete();
      seen_now.delete();
      seen_jump.delete();
      seen_jump_amount.delete();
    end
  end

  // timestamp of cycle c (the value seen in that cycle)
  function automatic logic [TS_W-1:0] now_at(longint index);
    return seen_now[index];
  endfunction

  // ===========================================================================
  // Strobe check
  // ===========================================================================

  int sym_count[CHANNELS];
  int minislot_count[CHANNELS];

  // called by the monitor after it has taken this cycle's timestamp
  task automatic check_strobes();
    if (seen_now.size() > 1) begin
      logic [TICK_W-1:0] tick_new;
      logic [TICK_W-1:0] tick_old;
      logic advance;
      tick_new = seen_now[seen_now.size()-1][FRAC_W+:TICK_W];
      tick_old = seen_now[seen_now.size()-2][FRAC_W+:TICK_W];
      advance  = !seen_jump[seen_jump.size()-1] && (tick_new != tick_old);
      for (int c = 0; c < CHANNELS; c++) begin
        int   k;
        int   shift;
        logic sym_expected;
        logic minislot_expected;
        k = int'(k_previous[c]);
        // a pending switch sets the rate from its boundary on
        if (pend_model[c].valid && $signed(
                TS_W'(longint'(seen_now[seen_now.size()-1]) - pend_model[c].bound)
            ) >= 0) begin
          k = pend_model[c].k;
        end
        shift = 6 + int'(cfg.chan[c].minislot_shift);
        sym_expected = advance && (k >= K_MIN) && (k <= K_MAX) && (tick_new % (32'd1 << k) == 0);
        minislot_expected = advance && (tick_new % (32'd1 << shift) == 0);
        if (sym_strobe[c] !== sym_expected || minislot_strobe[c] !== minislot_expected) begin
          $error("channel %0d strobes %b%b expected %b%b at tick %h", c, sym_strobe[c],
                 minislot_strobe[c], sym_expected, minislot_expected, tick_new);
          errors++;
        end
        sym_count[c] += int'(sym_strobe[c]);
        k_previous[c] = rate.k_now[c];
        minislot_count[c] += int'(minislot_strobe[c]);
      end
    end
  endtask

  // ===========================================================================
  // Anchor model
  // ===========================================================================


  // idx(t) in 1/8192 sample, t and B in 1/65536 tick, modulo 2^45
  function automatic longint model_index(int channel, longint t);
    anchor_t a;
    longint  difference;
    a = cur_model[channel];
    difference = longint'($signed(TS_W'(t - pend_model[channel].bound)));
    if (pend_model[channel].valid && difference >= 0) begin
      a = pend_model[channel];
    end
    difference = longint'($signed(TS_W'(t - a.bound)));
    return (a.index * 8192 + (difference >>> (a.k + 2))) & ((64'd1 << IDX_FIX_W) - 1);
  endfunction

  // After its shift a boundary at or before the jump's timestamp moves on by whole grid steps to
  // NOTICE past it, and one beyond the horizon is dropped.
  task automatic model_left_or_far(int c);
    longint now_jump;
    longint grid;
    longint need;
    longint ahead;
    int     k_grid;
    now_jump = longint'(ts.now);
    k_grid = (pend_model[c].k > cur_model[c].k) ? pend_model[c].k : cur_model[c].k;
    grid = longint'(1) << (15 + k_grid);
    if ($signed(TS_W'(now_jump - pend_model[c].bound)) >= 0) begin
      need = longint'($signed(TS_W'(now_jump - pend_model[c].bound))) +
          (longint'(NOTICE_TICKS) << 16);
      need = ((need + grid - 1) / grid) * grid;
      pend_model[c].bound = pend_model[c].bound + need;
      pend_model[c].index = pend_model[c].index + (need >>> (15 + cur_model[c].k));
      pend_model[c].slack = pend_model[c].slack + need;
      moves_expected[c]++;
    end else begin
      ahead = longint'($signed(TS_W'(pend_model[c].bound - now_jump))) >>> 16;
      if (ahead > (longint'(cfg.horizon) << (pend_model[c].k - 1))) begin
        pend_model[c].valid = 1'b0;
        drops_expected[c]++;
      end
    end
  endtask

  function automatic bit model_anchored(int channel);
    return (cur_model[channel].valid && cur_model[channel].k != 0) || pend_model[channel].valid;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic step(logic [TS_W-1:0] amount);
    @(negedge clk);
    nco.step = 1'b1;
    nco.step_amount = amount;
    @(negedge clk);
    nco.step = 1'b0;
    wait_cycles(8);
  endtask

  // ticks the next switch may move back across a jump, and the opening tick of the grant ahead
  logic [TICK_W-1:0] next_slack = SLACK_NONE;
  bit                next_open_set = 1'b0;
  logic [TICK_W-1:0] next_open;

  task automatic set_rate(int channel, int k, int coef, logic [TICK_W-1:0] boundary);
    @(negedge clk);
    rate.req_valid = 1'b1;
    rate.req_channel = CHANNEL_W'(channel);
    rate.req_k = K_W'(k);
    rate.req_coef_set = COEF_SET_W'(coef);
    rate.req_boundary = boundary;
    rate.req_slack = next_slack;
    rate.req_open = next_open_set ? next_open : tick_now();
    pend_model[channel].slack = longint'(next_slack) << FRAC_W;
    pend_model[channel].open = longint'(rate.req_open);
    @(negedge clk);
    rate.req_valid = 1'b0;
  endtask

  // The model takes each sync beat in the monitor below, with the stamp of its port cycle.
  task automatic sync_beat(int channel, longint index, bit expect_change);
    @(negedge clk);
    anchor.sync_valid   = 1'b1;
    anchor.sync_channel = CHANNEL_W'(channel);
    anchor.sync_index   = IDX_W'(index);
    sync_expect_change  = expect_change;
    @(negedge clk);
    anchor.sync_valid = 1'b0;
  endtask

  function automatic longint sync_bound(int channel, int stamp_index);
    longint bound;
    bound = longint'(seen_now[stamp_index]) - longint'(latency[channel]) * 256;
    bound = bound + (longint'(1) << (SYNC_SHIFT + 15));
    bound = (bound >> (SYNC_SHIFT + 16)) << (SYNC_SHIFT + 16);
    for (int i = stamp_index + 1; i < seen_now.size(); i++) begin
      if (seen_jump[i]) begin
        bound = bound + longint'(seen_jump_amount[i]);
      end
    end
    return bound;
  endfunction

  task automatic model_sync(int channel, longint index, bit expect_change);
    longint bound;
    longint predicted;
    bit     mismatch;
    bound = sync_bound(channel, seen_now.size() - 1 - SYNC_PORT_DELAY);
    predicted = (model_index(channel, bound) + 4096) >> 13;
    mismatch = !model_anchored(channel) ||
        ((predicted & 32'hFFFF_FFFF) != (index & 32'hFFFF_FFFF));
    if (pend_model[channel].valid && index == pend_model[channel].index) begin
      mismatch = 1'b0;
    end
    if (installed_valid[channel] && index == installed_index[channel]) begin
      mismatch = 1'b0;
    end
    if (mismatch != expect_change) begin
      $error("channel %0d: sync at %0d gives change %b, test expected %b", channel, index,
             mismatch, expect_change);
      errors++;
    end
    if (mismatch) begin
      writes_expected[channel]++;
      if (pend_model[channel].valid && $signed(TS_W'(bound - pend_model[channel].bound)) >= 0) begin
        pend_model[channel].index = index;
        pend_model[channel].bound = bound;
      end else begin
        // a slip of the current anchor moves the pending switch by as many samples
        if (pend_model[channel].valid && model_anchored(channel)) begin
          pend_model[channel].index = pend_model[channel].index + index - predicted;
        end
        cur_model[channel].valid = 1'b1;
        cur_model[channel].index = index;
        cur_model[channel].bound = bound;
        cur_model[channel].k     = int'(rate.k_now[channel]);
      end
    end
  endtask


  task automatic convert(int channel, logic [TICK_W-1:0] tick);
    @(negedge clk);
    conv.req_valid = 1'b1;
    conv.req_channel = CHANNEL_W'(channel);
    conv.req_tick = tick;
    @(negedge clk);
    conv.req_valid = 1'b0;
  endtask

  task automatic model_convert(int channel, logic [TICK_W-1:0] tick);
    longint t;
    t = (longint'(tick) << 16) + longint'(calibration[channel]) * 256;
    conv_channel_queue.push_back(channel);
    conv_expected_queue.push_back(model_index(channel, t));
    conv_anchored_queue.push_back(model_anchored(channel));
    conv_sent_cycle.push_back(int'(cycle));
  endtask

  always @(posedge clk) begin
    if (rst_n && conv.resp_valid) begin
      int     channel;
      longint expected;
      bit     anchored;
      int     sent;
      if (conv_channel_queue.size() == 0) begin
        $error("conversion response without request");
        errors++;
      end else begin
        channel  = conv_channel_queue.pop_front();
        expected = conv_expected_queue.pop_front();
        anchored = conv_anchored_queue.pop_front();
        sent     = conv_sent_cycle.pop_front();
        conv_checked++;
        if (int'(cycle) - sent != CONV_LATENCY) begin
          $error("conversion latency %0d", int'(cycle) - sent);
          errors++;
        end
        if (conv.resp_channel != CHANNEL_W'(channel) || conv.resp_anchored != anchored ||
            (anchored && conv.resp_index != IDX_FIX_W'(expected))) begin
          $error("conversion ch %0d: index %h anchored %b, expected %h %b", channel,
                 conv.resp_index, conv.resp_anchored, IDX_FIX_W'(expected), anchored);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic logic [TICK_W-1:0] tick_now();
    return seen_now[seen_now.size()-1][FRAC_W+:TICK_W];
  endfunction

  task automatic setup_channels();
    for (int c = 0; c < CHANNELS; c++) begin
      latency[c]                 = int'($urandom_range(0, 64 * 256));
      calibration[c]             = int'($urandom_range(0, 16'hFFFF)) - 32768;
      cfg.latency[c]             = 24'(latency[c]);
      cfg.chan[c].calibration    = 16'(calibration[c]);
      cfg.chan[c].minislot_shift = MINISLOT_SHIFT_W'(c % 8);
    end
  endtask

  task automatic run_nco();
    int value;
    wait_cycles(100_000);
    for (int block = 0; block < 200; block++) begin
      case (block % 4)
        0: value = int'($urandom());
        1: value = 32'sh7FFF_FFFF;
        2: value = -32'sh8000_0000;
        default: value = int'($urandom_range(0, 2000)) - 1000;
      endcase
      @(negedge clk);
      nco.correction = value;
      wait_cycles(int'($urandom_range(1, 2000)));
    end
    @(negedge clk);
    nco.correction = '0;
    wait_cycles(100_000);
  endtask

  task automatic run_jump();
    wait_cycles(500);
    step({32'hFFFF_F000, 16'h8000});
    @(negedge clk);
    nco.correction = 32'sd123456;
    wait_cycles(20_000);
    step({32'h0000_0000, 16'h0001});
    step({-32'sd5, 16'hFFFF});
    wait_cycles(3);
    step({32'h0100_0000, 16'h1234});
    wait_cycles(10_000);
  endtask

  task automatic run_strobe();
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1 + c % 6, 0, '0);
    end
    step({32'hFFFF_F000, 16'h0000});
    wait_cycles(200_000);
    step({32'h0000_1234, 16'h0000});
    wait_cycles(150_000);
    for (int c = 0; c < CHANNELS; c++) begin
      if (sym_count[c] == 0 || minislot_count[c] == 0) begin
        $error("channel %0d: no strobes", c);
        errors++;
      end
    end
  endtask

  // Index of a correct sync beat, sent where T - latency is far from a rounding edge
  task automatic stable_index(int channel, output longint index);
    longint bound;
    longint phase;
    forever begin
      bound = longint'(seen_now[seen_now.size()-1]) - longint'(latency[channel]) * 256;
      phase = (bound >> 16) & ((64'd1 << SYNC_SHIFT) - 1);
      if (phase >= 64 && phase < 192) begin
        break;
      end
      @(posedge clk);
    end
    bound = ((bound + (longint'(1) << (SYNC_SHIFT + 15))) >> (SYNC_SHIFT + 16)) << (SYNC_SHIFT + 16);
    index = (model_index(channel, bound) + 4096) >> 13;
  endtask

  task automatic anchor_all(longint base);
    for (int c = 0; c < CHANNELS; c++) begin
      sync_beat(c, base + 1000 * c, 1'b1);
    end
    wait_cycles(20);
  endtask

  // one slip on every third channel, none on the others
  task automatic check_slips_every_third();
    for (int c = 0; c < CHANNELS; c++) begin
      if (slips_seen[c] != ((c % 3 == 0) ? 1 : 0)) begin
        $error("channel %0d: %0d slips", c, slips_seen[c]);
        errors++;
      end
    end
  endtask

  task automatic convert_random(int count, int span_ticks);
    for (int i = 0; i < count; i++) begin
      int channel;
      int offset;
      channel = int'($urandom_range(0, CHANNELS - 1));
      offset  = int'($urandom_range(0, 2 * span_ticks)) - span_ticks;
      convert(channel, tick_now() + TICK_W'(offset));
      if ($urandom_range(0, 3) == 0) begin
        wait_cycles(1);
      end
    end
    wait_cycles(10);
  endtask

  task automatic run_conv();
    // channels 0 to 7 get their rate only after their first sync beats
    for (int c = 8; c < CHANNELS; c++) begin
      set_rate(c, 1 + c % 6, 0, '0);
    end
    wait_cycles(10);

    // anchored before the first step, but without a rate
    sync_beat(0, 5, 1'b1);
    wait_cycles(20);
    convert_random(20, 1000);
    step({32'hFFFF_0000, 16'h0000});

    // anchors near the wrap, conversions on both sides of it
    anchor_all(100);
    for (int c = 0; c < 8; c++) begin
      sync_beat(c, 3_000_000 + 100 * c, 1'b1);
    end
    convert_random(100, 1 << 17);
    for (int c = 0; c < 8; c++) begin
      set_rate(c, 1 + c % 6, 0, '0);
    end
    wait_cycles(10);
    convert_random(2000, 1 << 17);

    // a correct sync keeps the anchor, a wrong one slips
    for (int c = 0; c < CHANNELS; c++) begin
      longint index;
      stable_index(c, index);
      sync_beat(c, index, 1'b0);
    end
    for (int c = 0; c < CHANNELS; c += 3) begin
      sync_beat(c, 777_000 + c, 1'b1);
    end
    wait_cycles(20);
    check_slips_every_third();
    convert_random(500, 1 << 17);

    // sync beats around a jump
    for (int shift = -3; shift <= 3; shift++) begin
      fork
        begin
          wait_cycles(3 + shift);
          sync_beat(shift + 3, 5_000_000 + shift, 1'b1);
        end
        begin
          @(negedge clk);
          nco.step        = 1'b1;
          nco.step_amount = {32'(shift * 1000 + 77), 16'h4321};
          @(negedge clk);
          nco.step = 1'b0;
        end
      join
      wait_cycles(20);
      for (int i = 0; i < 40; i++) begin
        convert(shift + 3, tick_now() + TICK_W'(int'($urandom_range(0, 4000)) - 2000));
      end
      wait_cycles(10);
    end
  endtask

  task automatic run_rate();
    logic [TICK_W-1:0] boundary;
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 2, 1, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int round = 0; round < 3; round++) begin
      int k_new;
      k_new = (round == 1) ? 1 : 2 + 2 * round;
      for (int c = 0; c < 4; c++) begin
        boundary = ((tick_now() + 32'd200 + TICK_W'(c * 40)) >> 3) << 3;
        set_rate(c, k_new, round + 1, boundary);
        pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
        pend_model[c].valid = 1'b1;
        pend_model[c].bound = (longint'(boundary) << 16);
        pend_model[c].k     = k_new;
      end
      wait_cycles(10);
      for (int c = 0; c < 4; c++) begin
        if (!rate.switch_pending[c] || rate.coef_next[c] != COEF_SET_W'(round + 1) ||
            rate.switch_index[c] != IDX_W'(pend_model[c].index)) begin
          $error("channel %0d: switch pending %b index %0d expected %0d", c,
                 rate.switch_pending[c], rate.switch_index[c], IDX_W'(pend_model[c].index));
          errors++;
        end
      end
      convert_random(300, 600);

      // the first new-rate sample confirms the switch
      for (int c = 0; c < 4; c++) begin
        sync_beat(c, pend_model[c].index, 1'b0);
      end

      // installed once the boundary and the channel latency have passed
      wait_cycles(38 * (320 + 64 + INSTALL_MARGIN_TICKS + 4) + 100);
      for (int c = 0; c < 4; c++) begin
        if (rate.switch_pending[c] || rate.k_now[c] != K_W'(k_new) ||
            rate.coef_now[c] != COEF_SET_W'(round + 1)) begin
          $error("channel %0d: switch not installed", c);
          errors++;
        end
        cur_model[c] = pend_model[c];
        pend_model[c].valid = 1'b0;
      end
      convert_random(300, 5000);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (slips_seen[c] != 0) begin
        $error("channel %0d: %0d slips", c, slips_seen[c]);
        errors++;
      end
    end
  endtask

  // Every pair of rates on anchored channels, one switch per channel and round, with a fractional
  // jump while one round is pending. The strobe check follows each boundary.
  task automatic run_strobe_rate();
    int k_old[CHANNELS];
    for (int c = 0; c < CHANNELS; c++) begin
      k_old[c] = 1 + c % 6;
      set_rate(c, k_old[c], 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int round = 1; round <= 6; round++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        int k_new;
        int k_max;
        logic [TICK_W-1:0] grid;
        logic [TICK_W-1:0] boundary;
        k_new = 1 + (c % 6 + round * (1 + c / 6)) % 6;
        k_max = (k_new > k_old[c]) ? k_new : k_old[c];
        grid = TICK_W'(1) << (k_max - 1);
        boundary = ((tick_now() + TICK_W'(300 + 4 * c) + grid - 1'b1) / grid) * grid;
        set_rate(c, k_new, round % 4, boundary);
        pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
        pend_model[c].valid = 1'b1;
        pend_model[c].bound = (longint'(boundary) << 16);
        pend_model[c].k     = k_new;
        k_old[c]            = k_new;
      end
      if (round == 3) begin
        step({32'd3, 16'h4000});
      end
      wait_cycles(38 * (300 + 4 * CHANNELS + 32 + 64 + INSTALL_MARGIN_TICKS + 8) + 100);
      for (int c = 0; c < CHANNELS; c++) begin
        if (rate.switch_pending[c] || rate.k_now[c] != K_W'(k_old[c])) begin
          $error("channel %0d: switch to k = %0d not installed", c, k_old[c]);
          errors++;
        end
        cur_model[c] = pend_model[c];
        pend_model[c].valid = 1'b0;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (sym_count[c] < 12) begin
        $error("channel %0d: %0d symbol strobes", c, sym_count[c]);
        errors++;
      end
    end
  endtask

  // Pending switches with floors 0, 40 and 5,000 ticks behind the boundary and one without,
  // through a jump of +1,000 ticks and one of -500.5 ticks. The strobes, switch indices and
  // installed boundary indices follow the model.
  task automatic run_floor();
    logic [TICK_W-1:0] slack[4];
    slack = '{TICK_W'(0), TICK_W'(40), TICK_W'(5000), SLACK_NONE};
    for (int c = 0; c < 4; c++) begin
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int c = 0; c < 4; c++) begin
      logic [TICK_W-1:0] boundary;
      boundary   = ((tick_now() + 32'd2000 + TICK_W'(c * 8)) >> 3) << 3;
      next_slack = slack[c];
      set_rate(c, 2 + c % 2, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 2 + c % 2;
    end
    next_slack = SLACK_NONE;

    wait_cycles(10);
    step({32'd1000, 16'h0000});
    wait_cycles(10);
    check_switches();
    convert_random(100, 3000);
    step({32'hFFFF_FE0B, 16'h8000});
    wait_cycles(10);
    check_switches();
    convert_random(100, 3000);

    wait_cycles(38 * (2000 + 32 + 700 + 64 + INSTALL_MARGIN_TICKS + 8) + 100);
    for (int c = 0; c < 4; c++) begin
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(2 + c % 2)
          || !rate.boundary_recent[c] || rate.boundary_index[c] != IDX_W'(pend_model[c].index))
      begin
        $error("channel %0d: switch not installed at index %0d (boundary index %0d, recent %b)", c,
               IDX_W'(pend_model[c].index), rate.boundary_index[c], rate.boundary_recent[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
    end
    if (rate.boundary_recent[4]) begin
      $error("channel 4: boundary index kept without a switch");
      errors++;
    end
    convert_random(300, 5000);
  endtask

  // Switches 300 ticks ahead are left behind by a jump of +1,000.25 ticks and move on to NOTICE
  // past the jump's timestamp, one of them against a floor 2,000 ticks back. Each installs at its
  // new index, and its first new-rate sample then confirms it without a slip.
  task automatic run_left_behind();
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1 + c % 6, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int c = 0; c < 4; c++) begin
      int k_new;
      int k_max;
      logic [TICK_W-1:0] grid;
      logic [TICK_W-1:0] boundary;
      k_new = 1 + (c + 2) % 6;
      k_max = (k_new > 1 + c % 6) ? k_new : 1 + c % 6;
      grid = TICK_W'(1) << (k_max - 1);
      boundary = ((tick_now() + TICK_W'(300 + 8 * c) + grid - 1'b1) / grid) * grid;
      next_slack = (c == 1) ? TICK_W'(2000) : SLACK_NONE;
      set_rate(c, k_new, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = k_new;
    end
    next_slack = SLACK_NONE;

    wait_cycles(10);
    step({32'd1000, 16'h4000});
    wait_cycles(20);
    check_switches();
    for (int c = 0; c < 4; c++) begin
      if (moves_expected[c] != 1) begin
        $error("channel %0d: switch not left behind by the jump", c);
        errors++;
      end
    end
    convert_random(100, 3000);

    wait_cycles(38 * (NOTICE_TICKS + 32 + 64 + INSTALL_MARGIN_TICKS + 8) + 100);
    for (int c = 0; c < 4; c++) begin
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(pend_model[c].k)
          || rate.boundary_index[c] != IDX_W'(pend_model[c].index)) begin
        $error("channel %0d: switch not installed at index %0d (boundary index %0d)", c,
               IDX_W'(pend_model[c].index), rate.boundary_index[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
      installed_valid[c] = 1'b1;
      installed_index[c] = cur_model[c].index;
    end
    for (int c = 0; c < 4; c++) begin
      sync_beat(c, installed_index[c], 1'b0);
    end
    wait_cycles(20);
    for (int c = 0; c < CHANNELS; c++) begin
      if (slips_seen[c] != 0) begin
        $error("channel %0d: %0d slips", c, slips_seen[c]);
        errors++;
      end
    end
    convert_random(300, 5000);
  endtask

  // A jump of -26,384 ticks puts switches at k = 2 past the horizon (8,192 samples), so they are
  // dropped and the channel keeps its rate. The switch at k = 6 stays within its horizon.
  task automatic run_drop();
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int c = 0; c < 4; c++) begin
      int k_new;
      logic [TICK_W-1:0] boundary;
      k_new = (c == 3) ? 6 : 2;
      boundary = ((tick_now() + TICK_W'(2000 + 64 * c)) >> 5) << 5;
      set_rate(c, k_new, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = k_new;
    end

    wait_cycles(10);
    step({-32'sd26384, 16'h0000});
    wait_cycles(20);
    for (int c = 0; c < 4; c++) begin
      if (rate.switch_pending[c] != pend_model[c].valid || rate.k_now[c] != K_W'(1)
          || (pend_model[c].valid && rate.switch_index[c] != IDX_W'(pend_model[c].index))) begin
        $error("channel %0d: pending %b k %0d index %0d, expected pending %b k 1 index %0d", c,
               rate.switch_pending[c], rate.k_now[c], rate.switch_index[c], pend_model[c].valid,
               IDX_W'(pend_model[c].index));
        errors++;
      end
      if (drops_expected[c] != ((c == 3) ? 0 : 1)) begin
        $error("channel %0d: %0d drops in the model", c, drops_expected[c]);
        errors++;
      end
    end
    convert_random(300, 5000);
  endtask

  // As tbase_floor, with the opening tick of the grant ahead 5,000 ticks after the jump on
  // channels 0 and 1. Their floors keep their tick, so the jump of +1,000 ticks moves the boundary
  // by the whole jump and leaves the slack as it was. Channels 2 and 3 stop at the floor as before.
  task automatic run_floor_open();
    for (int c = 0; c < 4; c++) begin
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int c = 0; c < 4; c++) begin
      logic [TICK_W-1:0] boundary;
      boundary = ((tick_now() + 32'd2000 + TICK_W'(c * 8)) >> 3) << 3;
      next_slack = (c % 2 == 0) ? TICK_W'(0) : TICK_W'(40);
      next_open_set = (c < 2);
      next_open = tick_now() + 32'd5000;
      set_rate(c, 2 + c % 2, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 2 + c % 2;
    end
    next_slack = SLACK_NONE;
    next_open_set = 1'b0;

    wait_cycles(10);
    step({32'd1000, 16'h0000});
    wait_cycles(20);
    check_switches();
    for (int c = 0; c < 4; c++) begin
      logic [TICK_W-1:0] slack_expected;
      slack_expected = (c < 2) ? ((c % 2 == 0) ? TICK_W'(0) : TICK_W'(40)) : TICK_W'(0);
      if (dut.u_anchor.pend_slack[c] != slack_expected) begin
        $error("channel %0d: slack %0d, expected %0d", c, dut.u_anchor.pend_slack[c],
               slack_expected);
        errors++;
      end
    end
    convert_random(100, 3000);
  endtask

  // Sync beats of 16 channels that switch from k = 1 to k = 2 four ticks before a sync grid
  // point, each beat timed so that the switch is installed while it is at stage 2 to 8 of the
  // sync pipeline. A slip beat (one sample short at the grid point) must move the anchor and
  // count one slip, and a beat on the boundary's index must change nothing. Beats that pass the
  // install before their write leave n_R on the planned boundary.
  localparam int INSTALL_CASES = 16;

  int     install_stage[INSTALL_CASES];
  bit     install_slip [INSTALL_CASES];
  longint install_seen [INSTALL_CASES];
  longint install_port [INSTALL_CASES];

  always @(posedge clk) begin
    if (rst_n && dut.u_anchor.install) begin
      install_seen[dut.u_anchor.scan_channel] <= cycle;
    end
    if (rst_n && anchor.sync_valid && anchor.sync_channel < INSTALL_CASES) begin
      install_port[anchor.sync_channel] <= cycle;
    end
  end

  // Cycles from now to the install of channel c, from the NCO state with no correction
  task automatic cycles_to_install(int channel, output int count);
    logic [TICK_W-1:0] tick;
    int                residue;
    logic [  CH_W-1:0] scan;
    tick    = dut.u_nco.nco_tick;
    residue = int'(dut.u_nco.nco_residue);
    scan    = dut.u_anchor.scan_channel;
    count   = 0;
    forever begin
      logic [TICK_W-1:0] wait_ticks;
      count++;
      scan = scan + 1'b1;
      wait_ticks = tick - dut.u_anchor.pend_install[channel];
      if (!wait_ticks[TICK_W-1] && scan == CH_W'(channel)) begin
        break;
      end
      residue = residue + 2;
      if (residue >= 75) begin
        residue = residue - 75;
        tick    = tick + 1'b1;
      end
    end
  endtask

  task automatic run_sync_install();
    logic   [TICK_W-1:0] grid_point;
    logic   [TICK_W-1:0] boundary;
    longint              planned    [INSTALL_CASES];
    longint              beat_index [INSTALL_CASES];

    // installs three ticks apart, so no two beats meet at the port
    for (int c = 0; c < INSTALL_CASES; c++) begin
      latency[c]          = (20 + 3 * c) * 256;
      cfg.latency[c] = 24'(latency[c]);
      install_stage[c]    = 2 + c % 7;
      install_slip[c]     = (c < 14) ? (c / 7 == 0) : 1'b0;
    end
    install_stage[14] = 5;
    install_stage[15] = 7;
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    grid_point = ((tick_now() + 32'd1000) >> SYNC_SHIFT) << SYNC_SHIFT;
    boundary   = grid_point - 32'd4;
    for (int c = 0; c < INSTALL_CASES; c++) begin
      set_rate(c, 2, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 2;
      planned[c]          = pend_model[c].index;
    end

    // The grid point lies two new-rate samples after the boundary. A slip beat is one short
    // there, a channel 14 and 15 beat is on time, and the others carry the boundary's index.
    for (int c = 0; c < INSTALL_CASES; c++) begin
      if (install_slip[c]) begin
        beat_index[c] = planned[c] + 1;
      end else if (c >= 14) begin
        beat_index[c] = planned[c] + 2;
      end else begin
        beat_index[c] = planned[c];
      end
    end

    for (int c = 0; c < INSTALL_CASES; c++) begin
      int count;
      while ($signed(
          dut.u_nco.nco_tick - dut.u_anchor.pend_install[c]
      ) < -2) begin
        @(negedge clk);
      end
      cycles_to_install(c, count);
      repeat (count - install_stage[c]) @(negedge clk);
      anchor.sync_valid   = 1'b1;
      anchor.sync_channel = CHANNEL_W'(c);
      anchor.sync_index   = IDX_W'(beat_index[c]);
      sync_expect_change  = install_slip[c];
      @(negedge clk);
      anchor.sync_valid = 1'b0;
    end
    wait_cycles(40);

    for (int c = 0; c < INSTALL_CASES; c++) begin
      longint n_r;
      n_r = (install_slip[c] && install_stage[c] > 7) ? beat_index[c] : planned[c];
      if (install_seen[c] - install_port[c] != install_stage[c]) begin
        $error("channel %0d: install %0d cycles after the beat, %0d intended", c,
               install_seen[c] - install_port[c], install_stage[c]);
        errors++;
      end
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(2) ||
          rate.boundary_index[c] != IDX_W'(n_r)) begin
        $error("channel %0d: pending %b k %0d boundary index %0d, expected %0d", c,
               rate.switch_pending[c], rate.k_now[c], rate.boundary_index[c], IDX_W'(n_r));
        errors++;
      end
      if (slips_seen[c] != int'(install_slip[c])) begin
        $error("channel %0d: %0d slips, %0d expected", c, slips_seen[c], install_slip[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
      installed_valid[c] = 1'b1;
      installed_index[c] = n_r;
    end
    convert_random(500, 3000);
  endtask

  // Eight switches, each slipped by sync beats on the old rate before its boundary: one sample
  // either way at k = 1 to 2 and 2 to 1, two beats of one sample at k = 3 to 5, three samples
  // back at k = 4 to 2, none at k = 1 to 3 and one with a coefficient change alone. Half of the
  // boundaries lie just before a sync grid point and half just after. The first new-rate sample
  // then carries sync at its slipped index and must confirm the boundary.
  localparam int SLIP_CASES = 8;

  // Wait for a sync grid point well away from a rounding edge, and give the index it predicts.
  task automatic slip_beat(int channel, int samples);
    longint index;
    stable_index(channel, index);
    sync_beat(channel, index + samples, samples != 0);
  endtask

  task automatic run_sync_slip();
    int                  k_old     [SLIP_CASES];
    int                  k_new     [SLIP_CASES];
    int                  first_slip[SLIP_CASES];
    int                  later_slip[SLIP_CASES];
    int                  slip_count[SLIP_CASES];
    logic   [TICK_W-1:0] boundary  [SLIP_CASES];
    longint              planned   [SLIP_CASES];

    k_old      = '{1, 1, 2, 2, 3, 4, 1, 2};
    k_new      = '{2, 2, 1, 1, 5, 2, 3, 2};
    first_slip = '{-1, 1, -1, 1, 1, -3, 0, 1};
    later_slip = '{0, 0, 0, 0, 1, 0, 0, 0};
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, (c < SLIP_CASES) ? k_old[c] : 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    // boundaries 600 ticks apart, one grid step of the larger rate from a sync grid point
    for (int c = 0; c < SLIP_CASES; c++) begin
      int                k_max;
      logic [TICK_W-1:0] grid_point;
      logic [TICK_W-1:0] step_ticks;
      k_max       = (k_new[c] > k_old[c]) ? k_new[c] : k_old[c];
      step_ticks  = TICK_W'(1) << (k_max - 1);
      step_ticks  = (step_ticks < 4) ? TICK_W'(4) : step_ticks;
      grid_point  = ((tick_now() + TICK_W'(3000 + 600 * c)) >> SYNC_SHIFT) << SYNC_SHIFT;
      boundary[c] = (c % 2 == 0) ? grid_point - step_ticks : grid_point + step_ticks;
      set_rate(c, k_new[c], 1, boundary[c]);
      pend_model[c].index = (model_index(c, longint'(boundary[c]) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary[c]) << 16);
      pend_model[c].k     = k_new[c];
      planned[c]          = pend_model[c].index;
      slip_count[c]       = int'(first_slip[c] != 0) + int'(later_slip[c] != 0);
    end
    wait_cycles(10);
    check_switches();

    // slips on the old rate, the later ones one grid step on
    for (int c = 0; c < SLIP_CASES; c++) begin
      slip_beat(c, first_slip[c]);
    end
    wait_cycles(38 * (1 << SYNC_SHIFT));
    for (int c = 0; c < SLIP_CASES; c++) begin
      if (later_slip[c] != 0) begin
        slip_beat(c, later_slip[c]);
      end
    end
    wait_cycles(20);
    for (int c = 0; c < SLIP_CASES; c++) begin
      longint moved;
      moved = planned[c] + first_slip[c] + later_slip[c];
      if (!rate.switch_pending[c] || rate.switch_index[c] != IDX_W'(moved) ||
          pend_model[c].index != moved || slips_seen[c] != slip_count[c]) begin
        $error("channel %0d: switch index %0d, expected %0d, %0d slips", c, rate.switch_index[c],
               IDX_W'(moved), slips_seen[c]);
        errors++;
      end
    end
    convert_random(300, 3000);

    // first new-rate samples, presented as the timestamp passes boundary plus latency
    for (int c = 0; c < SLIP_CASES; c++) begin
      logic [TICK_W-1:0] due;
      due = boundary[c] + TICK_W'((latency[c] + 255) / 256);
      while ($signed(
          tick_now() - due
      ) < 0) begin
        @(posedge clk);
      end
      sync_beat(c, pend_model[c].index, 1'b0);
    end
    wait_cycles(38 * (64 + INSTALL_MARGIN_TICKS + 8) + 100);

    for (int c = 0; c < SLIP_CASES; c++) begin
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(k_new[c]) ||
          rate.boundary_index[c] != IDX_W'(pend_model[c].index) || slips_seen[c] != slip_count[c])
      begin
        $error("channel %0d: pending %b k %0d boundary index %0d, expected %0d, %0d slips", c,
               rate.switch_pending[c], rate.k_now[c], rate.boundary_index[c],
               IDX_W'(pend_model[c].index), slips_seen[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
      installed_valid[c] = 1'b1;
      installed_index[c] = cur_model[c].index;
    end
    convert_random(500, 3000);

    // the next grid point agrees with the new anchor
    for (int c = 0; c < SLIP_CASES; c++) begin
      slip_beat(c, 0);
    end
    wait_cycles(20);
    convert_random(300, 3000);
  endtask

  // Slip beats whose writes meet a jump's shift of the pending switches, cycle by cycle. The first
  // jump (+256 ticks) shifts switches 2,000 ticks ahead, with one beat per cycle around it. The
  // next two (+1,024 ticks each) leave switches 300 ticks ahead behind, with a beat every other
  // cycle, so the writes meet the shift in one round and the move past the jump in the other.
  // The jumps are multiples of the sync grid, so a beat predicts the same index on either side.
  localparam int JUMP_BEAT_SLOTS = 12;

  int carry_held_shift = 0;
  int carry_held_move = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_anchor.carry_new && dut.u_anchor.carry_met[dut.u_anchor.sync_channel_last] &&
        !dut.u_anchor.carry_held[dut.u_anchor.sync_channel_last]) begin
      if (dut.u_anchor.shift_apply[dut.u_anchor.sync_channel_last]) begin
        carry_held_shift++;
      end
      if (dut.u_anchor.move_left[dut.u_anchor.sync_channel_last]) begin
        carry_held_move++;
      end
    end
  end

  // One round: switches on channels first to first + count - 1, then a jump, with the beats
  // presented in the cycles of offsets (relative to the step command) in the list.
  task automatic slip_jump_round(int first, int count, int ahead, logic [TICK_W-1:0] jump_ticks,
                                 int offsets[JUMP_BEAT_SLOTS]);
    longint index [JUMP_BEAT_SLOTS];
    int     start;
    int     last;

    for (int c = first; c < first + count; c++) begin
      logic [TICK_W-1:0] boundary;
      boundary = ((tick_now() + TICK_W'(ahead + 4 * (c - first))) >> 1) << 1;
      set_rate(c, 2, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 2;
    end
    wait_cycles(10);

    // sync beats one sample late, all rounding down to the same grid point
    forever begin
      longint bound;
      longint phase;
      bound = longint'(seen_now[seen_now.size()-1]) - longint'(latency[first]) * 256;
      phase = (bound >> 16) & ((64'd1 << SYNC_SHIFT) - 1);
      if (phase >= 64 && phase < 96) begin
        break;
      end
      @(posedge clk);
    end
    for (int i = 0; i < count; i++) begin
      longint bound;
      bound = longint'(seen_now[seen_now.size()-1]) - longint'(latency[first+i]) * 256;
      bound = (bound >> (SYNC_SHIFT + 16)) << (SYNC_SHIFT + 16);
      index[i] = ((model_index(first + i, bound) + 4096) >> 13) + 1;
    end

    start = 0;
    last  = 0;
    for (int i = 0; i < count; i++) begin
      start = (offsets[i] < start) ? offsets[i] : start;
      last  = (offsets[i] > last) ? offsets[i] : last;
    end
    for (int cycle_offset = start; cycle_offset <= last + 1; cycle_offset++) begin
      @(negedge clk);
      nco.step = (cycle_offset == 0);
      nco.step_amount = {jump_ticks, 16'h0000};
      anchor.sync_valid = 1'b0;
      for (int i = 0; i < count; i++) begin
        if (offsets[i] == cycle_offset) begin
          anchor.sync_valid   = 1'b1;
          anchor.sync_channel = CHANNEL_W'(first + i);
          anchor.sync_index   = IDX_W'(index[i]);
          sync_expect_change  = 1'b1;
        end
      end
    end
    @(negedge clk);
    nco.step = 1'b0;
    anchor.sync_valid = 1'b0;
    wait_cycles(20);

    for (int c = first; c < first + count; c++) begin
      if (!rate.switch_pending[c] || rate.switch_index[c] != IDX_W'(pend_model[c].index) ||
          slips_seen[c] != 1) begin
        $error("channel %0d: switch pending %b index %0d expected %0d, %0d slips", c,
               rate.switch_pending[c], rate.switch_index[c], IDX_W'(pend_model[c].index),
               slips_seen[c]);
        errors++;
      end
    end
    convert_random(200, 3000);
  endtask

  task automatic run_sync_slip_jump();
    int offsets[JUMP_BEAT_SLOTS];
    for (int c = 0; c < CHANNELS; c++) begin
      latency[c]          = 20 * 256;
      cfg.latency[c] = 24'(latency[c]);
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    // beats written from 2 cycles before the shift to 9 after it
    for (int i = 0; i < JUMP_BEAT_SLOTS; i++) begin
      offsets[i] = i - 4;
    end
    slip_jump_round(0, JUMP_BEAT_SLOTS, 2000, 32'd256, offsets);

    // beats read before the shift, written every other cycle up to the move
    for (int i = 0; i < 5; i++) begin
      offsets[i] = 2 * i - 5;
    end
    slip_jump_round(12, 5, 300, 32'd1024, offsets);
    for (int i = 0; i < 4; i++) begin
      offsets[i] = 2 * i - 4;
    end
    slip_jump_round(17, 4, 300, 32'd1024, offsets);

    if (carry_held_shift == 0 || carry_held_move == 0) begin
      $error("slips held %0d times at a shift and %0d at a move, both expected", carry_held_shift,
             carry_held_move);
      errors++;
    end
  endtask

  // Slip beats of seven channels, each written in one cycle around its own rate request, from the
  // cycle before the request's anchor read (stage 1) to the cycle after its write (stage 5). n_R
  // must move by the slip wherever the write falls, and the first new-rate sample must confirm it.
  localparam int REQUEST_CASES = 7;

  longint request_read[REQUEST_CASES];
  longint request_slip[REQUEST_CASES];

  always @(posedge clk) begin
    if (rst_n && dut.u_anchor.rate_valid[1] && dut.u_anchor.rate_channel[1] < REQUEST_CASES) begin
      request_read[dut.u_anchor.rate_channel[1]] <= cycle;
    end
    if (rst_n && dut.u_anchor.sync_slip && dut.u_anchor.sync_channel_last < REQUEST_CASES) begin
      request_slip[dut.u_anchor.sync_channel_last] <= cycle;
    end
  end

  task automatic run_sync_slip_request();
    int                  samples [REQUEST_CASES];
    logic   [TICK_W-1:0] boundary[REQUEST_CASES];
    longint              planned [REQUEST_CASES];

    samples = '{1, -1, 2, -2, 1, 3, -1};
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int c = 0; c < REQUEST_CASES; c++) begin
      longint index;
      boundary[c] = ((tick_now() + TICK_W'(3000 + 600 * c)) >> 1) << 1;
      planned[c]  = (model_index(c, longint'(boundary[c]) << 16) + 4096) >> 13;

      // A beat is written 7 cycles after its port cycle and a request reads the anchor one cycle
      // after its own, so a beat sent 7 - c cycles ahead of the request is written in stage c.
      stable_index(c, index);
      for (int offset = c - 7; offset <= 0; offset++) begin
        @(negedge clk);
        anchor.sync_valid = (offset == c - 7);
        rate.req_valid    = (offset == 0);
        if (offset == c - 7) begin
          anchor.sync_channel = CHANNEL_W'(c);
          anchor.sync_index   = IDX_W'(index + samples[c]);
          sync_expect_change  = 1'b1;
        end
        if (offset == 0) begin
          rate.req_channel  = CHANNEL_W'(c);
          rate.req_k        = K_W'(2);
          rate.req_coef_set = COEF_SET_W'(1);
          rate.req_boundary = boundary[c];
          rate.req_slack    = SLACK_NONE;
          rate.req_open     = tick_now();
        end
      end
      @(negedge clk);
      anchor.sync_valid = 1'b0;
      rate.req_valid    = 1'b0;
      wait_cycles(12);

      // a sync write and a rate write of one channel in one cycle raise one change event
      if (c == 5) begin
        writes_expected[c]--;
      end
      if (request_slip[c] - request_read[c] != c - 1) begin
        $error("channel %0d: slip written %0d cycles after the anchor read, %0d intended", c,
               request_slip[c] - request_read[c], c - 1);
        errors++;
      end
      pend_model[c].valid = 1'b1;
      pend_model[c].index = planned[c] + samples[c];
      pend_model[c].bound = longint'(boundary[c]) << 16;
      pend_model[c].k     = 2;
      pend_model[c].slack = longint'(SLACK_NONE) << FRAC_W;
      pend_model[c].open  = longint'(rate.req_open);
      if (!rate.switch_pending[c] || rate.switch_index[c] != IDX_W'(pend_model[c].index)) begin
        $error("channel %0d: slip in stage %0d gives switch index %0d, expected %0d", c, c,
               rate.switch_index[c], IDX_W'(pend_model[c].index));
        errors++;
      end
    end
    convert_random(300, 3000);

    // first new-rate samples, presented as the timestamp passes boundary plus latency
    for (int c = 0; c < REQUEST_CASES; c++) begin
      logic [TICK_W-1:0] due;
      due = boundary[c] + TICK_W'((latency[c] + 255) / 256);
      while ($signed(
          tick_now() - due
      ) < 0) begin
        @(posedge clk);
      end
      sync_beat(c, pend_model[c].index, 1'b0);
    end
    wait_cycles(38 * (64 + INSTALL_MARGIN_TICKS + 8) + 100);

    for (int c = 0; c < REQUEST_CASES; c++) begin
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(2) ||
          rate.boundary_index[c] != IDX_W'(pend_model[c].index) || slips_seen[c] != 1) begin
        $error("channel %0d: pending %b k %0d boundary index %0d, expected %0d, %0d slips", c,
               rate.switch_pending[c], rate.k_now[c], rate.boundary_index[c],
               IDX_W'(pend_model[c].index), slips_seen[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
      installed_valid[c] = 1'b1;
      installed_index[c] = cur_model[c].index;
    end
    convert_random(300, 3000);
  endtask

  // Slip beats of eight channels in consecutive cycles across a jump of +1,024 ticks that leaves
  // their switches behind, so the writes meet the shift and then the move while other channels'
  // moves are still held. Every switch must take its own slip.
  int carry_held_several = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_anchor.carry_new && dut.u_anchor.carry_held != '0 &&
        !dut.u_anchor.carry_held[dut.u_anchor.sync_channel_last]) begin
      carry_held_several++;
    end
  end

  task automatic run_sync_slip_train();
    int offsets[JUMP_BEAT_SLOTS];
    for (int c = 0; c < CHANNELS; c++) begin
      latency[c]          = 20 * 256;
      cfg.latency[c] = 24'(latency[c]);
      set_rate(c, 1, 0, '0);
    end
    step({32'hFFFF_FF00, 16'h0000});
    anchor_all(10);

    for (int i = 0; i < JUMP_BEAT_SLOTS; i++) begin
      offsets[i] = i - 4;
    end
    slip_jump_round(0, 8, 300, 32'd1024, offsets);

    if (carry_held_shift == 0 || carry_held_move == 0 || carry_held_several == 0) begin
      $error("slips held %0d times at a shift, %0d at a move, %0d beside another",
             carry_held_shift, carry_held_move, carry_held_several);
      errors++;
    end
  endtask

  // Sync beats on a free-running timestamp that has never jumped. The first beat of each channel
  // anchors it, grants convert against it, a beat on the grid keeps it and a misplaced beat slips it.
  // Rate switches are planned, confirmed and installed, and the first jump then moves the anchors and
  // shifts the switches still pending.
  task automatic run_sync_free();
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1 + c % 6, 0, '0);
    end
    wait_cycles(10);
    anchor_all(10);
    for (int c = 0; c < CHANNELS; c++) begin
      if (!anchor.anchored[c]) begin
        $error("channel %0d: no anchor from its first sync beat", c);
        errors++;
      end
    end
    convert_random(500, 1 << 16);

    // on the grid and misplaced
    for (int c = 0; c < CHANNELS; c++) begin
      slip_beat(c, (c % 3 == 0) ? 1 + c % 4 : 0);
    end
    wait_cycles(20);
    check_slips_every_third();
    convert_random(500, 1 << 16);

    // switches confirmed and installed without a jump
    for (int c = 0; c < 4; c++) begin
      logic [TICK_W-1:0] boundary;
      boundary = ((tick_now() + 32'd400 + TICK_W'(c * 40)) >> 5) << 5;
      set_rate(c, 2 + c, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 2 + c;
    end
    wait_cycles(10);
    check_switches();
    convert_random(200, 2000);
    for (int c = 0; c < 4; c++) begin
      sync_beat(c, pend_model[c].index, 1'b0);
    end
    wait_cycles(38 * (400 + 160 + 64 + INSTALL_MARGIN_TICKS + 8) + 100);
    for (int c = 0; c < 4; c++) begin
      if (rate.switch_pending[c] || rate.k_now[c] != K_W'(2 + c) ||
          rate.boundary_index[c] != IDX_W'(pend_model[c].index)) begin
        $error("channel %0d: switch not installed at index %0d (boundary index %0d)", c,
               IDX_W'(pend_model[c].index), rate.boundary_index[c]);
        errors++;
      end
      cur_model[c] = pend_model[c];
      pend_model[c].valid = 1'b0;
      installed_valid[c] = 1'b1;
      installed_index[c] = cur_model[c].index;
    end
    convert_random(300, 3000);

    // the first jump, with switches pending on channels 4 to 7
    for (int c = 4; c < 8; c++) begin
      logic [TICK_W-1:0] boundary;
      boundary = ((tick_now() + 32'd2000 + TICK_W'(c * 32)) >> 5) << 5;
      set_rate(c, 1 + (c + 2) % 6, 1, boundary);
      pend_model[c].index = (model_index(c, longint'(boundary) << 16) + 4096) >> 13;
      pend_model[c].valid = 1'b1;
      pend_model[c].bound = (longint'(boundary) << 16);
      pend_model[c].k     = 1 + (c + 2) % 6;
    end
    wait_cycles(10);
    step({32'd1000, 16'h4000});
    wait_cycles(20);
    for (int c = 4; c < 8; c++) begin
      if (!rate.switch_pending[c] || rate.switch_index[c] != IDX_W'(pend_model[c].index)) begin
        $error("channel %0d: switch pending %b index %0d expected %0d", c, rate.switch_pending[c],
               rate.switch_index[c], IDX_W'(pend_model[c].index));
        errors++;
      end
    end
    convert_random(500, 3000);

    // the anchors moved with the jump, so a beat at the index they predict keeps them
    for (int c = 8; c < CHANNELS; c++) begin
      slip_beat(c, 0);
    end
    wait_cycles(20);
    convert_random(300, 3000);
  endtask

  task automatic check_switches();
    for (int c = 0; c < 4; c++) begin
      if (!rate.switch_pending[c] || rate.switch_index[c] != IDX_W'(pend_model[c].index)) begin
        $error("channel %0d: switch pending %b index %0d expected %0d", c, rate.switch_pending[c],
               rate.switch_index[c], IDX_W'(pend_model[c].index));
        errors++;
      end
    end
  endtask

  // Reset in mid-traffic, a conversion in the first cycle after it, then a fresh start
  task automatic run_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 1 + c % 6, c % 4, '0);
    end
    step({32'hFFFF_F000, 16'h0000});
    anchor_all(10);
    fork
      convert_random(200, 1 << 12);
      begin
        wait_cycles(60);
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(3);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    convert(5, 32'd100);
    wait_cycles(20);
    for (int c = 0; c < CHANNELS; c++) begin
      if (anchor.anchored[c] || rate.k_now[c] != '0 || rate.switch_pending[c]) begin
        $error("channel %0d: state survived the reset", c);
        errors++;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      set_rate(c, 6 - c % 6, 0, '0);
    end
    step({32'h1234_0000, 16'h8000});
    anchor_all(1000);
    convert_random(500, 1 << 16);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tbase_nco";
    end
    cfg.sync_shift = SYNC_SHIFT_W'(SYNC_SHIFT);
    cfg.horizon    = 16'h2000;
    nco.correction = '0;
    nco.step = 1'b0;
    nco.step_amount = '0;
    anchor.sync_valid = 1'b0;
    anchor.sync_channel = '0;
    anchor.sync_index = '0;
    conv.req_valid = 1'b0;
    conv.req_channel = '0;
    conv.req_tick = '0;
    rate.req_valid = 1'b0;
    rate.req_channel = '0;
    rate.req_boundary = '0;
    rate.req_k = '0;
    rate.req_coef_set = '0;
    rate.req_slack = SLACK_NONE;
    rate.req_open = '0;
    setup_channels();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(200);

    case (test_name)
      "tbase_nco": run_nco();
      "tbase_jump": run_jump();
      "tbase_strobe": run_strobe();
      "tbase_conv": run_conv();
      "tbase_rate": run_rate();
      "tbase_strobe_rate": run_strobe_rate();
      "tbase_reset": run_reset();
      "tbase_floor": run_floor();
      "tbase_left_behind": run_left_behind();
      "tbase_drop": run_drop();
      "tbase_floor_open": run_floor_open();
      "tbase_sync_install": run_sync_install();
      "tbase_sync_slip": run_sync_slip();
      "tbase_sync_slip_jump": run_sync_slip_jump();
      "tbase_sync_slip_request": run_sync_slip_request();
      "tbase_sync_slip_train": run_sync_slip_train();
      "tbase_sync_free": run_sync_free();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    wait_cycles(20);

    // one change event per anchor write, and the anchored flags
    for (int c = 0; c < CHANNELS; c++) begin
      if (changes_seen[c] != writes_expected[c] || anchor.anchored[c] != cur_model[c].valid) begin
        $error("channel %0d: %0d change events for %0d writes, anchored %b", c, changes_seen[c],
               writes_expected[c], anchor.anchored[c]);
        errors++;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (drops_seen[c] != drops_expected[c]) begin
        $error("channel %0d: %0d switches dropped, %0d expected", c, drops_seen[c],
               drops_expected[c]);
        errors++;
      end
    end
    if (conv_channel_queue.size() != 0) begin
      $error("%0d conversions without response", conv_channel_queue.size());
      errors++;
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d conversions=%0d", test_name, errors, checks,
               conv_checked);
    end
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $display("FAIL %s watchdog", test_name);
    $finish;
  end

endmodule
