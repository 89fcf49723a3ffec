// =============================================================================
// ftr_ted_ndv_tb.sv
// Detector delay variance runs on one lane per roll-off
// =============================================================================

`timescale 1ns / 1ps

module ftr_ted_ndv_tb;
  import ftr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CHANNELS = 32;
  localparam int LANE_CHANNELS = CHANNELS / 2;
  localparam int ROLLOFFS = 3;
  localparam int DETECTORS = 5;
  localparam int POINTS = 7;
  localparam int PAD = 16;
  localparam int RING_LATENCY = RING_READ_LATENCY;
  localparam real STEP_ONE = 16777216.0;
  localparam real SQRT2 = 1.4142135623730951;

  // +detector runs one detector and checks its delay variance against the float model, over the
  // symbols and within the tolerance of the comparison script
  localparam int NDV_SKIP = 512;
  localparam real NDV_TOLERANCE = 0.10;

  // First-order loop at B_L T = 0.01: K / (2 (2 - K)) = 0.01
  localparam real LOOP_K = 0.04 / 1.02;

  // S-curve slopes of the float model (error per sample), per roll-off and detector
  localparam real SLOPE[ROLLOFFS][DETECTORS] = '{
      '{2.4344, 1.2172, 2.4346, 1.1773, 1.8729},
      '{2.5037, 1.2519, 2.5040, 1.2115, 1.5969},
      '{2.7082, 1.3541, 2.7084, 1.3081, 0.8330}
  };
  localparam int ROLLOFF_NAME[ROLLOFFS] = '{25, 50, 100};
  localparam string DETECTOR_NAME[DETECTORS] = '{"zcd", "mzcd", "eld", "meld", "mmd"};

  // Gain in 2^-4 units of 2^-24 sample per error unit, with kp = 1
  function automatic logic [15:0] ndv_gain(int rolloff, int detector);
    return 16'($rtoi(LOOP_K * 2048.0 * SQRT2 * 16.0 / SLOPE[rolloff][detector] + 0.5));
  endfunction

  string  name;
  string  in_dir;
  string  out_dir;
  int     timeout_cycles;
  int     bpsk;
  int     only;
  real    float_ndv      [ROLLOFFS][DETECTORS][POINTS];
  int     errors;
  int     written;
  longint cycle;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;

  always #1.302 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Streams
  // ===========================================================================

  typedef struct {
    int  rolloff;
    int  detector;
    int  point;
    real gain;
  } stream_t;

  iq_t samples    [ROLLOFFS][POINTS] [$];
  real sample_gain[ROLLOFFS][POINTS];

  task automatic read_samples(int rolloff, int point);
    string file;
    string line;
    int    handle;
    real   power;
    int    count;
    real   noise;
    file   = $sformatf("%s/samples_r%0d_e%0d.txt", in_dir, ROLLOFF_NAME[rolloff], 5 * point);
    handle = $fopen(file, "r");
    if (handle == 0) begin
      $error("cannot open %s", file);
      $display("FAIL %s missing %s", name, file);
      $finish;
    end
    power = 0.0;
    count = 0;
    while (!$feof(
        handle
    )) begin
      int i;
      int q;
      line = "";
      void'($fgets(line, handle));
      if (line.len() > 1 && line[0] != "#" && $sscanf(line, "%d %d", i, q) == 2) begin
        if (samples[rolloff][point].size() % 2 == 0) begin
          power += real'(i) * real'(i) + real'(q) * real'(q);
          count++;
        end
        samples[rolloff][point].push_back('{q: SAMPLE_W'(q), i: SAMPLE_W'(i)});
      end
    end
    $fclose(handle);

    // Symbol amplitude from the on-time power less the noise share
    noise = 10.0 ** (-0.5 * real'(point));
    sample_gain[rolloff][point] = $sqrt(power / real'(count) / (1.0 + noise));
  endtask

  task automatic read_float_ndv();
    string file;
    string line;
    int    handle;
    foreach (float_ndv[rolloff, detector, point]) begin
      float_ndv[rolloff][detector][point] = -1.0;
    end
    file   = $sformatf("%s/float_ndv.txt", in_dir);
    handle = $fopen(file, "r");
    if (handle == 0) begin
      $error("cannot open %s", file);
      $display("FAIL %s missing %s", name, file);
      $finish;
    end
    while (!$feof(
        handle
    )) begin
      string kind;
      real   rolloff_value;
      int    esn0;
      real   value;
      line = "";
      void'($fgets(line, handle));
      if (line.len() > 1 && line[0] != "#" && $sscanf(
              line, "%s %f %d %f", kind, rolloff_value, esn0, value
          ) == 4) begin
        for (int rolloff = 0; rolloff < ROLLOFFS; rolloff++) begin
          for (int detector = 0; detector < DETECTORS; detector++) begin
            if (kind == DETECTOR_NAME[detector] && $rtoi(
                    rolloff_value * 100.0 + 0.5
                ) == ROLLOFF_NAME[rolloff] && esn0 % 5 == 0 && esn0 / 5 < POINTS) begin
              float_ndv[rolloff][detector][esn0/5] = value;
            end
          end
        end
      end
    end
    $fclose(handle);
  endtask

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar rolloff = 0; rolloff < ROLLOFFS; rolloff++) begin : g_lane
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

    localparam logic [15:0] GAIN[DETECTORS] = '{
        ndv_gain(rolloff, 0),
        ndv_gain(rolloff, 1),
        ndv_gain(rolloff, 2),
        ndv_gain(rolloff, 3),
        ndv_gain(rolloff, 4)
    };

    ftr_interp #(
        .LANE    (0),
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
        .LANE    (0),
        .CHANNELS(CHANNELS)
    ) u_carrier (
        .clk   (clk),
        .rst_n (rst_n),
        .farrow(farrow),
        .derot (derot)
    );

    ftr_ted #(
        .LANE    (0),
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
      level.write_index      = {CHANNELS{32'h0001_0000}};
      sym.ready              = 1'b1;
      sum.ready              = 1'b1;
    end

    // Channel to stream, and the open output file per channel
    int  stream_point   [LANE_CHANNELS];
    int  stream_detector[LANE_CHANNELS];
    int  stream_file    [LANE_CHANNELS];
    real position       [LANE_CHANNELS];
    int  issued         [LANE_CHANNELS];
    int  busy           [LANE_CHANNELS];
    real tau_sum        [LANE_CHANNELS];
    real tau_squares    [LANE_CHANNELS];
    int  tau_count      [LANE_CHANNELS];
    int  done;

    // Ring reads of the stream on the channel, zero outside it
    typedef struct {
      longint due;
      iq_t    low;
      iq_t    high;
    } response_t;

    response_t responses[$];

    function automatic iq_t stream_sample(int lc, int index);
      int offset;
      offset = index - PAD;
      if (offset < 0 || offset >= samples[rolloff][stream_point[lc]].size()) begin
        return '0;
      end
      return samples[rolloff][stream_point[lc]][offset];
    endfunction

    assign ring.req_ready = rst_n;

    always @(posedge clk) begin
      ring.resp_valid <= 1'b0;
      if (ring.req_valid && ring.req_ready) begin
        response_t response;
        int lc;
        lc = int'(ring.req_channel) / 2;
        response.due = cycle + RING_LATENCY - 1;
        response.low = stream_sample(lc, int'(ring.req_index));
        response.high = stream_sample(lc, int'(ring.req_index) + 1);
        responses.push_back(response);
      end
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        response_t response;
        response = responses.pop_front();
        ring.resp_valid <= 1'b1;
        ring.resp_ok <= 1'b1;
        ring.resp_data <= {response.high, response.low};
      end
    end

    // Timing estimate per symbol: loop position minus the nominal 2n
    always @(posedge clk) begin
      if (rst_n && loop.valid) begin
        int lc;
        lc = int'(loop.channel) / 2;
        position[lc] += real'(loop.step) / STEP_ONE - 2.0;
        issued[lc]++;
        if (issued[lc] < samples[rolloff][stream_point[lc]].size() / 2) begin
          $fdisplay(stream_file[lc], "%0.6f", position[lc] - real'(PAD));
          if (issued[lc] >= NDV_SKIP) begin
            tau_sum[lc] += (position[lc] - real'(PAD)) / 2.0;
            tau_squares[lc] += (position[lc] - real'(PAD)) * (position[lc] - real'(PAD)) / 4.0;
            tau_count[lc]++;
          end
        end
      end
      if (rst_n && sum.valid && sum.ready) begin
        int lc;
        lc = int'(sum.summary.channel) / 2;
        $fclose(stream_file[lc]);
        if (only >= 0) begin
          check_ndv(lc);
        end
        busy[lc] = 0;
        done++;
      end
    end

    function automatic void check_ndv(int lc);
      real mean;
      real ndv;
      real reference;
      mean = tau_sum[lc] / real'(tau_count[lc]);
      ndv = tau_squares[lc] / real'(tau_count[lc]) - mean * mean;
      reference = float_ndv[rolloff][stream_detector[lc]][stream_point[lc]];
      $display("ndv %s r%0d e%0d rtl %0.4e float %0.4e ratio %0.3f",
               DETECTOR_NAME[stream_detector[lc]], ROLLOFF_NAME[rolloff], 5 * stream_point[lc],
               ndv, reference, ndv / reference);
      if (!(reference > 0.0 && ndv <= (1.0 + NDV_TOLERANCE) * reference
            && ndv >= (1.0 - NDV_TOLERANCE) * reference)) begin
        $error("%s at roll-off %0d and %0d dB: delay variance %0.4e, float model %0.4e",
               DETECTOR_NAME[stream_detector[lc]], ROLLOFF_NAME[rolloff], 5 * stream_point[lc],
               ndv, reference);
        errors++;
      end
    endfunction

    // Jobs: every detector at every point, 16 channels at a time. The
    // handshake is sampled in a clocked block, so it reads the values of the edge.
    logic send = 1'b0;
    job_t send_desc;

    always @(posedge clk) begin
      if (job.valid && job.ready) begin
        job.valid <= 1'b0;
        send      <= 1'b0;
      end else if (send && !job.valid) begin
        job.valid <= 1'b1;
        job.desc  <= send_desc;
      end
    end

    initial begin
      done = 0;
      foreach (busy[lc]) begin
        busy[lc] = 0;
      end
      job.valid = 1'b0;
      job.desc  = '0;
      while (!rst_n) begin
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
      for (int point = 0; point < POINTS; point++) begin
        for (int detector = 0; detector < DETECTORS; detector++) begin
          int   lc;
          job_t desc;
          real  magnitude;
          real  angle;
          if (only >= 0 && detector != only) begin
            continue;
          end
          lc = -1;
          while (lc < 0) begin
            foreach (busy[k]) begin
              if (lc < 0 && busy[k] == 0) begin
                lc = k;
              end
            end
            if (lc < 0) begin
              @(posedge clk);
            end
          end
          busy[lc] = 1;
          stream_point[lc] = point;
          stream_detector[lc] = detector;
          stream_file[lc] = $fopen(
              $sformatf(
                  "%s/tau_%s_r%0d_e%0d.txt",
                  out_dir,
                  DETECTOR_NAME[detector],
                  ROLLOFF_NAME[rolloff],
                  5 * point
              ),
              "w"
          );
          position[lc] = real'(PAD);
          issued[lc] = 0;
          tau_sum[lc] = 0.0;
          tau_squares[lc] = 0.0;
          tau_count[lc] = 0;
          $fdisplay(stream_file[lc], "%0.6f", 0.0);

          // The stream has no preamble, so the record's half sums stand in for the
          // start sums: 16 symbols of 0.75 y against +-1 +-j references each.
          // Phase 0 for QPSK input, -45 degrees to put BPSK on the diagonal.
          magnitude = 0.75 * SQRT2 * 16.0 * sample_gain[rolloff][point];
          angle = bpsk ? -0.7853981633974483 : 0.0;
          desc = '0;
          desc.channel = CHANNEL_W'(2 * lc);
          desc.tag = TAG_W'(100 * detector + point);
          desc.length = LENGTH_W'(samples[rolloff][point].size() / 2);
          desc.deadline = 32'h7FFF_FFFF;
          desc.profile.modulation = MOD_QPSK;
          desc.profile.detector = ted_e'(detector);
          desc.profile.detector_gain = GAIN[detector];
          desc.profile.pre_length = '0;
          desc.profile.kp_pre = '0;
          desc.profile.kp_data = '0;
          desc.profile.ki_pre = GAIN_OFF;
          desc.profile.ki_data = GAIN_OFF;
          desc.profile.kc_phase = GAIN_OFF;
          desc.profile.kc_freq = GAIN_OFF;
          desc.det.found = 1'b1;
          desc.det.peak_index = IDX_W'(PAD);
          desc.det.corr_first.i = CORR_W'($rtoi(magnitude * $cos(angle)));
          desc.det.corr_first.q = CORR_W'($rtoi(magnitude * $sin(angle)));
          desc.det.corr_second = desc.det.corr_first;
          send_desc = desc;
          send = 1'b1;
          while (send) begin
            @(posedge clk);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string detector_name;
    int    streams;
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("name=%s", name)) name = "ted_ndv";
    if (!$value$plusargs("ndv_dir=%s", in_dir)) in_dir = "../../model/ted";
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = in_dir;
    if (!$value$plusargs("timeout_cycles=%d", timeout_cycles)) timeout_cycles = 2000000;
    if (!$value$plusargs("bpsk=%d", bpsk)) bpsk = 0;
    only = -1;
    if ($value$plusargs("detector=%s", detector_name)) begin
      foreach (DETECTOR_NAME[detector]) begin
        if (DETECTOR_NAME[detector] == detector_name) only = detector;
      end
      if (only < 0) begin
        $display("FAIL %s unknown detector %s", name, detector_name);
        $finish;
      end
      read_float_ndv();
    end
    for (int rolloff = 0; rolloff < ROLLOFFS; rolloff++) begin
      for (int point = 0; point < POINTS; point++) begin
        read_samples(rolloff, point);
      end
    end

    streams = (only >= 0) ? POINTS : DETECTORS * POINTS;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        while (g_lane[0].done != streams || g_lane[1].done != streams
               || g_lane[2].done != streams) begin
          @(posedge clk);
        end
        repeat (10) @(posedge clk);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        $error("watchdog after %0d cycles", timeout_cycles);
        errors++;
      end
    join_any
    disable fork;

    if (errors == 0) begin
      if (only >= 0) begin
        $display("PASS %s", name);
      end else begin
        $display("PASS %s (tau files in %s, compare them with the model)", name, out_dir);
      end
    end else begin
      $display("FAIL %s %0d errors", name, errors);
    end
    $finish;
  end

endmodule
