// =============================================================================
// ftr_pdet_tb.sv
// Correlator testbench with a behavioural detector
// =============================================================================

`timescale 1ns / 1ps

module ftr_pdet_tb;
  import ftr_pkg::*;

  localparam int CHANNELS = 32;
  localparam int STREAM_MAX = 12288;
  localparam int PULSE_SPAN = 8;
  localparam real ROLLOFF = 0.25;
  localparam int PDET_SHIFT = 6;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int PAUSE_CYCLES = 6;
  localparam int LATE_CLOSE_DELAY = 3;
  localparam int FIRST_OFFSET = 2 * PDET_SYMS - 2;
  localparam int END_OFFSET = 2 * PDET_SYMS - 3;
  localparam int COLLISION_GAP = 4;
  localparam int FRACTION_ONE = 1 << IDX_FRAC_W;
  localparam int REFINE_HALF = FRACTION_ONE / 2;
  localparam real PI = 3.141592653589793;
  localparam real AMPLITUDE = 4096.0;
  localparam real NO_TRUTH = -1.0e9;
  localparam real INTEGER_TOLERANCE = 0.06;
  localparam real FRACTION_TOLERANCE = 0.15;
  // The parabola through |corr|^2 is biased by up to 0.068 sample at roll-off 0.25.
  localparam real CLEAN_TOLERANCE = 0.12;

  // default thresholds
  localparam int ENERGY_THR = 1000;
  localparam int PEAK_THR = 64;
  localparam int COLLISION_THR = 64;

  typedef enum int {
    ORDER_ROUND_ROBIN,
    ORDER_RANDOM,
    ORDER_PRIORITY
  } order_e;

  typedef enum int {
    WINDOW_WAITING,
    WINDOW_OPEN,
    WINDOW_CLOSED,
    WINDOW_DONE
  } window_state_e;

  class window_c;
    int                              channel;
    int                              start;
    int                              stop;
    logic          [2*PDET_SYMS-1:0] reference;
    int                              energy_thr         = ENERGY_THR;
    int                              peak_thr           = PEAK_THR;
    int                              collision_thr      = COLLISION_THR;
    int                              deadline           = -1;
    bit                              late_close         = 1'b0;
    int                              late_delay         = LATE_CLOSE_DELAY;
    int                              want_found         = -1;
    int                              want_no_energy     = -1;
    int                              want_out_of_window = -1;
    int                              want_collision     = -1;
    real                             true_pos           = NO_TRUTH;
    real                             tolerance          = 0.0;
    window_state_e                   state              = WINDOW_WAITING;
    int                              last;
    int                              open_at            = -1;
    int                              first;
    longint                          closed_cycle;
  endclass

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;

  string  test_name;
  bit     verbose;
  longint cycle = 0;
  int     errors = 0;
  int     records = 0;
  longint latency_min = 1 << 30;
  longint latency_max = 0;

  always @(posedge clk) cycle <= cycle + 1;

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS_MAX)
  ) cfg ();
  ftr_beat_if filtered ();
  ftr_win_if win ();

  assign cfg.pdet_shift = 3'(PDET_SHIFT);

  ftr_pdet #(
      .CHANNELS(CHANNELS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .filtered(filtered),
      .win     (win)
  );

  // ===========================================================================
  // Sample streams
  // ===========================================================================

  real         wave_i                    [CHANNELS] [STREAM_MAX];
  real         wave_q                    [CHANNELS] [STREAM_MAX];
  int          stream_i                  [CHANNELS] [STREAM_MAX];
  int          stream_q                  [CHANNELS] [STREAM_MAX];
  int          stream_len                [CHANNELS];
  int unsigned stream_base               [CHANNELS];
  int          sent                      [CHANNELS];
  int          forget                    [CHANNELS];
  int          gap                       [CHANNELS];
  longint      last_beat                 [CHANNELS];
  int          pause_left                [CHANNELS];
  window_c     windows                   [CHANNELS] [         $];
  int          head                      [CHANNELS];
  int          window_count = 0;

  order_e      order = ORDER_ROUND_ROBIN;
  int          idle_percent = 0;
  int          rr_next = 0;
  longint      reset_cycle = -1;

  function automatic real raised_cosine(input real t);
    real x;
    real denominator;
    if (t == 0.0) begin
      return 1.0;
    end
    x = PI * t;
    denominator = 1.0 - (2.0 * ROLLOFF * t) ** 2;
    if ((denominator < 1.0e-9) && (denominator > -1.0e-9)) begin
      return (PI / 4.0) * $sin(PI / (2.0 * ROLLOFF)) / (PI / (2.0 * ROLLOFF));
    end
    return ($sin(x) / x) * $cos(ROLLOFF * x) / denominator;
  endfunction

  function automatic logic [2*PDET_SYMS-1:0] random_reference();
    return {$urandom, $urandom};
  endfunction

  // Reference whose autocorrelation at the given symbol lag is at most 2 in magnitude (the peak
  // is 64), so copies of it that far apart add as their amplitudes say. Scenarios that depend on
  // such a sum would otherwise pass or fail with the draw.
  function automatic logic [2*PDET_SYMS-1:0] quiet_reference(input int lag);
    logic [2*PDET_SYMS-1:0] reference;
    int sum_i;
    int sum_q;
    do begin
      reference = random_reference();
      sum_i = 0;
      sum_q = 0;
      for (int m = lag; m < PDET_SYMS; m++) begin
        int a1;
        int b1;
        int a0;
        int b0;
        a1 = 1 - 2 * int'(reference[2*m]);
        b1 = 1 - 2 * int'(reference[2*m+1]);
        a0 = 1 - 2 * int'(reference[2*(m-lag)]);
        b0 = 1 - 2 * int'(reference[2*(m-lag)+1]);
        sum_i += a1 * a0 + b1 * b0;
        sum_q += a1 * b0 - b1 * a0;
      end
    end while (sum_i * sum_i + sum_q * sum_q > 4);
    return reference;
  endfunction

  // Raised-cosine shaped QPSK burst with symbol 0 centred on offset tau (samples).
  function automatic void add_burst(input int channel, input real tau, input real amplitude,
                                    input real phase, input logic [2*PDET_SYMS-1:0] reference,
                                    input int data_symbols);
    int symbols = PDET_SYMS + data_symbols;
    for (int symbol = 0; symbol < symbols; symbol++) begin
      int  code;
      real point_i;
      real point_q;
      real rotated_i;
      real rotated_q;
      real centre;
      code = (symbol < PDET_SYMS) ? int'(reference[2*symbol+:2]) : int'($urandom_range(3));
      point_i = ((code & 1) != 0) ? -amplitude : amplitude;
      point_q = ((code & 2) != 0) ? -amplitude : amplitude;
      rotated_i = point_i * $cos(phase) - point_q * $sin(phase);
      rotated_q = point_i * $sin(phase) + point_q * $cos(phase);
      centre = tau + 2.0 * symbol;
      for (
          int offset = int'($floor(centre)) - 2 * PULSE_SPAN;
          offset <= int'($ceil(centre)) + 2 * PULSE_SPAN;
          offset++
      ) begin
        if (offset >= 0 && offset < STREAM_MAX) begin
          real weight;
          weight = raised_cosine((offset - centre) / 2.0);
          wave_i[channel][offset] += weight * rotated_i;
          wave_q[channel][offset] += weight * rotated_q;
        end
      end
    end
  endfunction

  // Unshaped preamble: the reference points alone, on every second sample from offset first.
  function automatic void add_points(input int channel, input int first, input real amplitude,
                                     input logic [2*PDET_SYMS-1:0] reference);
    for (int symbol = 0; symbol < PDET_SYMS; symbol++) begin
      wave_i[channel][first+2*symbol] += reference[2*symbol] ? -amplitude : amplitude;
      wave_q[channel][first+2*symbol] += reference[2*symbol+1] ? -amplitude : amplitude;
    end
  endfunction

  function automatic void add_noise(input int channel, input int first, input int count,
                                    input int sigma);
    int seed = int'($urandom);
    for (int offset = first; offset < first + count && offset < STREAM_MAX; offset++) begin
      wave_i[channel][offset] += real'($dist_normal(seed, 0, sigma));
      wave_q[channel][offset] += real'($dist_normal(seed, 0, sigma));
    end
  endfunction

  function automatic int quantize(input real value);
    longint rounded = longint'(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return int'(rounded);
  endfunction

  task automatic finish_stream(input int channel, input int length, input int unsigned base);
    stream_len[channel]  = length;
    stream_base[channel] = base;
    for (int offset = 0; offset < length; offset++) begin
      stream_i[channel][offset] = quantize(wave_i[channel][offset]);
      stream_q[channel][offset] = quantize(wave_q[channel][offset]);
    end
  endtask

  function automatic window_c add_window(input int channel, input int start, input int stop,
                                         input logic [2*PDET_SYMS-1:0] reference);
    window_c window = new();
    window.channel   = channel;
    window.start     = start;
    window.stop      = stop;
    window.reference = reference;
    windows[channel].push_back(window);
    window_count++;
    return window;
  endfunction

  // ===========================================================================
  // Behavioural detector
  // ===========================================================================

  function automatic int narrow(input int value);
    int shifted = value >>> PDET_SHIFT;
    if (shifted > 127) return 127;
    if (shifted < -128) return -128;
    return shifted;
  endfunction

  function automatic void sample8(input int channel, input int offset, output int i, output int q);
    if (offset < 0 || offset < forget[channel] || offset >= sent[channel]) begin
      i = 0;
      q = 0;
    end else begin
      i = narrow(stream_i[channel][offset]);
      q = narrow(stream_q[channel][offset]);
    end
  endfunction

  typedef struct {
    longint magnitude;
    longint energy;
    int     corr_i;
    int     corr_q;
    int     first_i;
    int     first_q;
    int     second_i;
    int     second_q;
  } position_t;

  function automatic position_t correlate(input window_c window, input int position);
    position_t result;
    result = '{default: 0};
    for (int symbol = 0; symbol < PDET_SYMS; symbol++) begin
      int i;
      int q;
      int a;
      int b;
      int term_i;
      int term_q;
      sample8(window.channel, position + 2 * symbol, i, q);
      a = window.reference[2*symbol] ? -1 : 1;
      b = window.reference[2*symbol+1] ? -1 : 1;
      term_i = a * i + b * q;
      term_q = a * q - b * i;
      if (symbol < PDET_SYMS / 2) begin
        result.first_i += term_i;
        result.first_q += term_q;
      end else begin
        result.second_i += term_i;
        result.second_q += term_q;
      end
      result.energy += longint'(i * i + q * q);
    end
    result.corr_i = result.first_i + result.second_i;
    result.corr_q = result.first_q + result.second_q;
    result.magnitude = longint'(result.corr_i) * result.corr_i + longint'(result.corr_q) * result.corr_q;
    return result;
  endfunction

  function automatic det_t expected_record(input window_c window, output int best_offset);
    det_t      record;
    int        count;
    int        best;
    position_t positions  [$];
    longint    left;
    longint    right;
    longint    second;
    logic      at_edge;
    logic      above;
    logic      energy_ok;
    longint    energy_max;
    int        low;

    record = '0;
    count  = window.stop - window.start;
    if (window.last - END_OFFSET - window.start < count) begin
      count = window.last - END_OFFSET - window.start;
    end
    if (count < 0) begin
      count = 0;
    end
    // an open after the window start searches only the positions of later beats
    low = window.first - window.start;
    for (int index = 0; index < count; index++) begin
      positions.push_back(correlate(window, window.start + index));
    end

    if (verbose) begin
      foreach (positions[index]) begin
        $display("channel %0d position %0d magnitude %0d energy %0d", window.channel,
                 window.start + index, positions[index].magnitude, positions[index].energy);
      end
    end

    best_offset = window.start;
    record.peak_index = stream_base[window.channel] + 32'(window.start);
    if (count <= low) begin
      record.no_energy = 1'b1;
      return record;
    end

    // best: the first largest |corr|^2 among the positions above the peak threshold
    best = -1;
    energy_max = 0;
    for (int index = low; index < count; index++) begin
      above = 4 * positions[index].magnitude > longint'(window.peak_thr) * positions[index].energy;
      if (above && (best < 0 || positions[index].magnitude > positions[best].magnitude)) begin
        best = index;
      end
      if (positions[index].energy > energy_max) begin
        energy_max = positions[index].energy;
      end
    end
    record.no_energy = energy_max < window.energy_thr;
    if (best < 0) begin
      return record;
    end

    second = 0;
    for (int index = low; index < count; index++) begin
      if ((index - best >= COLLISION_GAP || best - index >= COLLISION_GAP)
          && positions[index].magnitude > second) begin
        second = positions[index].magnitude;
      end
    end

    best_offset = window.start + best;
    at_edge = (best == low) || (best == count - 1);
    energy_ok = positions[best].energy >= window.energy_thr;

    record.found = energy_ok;
    record.out_of_window = record.found && at_edge;
    record.collision = record.found
        && (second * 256 > longint'(window.collision_thr) * positions[best].magnitude);
    record.peak_index = stream_base[window.channel] + 32'(best_offset);
    record.corr.i = CORR_W'(positions[best].corr_i);
    record.corr.q = CORR_W'(positions[best].corr_q);
    record.corr_first.i = CORR_W'(positions[best].first_i);
    record.corr_first.q = CORR_W'(positions[best].first_q);
    record.corr_second.i = CORR_W'(positions[best].second_i);
    record.corr_second.q = CORR_W'(positions[best].second_q);
    record.energy = ENERGY_W'(positions[best].energy);

    // fraction = 0.5 (m[+1] - m[-1]) / (2 m[0] - m[-1] - m[+1]), rounded to 1/8192
    if (!at_edge) begin
      longint numerator;
      longint denominator;
      longint scaled;
      left = positions[best-1].magnitude;
      right = positions[best+1].magnitude;
      numerator = right - left;
      denominator = 2 * positions[best].magnitude - left - right;
      scaled = ((numerator < 0 ? -numerator : numerator) * FRACTION_ONE + denominator)
          / (2 * denominator);
      if (numerator < 0) begin
        record.refine = (scaled > REFINE_HALF) ? -REFINE_W'(REFINE_HALF) : -REFINE_W'(scaled);
      end else begin
        record.refine = (scaled >= REFINE_HALF) ? REFINE_W'(REFINE_HALF - 1) : REFINE_W'(scaled);
      end
    end
    return record;
  endfunction

  // ===========================================================================
  // Record checks
  // ===========================================================================

  function automatic void check_flag(input string name, input window_c window, input int wanted,
                                     input logic seen);
    if (wanted >= 0 && seen !== wanted[0]) begin
      $error("channel %0d window [%0d, %0d): scenario expects %s = %0d, model gives %0b",
             window.channel, window.start, window.stop, name, wanted, seen);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && win.det_valid) begin
      int      channel;
      window_c window;
      det_t    expected;
      int      best_offset;

      channel = int'(win.det_channel);
      window  = null;
      if (channel < CHANNELS && head[channel] < windows[channel].size()) begin
        window = windows[channel][head[channel]];
      end
      if (window == null || window.state != WINDOW_CLOSED) begin
        $error("record for channel %0d without a closed window", channel);
        errors++;
      end else begin
        expected = expected_record(window, best_offset);
        if (win.det !== expected) begin
          $error("channel %0d window [%0d, %0d): record %p, expected %p", channel, window.start,
                 window.stop, win.det, expected);
          errors++;
        end
        check_flag("found", window, window.want_found, expected.found);
        check_flag("no_energy", window, window.want_no_energy, expected.no_energy);
        check_flag("out_of_window", window, window.want_out_of_window, expected.out_of_window);
        check_flag("collision", window, window.want_collision, expected.collision);
        if (window.true_pos != NO_TRUTH && expected.found) begin
          real estimate;
          estimate = real'(best_offset) + real'(win.det.refine) / FRACTION_ONE;
          if ((estimate - window.true_pos > window.tolerance)
              || (window.true_pos - estimate > window.tolerance)) begin
            $error("channel %0d: peak at %0.4f, burst at %0.4f", channel, estimate,
                   window.true_pos);
            errors++;
          end
        end
        // the last beat is on the port in the cycle after the one it was driven in
        if (!window.late_close && window.deadline < 0) begin
          longint latency;
          latency = cycle - window.closed_cycle - 1;
          latency_min = (latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
        end
        window.state = WINDOW_DONE;
        head[channel]++;
        records++;
      end
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================

  function automatic window_c current(input int channel);
    if (head[channel] < windows[channel].size()) begin
      return windows[channel][head[channel]];
    end
    return null;
  endfunction

  function automatic bit eligible(input int channel);
    window_c window = current(channel);
    if (sent[channel] >= stream_len[channel] || pause_left[channel] != 0) begin
      return 1'b0;
    end
    if (cycle - last_beat[channel] < gap[channel]) begin
      return 1'b0;
    end
    if (window != null) begin
      if (window.state != WINDOW_OPEN && window.open_at < 0
          && sent[channel] >= window.start + FIRST_OFFSET) begin
        return 1'b0;
      end
      if (window.state != WINDOW_OPEN && window.open_at >= 0 && sent[channel] >= window.open_at)
      begin
        return 1'b0;
      end
      if (window.state == WINDOW_OPEN && window.deadline >= 0 && sent[channel] > window.deadline)
      begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_done();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (head[channel] < windows[channel].size()) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    filtered.valid <= 1'b0;
    win.open_valid <= 1'b0;
    win.close_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      window_c window = current(channel);
      forget[channel] = sent[channel];
      pause_left[channel] = 0;
      if (window != null && window.state != WINDOW_WAITING) begin
        window.state = WINDOW_DONE;
        head[channel]++;
      end
    end
    rst_n <= 1'b1;
  endtask

  task automatic drive();
    longint start_cycle = cycle;
    while (!all_done() || (reset_cycle >= 0 && cycle - start_cycle < reset_cycle)) begin
      int opened;
      int closing;
      int chosen;
      int candidates[$];

      @(posedge clk);
      candidates.delete();
      if (reset_cycle >= 0 && cycle - start_cycle == reset_cycle) begin
        apply_reset(4);
        reset_cycle = -1;
        continue;
      end

      // one open per cycle
      opened = -1;
      for (int offset = 0; offset < CHANNELS && opened < 0; offset++) begin
        int      channel = (int'(cycle) + offset) % CHANNELS;
        window_c window = current(channel);
        if (window != null && window.state == WINDOW_WAITING
            && (window.open_at < 0 || sent[channel] >= window.open_at)) begin
          opened = channel;
          window.state = WINDOW_OPEN;
          window.first = (sent[channel] - FIRST_OFFSET > window.start) ?
              sent[channel] - FIRST_OFFSET : window.start;
          win.open_channel <= CHANNEL_W'(channel);
          win.open_start <= stream_base[channel] + 32'(window.start);
          win.open_stop <= stream_base[channel] + 32'(window.stop);
          win.open_reference <= window.reference;
          win.open_energy_thr <= 16'(window.energy_thr);
          win.open_peak_thr <= 8'(window.peak_thr);
          win.open_collision_thr <= 8'(window.collision_thr);
        end
      end
      win.open_valid <= (opened >= 0);

      // one close per cycle: a deadline after a quiet pause, or a late close after a natural end
      closing = -1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        window_c window = current(channel);
        if (pause_left[channel] > 1) begin
          pause_left[channel]--;
        end else if (pause_left[channel] == 1 && closing < 0) begin
          closing = channel;
          pause_left[channel] = 0;
          window.state = WINDOW_CLOSED;
          window.last = window.deadline;
        end else if (closing < 0 && window != null && window.state == WINDOW_CLOSED
                     && window.late_close && cycle - window.closed_cycle == window.late_delay)
        begin
          // A close one cycle after the last beat still reaches the window before that beat.
          closing = channel;
          if (window.late_delay == 1) begin
            window.last--;
          end
        end
      end
      win.close_valid   <= (closing >= 0);
      win.close_channel <= CHANNEL_W'((closing >= 0) ? closing : 0);

      // one beat per cycle
      chosen = -1;
      if ($urandom_range(99) >= idle_percent) begin
        for (int offset = 0; offset < CHANNELS; offset++) begin
          int channel = (order == ORDER_PRIORITY) ? offset : (rr_next + offset) % CHANNELS;
          if (channel != opened && eligible(channel)) begin
            candidates.push_back(channel);
          end
        end
        if (candidates.size() != 0) begin
          chosen = (order == ORDER_RANDOM) ? candidates[$urandom_range(candidates.size()-1)] :
              candidates[0];
        end
      end
      filtered.valid <= (chosen >= 0);
      if (chosen >= 0) begin
        window_c window = current(chosen);
        int      offset = sent[chosen];
        rr_next = (chosen + 1) % CHANNELS;
        filtered.beat.channel <= CHANNEL_W'(chosen);
        filtered.beat.sync <= 1'b0;
        filtered.beat.index <= stream_base[chosen] + 32'(offset);
        filtered.beat.iq.i <= SAMPLE_W'(stream_i[chosen][offset]);
        filtered.beat.iq.q <= SAMPLE_W'(stream_q[chosen][offset]);
        sent[chosen]++;
        last_beat[chosen] = cycle;
        if (window != null && window.state == WINDOW_OPEN) begin
          if (offset >= window.stop + END_OFFSET) begin
            window.state = WINDOW_CLOSED;
            window.last = offset;
            window.closed_cycle = cycle;
          end else if (offset == window.deadline) begin
            pause_left[chosen] = PAUSE_CYCLES;
          end
        end
      end
    end

    filtered.valid  <= 1'b0;
    win.open_valid  <= 1'b0;
    win.close_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic window_c burst_window(input int channel, input int start, input int stop,
                                           input real tau, input real amplitude);
    logic [2*PDET_SYMS-1:0] reference = random_reference();
    window_c window;
    add_burst(channel, tau, amplitude, 2.0 * PI * $urandom_range(999) / 1000.0, reference, 32);
    window = add_window(channel, start, stop, reference);
    window.true_pos = tau;
    return window;
  endfunction

  task automatic scenario_single();
    window_c window;
    window = burst_window(3, 1000, 1200, 1100.0, AMPLITUDE);
    window.want_found = 1;
    window.want_out_of_window = 0;
    window.want_collision = 0;
    window.tolerance = INTEGER_TOLERANCE;
    window = burst_window(3, 1400, 1416, 1407.0, 0.6 * AMPLITUDE);
    window.want_found = 1;
    window.want_collision = 0;
    window.tolerance = INTEGER_TOLERANCE;
    add_noise(3, 0, 2000, 100);
    finish_stream(3, 2000, 32'd0);

    // a burst strong enough to saturate the 8-bit samples
    window = burst_window(18, 300, 500, 377.0, 2.5 * AMPLITUDE);
    window.want_found = 1;
    window.tolerance = FRACTION_TOLERANCE;
    finish_stream(18, 800, 32'd4000);

    // the widest initial-ranging window, 2,048 positions
    window = burst_window(19, 100, 2148, 1800.25, AMPLITUDE);
    window.want_found = 1;
    window.want_out_of_window = 0;
    window.tolerance = FRACTION_TOLERANCE;
    add_noise(19, 0, 2400, 300);
    finish_stream(19, 2400, 32'd0);

    // a window across the 2^32 index wrap
    window = burst_window(17, 300, 500, 412.0, AMPLITUDE);
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    finish_stream(17, 800, 32'hFFFF_FE80);
  endtask

  task automatic scenario_fraction();
    real fractions[8] = '{0.125, 0.25, 0.375, 0.5, -0.125, -0.25, -0.375, 0.0625};
    for (int channel = 0; channel < 8; channel++) begin
      for (int burst = 0; burst < 4; burst++) begin
        window_c window;
        int      start = 200 + 400 * burst;
        real     tau = start + 60 + burst * 7 + fractions[(channel+burst)%8];
        window = burst_window(channel, start, start + 128, tau, AMPLITUDE);
        window.want_found = 1;
        window.want_out_of_window = 0;
        window.tolerance = CLEAN_TOLERANCE;
      end
      finish_stream(channel, 1900, 32'(channel * 100000));
    end
  endtask

  task automatic scenario_no_energy();
    window_c window;
    window = add_window(9, 100, 300, random_reference());
    window.want_found = 0;
    window.want_no_energy = 1;
    add_noise(10, 0, 1000, 40);
    window = add_window(10, 100, 300, random_reference());
    window.want_found = 0;
    window.want_no_energy = 1;
    add_burst(11, 80.0, AMPLITUDE, 0.3, random_reference(), 200);
    // data without the preamble: energy but no peak above half the normalized maximum
    window = add_window(11, 150, 350, random_reference());
    window.peak_thr = 128;
    window.want_found = 0;
    window.want_no_energy = 0;
    finish_stream(9, 1000, 32'd5000);
    finish_stream(10, 1000, 32'd0);
    finish_stream(11, 1000, 32'd77);
  endtask

  task automatic scenario_collision();
    window_c window;
    logic [2*PDET_SYMS-1:0] reference;

    // 20 symbols apart, the first stronger
    reference = random_reference();
    add_burst(4, 300.0, AMPLITUDE, 0.2, reference, 40);
    add_burst(4, 340.0, 0.7 * AMPLITUDE, 1.3, reference, 40);
    window = add_window(4, 250, 450, reference);
    window.want_found = 1;
    window.want_collision = 1;
    window.true_pos = 300.0;
    window.tolerance = 2 * FRACTION_TOLERANCE;

    // more than a preamble apart, the second stronger
    reference = random_reference();
    add_burst(5, 300.0, 0.6 * AMPLITUDE, 0.7, reference, 40);
    add_burst(5, 390.0, AMPLITUDE, 2.1, reference, 40);
    window = add_window(5, 250, 450, reference);
    window.want_found = 1;
    window.want_collision = 1;
    window.true_pos = 390.0;
    window.tolerance = 2 * FRACTION_TOLERANCE;

    // a single burst in a contention window of 16 positions
    window = burst_window(6, 292, 308, 300.0, AMPLITUDE);
    window.want_found = 1;
    window.want_collision = 0;
    window.tolerance = INTEGER_TOLERANCE;

    // two bursts in a contention window, 6 samples apart
    reference = random_reference();
    add_burst(7, 298.0, AMPLITUDE, 0.0, reference, 40);
    add_burst(7, 304.0, 0.8 * AMPLITUDE, 2.5, reference, 40);
    window = add_window(7, 292, 308, reference);
    window.want_found = 1;
    window.want_collision = 1;

    // a weaker burst two symbols ahead of the main one, reached while the main lobe rises
    reference = random_reference();
    add_burst(8, 300.0, 0.65 * AMPLITUDE, 0.4, reference, 40);
    add_burst(8, 304.0, AMPLITUDE, 0.4, reference, 40);
    window = add_window(8, 292, 308, reference);
    window.want_found = 1;
    window.want_collision = 1;

    // a weaker burst exactly two symbols after the main one
    reference = random_reference();
    add_burst(9, 300.0, AMPLITUDE, 0.4, reference, 40);
    add_burst(9, 304.0, 0.65 * AMPLITUDE, 0.4, reference, 40);
    window = add_window(9, 292, 308, reference);
    window.want_found = 1;
    window.want_collision = 1;

    // three unshaped preambles 1.5 symbols apart, rising, so the main peak moves by three
    // positions twice and the collision is only seen six positions back
    reference = quiet_reference(3);
    add_points(10, 297, 0.6 * AMPLITUDE, reference);
    add_points(10, 300, 0.7 * AMPLITUDE, reference);
    add_points(10, 303, AMPLITUDE, reference);
    window = add_window(10, 292, 308, reference);
    window.want_found = 1;
    window.want_collision = 1;

    // a weak matching burst after a strong transmission with another preamble: the stronger
    // positions stay below the peak threshold, so the weak burst is the peak. The transmission
    // ends, tail included, before the weak burst starts. At a peak threshold of 128 a random
    // cross-correlation would need 16 times its mean power to pass, while at the default of 64
    // one draw in about fifty passed it.
    reference = random_reference();
    add_burst(11, 260.0, AMPLITUDE, 0.9, random_reference(), 24);
    add_burst(11, 400.5, 0.25 * AMPLITUDE, 2.0, reference, 40);
    window = add_window(11, 250, 450, reference);
    window.peak_thr = 128;
    window.want_found = 1;
    window.want_collision = 1;
    window.true_pos = 400.5;
    window.tolerance = 2 * FRACTION_TOLERANCE;

    for (int channel = 4; channel < 12; channel++) begin
      add_noise(channel, 0, 800, 150);
      finish_stream(channel, 800, 32'(channel << 20));
    end
  endtask

  task automatic scenario_edge();
    window_c window;
    // burst one sample before the first position
    window = burst_window(12, 300, 400, 299.0, AMPLITUDE);
    window.want_found = 1;
    window.want_out_of_window = 1;
    window.true_pos = NO_TRUTH;
    // burst one sample after the last position
    window = burst_window(13, 300, 400, 400.0, AMPLITUDE);
    window.want_found = 1;
    window.want_out_of_window = 1;
    window.true_pos = NO_TRUTH;
    // burst well inside
    window = burst_window(14, 300, 400, 350.5, AMPLITUDE);
    window.want_found = 1;
    window.want_out_of_window = 0;
    window.tolerance = FRACTION_TOLERANCE;
    for (int channel = 12; channel < 15; channel++) begin
      finish_stream(channel, 700, 32'd1000);
    end
  endtask

  task automatic scenario_channels();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      window_c window;
      window = burst_window(channel, 200, 300,
                            210.0 + $urandom_range(80) + 0.25 * $urandom_range(3), AMPLITUDE);
      window.want_found = 1;
      window.tolerance = FRACTION_TOLERANCE;
      // every fourth channel closes by deadline, several in the same cycles
      if (channel % 4 == 1) begin
        window = burst_window(channel, 400, 500, 410.0 + $urandom_range(40), 0.8 * AMPLITUDE);
        window.deadline = 400 + FIRST_OFFSET + 60 + (channel % 3);
      end else begin
        window = burst_window(channel, 400, 500, 410.0 + $urandom_range(80), 0.8 * AMPLITUDE);
      end
      window.want_found = 1;
      window.tolerance  = FRACTION_TOLERANCE;
      add_noise(channel, 0, 700, 200);
      finish_stream(channel, 700, 32'($urandom));
    end
  endtask

  task automatic scenario_rates();
    window_c window;
    // back-to-back beats of one channel
    window = burst_window(0, 300, 500, 333.0, AMPLITUDE);
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    window = burst_window(0, 500, 520, 510.0, AMPLITUDE);
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    finish_stream(0, 800, 32'd123);
    gap[0] = 1;
    // a slow channel among traffic without windows
    window = burst_window(1, 100, 300, 250.0, AMPLITUDE);
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    finish_stream(1, 500, 32'd9);
    gap[1] = 64;
    for (int channel = 2; channel < 6; channel++) begin
      add_noise(channel, 0, 4000, 500);
      finish_stream(channel, 4000, 32'($urandom));
    end
    order = ORDER_PRIORITY;
  endtask

  task automatic scenario_deadline();
    window_c window;
    // closed before the end with the peak already seen
    window = burst_window(20, 200, 600, 250.0, AMPLITUDE);
    window.deadline = 400;
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    window.tolerance = INTEGER_TOLERANCE;
    // closed before any position
    window = add_window(21, 200, 600, random_reference());
    window.deadline = 230;
    window.want_no_energy = 1;
    // closed on its peak, which becomes an edge
    window = burst_window(22, 200, 600, 300.0, AMPLITUDE);
    window.deadline = 300 + FIRST_OFFSET;
    window.want_out_of_window = 1;
    // a close that meets the natural end
    window = burst_window(23, 200, 300, 250.0, AMPLITUDE);
    window.late_close = 1'b1;
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    window = burst_window(23, 310, 420, 390.0, AMPLITUDE);
    window.want_found = 1;
    window.tolerance = INTEGER_TOLERANCE;
    // closes one and two cycles after the beat of the last position, which holds the peak
    for (int delay = 1; delay <= 2; delay++) begin
      window = burst_window(23 + delay, 200, 300, 299.0, AMPLITUDE);
      window.late_close = 1'b1;
      window.late_delay = delay;
      window.want_found = 1;
      window.want_out_of_window = 1;
      window.true_pos = NO_TRUTH;
    end
    // opens after the window start: the burst found among the later positions, no position
    // left at all, and the burst on the first position searched
    window = burst_window(26, 200, 400, 300.0, AMPLITUDE);
    window.open_at = 290;
    window.want_found = 1;
    window.want_out_of_window = 0;
    window.tolerance = INTEGER_TOLERANCE;
    window = add_window(27, 100, 150, random_reference());
    window.open_at = 300;
    window.want_no_energy = 1;
    window = burst_window(28, 200, 400, 300.0, AMPLITUDE);
    window.open_at = 300 + FIRST_OFFSET;
    window.want_found = 1;
    window.want_out_of_window = 1;
    window.true_pos = NO_TRUTH;
    for (int channel = 20; channel < 29; channel++) begin
      add_noise(channel, 0, 900, 100);
      finish_stream(channel, 900, 32'd40);
    end
    order = ORDER_RANDOM;
  endtask

  task automatic scenario_reset();
    window_c window;
    for (int channel = 0; channel < 8; channel++) begin
      window = burst_window(channel, 300, 600, 400.0, AMPLITUDE);
      window = burst_window(channel, 1200, 1300, 1250.0, AMPLITUDE);
      window.want_found = 1;
      window.tolerance = INTEGER_TOLERANCE;
      add_noise(channel, 0, 1600, 300);
      finish_stream(channel, 1600, 32'(channel * 7));
    end
    reset_cycle = 3000;
  endtask

  task automatic scenario_random();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      int position = 50 + $urandom_range(200);
      int length = 1500 + $urandom_range(3000);
      if (channel % 8 == 0) begin
        length = 6000;
      end
      while (1) begin
        int                        size;
        int                        bursts;
        window_c                   window;
        logic    [2*PDET_SYMS-1:0] reference;
        case ($urandom_range(
            5
        ))
          0: size = 8;
          1: size = 16;
          2: size = 64;
          3: size = 200;
          4: size = 1000;
          default: size = 2048;
        endcase
        if (position + size + FIRST_OFFSET + 100 >= length) begin
          break;
        end
        reference = random_reference();
        window = add_window(channel, position, position + size, reference);
        bursts = $urandom_range(2);
        for (int burst = 0; burst < bursts; burst++) begin
          real tau = position - 10 + $urandom_range(size + 20) + $urandom_range(7) / 8.0;
          add_burst(channel, tau, AMPLITUDE * (0.3 + $urandom_range(90) / 100.0),
                    2.0 * PI * $urandom_range(99) / 100.0, reference, $urandom_range(64));
        end
        window.energy_thr = $urandom_range(3000);
        window.peak_thr = $urandom_range(40, 120);
        window.collision_thr = $urandom_range(20, 120);
        if ($urandom_range(6) == 0) begin
          window.deadline = position + FIRST_OFFSET + $urandom_range(size - 1);
        end else if ($urandom_range(9) == 0) begin
          window.late_close = 1'b1;
          window.late_delay = $urandom_range(1, 3);
        end
        position = position + size + $urandom_range(40);
      end
      add_noise(channel, 0, length, $urandom_range(800));
      finish_stream(channel, length, (channel % 3 == 0) ? 32'hFFFF_FFFF - 32'($urandom_range(3000
                    )) : 32'($urandom));
    end
    order = ORDER_RANDOM;
    idle_percent = 10;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "single";
    end
    verbose = $test$plusargs("verbose");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int offset = 0; offset < STREAM_MAX; offset++) begin
        wave_i[channel][offset] = 0.0;
        wave_q[channel][offset] = 0.0;
      end
      stream_len[channel] = 0;
      stream_base[channel] = 0;
      sent[channel] = 0;
      forget[channel] = 0;
      gap[channel] = 0;
      last_beat[channel] = -1000;
      pause_left[channel] = 0;
      head[channel] = 0;
    end

    case (test_name)
      "single":    scenario_single();
      "fraction":  scenario_fraction();
      "no_energy": scenario_no_energy();
      "collision": scenario_collision();
      "edge":      scenario_edge();
      "channels":  scenario_channels();
      "rates":     scenario_rates();
      "deadline":  scenario_deadline();
      "reset":     scenario_reset();
      "random":    scenario_random();
      default: begin
        $display("FAIL pdet_%s unknown test", test_name);
        $finish;
      end
    endcase

    filtered.valid  <= 1'b0;
    win.open_valid  <= 1'b0;
    win.close_valid <= 1'b0;
    rst_n           <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    drive();
    repeat (64) @(posedge clk);

    if (errors == 0 && all_done()) begin
      $display("pdet_%s: %0d records checked, %0d to %0d cycles from the last beat", test_name,
               records, latency_min, latency_max);
      $display("PASS pdet_%s", test_name);
    end else begin
      $display("FAIL pdet_%s errors=%0d records=%0d of %0d", test_name, errors, records,
               window_count);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL pdet_%s watchdog at cycle %0d, %0d records", test_name, cycle, records);
    $finish;
  end

endmodule
