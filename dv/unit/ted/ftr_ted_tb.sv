// =============================================================================
// ftr_ted_tb.sv
// Detector-loop testbench of one demodulator lane
// =============================================================================

`timescale 1ns / 1ps

module ftr_ted_tb;
  import ftr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CHANNELS = 32;
  localparam int LANE = 0;
  localparam int RING_LATENCY = RING_READ_LATENCY;
  localparam int MAX_BURSTS = 16;
  localparam real REFINE_ONE = 8192.0;
  localparam real STEP_ONE = 16777216.0;
  // 15 dB in 1/256 dB, well under the preamble MER at Es/N0 = 30 dB
  localparam int MER_FLOOR = 15 * 256;
  localparam int PRE_SYMBOLS = 32;
  localparam real UNIT_ONE = 8192.0;
  localparam int SOFT_REPORTS = 8;

  // Soft-symbol bounds. Below 60 dB each burst's RMS distance from the points is
  // held against soft_e0 + sqrt(q(N) / Es/N0) and every symbol against the float
  // model's, from 60 dB on each symbol against +soft_bound. A burst whose data
  // loop runs above the reset gains is held against the float model at 60 dB too.
  localparam real POINT_ESN0_DB = 60.0;
  localparam int KP_DATA_RESET = 5;
  localparam int KI_DATA_RESET = 9;
  localparam real NOISE_FREE_DB = 1.0e9;
  localparam real FALSE_FAIL_Z = 4.753;

  // Detector gains (ZCD, MZCD, ELD, MELD, MMD) and ranging gains at roll-offs
  // 0.25, 0.5 and 1.0, from doc/registers.rst
  localparam logic [15:0] DETECTOR_GAIN_25[8] = '{19036, 38072, 19034, 39361, 24742, 0, 0, 0};
  localparam logic [15:0] DETECTOR_GAIN_50[8] = '{18509, 37018, 18507, 38249, 29020, 0, 0, 0};
  localparam logic [15:0] DETECTOR_GAIN_100[8] = '{17111, 34222, 17110, 35425, 55628, 0, 0, 0};
  localparam logic [15:0] RANGE_GAIN_50 = 16'd19744;
  localparam logic [15:0] RANGE_GAIN_100 = 16'd14376;
  localparam real TURN = 6.283185307179586;

  string  name;
  string  case_dir;
  int     seed;
  int     timeout_cycles;
  int     ring_stall;
  int     sink_stall;
  real    estimate_tolerance;
  real    lock_tolerance;
  real    soft_bound;
  bit     rms_always;
  real    data_bound;
  int     kc_phase;
  int     kc_freq;
  int     rolloff;
  int     serial;
  int     jobs_sent;
  int     summary_total;
  int     start_check;
  real    start_phase_bound;
  real    start_gain_bound;
  real    true_phase         [int];
  real    true_gain          [int];
  real    true_data_phase    [int];
  real    true_freq          [int];
  int     errors;
  longint cycle;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;

  always #1.302 clk = ~clk;

  ftr_cfg_if #(.CHANNELS(CHANNELS)) cfg ();
  ftr_ts_if ts ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_job_if job ();
  ftr_ring_if ring ();
  ftr_farrow_if farrow ();
  ftr_derot_if derot ();
  ftr_loop_if loop ();
  ftr_sym_if sym ();
  ftr_sum_if sum ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();

  ftr_interp #(
      .LANE    (LANE),
      .CHANNELS(CHANNELS)
  ) u_interp (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .ts    (ts),
      .level (level),
      .job   (job),
      .ring  (ring),
      .farrow(farrow),
      .loop  (loop),
      .rate  (rate)
  );

  ftr_carrier #(
      .LANE    (LANE),
      .CHANNELS(CHANNELS)
  ) u_carrier (
      .clk   (clk),
      .rst_n (rst_n),
      .farrow(farrow),
      .derot (derot)
  );

  ftr_ted #(
      .LANE    (LANE),
      .CHANNELS(CHANNELS)
  ) u_ted (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .derot(derot),
      .loop (loop),
      .sym  (sym),
      .sum  (sum)
  );

  // ===========================================================================
  // Case data
  // ===========================================================================

  typedef enum {
    BURST_NORMAL,
    BURST_HOLE,
    BURST_LATE_HOLE,
    BURST_STOP,
    BURST_LOST,
    BURST_SKIP,
    BURST_HELD,
    BURST_BPSK,
    BURST_BOUND_HIGH,
    BURST_BOUND_LOW
  } burst_mode_e;

  typedef struct {
    int          channel;
    int          length;
    int          pre_length;
    real         block_estimate;
    real         model_estimate;
    real         true_peak;
    real         power;
    real         start;
    burst_mode_e mode;
  } burst_info_t;

  job_t              jobs                    [             $];
  burst_info_t       bursts                  [int];
  iq_t               ring_memory             [int]            [int];
  int                ring_last               [int];
  int                sent_code               [int]            [int];
  logic        [1:0] preamble_code           [PRE_STORE_SYMS];
  int                jobs_refine             [int];
  real               esn0_db = NOISE_FREE_DB;
  real               soft_e0 = -1.0;
  int                model_i                 [int]            [int];
  int                model_q                 [int]            [int];
  int                model_tolerance         [int]            [int];
  int                model_held              [int]            [int];
  bit                raised_gain             [int];
  bit                any_raised_gain = 1'b0;

  // The case path is relative to the build folder, whose depth varies, so a
  // missing file is looked for one and two folders further up.
  function automatic int find_case_file(string file);
    int    handle;
    string prefix;
    prefix = "";
    handle = 0;
    for (int level = 0; level < 3 && handle == 0; level++) begin
      handle = $fopen({prefix, case_dir, "/", file}, "r");
      prefix = {prefix, "../"};
    end
    return handle;
  endfunction

  function automatic int open_case(string file);
    int handle;
    handle = find_case_file(file);
    if (handle == 0) begin
      $error("cannot open %s/%s", case_dir, file);
      $display("FAIL %s missing case file %s", name, file);
      $finish;
    end
    return handle;
  endfunction

  // Skips comment lines; returns 0 at the end of the file.
  function automatic int next_line(int handle, output string line);
    while (!$feof(
        handle
    )) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() > 1 && line[0] != "#") begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic read_case();
    int    handle;
    string line;
    int    count;

    foreach (preamble_code[n]) begin
      preamble_code[n] = '0;
    end
    handle = open_case("preamble.txt");
    count  = 0;
    while (next_line(
        handle, line
    )) begin
      void'($sscanf(line, "%d", preamble_code[count]));
      count++;
    end
    $fclose(handle);

    handle = open_case("jobs.txt");
    while (next_line(
        handle, line
    )) begin
      job_t job_desc;
      int fields[21];
      void'($sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12],
          fields[13],
          fields[14],
          fields[15],
          fields[16],
          fields[17],
          fields[18],
          fields[19],
          fields[20]
      ));
      job_desc                    = '0;
      job_desc.channel            = CHANNEL_W'(fields[0]);
      job_desc.tag                = TAG_W'(fields[1]);
      job_desc.length             = LENGTH_W'(fields[2]);
      job_desc.deadline           = 32'h7FFF_FFFF;
      job_desc.profile.k          = K_W'(1);
      job_desc.profile.modulation = MOD_QPSK;
      job_desc.profile.pre_length = PRE_LEN_W'(fields[3]);
      job_desc.profile.pre_offset = '0;
      job_desc.profile.detector   = ted_e'(fields[4]);
      job_desc.profile.kp_pre     = GAIN_SHIFT_W'(fields[5]);
      job_desc.profile.ki_pre     = GAIN_SHIFT_W'(fields[6]);
      job_desc.profile.kp_data    = GAIN_SHIFT_W'(fields[7]);
      job_desc.profile.ki_data    = GAIN_SHIFT_W'(fields[8]);
      job_desc.profile.kc_phase   = GAIN_SHIFT_W'(kc_phase);
      job_desc.profile.kc_freq    = GAIN_SHIFT_W'(kc_freq);
      case (rolloff)
        50: begin
          job_desc.profile.detector_gain = DETECTOR_GAIN_50[fields[4]];
          job_desc.profile.range_gain = RANGE_GAIN_50;
        end
        100: begin
          job_desc.profile.detector_gain = DETECTOR_GAIN_100[fields[4]];
          job_desc.profile.range_gain = RANGE_GAIN_100;
        end
        default: begin
          job_desc.profile.detector_gain = DETECTOR_GAIN_25[fields[4]];
          job_desc.profile.range_gain = RANGE_GAIN_RESET;
        end
      endcase
      job_desc.profile.range_slope  = RANGE_SLOPE_W'((fields[3] - 1) << RANGE_SLOPE_FRAC_W);
      job_desc.profile.range_offset = '0;
      job_desc.profile.start_slope  = RANGE_SLOPE_W'(fields[19]);
      job_desc.profile.start_offset = RANGE_OFFSET_W'(fields[20]);
      job_desc.det.found            = fields[9][0];
      job_desc.det.peak_index       = IDX_W'(fields[10]);
      job_desc.det.refine           = REFINE_W'(fields[11]);
      job_desc.det.corr.i           = CORR_W'(fields[12]);
      job_desc.det.corr.q           = CORR_W'(fields[13]);
      job_desc.det.corr_first.i     = CORR_W'(fields[14]);
      job_desc.det.corr_first.q     = CORR_W'(fields[15]);
      job_desc.det.corr_second.i    = CORR_W'(fields[16]);
      job_desc.det.corr_second.q    = CORR_W'(fields[17]);
      job_desc.flags[FLAG_FOUND]    = fields[9][0];
      for (int j = 0; j < PDET_SYMS; j++) begin
        job_desc.pre_reference[j] = preamble_code[j];
      end
      jobs.push_back(job_desc);
      bursts[fields[0]].channel = fields[0];
      bursts[fields[0]].length  = fields[2];
      bursts[fields[0]].pre_length = fields[3];
      bursts[fields[0]].start   = real'(fields[10]) + real'(fields[11]) / REFINE_ONE;
      jobs_refine[fields[0]]    = fields[11];
      raised_gain[fields[0]]    = fields[7] < KP_DATA_RESET || fields[8] < KI_DATA_RESET;
      if (raised_gain[fields[0]]) any_raised_gain = 1'b1;
    end
    $fclose(handle);

    handle = open_case("expect.txt");
    while (next_line(
        handle, line
    )) begin
      int  channel;
      real block_estimate;
      real model_estimate;
      real true_peak;
      real power;
      void'($sscanf(
          line, "%d %f %f %f %f", channel, block_estimate, model_estimate, true_peak, power
      ));
      bursts[channel].power          = power;
      bursts[channel].block_estimate = block_estimate;
      bursts[channel].model_estimate = model_estimate;
      bursts[channel].true_peak      = true_peak;
    end
    $fclose(handle);

    if (start_check) begin
      handle = open_case("start.txt");
      while (next_line(
          handle, line
      )) begin
        int  channel;
        real phase;
        real gain;
        real data_phase;
        real freq;
        void'($sscanf(line, "%d %f %f %f %f", channel, phase, gain, data_phase, freq));
        true_phase[channel] = phase;
        true_gain[channel] = gain;
        true_data_phase[channel] = data_phase;
        true_freq[channel] = freq;
      end
      $fclose(handle);
    end

    handle = open_case("symbols.txt");
    while (next_line(
        handle, line
    )) begin
      int channel;
      int n;
      int code;
      void'($sscanf(line, "%d %d %d", channel, n, code));
      sent_code[channel][n] = code;
    end
    $fclose(handle);

    // case.txt is optional, without it the case is noise-free
    handle = find_case_file("case.txt");
    if (handle != 0) begin
      while (next_line(
          handle, line
      )) begin
        string key;
        string value;
        void'($sscanf(line, "%s %s", key, value));
        if (key == "esn0_db" && value != "inf") void'($sscanf(value, "%f", esn0_db));
        if (key == "soft_e0") void'($sscanf(value, "%f", soft_e0));
      end
      $fclose(handle);
    end

    if ((esn0_db < POINT_ESN0_DB || any_raised_gain) && soft_bound > 0.0) begin
      handle = open_case($sformatf("model_symbols_%0d_%0d.txt", kc_phase, kc_freq));
      while (next_line(
          handle, line
      )) begin
        int channel;
        int n;
        int i;
        int q;
        int tolerance;
        int held;
        void'($sscanf(line, "%d %d %d %d %d %d", channel, n, i, q, tolerance, held));
        model_i[channel][n] = i;
        model_q[channel][n] = q;
        model_tolerance[channel][n] = tolerance;
        model_held[channel][n] = held;
      end
      $fclose(handle);
    end

    handle = open_case("samples.txt");
    while (next_line(
        handle, line
    )) begin
      int channel;
      int index;
      int i;
      int q;
      void'($sscanf(line, "%d %d %d %d", channel, index, i, q));
      ring_memory[channel][index] = '{q: SAMPLE_W'(q), i: SAMPLE_W'(i)};
      if (!ring_last.exists(channel) || index > ring_last[channel]) begin
        ring_last[channel] = index;
      end
    end
    $fclose(handle);
  endtask

  // ===========================================================================
  // Special cases
  // ===========================================================================

  // +hole=<channel>,<first>,<last>: reads of samples first..last come back bad
  // +late_hole=<channel>,<first>,<last>: the same, from the end of that channel's start pass,
  // with its data symbols within +data_bound (0.1 by default) of their points
  // +stop=<channel>,<index>,<tick>: samples stop at index, deadline at tick
  // +lost=<channel>: no peak, the burst runs from the expected index
  // +skip=<count>: skip jobs on free channels, reported with no symbols
  // +held=<channel>: 16-QAM profile, the loop holds after the preamble
  // +bpsk=<channel>: BPSK profile, the data loop runs on the I axis
  // +soft_bound=<distance>: soft symbols of normal bursts within that distance of their point
  // +rms_bound: each burst's soft RMS error within the bound of case.txt at any Es/N0
  // +kc_phase=<shift>, +kc_freq=<shift>: carrier loop gains of every job, 6 and 12 by default
  // +rolloff=<25|50|100>: detector and ranging gains of that roll-off, 25 by default
  // +serial: a job is sent only after the summary of the one before, so each burst runs alone
  // +bound_high=<channel>,<index>,<symbols>: the channel's next rate boundary is pending at raw
  // sample index and is installed once the channel has emitted that many symbols, or before its
  // job for 0
  // +bound_more=<count>: that many later boundaries, 64 samples apart, are installed one after
  // another right after it, while the burst is still being demodulated
  // +bound_catch: the boundary of +bound_high is installed instead just before the read of the
  // first symbol whose span reaches it, so that the read falls in the install cycle
  // +bound_carry=<samples>: the pending index of +bound_high moves by that many samples in the
  // install cycle, as a slip carried at the install moves it
  // +jump_floor=<channel>,<index>,<floor>: the channel's next boundary is pending at index, and
  // from its second symbol on a jump of zero every 40 cycles shows the pending index at floor
  // in the fourth to sixth cycles after it, as the timebase does between a jump's shift and
  // its move-on
  // +bound_low=<channel>,<index>: the boundary that started the channel's rate is at index
  // +start_phase_bound=<rad>, +start_gain_bound=<fraction>: carrier start of every burst against
  // the true phase and amplitude in start.txt
  int hole_channel = -1;
  int hole_first;
  int hole_last;
  int late_hole_channel = -1;
  int late_hole_first;
  int late_hole_last;
  int late_hole_open = 0;
  int stop_channel = -1;
  int stop_index;
  int stop_tick;
  int lost_channel = -1;
  int held_channel = -1;
  int bpsk_channel = -1;
  int skip_count = 0;
  int bound_high_channel = -1;
  int bound_high_index;
  int bound_high_install;
  int bound_high_done = 0;
  int bound_catch = 0;
  int jump_floor_channel = -1;
  int jump_floor_index;
  int jump_floor_floor;
  int jump_floor_start = -1;
  int jump_floor_count = 0;
  int bound_carry = 0;
  int bound_more = 0;
  int bound_more_done = 0;
  int bound_more_wait = 0;
  int bound_more_symbols;
  int bound_low_channel = -1;
  int bound_low_index;

  task automatic apply_modes();
    string text;
    if ($value$plusargs("hole=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d", hole_channel, hole_first, hole_last));
      bursts[hole_channel].mode = BURST_HOLE;
    end
    if ($value$plusargs("late_hole=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d", late_hole_channel, late_hole_first, late_hole_last));
      bursts[late_hole_channel].mode = BURST_LATE_HOLE;
    end
    if ($value$plusargs("stop=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d", stop_channel, stop_index, stop_tick));
      bursts[stop_channel].mode = BURST_STOP;
      ring_last[stop_channel]   = stop_index - 1;
    end
    if ($value$plusargs("lost=%d", lost_channel)) begin
      bursts[lost_channel].mode = BURST_LOST;
    end
    void'($value$plusargs("skip=%d", skip_count));
    if ($value$plusargs("bound_high=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d", bound_high_channel, bound_high_index, bound_high_install));
      bursts[bound_high_channel].mode = BURST_BOUND_HIGH;
    end
    void'($value$plusargs("bound_more=%d", bound_more));
    void'($value$plusargs("bound_carry=%d", bound_carry));
    bound_catch = $test$plusargs("bound_catch");
    if ($value$plusargs("jump_floor=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d", jump_floor_channel, jump_floor_index, jump_floor_floor));
    end
    if ($value$plusargs("bound_low=%s", text)) begin
      void'($sscanf(text, "%d,%d", bound_low_channel, bound_low_index));
      bursts[bound_low_channel].mode = BURST_BOUND_LOW;
    end
    if ($value$plusargs("held=%d", held_channel)) begin
      bursts[held_channel].mode = BURST_HELD;
    end
    if ($value$plusargs("bpsk=%d", bpsk_channel)) begin
      bursts[bpsk_channel].mode = BURST_BPSK;
    end
    foreach (jobs[k]) begin
      int channel;
      channel = int'(jobs[k].channel);
      if (channel == stop_channel) begin
        jobs[k].deadline = TICK_W'(stop_tick);
      end
      if (channel == held_channel) begin
        jobs[k].profile.modulation = MOD_QAM16;
      end
      if (channel == bpsk_channel) begin
        jobs[k].profile.modulation = MOD_BPSK;
      end
      if (channel == lost_channel) begin
        jobs[k].det = '0;
        jobs[k].flags[FLAG_FOUND] = 1'b0;
        jobs[k].expected = IDX_FIX_W'(longint'((bursts[channel].true_peak - 8.0) * REFINE_ONE));
      end
    end
    for (int k = 0; k < skip_count; k++) begin
      job_t skip_job;
      int   channel;
      channel = 2 * (MAX_BURSTS - 1 - k);
      skip_job = '0;
      skip_job.channel = CHANNEL_W'(channel);
      skip_job.tag = TAG_W'(16'h0E00 + k);
      skip_job.length = LENGTH_W'(40);
      skip_job.skip = 1'b1;
      skip_job.flags[FLAG_LATE] = 1'b1;
      jobs.push_back(skip_job);
      bursts[channel].channel = channel;
      bursts[channel].length = 0;
      bursts[channel].mode = BURST_SKIP;
    end
  endtask

  // ===========================================================================
  // Configuration and timestamp
  // ===========================================================================

  initial begin
    cfg.lag                = '0;
    cfg.preamble           = '0;
    ts.now                 = '0;
    ts.jump                = 1'b0;
    ts.jump_amount         = '0;
    ts.epoch               = '0;
    level.overflow         = 1'b0;
    level.overflow_channel = '0;
    level.stray            = 1'b0;
    rate.switch_pending    = '0;
    rate.switch_dropped    = '0;
    rate.switch_index      = '0;
    rate.boundary_index    = '0;
    rate.boundary_recent   = '0;
  end

  always @(posedge clk) begin
    ts.now.tick <= ts.now.tick + 1;
  end

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      level.write_index[channel] = ring_last.exists(channel) ? IDX_W'(ring_last[channel] + 1) : '0;
    end
  end

  // ===========================================================================
  // Rate boundaries
  // ===========================================================================

  always @(posedge clk) begin
    // The lower boundary is pending for the first cycles and installed before any job.
    if (bound_low_channel >= 0) begin
      rate.switch_index[bound_low_channel] <= IDX_W'(bound_low_index);
      if (cycle < 8) begin
        rate.switch_pending[bound_low_channel] <= 1'b1;
      end else begin
        rate.switch_pending[bound_low_channel]  <= 1'b0;
        rate.boundary_index[bound_low_channel]  <= IDX_W'(bound_low_index);
        rate.boundary_recent[bound_low_channel] <= 1'b1;
      end
    end
    if (bound_high_channel >= 0 && !bound_high_done) begin
      if (!bound_catch && ((bound_high_install == 0 && cycle >= 8) || (symbol_count.exists(
              bound_high_channel
          ) && symbol_count[bound_high_channel] >= bound_high_install))) begin
        rate.switch_pending[bound_high_channel]  <= 1'b0;
        rate.switch_index[bound_high_channel]    <= IDX_W'(bound_high_index + bound_carry);
        rate.boundary_index[bound_high_channel]  <= IDX_W'(bound_high_index);
        rate.boundary_recent[bound_high_channel] <= 1'b1;
        bound_high_done = 1;
      end else begin
        rate.switch_pending[bound_high_channel] <= 1'b1;
        rate.switch_index[bound_high_channel]   <= IDX_W'(bound_high_index);
      end
    end else if (bound_high_channel >= 0 && bound_more_done < bound_more) begin
      // each later boundary is pending for three cycles, then installed
      int later_index;
      later_index = bound_high_index + 64 * (bound_more_done + 1);
      if (bound_more_wait < 3) begin
        rate.switch_pending[bound_high_channel] <= 1'b1;
        rate.switch_index[bound_high_channel]   <= IDX_W'(later_index);
        bound_more_wait++;
      end else begin
        rate.switch_pending[bound_high_channel] <= 1'b0;
        rate.boundary_index[bound_high_channel] <= IDX_W'(later_index);
        bound_more_wait = 0;
        bound_more_done++;
        bound_more_symbols = symbol_count[bound_high_channel];
      end
    end
  end

  localparam int JUMP_FLOOR_PERIOD = 40;
  localparam int JUMP_FLOOR_JUMPS = 40;

  always @(posedge clk) begin
    ts.jump <= 1'b0;
    if (jump_floor_channel >= 0) begin
      int phase;
      rate.switch_pending[jump_floor_channel] <= 1'b1;
      rate.switch_index[jump_floor_channel]   <= IDX_W'(jump_floor_index);
      if (jump_floor_start < 0 && symbol_count.exists(
              jump_floor_channel
          ) && symbol_count[jump_floor_channel] >= 2) begin
        jump_floor_start = cycle;
      end
      if (jump_floor_start >= 0 && jump_floor_count < JUMP_FLOOR_JUMPS) begin
        phase = (cycle - jump_floor_start) % JUMP_FLOOR_PERIOD;
        ts.jump <= (phase == 0);
        if (phase >= 4 && phase <= 6) begin
          rate.switch_index[jump_floor_channel] <= IDX_W'(jump_floor_floor);
        end
        if (phase == JUMP_FLOOR_PERIOD - 1) begin
          jump_floor_count++;
        end
      end
    end
  end

  // The pick is seen half a cycle before its read, so the pending flag that falls here is the
  // interpolator's install in the read cycle.
  always @(negedge clk) begin
    if (bound_catch && bound_high_channel >= 0 && !bound_high_done && rst_n
        && u_interp.issue_take && 2 * (int'(u_interp.issue_pick) % (1 << ($bits(
            u_interp.issue_pick
        ) - 1))) + LANE == bound_high_channel) begin
      int lc;
      int span_after;
      lc = bound_high_channel / 2;
      span_after = (int'(u_interp.count[lc]) + 1 < int'(u_interp.pre_length[lc])) ? 5 : 3;
      if ($signed(IDX_W'(bound_high_index) - u_interp.base[lc] - IDX_W'(span_after + 1)) < 0) begin
        rate.switch_pending[bound_high_channel]  <= 1'b0;
        rate.boundary_index[bound_high_channel]  <= IDX_W'(bound_high_index);
        rate.boundary_recent[bound_high_channel] <= 1'b1;
        bound_high_done = 1;
        $display("channel %0d boundary %0d installed before the read at base %0d",
                 bound_high_channel, bound_high_index, u_interp.base[lc]);
      end
    end
  end

  // ===========================================================================
  // Ring read port with retry and fixed latency
  // ===========================================================================

  typedef struct {
    longint due;
    logic   ok;
    iq_t    low;
    iq_t    high;
  } response_t;

  response_t responses[$];

  always @(posedge clk) begin
    ring.req_ready <= rst_n && (($urandom % 100) >= ring_stall);
  end

  // The late hole opens when the channel's start pass has issued its last symbol,
  // the cycle in which its output prefetch restarts.
  always @(posedge clk) begin
    if (u_interp.issue_valid_q && u_interp.read_pass_end
        && 2 * int'(u_interp.issue_lc_q) + LANE == late_hole_channel) begin
      late_hole_open = 1;
    end
  end

  always @(posedge clk) begin
    ring.resp_valid <= 1'b0;
    if (ring.req_valid && ring.req_ready) begin
      response_t response;
      int channel;
      int index;
      channel = int'(ring.req_channel);
      index   = int'(ring.req_index);
      if (index[0] != 1'b0) begin
        $error("odd ring index %0d", index);
        errors++;
      end
      response.due = cycle + RING_LATENCY - 1;
      response.ok = ring_memory.exists(channel) && ring_memory[channel].exists(index) &&
          ring_memory[channel].exists(index + 1) &&
          !(channel == hole_channel && index + 1 >= hole_first && index <= hole_last) &&
          !(late_hole_open && channel == late_hole_channel && index + 1 >= late_hole_first &&
            index <= late_hole_last) && !(channel == stop_channel && index + 1 >= stop_index);
      response.low = response.ok ? ring_memory[channel][index] : '0;
      response.high = response.ok ? ring_memory[channel][index+1] : '0;
      responses.push_back(response);
    end
    if (responses.size() > 0 && responses[0].due <= cycle) begin
      response_t response;
      response = responses.pop_front();
      ring.resp_valid <= 1'b1;
      ring.resp_ok <= response.ok;
      ring.resp_data <= {response.high, response.low};
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Sampled in a clocked block, so the handshake reads the values of the edge.
  int job_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      job.valid <= 1'b0;
      job.desc  <= '0;
      job_gap   <= 4;
      jobs_sent <= 0;
    end else begin
      if (job.valid && job.ready) begin
        void'(jobs.pop_front());
        jobs_sent <= jobs_sent + 1;
        job.valid <= 1'b0;
        job_gap   <= $urandom % 4;
      end else if (!job.valid && job_gap > 0) begin
        job_gap <= job_gap - 1;
      end else if (!job.valid && jobs.size() > 0 && (!serial || summary_total == jobs_sent)) begin
        job.valid <= 1'b1;
        job.desc  <= jobs[0];
      end
    end
  end

  // ===========================================================================
  // Loop monitor
  // ===========================================================================

  real position[int];
  int steps[int];
  int  moved   [int];

  always @(posedge clk) begin
    // The output pass starts at t0 plus the start pass offset.
    if (loop.start_valid) begin
      int channel;
      channel = int'(loop.start_channel);
      position[channel] = bursts[channel].start + real'($signed(loop.start_offset)) / STEP_ONE;
      steps[channel] = 0;
    end
    if (rst_n && loop.valid) begin
      int channel;
      channel = int'(loop.channel);
      if (!position.exists(channel)) begin
        position[channel] = bursts[channel].start;
        steps[channel] = 0;
      end
      position[channel] += real'(loop.step) / STEP_ONE - 2.0;
      if (steps[channel] >= PRE_SYMBOLS && loop.step != 32'h0200_0000) begin
        moved[channel] = (moved.exists(channel) ? moved[channel] : 0) + 1;
      end
      steps[channel]++;
    end
  end

  // ===========================================================================
  // Trace
  // ===========================================================================

  int trace_channel;

  always @(posedge clk) begin
    if (trace_channel >= 0 && farrow.start_valid && int'(farrow.start_job.channel) == trace_channel)
        begin
      $display("trace start %0d", cycle);
    end
    if (trace_channel >= 0 && loop.start_valid && int'(loop.start_channel) == trace_channel) begin
      $display("trace started %0d offset %0.5f", cycle, real'($signed(loop.start_offset)
               ) / STEP_ONE);
    end
    if (trace_channel >= 0 && derot.valid && int'(derot.channel) == trace_channel) begin
      $display("trace derot %0d raw %0d %0d on %0d %0d mid %0d %0d der %0d %0d", cycle,
               derot.raw.i, derot.raw.q, derot.on_time.i, derot.on_time.q, derot.mid.i,
               derot.mid.q, derot.derivative.i, derot.derivative.q);
    end
    if (trace_channel >= 0 && loop.valid && int'(loop.channel) == trace_channel) begin
      $display("trace loop %0d step %0.6f", cycle, real'(loop.step) / STEP_ONE);
    end
  end

  // ===========================================================================
  // Issue rate
  // ===========================================================================

  longint first_issue = -1;
  longint last_issue;
  int     issued_symbols = 0;

  always @(posedge clk) begin
    if (farrow.valid) begin
      if (first_issue < 0) begin
        first_issue = cycle;
      end
      last_issue = cycle;
      issued_symbols++;
    end
  end

  // ===========================================================================
  // Symbol and summary sinks
  // ===========================================================================

  int       symbol_count [int];
  int       symbol_zero  [int];
  bit       zero_at      [int]             [int];
  int       symbol_miss  [int];
  summary_t summaries    [int];
  real      soft_worst   [int];
  real      soft_power   [int];
  real      model_worst  [2] = '{0.0, 0.0};
  int       model_checked[2] = '{0, 0};
  real      soft_size    [int];
  real      soft_angle   [int];
  int       soft_over    [int];
  real      data_worst   [int];

  // Distance of a soft symbol from the unit point of the code sent, and the
  // magnitude and angle of the symbol over that point
  function automatic void soft_error(input iq_t iq, input int code, output real distance,
                                     output real size, output real angle);
    real expected_i;
    real expected_q;
    real error_i;
    real error_q;
    real along;
    real across;
    expected_i = (code[0] ? -1.0 : 1.0) / $sqrt(2.0);
    expected_q = (code[1] ? -1.0 : 1.0) / $sqrt(2.0);
    error_i = real'(iq.i) / UNIT_ONE - expected_i;
    error_q = real'(iq.q) / UNIT_ONE - expected_q;
    distance = $sqrt(error_i * error_i + error_q * error_q);
    along = (real'(iq.i) * expected_i + real'(iq.q) * expected_q) / UNIT_ONE;
    across = (real'(iq.q) * expected_i - real'(iq.i) * expected_q) / UNIT_ONE;
    size = $sqrt(along * along + across * across);
    angle = $atan2(across, along);
  endfunction

  // Distance from the float model's soft symbol on the same samples, in Q2.13
  task automatic check_model_soft(input int channel, input int n, input iq_t iq);
    real distance;
    int  held;
    if (!model_i.exists(channel) || !model_i[channel].exists(n)) begin
      $error("channel %0d symbol %0d has no soft symbol of the model", channel, n);
      errors++;
      return;
    end
    distance = $sqrt(
        real'((int'($signed(
            iq.i
        )) - model_i[channel][n]) ** 2) + real'((int'($signed(
            iq.q
        )) - model_q[channel][n]) ** 2)
    );
    held = model_held[channel][n];
    model_checked[held]++;
    if (distance > model_worst[held]) model_worst[held] = distance;
    if (distance > real'(model_tolerance[channel][n])) begin
      $error("channel %0d symbol %0d soft symbol %0d %0d is %0.0f from the model's %0d %0d",
             channel, n, iq.i, iq.q, distance, model_i[channel][n], model_q[channel][n]);
      errors++;
    end
  endtask

  // Noise quantile in the Wilson-Hilferty form of chi-square, 2N degrees, 1e-6
  function automatic real soft_rms_bound(input int count);
    real quantile;
    quantile = (1.0 - 1.0 / (9.0 * count) + FALSE_FAIL_Z / (3.0 * $sqrt(real'(count)))) ** 3;
    return soft_e0 + $sqrt(quantile * 10.0 ** (-esn0_db / 10.0));
  endfunction

  always @(posedge clk) begin
    sym.ready <= ($urandom % 100) >= sink_stall;
    sum.ready <= ($urandom % 100) >= sink_stall;
  end

  always @(posedge clk) begin
    if (rst_n && sym.valid && sym.ready) begin
      int    channel;
      int    n;
      qpsk_t decided;
      logic  soft_checked;
      logic  point_checked;
      channel = int'(sym.symbol.channel);
      n = symbol_count.exists(channel) ? symbol_count[channel] : 0;
      if (sym.symbol.first != (n == 0)) begin
        $error("channel %0d symbol %0d first %0b", channel, n, sym.symbol.first);
        errors++;
      end
      if (sym.symbol.last != (n == bursts[channel].length - 1)) begin
        $error("channel %0d symbol %0d last %0b", channel, n, sym.symbol.last);
        errors++;
      end
      zero_at[channel][n] = (sym.symbol.iq == '0);
      if (sym.symbol.iq == '0) begin
        symbol_zero[channel] = (symbol_zero.exists(channel) ? symbol_zero[channel] : 0) + 1;
      end
      decided = {sym.symbol.iq.q[SAMPLE_W-1], sym.symbol.iq.i[SAMPLE_W-1]};
      if (sent_code[channel].exists(n) && int'(decided) != sent_code[channel][n]) begin
        symbol_miss[channel] = (symbol_miss.exists(channel) ? symbol_miss[channel] : 0) + 1;
      end
      if (n >= bursts[channel].pre_length && sent_code[channel].exists(n)) begin
        real distance;
        real size;
        real angle;
        soft_error(sym.symbol.iq, sent_code[channel][n], distance, size, angle);
        if (!data_worst.exists(channel) || distance > data_worst[channel]) begin
          data_worst[channel] = distance;
        end
      end
      soft_checked = soft_bound > 0.0 && bursts[channel].mode == BURST_NORMAL;
      if (soft_checked && !sent_code[channel].exists(n)) begin
        $error("channel %0d symbol %0d has no sent code", channel, n);
        errors++;
      end else if (soft_checked) begin
        real distance;
        real size;
        real angle;
        soft_error(sym.symbol.iq, sent_code[channel][n], distance, size, angle);
        if (!soft_worst.exists(channel)) begin
          soft_worst[channel] = 0.0;
          soft_power[channel] = 0.0;
          soft_size[channel]  = 0.0;
          soft_angle[channel] = 0.0;
          soft_over[channel]  = 0;
        end
        soft_power[channel] += distance * distance;
        if (size - 1.0 > soft_size[channel] || 1.0 - size > soft_size[channel]) begin
          soft_size[channel] = (size > 1.0) ? size - 1.0 : 1.0 - size;
        end
        if (angle > soft_angle[channel] || -angle > soft_angle[channel]) begin
          soft_angle[channel] = (angle > 0.0) ? angle : -angle;
        end
        if (distance > soft_worst[channel]) begin
          soft_worst[channel] = distance;
        end
        point_checked = esn0_db >= POINT_ESN0_DB && !raised_gain[channel];
        if (distance > soft_bound) begin
          if (soft_over[channel] < SOFT_REPORTS && point_checked) begin
            $error("channel %0d symbol %0d soft symbol %0d %0d is %0.4f from its point", channel,
                   n, sym.symbol.iq.i, sym.symbol.iq.q, distance);
          end
          soft_over[channel]++;
          if (point_checked) errors++;
        end
        if (!point_checked) check_model_soft(channel, n, sym.symbol.iq);
      end
      symbol_count[channel] = n + 1;
    end
    if (rst_n && sum.valid && sum.ready) begin
      int channel;
      channel = int'(sum.summary.channel);
      if (summaries.exists(channel)) begin
        $error("second summary for channel %0d", channel);
        errors++;
      end
      summaries[channel] = sum.summary;
      summary_total++;
      if (trace_channel >= 0) begin
        $display("trace summary %0d channel %0d", cycle, channel);
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // ===========================================================================
  // Carrier start against the true phase and amplitude
  // ===========================================================================

  // The carrier's effective gain is 8192 x 2^shift / (0.75 abs(P)): the sample
  // amplitude of a unit symbol that it scales to 1.0. The start pass's estimate
  // is checked at symbol 0, the second one at the first data symbol.
  real start_phase_error [int];
  real start_gain_error  [int];
  real start_freq_error  [int];
  real second_phase_error[int];
  real second_gain_error [int];
  real second_freq_error [int];

  function automatic real wrapped(input real angle);
    return angle - TURN * $floor(angle / TURN + 0.5);
  endfunction

  function automatic real gain_of(input real phasor_i, input real phasor_q, input int shift);
    return 8192.0 * real'(2 ** shift) / (0.75 * $sqrt(phasor_i ** 2 + phasor_q ** 2));
  endfunction

  always @(posedge clk) begin
    if (start_check && u_carrier.estimate_valid) begin
      int channel;
      channel = int'(u_carrier.estimate_channel);
      start_phase_error[channel] = wrapped(
          real'($signed(u_carrier.estimate_phase)) / 4294967296.0 * TURN - true_phase[channel]);
      start_freq_error[channel] = real'($signed(u_carrier.estimate_freq)) / 4294967296.0 * TURN -
          true_freq[channel];
      start_gain_error[channel] = gain_of(
        real'($signed(
            u_carrier.estimate_phasor.i
        )),
        real'($signed(
            u_carrier.estimate_phasor.q
        )),
        int'(u_carrier.estimate_shift)
      ) / true_gain[channel] - 1.0;
    end
    if (start_check && u_carrier.turn_valid) begin
      int channel;
      channel = 2 * int'(u_carrier.turn_lc) + LANE;
      second_phase_error[channel] = wrapped(real'($signed(u_carrier.turn_out.theta)) /
                                            4294967296.0 * TURN - true_data_phase[channel]);
      second_freq_error[channel] = real'($signed(u_carrier.turn_out.freq)) / 4294967296.0 * TURN -
          true_freq[channel];
      second_gain_error[channel] =
          gain_of(real'(u_carrier.turn_i), real'(u_carrier.turn_q),
                  int'(u_carrier.shift[u_carrier.turn_lc])) / true_gain[channel] - 1.0;
    end
  end

  // $abs is not known to Verilator, which measures the coverage
  function automatic real distance_from_zero(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Worst phase and gain error of one estimate over all bursts, each against its bound
  task automatic check_estimate(input string label, ref real phase_error[int],
                                ref real gain_error[int], ref real freq_error[int]);
    real worst_phase;
    real worst_gain;
    real worst_freq;
    worst_phase = 0.0;
    worst_gain  = 0.0;
    worst_freq  = 0.0;
    foreach (true_phase[channel]) begin
      if (!phase_error.exists(channel)) begin
        $error("channel %0d has no %s estimate", channel, label);
        errors++;
        continue;
      end
      $display(
          "channel %0d mu %0.4f %s phase error %0.5f rad gain error %0.3f percent freq error %0.6f rad",
          channel, bursts[channel].true_peak - $floor(bursts[channel].true_peak), label,
          phase_error[channel], 100.0 * gain_error[channel], freq_error[channel]);
      if (distance_from_zero(phase_error[channel]) > distance_from_zero(worst_phase)) begin
        worst_phase = phase_error[channel];
      end
      if (distance_from_zero(gain_error[channel]) > distance_from_zero(worst_gain)) begin
        worst_gain = gain_error[channel];
      end
      if (distance_from_zero(freq_error[channel]) > distance_from_zero(worst_freq)) begin
        worst_freq = freq_error[channel];
      end
      if (distance_from_zero(phase_error[channel]) > start_phase_bound) begin
        $error("channel %0d %s phase %0.5f rad off", channel, label, phase_error[channel]);
        errors++;
      end
      if (distance_from_zero(gain_error[channel]) > start_gain_bound) begin
        $error("channel %0d %s gain %0.3f percent off", channel, label,
               100.0 * gain_error[channel]);
        errors++;
      end
    end
    $display(
        "%s worst phase error %0.5f rad, worst gain error %0.3f percent, worst freq error %0.6f rad",
        label, worst_phase, 100.0 * worst_gain, worst_freq);
  endtask

  task automatic check_start();
    check_estimate("start", start_phase_error, start_gain_error, start_freq_error);
    check_estimate("second", second_phase_error, second_gain_error, second_freq_error);
  endtask

  real rms_ratio = 0.0;
  real rms_largest;
  real rms_bound_largest;

  task automatic check_burst_rms(input int channel, input int count);
    real rms;
    real bound;
    if (soft_e0 < 0.0 || count == 0) begin
      $error("channel %0d: case at %0.1f dB without soft_e0 or symbols", channel, esn0_db);
      errors++;
      return;
    end
    rms   = $sqrt(soft_power[channel] / real'(count));
    bound = soft_rms_bound(count);
    if (rms / bound > rms_ratio) begin
      rms_ratio         = rms / bound;
      rms_largest       = rms;
      rms_bound_largest = bound;
    end
    if (rms > bound) begin
      $error("channel %0d soft RMS %0.4f over %0d symbols, bound %0.4f", channel, rms, count,
             bound);
      errors++;
    end
  endtask

  // Each symbol against the boundary rule at its true instant, free within one
  // sample of the limit. The read span runs from n - span_before to n + span_after in raw
  // samples, wider for preamble symbols whose derivative is summed.
  task automatic check_bound(input int channel, input bit upper, input int limit,
                             input logic [FLAGS_W-1:0] flags, input int count);
    bit seen_zero;
    bit preamble_zero;
    int first_zero;
    seen_zero = 1'b0;
    preamble_zero = 1'b0;
    first_zero = -1;
    for (int n = 0; n < count; n++) begin
      real instant;
      int  span_before;
      int  span_after;
      bit  must_zero;
      bit  must_keep;
      instant = bursts[channel].true_peak + 2.0 * n;
      span_before = (n + 1 < bursts[channel].pre_length) ? 20 : 18;
      span_after = (n + 1 < bursts[channel].pre_length) ? 5 : 3;
      if (upper) begin
        must_zero = instant >= real'(limit - span_after + 1) || seen_zero;
        must_keep = instant < real'(limit - span_after - 1) && !seen_zero;
      end else begin
        must_zero = instant < real'(limit + span_before - 1);
        must_keep = instant >= real'(limit + span_before + 1);
      end
      if (zero_at[channel][n] && first_zero < 0) first_zero = n;
      if (zero_at[channel][n] && n < bursts[channel].pre_length) preamble_zero = 1'b1;
      if ((must_zero && !zero_at[channel][n]) || (must_keep && zero_at[channel][n])) begin
        $error("channel %0d symbol %0d at %0.3f, limit %0d: zero %0b", channel, n, instant, limit,
               zero_at[channel][n]);
        errors++;
      end
      if (zero_at[channel][n]) seen_zero = 1'b1;
    end
    $display("channel %0d limit %0d, first zero symbol %0d", channel, limit, first_zero);
    if (first_zero < 0 || !flags[FLAG_TRUNCATED] || !flags[FLAG_BOUNDARY] || flags[FLAG_DEADLINE]
        || (flags[FLAG_OUT_OF_WINDOW] != (preamble_zero || !upper))) begin
      $error("channel %0d boundary: flags %h first zero %0d", channel, flags, first_zero);
      errors++;
    end
  endtask

  task automatic check_results();
    foreach (bursts[channel]) begin
      real      estimate;
      real      difference;
      real      lock_error;
      int       count;
      int       zeros;
      int       misses;
      summary_t summary;
      if (!summaries.exists(channel)) begin
        $error("channel %0d has no summary", channel);
        errors++;
        continue;
      end
      summary = summaries[channel];
      count = symbol_count.exists(channel) ? symbol_count[channel] : 0;
      zeros = symbol_zero.exists(channel) ? symbol_zero[channel] : 0;
      misses = symbol_miss.exists(channel) ? symbol_miss[channel] : 0;
      estimate = real'(summary.peak_index) + real'(summary.refine) / REFINE_ONE
          + real'(summary.correction) / REFINE_ONE;
      difference = estimate - bursts[channel].block_estimate;
      lock_error = position.exists(channel) ? position[channel] - bursts[channel].true_peak : 0.0;
      $display("channel %0d mode %s flags %h symbols %0d zeros %0d misses %0d", channel,
               bursts[channel].mode.name(), summary.flags, count, zeros, misses);
      $display(
          "channel %0d estimate %0.4f expected %0.4f difference %0.4f model %0.4f true %0.4f lock %0.4f",
          channel, estimate, bursts[channel].block_estimate, difference,
          bursts[channel].model_estimate, bursts[channel].true_peak, lock_error);
      $display("channel %0d power %0d mer %0.2f dB cfo %0d", channel, summary.power,
               real'(summary.mer) / 256.0, summary.cfo);
      if (soft_worst.exists(channel)) begin
        real peak;
        peak = bursts[channel].true_peak;
        $display("channel %0d mu %0.4f refine %0d soft worst %0.4f rms %0.4f over %0.3f: %0d",
                 channel, peak - $floor(peak), jobs_refine[channel], soft_worst[channel],
                 $sqrt(soft_power[channel] / real'(count)), soft_bound, soft_over[channel]);
        $display("channel %0d soft magnitude worst %0.4f angle worst %0.4f rad, data worst %0.4f",
                 channel, soft_size[channel], soft_angle[channel], data_worst.exists(channel
                 ) ? data_worst[channel] : 0.0);
        if (esn0_db < POINT_ESN0_DB || rms_always) check_burst_rms(channel, count);
      end else if (soft_bound > 0.0 && bursts[channel].mode == BURST_NORMAL) begin
        $error("channel %0d has no checked soft symbols", channel);
        errors++;
      end
      if (count != bursts[channel].length) begin
        $error("channel %0d gave %0d symbols for %0d", channel, count, bursts[channel].length);
        errors++;
      end
      case (bursts[channel].mode)
        BURST_NORMAL: begin
          if (difference > estimate_tolerance || difference < -estimate_tolerance) begin
            $error("channel %0d estimate off the model by %0.4f sample", channel, difference);
            errors++;
          end
          if (lock_error > lock_tolerance || lock_error < -lock_tolerance) begin
            $error("channel %0d loop not locked, %0.4f sample off", channel, lock_error);
            errors++;
          end
          if (misses != 0 || zeros != 0) begin
            $error("channel %0d has %0d wrong and %0d zero symbols", channel, misses, zeros);
            errors++;
          end
          if (!summary.flags[FLAG_FOUND] || summary.flags[FLAG_TRUNCATED]) begin
            $error("channel %0d flags %h", channel, summary.flags);
            errors++;
          end
          // The MER floor assumes a whole preamble. A grant shorter than its preamble starts from
          // a correlator record taken over symbols it did not send, so only its power is held.
          if (real'(summary.power) > 1.02 * bursts[channel].power + 1.0
              || real'(summary.power) < 0.98 * bursts[channel].power - 1.0
              || (bursts[channel].length >= bursts[channel].pre_length
                  && summary.mer < MER_FLOOR)) begin
            $error("channel %0d power %0d for %0.1f, mer %0d", channel, summary.power,
                   bursts[channel].power, summary.mer);
            errors++;
          end
        end
        BURST_HOLE: begin
          if (!summary.flags[FLAG_TRUNCATED] || summary.flags[FLAG_DEADLINE] || zeros == 0) begin
            $error("channel %0d hole: flags %h zeros %0d", channel, summary.flags, zeros);
            errors++;
          end
        end
        // Held symbols lost after a good start pass leave the data to its estimate.
        BURST_LATE_HOLE: begin
          $display("channel %0d late hole: data soft worst %0.4f", channel, data_worst.exists(
                   channel) ? data_worst[channel] : -1.0);
          if (!summary.flags[FLAG_TRUNCATED] || summary.flags[FLAG_DEADLINE] || zeros == 0
              || !data_worst.exists(
                  channel
              ) || data_worst[channel] > data_bound) begin
            $error("channel %0d late hole: flags %h zeros %0d", channel, summary.flags, zeros);
            errors++;
          end
        end
        BURST_STOP: begin
          if (!summary.flags[FLAG_TRUNCATED] || !summary.flags[FLAG_DEADLINE] || zeros == 0) begin
            $error("channel %0d stop: flags %h zeros %0d", channel, summary.flags, zeros);
            errors++;
          end
        end
        BURST_LOST: begin
          if (summary.flags[FLAG_FOUND] || lock_error > 0.5 || lock_error < -0.5) begin
            $error("channel %0d lost: flags %h lock %0.4f", channel, summary.flags, lock_error);
            errors++;
          end
        end
        BURST_HELD, BURST_BPSK: begin
          if (lock_error > lock_tolerance || lock_error < -lock_tolerance || misses != 0) begin
            $error("channel %0d %s: lock %0.4f misses %0d", channel, bursts[channel].mode.name(),
                   lock_error, misses);
            errors++;
          end
          if (bursts[channel].mode == BURST_HELD && moved.exists(channel)) begin
            $error("channel %0d loop moved on %0d data symbols", channel, moved[channel]);
            errors++;
          end
          if (bursts[channel].mode == BURST_BPSK && !moved.exists(channel)) begin
            $error("channel %0d loop never moved on data", channel);
            errors++;
          end
        end
        BURST_BOUND_HIGH: begin
          check_bound(channel, 1'b1, bound_high_index, summary.flags, count);
          if (bound_catch && !bound_high_done) begin
            $error("channel %0d: no read met the install of boundary %0d", channel,
                   bound_high_index);
            errors++;
          end
          // the later boundaries must all be in before the burst reaches its own
          if (bound_more > 0 && (bound_more_done < bound_more
              || bursts[channel].true_peak + 2.0 * bound_more_symbols >= real'(bound_high_index - 5)))
              begin
            $error("channel %0d: %0d later boundaries installed, the last after symbol %0d",
                   channel, bound_more_done, bound_more_symbols);
            errors++;
          end
        end
        BURST_BOUND_LOW: check_bound(channel, 1'b0, bound_low_index, summary.flags, count);
        BURST_SKIP: begin
          if (!summary.flags[FLAG_LATE] || summary.correction != '0) begin
            $error("channel %0d skip: flags %h", channel, summary.flags);
            errors++;
          end
        end
        default: ;
      endcase
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("name=%s", name)) name = "ted_lock";
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "dv/unit/ted/cases/lock_r25";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("timeout_cycles=%d", timeout_cycles)) timeout_cycles = 200000;
    if (!$value$plusargs("ring_stall=%d", ring_stall)) ring_stall = 10;
    if (!$value$plusargs("sink_stall=%d", sink_stall)) sink_stall = 20;
    if (!$value$plusargs("estimate_tolerance=%f", estimate_tolerance)) estimate_tolerance = 0.01;
    if (!$value$plusargs("lock_tolerance=%f", lock_tolerance)) lock_tolerance = 0.2;
    if (!$value$plusargs("soft_bound=%f", soft_bound)) soft_bound = 0.0;
    rms_always = $test$plusargs("rms_bound");
    if (!$value$plusargs("data_bound=%f", data_bound)) data_bound = 0.1;
    if (!$value$plusargs("kc_phase=%d", kc_phase)) kc_phase = 6;
    if (!$value$plusargs("kc_freq=%d", kc_freq)) kc_freq = 12;
    if (!$value$plusargs("trace=%d", trace_channel)) trace_channel = -1;
    if (!$value$plusargs("rolloff=%d", rolloff)) rolloff = 25;
    serial = $test$plusargs("serial");
    start_check = $test$plusargs("start_phase_bound");
    if (!$value$plusargs("start_phase_bound=%f", start_phase_bound)) start_phase_bound = 0.0;
    if (!$value$plusargs("start_gain_bound=%f", start_gain_bound)) start_gain_bound = 0.0;
    read_case();
    apply_modes();
    foreach (preamble_code[n]) begin
      cfg.preamble[n] = preamble_code[n];
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        while (summaries.size() != bursts.size()) begin
          @(posedge clk);
        end
        repeat (50) @(posedge clk);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        $error("watchdog after %0d cycles", timeout_cycles);
        errors++;
      end
    join_any
    disable fork;

    check_results();
    if (start_check) begin
      check_start();
    end
    if (esn0_db < POINT_ESN0_DB && soft_bound > 0.0) begin
      $display("soft RMS at %0.1f dB, largest %0.4f of bound %0.4f", esn0_db, rms_largest,
               rms_bound_largest);
    end
    if (model_checked[0] + model_checked[1] > 0) begin
      $display("model soft symbols, largest distance %0.0f over %0d held and %0.0f over %0d later",
               model_worst[1], model_checked[1], model_worst[0], model_checked[0]);
    end
    if (issued_symbols > 1) begin
      $display("lane issue rate %0.3f symbols per cycle over %0d symbols",
               real'(issued_symbols) / real'(last_issue - first_issue + 1), issued_symbols);
    end
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
    end
    $finish;
  end

endmodule
