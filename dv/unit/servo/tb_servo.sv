// =============================================================================
// tb_servo.sv
// Servo testbench with timing server models
// =============================================================================

module tb_servo;
  import ftr_pkg::*;
  import tb_servo_pkg::*;

  localparam int LINKS = 2;
  localparam int RESET_CYCLES = 16;
  localparam int LOCK_LIMIT = 512;
  localparam int RMS_EXCHANGES = 1024;
  localparam real RMS_LIMIT_NS = 0.5;
  localparam real NS_UNITS = 1.0 / UNIT_NS;
  localparam real PHANTOM_BAND_NS = 250.0;

  // A locked loop that meets the slew limit on more than one update in 20 is driven by the limit,
  // not by the gains, and drifts into a limit cycle.
  localparam int SLEW_SHARE_LIMIT = 20;

  // After a relock the gains take 48 updates to reach the track values, and the phase is measured
  // once they have settled.
  localparam int SETTLE_EXCHANGES = 128;

  // Link 1 reads 20 ns below link 0. A failover without the bias moves the correction by about
  // 1.1e6 in one update and the phase by over 1 ns in one exchange.
  localparam real PHASE_STEP_NS = 0.3;
  localparam longint CORRECTION_STEP = 64'd524288;

  // In holdover the correction is the integrator, the locked frequency. A correction off by the
  // 2,097,152-unit slew limit (about 72 ppm) drifts about 74 ns in 64 exchanges.
  localparam int HOLDOVER_EXCHANGES = 64;
  localparam real HOLDOVER_DRIFT_NS = 5.0;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  string  test_name = "servo";
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(4),
      .LINKS   (LINKS)
  ) cfg ();
  ftr_ts_if ts ();
  ftr_nco_if nco ();
  ftr_servo_status_if status ();
  ftr_xchg_if xchg[LINKS] ();
  ftr_link_status_if link_status[LINKS] ();

  servo_cfg_t             servo_cfg;
  link_cfg_t  [LINKS-1:0] link_cfg;
  delay_cfg_t [LINKS-1:0] delay_cfg;
  logic                   jump_valid = 1'b0;
  ts_t                    jump_amount = '0;

  assign cfg.servo       = servo_cfg;
  assign cfg.jump_valid  = jump_valid;
  assign cfg.jump_amount = jump_amount;

  logic [LINKS-1:0] rx_strobe;
  logic [LINKS-1:0] rx_bit;
  logic [      5:0] rx_phase  [LINKS];
  logic [LINKS-1:0] tx_strobe;
  logic [LINKS-1:0] tx_bit;
  logic [      5:0] tx_phase  [LINKS];

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    ftr_frame_if frame ();

    ftr_tlink u_tlink (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_strobe(rx_strobe[link]),
        .rx_bit   (rx_bit[link]),
        .rx_phase (rx_phase[link]),
        .tx_strobe(tx_strobe[link]),
        .tx_bit   (tx_bit[link]),
        .tx_phase (tx_phase[link]),
        .cfg      (link_cfg[link]),
        .frame    (frame),
        .status   (link_status[link])
    );

    ftr_tdelay u_tdelay (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (delay_cfg[link]),
        .ts   (ts),
        .frame(frame),
        .xchg (xchg[link])
    );

    tb_servo_server u_server (
        .clk      (clk),
        .cycle    (cycle),
        .rx_strobe(rx_strobe[link]),
        .rx_bit   (rx_bit[link]),
        .rx_phase (rx_phase[link]),
        .tx_strobe(tx_strobe[link]),
        .tx_phase (tx_phase[link]),
        .tx_bit   (tx_bit[link])
    );
  end

  ftr_servo #(
      .LINKS(LINKS)
  ) u_servo (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .ts    (ts),
      .xchg0 (xchg[0]),
      .xchg1 (xchg[1]),
      .nco   (nco),
      .status(status)
  );

  tb_servo_nco u_nco (
      .clk  (clk),
      .rst_n(rst_n),
      .nco  (nco),
      .ts   (ts)
  );

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int   servo_steps = 0;
  int   jumps = 0;
  int   unlocks = 0;
  int   failovers = 0;
  int   clean_after_jump     [LINKS];
  real  phantom_ns = 0.0;
  bit   check_phantom = 1'b0;
  logic locked_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (status.jumped) begin
        servo_steps++;
      end
      if (ts.jump) begin
        jumps++;
        for (int l = 0; l < LINKS; l++) begin
          clean_after_jump[l] = 0;
        end
      end
      if (status.failover) begin
        failovers++;
      end
      if (!status.locked && locked_q) begin
        unlocks++;
      end
      locked_q <= status.locked;
    end
  end

  // cycle of the last clean exchange and of the last rise of link_up, per link
  longint last_exchange_cycle[LINKS];
  longint up_cycle           [LINKS];

  // A clean exchange that pairs stamps across a jump J reads the old offset plus J/2. Each scenario
  // sets that value, which lies 500 ns from every true offset it sees.
  for (genvar link = 0; link < LINKS; link++) begin : g_watch
    logic up_q = 1'b0;

    always @(posedge clk) begin
      up_q <= xchg[link].link_up;
      if (rst_n && xchg[link].link_up && !up_q) up_cycle[link] = cycle;
      if (rst_n && xchg[link].valid && xchg[link].clean) begin
        real offset_ns;
        offset_ns = real'(xchg[link].offset) * UNIT_NS;
        clean_after_jump[link]++;
        last_exchange_cycle[link] = cycle;
        if (check_phantom && offset_ns > phantom_ns - PHANTOM_BAND_NS &&
            offset_ns < phantom_ns + PHANTOM_BAND_NS) begin
          fail($sformatf("link %0d: phantom offset %0.1f ns after a jump", link, offset_ns));
        end
      end
    end
  end

  // A spike of E ns on one leg raises the exchange's delay by E/2. An exchange raised by more than
  // DELAY_MARGIN plus SPIKE_GUARD_NS above the least raised one in its window must not pass. The
  // guard covers the timestamp noise on the delay.
  localparam int DELAY_WINDOW = 16;
  localparam real SPIKE_GUARD_NS = 20.0;

  int spiked_exchanges [LINKS];
  int rejected         [LINKS];
  int unspiked_rejected[LINKS];

  for (genvar link = 0; link < LINKS; link++) begin : g_spike
    real window[$];

    always @(posedge clk) begin
      if (!rst_n || ts.jump || xchg[link].restart) begin
        window.delete();
      end else if (xchg[link].valid) begin
        int  seq;
        real extra;
        real least;
        real limit_ns;
        seq = int'(g_link[link].frame.rx_seq);
        extra = g_link[link].u_server.echo_spike_ns.exists(seq) ?
            g_link[link].u_server.echo_spike_ns[seq] : 0.0;
        window.push_back(extra);
        if (window.size() > DELAY_WINDOW) void'(window.pop_front());
        least = extra;
        foreach (window[i]) if (window[i] < least) least = window[i];
        limit_ns = real'(delay_cfg[link].delay_margin) * UNIT_NS + SPIKE_GUARD_NS;

        if (extra > 0.0) spiked_exchanges[link]++;
        if (!xchg[link].clean) begin
          rejected[link]++;
          if (extra == 0.0) unspiked_rejected[link]++;
        end else if ((extra - least) / 2.0 > limit_ns) begin
          fail($sformatf("link %0d: exchange %0d passed %0.1f ns high", link, seq, extra / 2.0));
        end
      end
    end
  end

  // largest change of the correction in one update, and updates cut by the slew limit
  bit            watch_correction = 1'b0;
  longint        correction_change = 0;
  logic   [31:0] correction_q = '0;
  int            updates = 0;
  int            slewed_updates = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      longint step;
      step = longint'($signed(nco.correction)) - longint'($signed(correction_q));
      if (step < 0) step = -step;
      if (watch_correction && step > correction_change) correction_change = step;
      if (step != 0) begin
        updates++;
        if (step == longint'(servo_cfg.slew_limit)) slewed_updates++;
      end
      correction_q <= nco.correction;
    end
  end

  // phase error against true server time, once per exchange
  real    phase_error;
  longint exchange_count = 0;
  bit     trace = 1'b0;
  real    phase_history[$];
  longint switch_exchange[$];

  always @(posedge clk) begin
    if (rst_n && status.failover) begin
      switch_exchange.push_back(exchange_count);
    end
    if (rst_n && (cycle % EXCHANGE_CYCLES) == 0) begin
      phase_error = error_ns(ts.now, server_units(true_time(real'(cycle))));
      exchange_count++;
      phase_history.push_back(phase_error);
      if (trace) begin
        $display("exchange %0d phase %0.3f ns correction %0d state %0d", exchange_count,
                 phase_error, $signed(nco.correction), status.state);
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic wait_exchanges(int count);
    repeat (count * EXCHANGE_CYCLES) @(posedge clk);
  endtask

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  function automatic logic [31:0] units_of(real ns);
    return 32'(longint'(ns * NS_UNITS));
  endfunction

  task automatic set_link(int link, real forward, real reverse, real registered_asymmetry);
    case (link)
      0: begin
        g_link[0].u_server.forward_ns = forward;
        g_link[0].u_server.reverse_ns = reverse;
      end
      default: begin
        g_link[1].u_server.forward_ns = forward;
        g_link[1].u_server.reverse_ns = reverse;
      end
    endcase
    delay_cfg[link].asymmetry = units_of(registered_asymmetry);
  endtask

  task automatic set_line(int link, bit up);
    if (link == 0) g_link[0].u_server.line_up = up;
    else g_link[1].u_server.line_up = up;
  endtask

  task automatic set_spikes(int link, real least, real most, real rate, bit forward, bit reverse);
    case (link)
      0: begin
        g_link[0].u_server.spike_ns      = least;
        g_link[0].u_server.spike_max_ns  = most;
        g_link[0].u_server.spike_rate    = rate;
        g_link[0].u_server.spike_forward = forward;
        g_link[0].u_server.spike_reverse = reverse;
      end
      default: begin
        g_link[1].u_server.spike_ns      = least;
        g_link[1].u_server.spike_max_ns  = most;
        g_link[1].u_server.spike_rate    = rate;
        g_link[1].u_server.spike_forward = forward;
        g_link[1].u_server.spike_reverse = reverse;
      end
    endcase
  endtask

  function automatic bit link_up(int link);
    return (link == 0) ? link_status[0].up : link_status[1].up;
  endfunction

  task automatic set_errors(real rate);
    g_link[0].u_server.error_rate = rate;
    g_link[1].u_server.error_rate = rate;
  endtask

  // waits for lock and returns the exchanges it took, or -1
  task automatic wait_lock(int limit, output int taken);
    longint start;
    start = exchange_count;
    taken = -1;
    while (exchange_count - start < limit) begin
      @(posedge clk);
      if (status.locked) begin
        taken = int'(exchange_count - start);
        break;
      end
    end
  endtask

  // phase error statistics over a number of exchanges
  task automatic measure(int count, output real rms, output real mean, output real peak,
                         output real max_change);
    real sum;
    real sum_squares;
    real previous;
    sum         = 0.0;
    sum_squares = 0.0;
    peak        = 0.0;
    max_change  = 0.0;
    @(posedge clk);
    while ((cycle % EXCHANGE_CYCLES) != 1) @(posedge clk);
    previous = phase_error;
    for (int i = 0; i < count; i++) begin
      wait_exchanges(1);
      sum += phase_error;
      sum_squares += phase_error * phase_error;
      if (magnitude(phase_error) > peak) begin
        peak = magnitude(phase_error);
      end
      if ((phase_error - previous < 0 ? previous - phase_error : phase_error - previous) >
          max_change) begin
        max_change = phase_error - previous < 0 ? previous - phase_error : phase_error - previous;
      end
      previous = phase_error;
    end
    mean = sum / count;
    rms  = $sqrt(sum_squares / count);
  endtask

  // The phase change per exchange over the four exchanges after each change of active link, against
  // the change in the exchange before it. A switch without its bias bends the phase at once.
  task automatic check_switch_phase();
    foreach (switch_exchange[i]) begin
      longint at;
      real    earlier;
      at = switch_exchange[i];
      if (at < 2 || at + 3 > phase_history.size()) begin
        fail($sformatf("link change at exchange %0d too close to an end of the run", at));
        continue;
      end
      earlier = phase_history[at-1] - phase_history[at-2];
      for (longint k = at; k < at + 3; k++) begin
        real bend;
        bend = (phase_history[k] - phase_history[k-1]) - earlier;
        if (magnitude(bend) > PHASE_STEP_NS) begin
          fail($sformatf("phase bent by %0.3f ns per exchange after the link change at exchange %0d",
                         bend, at));
        end
      end
    end
  endtask

  // waits up to a number of exchanges for the given active link
  task automatic wait_active(int link, int limit, output int taken);
    longint begin_at;
    begin_at = exchange_count;
    taken = -1;
    while (exchange_count - begin_at < limit) begin
      @(posedge clk);
      if (status.active_link == LINK_W'(link)) begin
        taken = int'(exchange_count - begin_at);
        break;
      end
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic configure();
    real         noise;
    logic [15:0] gains;
    logic [31:0] delay_margin;
    servo_cfg                = '0;
    servo_cfg.servo_enable   = 1'b1;
    servo_cfg.preferred_link = '0;
    servo_cfg.step_threshold = units_of(500.0);
    servo_cfg.lock_threshold = units_of(1.0);
    servo_cfg.slew_limit     = 32'd2097152;
    servo_cfg.kp_acquire     = 4'd3;
    servo_cfg.ki_acquire     = 4'd8;
    servo_cfg.kp_track       = 4'd6;
    servo_cfg.ki_track       = 4'd13;
    servo_cfg.freq_exchanges = 8'd64;
    servo_cfg.lock_exchanges = 8'd64;
    delay_margin             = units_of(6.0);
    if ($test$plusargs("reset_gains")) begin
      servo_cfg.step_threshold = 32'h0005_1EB8;
      servo_cfg.lock_threshold = 32'h0000_029F;
      servo_cfg.slew_limit     = 32'h0020_0000;
      servo_cfg.kp_acquire     = 4'd3;
      servo_cfg.ki_acquire     = 4'd8;
      servo_cfg.kp_track       = 4'd6;
      servo_cfg.ki_track       = 4'd13;
      servo_cfg.freq_exchanges = 8'd64;
      servo_cfg.lock_exchanges = 8'd64;
      delay_margin             = 32'h0000_0FBB;
    end
    for (int l = 0; l < LINKS; l++) begin
      link_cfg[l].enable        = 1'b1;
      link_cfg[l].down_frames   = 8'd4;
      delay_cfg[l].delay_margin = delay_margin;
    end
    set_link(0, 51000.0, 49000.0, 2000.0);
    set_link(1, 30000.0, 30000.0, 0.0);
    set_errors(0.02);
    set_frequency(0, 20.0);

    // top-level link stress: 200 ns asymmetry registered to match, server 20 ppm fast
    if ($test$plusargs("link_stress")) begin
      set_link(0, 50000.0, 49800.0, 200.0);
      set_frequency(0, -20.0);
    end
    if ($value$plusargs("noise_ns=%f", noise)) begin
      g_link[0].u_server.noise_ns = noise;
      g_link[1].u_server.noise_ns = noise;
    end

    // loop gains in the SERVO_GAINS register layout
    if ($value$plusargs("servo_gains=%h", gains)) begin
      servo_cfg.kp_acquire = gains[3:0];
      servo_cfg.ki_acquire = gains[7:4];
      servo_cfg.kp_track   = gains[11:8];
      servo_cfg.ki_track   = gains[15:12];
    end
  endtask

  // the timestamp starts 1 us ahead of the server when reset ends
  task automatic start(real initial_offset_ns);
    server_origin = -initial_offset_ns * NS_UNITS - true_time(real'(RESET_CYCLES + 1)) / UNIT_NS;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_lock(output int taken);
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) begin
      fail($sformatf("no lock within %0d exchanges", LOCK_LIMIT));
    end
  endtask

  task automatic run_acquire();
    int  taken;
    real rms;
    real mean;
    real peak;
    real change;

    configure();
    set_line(0, 1'b1);
    check_phantom = 1'b1;
    phantom_ns    = 500.0;
    start(1000.0);
    check_lock(taken);
    $display("servo_lock_exchanges %0d (make test: servo_acquire)", taken);
    $display("servo slew limit reached on %0d of %0d updates", slewed_updates, updates);
    if (taken < 0) return;
    updates        = 0;
    slewed_updates = 0;
    measure(RMS_EXCHANGES, rms, mean, peak, change);
    $display("servo_rms_phase_ns %0.3f (make test: servo_acquire)", rms);
    $display("servo mean %0.3f ns, peak %0.3f ns, unlocks %0d, steps %0d", mean, peak, unlocks,
             servo_steps);
    $display("servo slew limit reached on %0d of %0d updates while locked", slewed_updates,
             updates);
    if (slewed_updates * SLEW_SHARE_LIMIT > updates) begin
      fail($sformatf(
           "slew limit reached on %0d of %0d updates while locked", slewed_updates, updates));
    end
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns over limit", rms));
    if (servo_steps != 1) fail($sformatf("%0d servo steps, expected exactly one", servo_steps));
    if (unlocks != 0) fail($sformatf("lock lost %0d times", unlocks));
  endtask

  task automatic run_dr4();
    int  taken;
    int  steps_before;
    real rms;
    real mean;
    real peak;
    real change;

    configure();
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(64);

    // software jump of +1 us with about 7 client frames in flight
    steps_before  = servo_steps;
    phantom_ns    = 500.0;
    check_phantom = 1'b1;
    @(posedge clk);
    jump_valid  <= 1'b1;
    jump_amount <= ts_t'(48'(longint'(1000.0 * NS_UNITS)));
    @(posedge clk);
    jump_valid <= 1'b0;

    // the step back comes after 16 clean exchanges, and the filter must keep passing after it
    wait_exchanges(72);
    if (servo_steps != steps_before + 1) begin
      fail($sformatf("%0d servo steps after the jump, expected one", servo_steps - steps_before));
    end
    if (clean_after_jump[0] < 32) begin
      fail($sformatf("only %0d clean exchanges since the servo step", clean_after_jump[0]));
    end
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after the software jump");
    wait_exchanges(SETTLE_EXCHANGES);
    measure(256, rms, mean, peak, change);
    $display("servo_dr4 relock %0d exchanges, rms %0.3f ns, mean %0.3f ns, steps %0d", taken, rms,
             mean, servo_steps - steps_before);
    if (servo_steps != steps_before + 1) fail("second servo step");
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns after the jump", rms));
  endtask

  task automatic run_failover();
    int  taken;
    int  steps_before;
    real rms;
    real mean;
    real peak;
    real change;
    int  unlocks_before;

    configure();
    set_link(1, 30000.0, 30000.0, 40.0);
    set_line(0, 1'b1);
    set_line(1, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(128);
    measure(64, rms, mean, peak, change);
    $display("servo_failover before: rms %0.3f ns, mean %0.3f ns, largest change %0.3f ns", rms,
             mean, change);

    steps_before     = servo_steps;
    unlocks_before   = unlocks;
    watch_correction = 1'b1;
    set_line(0, 1'b0);
    measure(384, rms, mean, peak, change);
    $display("servo_failover after: rms %0.3f ns, mean %0.3f ns, peak %0.3f ns, change %0.3f ns",
             rms, mean, peak, change);
    if (failovers != 1) fail($sformatf("%0d failovers, expected one", failovers));
    if (status.active_link != 1'b1) fail("active link did not change");
    if (servo_steps != steps_before) fail("servo stepped at failover");
    if (status.holdover) fail("holdover with the other link up");
    if (unlocks != unlocks_before) fail("lock lost at failover");
    $display("servo_failover largest correction change %0d", correction_change);
    if (change > PHASE_STEP_NS) fail($sformatf("phase moved %0.3f ns in one exchange", change));
    if (correction_change > CORRECTION_STEP) begin
      fail($sformatf("correction changed by %0d in one update", correction_change));
    end
  endtask

  task automatic run_holdover();
    int          taken;
    int          steps_before;
    logic [31:0] held;
    real         rms;
    real         mean;
    real         peak;
    real         change;

    configure();
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(64);

    // link 0 fails with link 1 down, and the oscillator drifts by 2 ppm in holdover
    steps_before = servo_steps;
    set_line(0, 1'b0);
    wait_exchanges(16);
    if (!status.holdover) fail("no holdover after the link went down");
    held = nco.correction;
    set_frequency(cycle, 22.0);
    wait_exchanges(150);
    if (nco.correction != held) fail("correction moved in holdover");
    $display("servo_holdover drift %0.3f ns before failover", phase_error);

    set_line(1, 1'b1);
    wait_exchanges(16);
    if (failovers != 1) fail($sformatf("%0d failovers, expected one", failovers));
    if (status.active_link != 1'b1) fail("active link did not change");
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after failover");
    wait_exchanges(SETTLE_EXCHANGES);
    measure(256, rms, mean, peak, change);
    $display("servo_holdover relock %0d exchanges, rms %0.3f ns, mean %0.3f ns", taken, rms, mean);
    if (servo_steps != steps_before) fail("servo stepped after holdover");
    if (magnitude(mean) > 0.5) fail($sformatf("residual bias %0.3f ns", mean));
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns after holdover", rms));
  endtask

  // holdover with an unchanged oscillator, at the frequency offset of +ppm
  task automatic run_holdover_drift();
    int  taken;
    real ppm;
    real start_phase;
    real drift;

    configure();
    if ($value$plusargs("ppm=%f", ppm)) set_frequency(0, ppm);
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(SETTLE_EXCHANGES);

    start_phase = phase_error;
    set_line(0, 1'b0);
    wait_exchanges(16);
    if (!status.holdover) fail("no holdover after the link went down");
    wait_exchanges(HOLDOVER_EXCHANGES);
    drift = phase_error - start_phase;
    $display("servo_holdover_drift %0.3f ns over %0d exchanges", drift, HOLDOVER_EXCHANGES + 16);
    if (magnitude(drift) > HOLDOVER_DRIFT_NS) begin
      fail($sformatf("phase drifted %0.3f ns in holdover", drift));
    end
  endtask

  // Both links up on noise-free stamps, link p preferred. Link 1-p stops, and link p stops
  // +stop_delay exchange periods after link 1-p is down. Link 1-p alone resumes four exchange periods
  // into the holdover, while the average of link p is still fresh. The local clock moves by 12.5 ppm
  // when link p stops, which stands for the frequency error that a lock after four exchanges leaves
  // in the integrator, so the timestamp is about 2 ns off when the servo leaves holdover. Without
  // the delay link 1-p comes up within 16 exchange periods of its own last exchange.
  localparam int EXIT_RESUME_EXCHANGES = 4;
  localparam int EXIT_WAIT_EXCHANGES = 32;
  localparam int EXIT_SETTLE_EXCHANGES = 10;
  localparam int EXIT_WATCH_EXCHANGES = 96;
  localparam int FRESH_EXCHANGES = 16;
  localparam real EXIT_DRIFT_PPM = 12.5;
  localparam real EXIT_PHASE_NS = 2.0;

  // margin on LOCK_THRESHOLD for the lag of the filtered offset behind the phase
  localparam real EXIT_LOCK_MARGIN_NS = 0.5;

  task automatic run_holdover_exit();
    int     preferred;
    int     other;
    int     steps_before;
    int     failovers_before;
    int     lock_at;
    int     stop_delay;
    real    ppm;
    real    bias_ns;
    real    exit_phase;
    real    bound_ns;
    real    settle_phase;
    real    lock_phase;
    real    worst;
    longint begin_at;
    longint periods;
    longint outage_start;

    configure();
    if (!$value$plusargs("preferred=%d", preferred)) preferred = 0;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.3;
    if (!$value$plusargs("stop_delay=%d", stop_delay)) stop_delay = 0;
    other = 1 - preferred;
    servo_cfg.preferred_link = LINK_W'(preferred);
    servo_cfg.freq_exchanges = 8'd4;
    servo_cfg.lock_exchanges = 8'd4;
    set_link(0, 500.0, 500.0, 0.0);
    set_link(1, 1500.0, 1500.0, 0.0);
    set_errors(0.0);
    g_link[0].u_server.noise_ns = 0.0;
    g_link[1].u_server.noise_ns = 0.0;
    set_frequency(0, ppm);
    set_line(0, 1'b1);
    set_line(1, 1'b1);
    start(1000.0);

    // locked on link p
    begin_at = exchange_count;
    while (!(status.locked && status.active_link == LINK_W'(preferred)) &&
           exchange_count - begin_at < LOCK_LIMIT) begin
      @(posedge clk);
    end
    if (!status.locked || status.active_link != LINK_W'(preferred)) begin
      fail($sformatf("no lock on link %0d within %0d exchanges", preferred, LOCK_LIMIT));
      return;
    end

    // link 1-p down, then link p
    steps_before = servo_steps;
    set_line(other, 1'b0);
    begin_at = exchange_count;
    while (link_up(other) && exchange_count - begin_at < EXIT_WAIT_EXCHANGES) @(posedge clk);
    if (link_up(other)) fail($sformatf("link %0d still up after its frames stopped", other));
    wait_exchanges(stop_delay);
    set_line(preferred, 1'b0);
    set_frequency(cycle, ppm + EXIT_DRIFT_PPM);
    begin_at = exchange_count;
    while (!status.holdover && exchange_count - begin_at < EXIT_WAIT_EXCHANGES) @(posedge clk);
    if (!status.holdover) begin
      fail("no holdover with both links down");
      return;
    end

    // link 1-p alone resumes
    failovers_before = failovers;
    wait_exchanges(EXIT_RESUME_EXCHANGES);
    outage_start = last_exchange_cycle[other];
    set_line(other, 1'b1);
    begin_at = exchange_count;
    while (status.holdover && exchange_count - begin_at < EXIT_WAIT_EXCHANGES) @(posedge clk);
    if (status.holdover) begin
      fail($sformatf("still in holdover %0d exchanges after link %0d resumed", EXIT_WAIT_EXCHANGES,
                     other));
      return;
    end
    repeat (8) begin
      if (status.failover) break;
      @(posedge clk);
    end
    if (!status.failover) begin
      fail("no link change at the holdover exit");
      return;
    end

    // bias and link 1-p exchange at the exit
    periods    = (cycle - last_exchange_cycle[preferred]) / EXCHANGE_CYCLES;
    bias_ns    = real'($signed(u_servo.bias_q)) * UNIT_NS;
    exit_phase = error_ns(ts.now, server_units(true_time(real'(cycle))));
    $display("servo_holdover_exit link %0d up %0d exchange periods after its last exchange", other,
             (up_cycle[other] - outage_start) / EXCHANGE_CYCLES);
    $display("servo_holdover_exit on link %0d, %0d exchange periods after the last of link %0d",
             other, periods, preferred);
    $display("servo_holdover_exit phase %0.3f ns and bias %0.3f ns at the exit", exit_phase,
             bias_ns);
    if (periods >= FRESH_EXCHANGES) begin
      fail($sformatf("average of link %0d no longer fresh at the exit", preferred));
    end
    if (last_exchange_cycle[other] < up_cycle[other]) begin
      fail($sformatf("holdover left before link %0d passed an exchange", other));
    end
    if (u_servo.bias_q != '0) begin
      fail($sformatf("bias of %0.3f ns latched at the holdover exit", bias_ns));
    end

    // phase on every exchange after the exit, and while locked
    bound_ns   = real'(servo_cfg.lock_threshold) * UNIT_NS + EXIT_LOCK_MARGIN_NS;
    lock_at    = -1;
    lock_phase = 0.0;
    worst      = 0.0;
    @(posedge clk);
    while ((cycle % EXCHANGE_CYCLES) != 1) @(posedge clk);
    for (int k = 1; k <= EXIT_WATCH_EXCHANGES; k++) begin
      wait_exchanges(1);
      if (k == EXIT_SETTLE_EXCHANGES) settle_phase = phase_error;
      if (status.locked) begin
        if (lock_at < 0) begin
          lock_at    = k;
          lock_phase = phase_error;
        end
        if (magnitude(phase_error) > worst) begin
          worst = magnitude(phase_error);
        end
      end
    end
    $display("servo_holdover_exit phase %0.3f ns after %0d exchanges, lock after %0d at %0.3f ns",
             settle_phase, EXIT_SETTLE_EXCHANGES, lock_at, lock_phase);
    $display("servo_holdover_exit largest phase error while locked %0.3f ns, bound %0.3f ns", worst,
             bound_ns);
    if (lock_at < 0) begin
      fail($sformatf("no lock within %0d exchanges of the exit", EXIT_WATCH_EXCHANGES));
    end
    if (worst > bound_ns) fail($sformatf("locked with the phase %0.3f ns off", worst));
    if (magnitude(settle_phase) > EXIT_PHASE_NS) begin
      fail($sformatf("phase %0.3f ns off %0d exchanges after the exit", settle_phase,
                     EXIT_SETTLE_EXCHANGES));
    end
    if (status.active_link != LINK_W'(other)) fail($sformatf("active link left link %0d", other));
    if (failovers != failovers_before + 1) begin
      fail($sformatf("%0d link changes at the exit, expected one", failovers - failovers_before));
    end
    if (servo_steps != steps_before) fail("servo stepped after holdover");
  endtask

  // software jumps of +-200 ns, each placed a growing number of cycles after a server frame ends,
  // so that one meets every step of link 0's exchange sequence
  localparam int SWEEP_CYCLES = 24;

  task automatic run_jump_sweep();
    int  taken;
    real rms;
    real mean;
    real peak;
    real change;

    configure();
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(16);

    // Echoes of client frames sent before a jump no longer match, so each jump waits for the
    // exchanges to resume.
    for (int delay = 0; delay < SWEEP_CYCLES; delay++) begin
      @(posedge clk iff xchg[0].valid);
      @(posedge clk iff g_link[0].frame.rx_frame);
      repeat (delay) @(posedge clk);
      jump_valid  <= 1'b1;
      jump_amount <= ts_t'(48'(longint'(((delay % 2) ? -200.0 : 200.0) * NS_UNITS)));
      @(posedge clk);
      jump_valid <= 1'b0;
    end

    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after the jumps");
    wait_exchanges(SETTLE_EXCHANGES);
    measure(256, rms, mean, peak, change);
    $display("servo_jump_sweep relock %0d exchanges, rms %0.3f ns, mean %0.3f ns", taken, rms,
             mean);
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns after the jumps", rms));
  endtask

  // Link 1 preferred and both links down at reset. Link 0 comes up four frames first, the servo steps
  // on it, and it returns to link 1 once link 1 has settled. Link 1 reads 20 ns below link 0.
  localparam int RETURN_LIMIT = 30;

  // bias ramp per update, 3 x SLEW_LIMIT / 2^18 units, per unit of SLEW_LIMIT
  localparam real RAMP_UNITS = 3.0 / 262144.0;
  localparam real LOCK_MARGIN_NS = 2.0;

  task automatic run_preferred_start();
    int  taken;
    real reach;
    real rms;
    real mean;
    real peak;
    real change;

    configure();
    servo_cfg.preferred_link = 1'b1;
    set_link(1, 30000.0, 30000.0, 40.0);
    set_line(0, 1'b1);
    start(1000.0);
    wait_exchanges(4);
    set_line(1, 1'b1);
    watch_correction = 1'b1;
    wait_active(1, RETURN_LIMIT + 4, taken);
    $display("servo_preferred_start active link 1 after %0d exchanges with both lines up", taken);
    if (taken < 0) begin
      fail($sformatf("link 1 not active %0d exchanges after it came up", RETURN_LIMIT + 4));
      return;
    end
    check_lock(taken);
    if (taken < 0) return;
    if (switch_exchange.size() != 1) begin
      fail($sformatf("%0d link changes, expected one", switch_exchange.size()));
      return;
    end

    // The switch comes during the frequency estimate, so its bias shows in where the loop locks.
    // Link 0 is calibrated, and the timestamp may leave it for link 1 no faster than the bias
    // ramps to zero.
    reach = real'(exchange_count - switch_exchange[0]) * RAMP_UNITS * UNIT_NS *
        real'(servo_cfg.slew_limit) + LOCK_MARGIN_NS;
    $display("servo_preferred_start lock phase %0.3f ns, %0.3f ns reachable by the ramp",
             phase_error, reach);
    if (magnitude(phase_error) > reach) begin
      fail($sformatf("phase %0.3f ns at lock, beyond the bias ramp", phase_error));
    end
    wait_exchanges(128);
    measure(128, rms, mean, peak, change);
    $display("servo_preferred_start locked: rms %0.3f ns, largest change %0.3f ns, steps %0d", rms,
             change, servo_steps);
    if (status.active_link != 1'b1) fail("active link left link 1");
    if (failovers != 1) fail($sformatf("%0d link changes, expected one", failovers));
    if (servo_steps != 1) fail($sformatf("%0d servo steps, expected one", servo_steps));
    if (unlocks != 0) fail($sformatf("lock lost %0d times", unlocks));
    if (change > PHASE_STEP_NS) fail($sformatf("phase moved %0.3f ns in one exchange", change));
    check_switch_phase();
  endtask

  // Locked on link 0, the preferred link, with link 1 20 ns below it. Link 0 stops and the servo
  // fails over to link 1. Link 0 resumes, and the servo returns to it within 30 frame periods.
  // PREFERRED_LINK is then written to 1 while the servo runs. Every change is hitless.
  task automatic run_preferred_return();
    int  taken;
    int  steps_before;
    int  unlocks_before;
    real rms;
    real mean;
    real peak;
    real change;
    real largest;

    configure();
    set_link(1, 30000.0, 30000.0, 40.0);
    set_line(0, 1'b1);
    set_line(1, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(128);

    steps_before     = servo_steps;
    unlocks_before   = unlocks;
    watch_correction = 1'b1;
    set_line(0, 1'b0);
    measure(32, rms, mean, peak, largest);
    if (status.active_link != 1'b1 || failovers != 1) fail("no failover to link 1");

    set_line(0, 1'b1);
    wait_active(0, RETURN_LIMIT, taken);
    $display("servo_preferred_return back on link 0 after %0d frame periods", taken);
    if (taken < 0) fail($sformatf("link 0 not active %0d frame periods after it resumed",
                                  RETURN_LIMIT));
    measure(64, rms, mean, peak, change);
    largest = (change > largest) ? change : largest;
    if (status.active_link != 1'b0) fail("active link left link 0");
    if (failovers != 2) fail($sformatf("%0d link changes, expected two", failovers));

    // preference written while running, with both links up
    servo_cfg.preferred_link = 1'b1;
    measure(64, rms, mean, peak, change);
    largest = (change > largest) ? change : largest;
    $display("servo_preferred_return largest phase change %0.3f ns, correction change %0d",
             largest, correction_change);
    if (status.active_link != 1'b1) fail("servo did not take link 1 once it was preferred");
    if (failovers != 3) fail($sformatf("%0d link changes, expected three", failovers));
    if (servo_steps != steps_before) fail("servo stepped at a link change");
    if (status.holdover) fail("holdover with a link up");
    if (unlocks != unlocks_before) fail("lock lost at a link change");
    if (largest > PHASE_STEP_NS) fail($sformatf("phase moved %0.3f ns in one exchange", largest));
    if (correction_change > CORRECTION_STEP) begin
      fail($sformatf("correction changed by %0d in one update", correction_change));
    end
    check_switch_phase();
  endtask

  task automatic run_resume();
    int  taken;
    int  unlocks_before;
    real rms;
    real mean;
    real peak;
    real change;

    // link 1 is preferred but down, and the frequency estimate is off
    configure();
    servo_cfg.preferred_link = 1'b1;
    servo_cfg.freq_exchanges = 8'd1;
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    if (status.active_link != 1'b0) fail("servo did not take link 0");
    wait_exchanges(32);

    // holdover, then the same link returns
    set_line(0, 1'b0);
    wait_exchanges(16);
    if (!status.holdover) fail("no holdover after the link went down");
    wait_exchanges(48);
    set_line(0, 1'b1);
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after the link returned");
    if (status.holdover) fail("still in holdover");
    if (status.active_link != 1'b0) fail("active link changed");

    // disabled, the timestamp free-runs at the nominal rate
    servo_cfg.servo_enable = 1'b0;
    wait_exchanges(1);
    if (nco.correction != '0 || status.state != SERVO_FREE) fail("servo not idle when disabled");
    wait_exchanges(8);
    servo_cfg.servo_enable = 1'b1;
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after enable");
    wait_exchanges(SETTLE_EXCHANGES);
    measure(256, rms, mean, peak, change);
    $display("servo_resume relock %0d exchanges, rms %0.3f ns, mean %0.3f ns, steps %0d", taken,
             rms, mean, servo_steps);
    if (failovers != 0) fail($sformatf("%0d failovers, expected none", failovers));
    if (servo_steps != 1) fail($sformatf("%0d servo steps, expected one", servo_steps));
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns after enable", rms));

    // a 10 ppm frequency step pulls the track loop out of lock, and acquisition takes over
    set_frequency(cycle, 30.0);
    unlocks_before = unlocks;
    wait_exchanges(64);
    if (unlocks == unlocks_before) fail("lock held through a 10 ppm step");
    wait_lock(LOCK_LIMIT, taken);
    if (taken < 0) fail("no lock after the frequency step");
    $display("servo_resume relock after a frequency step %0d exchanges", taken);
  endtask

  // Once the loop is locked and its gains have settled, queueing spikes hold back a share of the
  // frames on each path (+spike_path=forward, reverse or both). With 200 to 500 ns on 5% of each
  // path's frames, about one exchange in ten is raised by 100 to 500 ns. A single such exchange
  // taken by the loop would move the phase by about 1.1 ns in one exchange at the slew limit, and
  // lift the filtered offset past 4 x LOCK_THRESHOLD.
  localparam int OUTLIER_EXCHANGES = 256;

  // fewer spiked exchanges than this would leave the filter untested
  localparam int OUTLIER_MIN_SPIKED = 8;

  task automatic run_outliers();
    int    taken;
    int    steps_before;
    int    unlocks_before;
    int    spiked;
    int    stopped;
    int    stopped_clean;
    real   least;
    real   most;
    real   rate;
    real   rms;
    real   mean;
    real   peak;
    real   change;
    string path;

    if (!$value$plusargs("spike_ns=%f", least)) least = 200.0;
    if (!$value$plusargs("spike_max_ns=%f", most)) most = 500.0;
    if (!$value$plusargs("spike_rate=%f", rate)) rate = 0.05;
    if (!$value$plusargs("spike_path=%s", path)) path = "both";
    if (path != "forward" && path != "reverse" && path != "both") begin
      fail($sformatf("unknown spike path %s", path));
      return;
    end

    configure();
    set_line(0, 1'b1);
    start(1000.0);
    check_lock(taken);
    if (taken < 0) return;
    wait_exchanges(SETTLE_EXCHANGES);

    steps_before   = servo_steps;
    unlocks_before = unlocks;
    spiked         = spiked_exchanges[0];
    stopped        = rejected[0];
    stopped_clean  = unspiked_rejected[0];
    set_spikes(0, least, most, rate, path != "reverse", path != "forward");
    measure(OUTLIER_EXCHANGES, rms, mean, peak, change);
    set_spikes(0, 0.0, 0.0, 0.0, 1'b0, 1'b0);
    spiked        = spiked_exchanges[0] - spiked;
    stopped       = rejected[0] - stopped;
    stopped_clean = unspiked_rejected[0] - stopped_clean;

    $display("servo_outliers %0d of %0d exchanges spiked by %0.0f to %0.0f ns (%s)", spiked,
             OUTLIER_EXCHANGES, least, most, path);
    $display("servo_outliers %0d rejected, %0d of them unspiked", stopped, stopped_clean);
    $display("servo_outliers rms %0.3f ns, mean %0.3f ns, peak %0.3f ns, largest change %0.3f ns",
             rms, mean, peak, change);
    $display("servo_outliers unlocks %0d, steps %0d", unlocks - unlocks_before,
             servo_steps - steps_before);
    if (spiked < OUTLIER_MIN_SPIKED) fail($sformatf("only %0d spiked exchanges", spiked));
    if (stopped - stopped_clean < spiked) begin
      fail($sformatf("%0d of %0d spiked exchanges rejected", stopped - stopped_clean, spiked));
    end
    if (rms > RMS_LIMIT_NS) fail($sformatf("RMS phase error %0.3f ns under spikes", rms));
    if (change > PHASE_STEP_NS) fail($sformatf("phase moved %0.3f ns in one exchange", change));
    if (servo_steps != steps_before) fail("servo stepped under spikes");
    if (unlocks != unlocks_before || !status.locked) fail("lock lost under spikes");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string  scenario;
    longint limit;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "acquire";
    trace = $test$plusargs("trace");
    test_name = {"servo_", scenario};
    void'($value$plusargs("test=%s", test_name));
    case (scenario)
      "acquire":        run_acquire();
      "dr4":            run_dr4();
      "failover":       run_failover();
      "holdover":       run_holdover();
      "resume":         run_resume();
      "holdover_drift": run_holdover_drift();
      "jump_sweep":     run_jump_sweep();
      "preferred_start": run_preferred_start();
      "preferred_return": run_preferred_return();
      "holdover_exit":    run_holdover_exit();
      "outliers":         run_outliers();
      default:          fail($sformatf("unknown scenario %s", scenario));
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %0d errors", test_name, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("timeout_cycles=%d", limit)) limit = 64'd12_000_000;
    while (cycle < limit) @(posedge clk);
    $display("FAIL %s watchdog at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
