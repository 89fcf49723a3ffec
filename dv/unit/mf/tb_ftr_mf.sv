// =============================================================================
// tb_ftr_mf.sv
// Matched filter test against a behavioural FIR
// =============================================================================

module tb_ftr_mf;
  import ftr_pkg::*;

  localparam int CHANNELS = 32;
  localparam int LATENCY = 8;
  localparam int BEATS = 60_000;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test_name;
  int    errors = 0;
  int    checked = 0;
  int    saturated = 0;
  int    switched = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (1)
  ) cfg ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_beat_if raw ();
  ftr_beat_if filtered ();

  ftr_mf #(
      .CHANNELS(CHANNELS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rate    (rate),
      .raw     (raw),
      .filtered(filtered)
  );

  // ===========================================================================
  // Behavioural FIR
  // ===========================================================================

  // 17 taps, coefficient 0 at the centre and coefficient m at the taps m samples either side,
  // then (sum + 2^13) >> 14 saturated to 16 bits.
  int history_i [CHANNELS] [$];
  int history_q [CHANNELS] [$];
  int next_index[CHANNELS];

  function automatic int fir(int samples[$], int set);
    longint sum;
    int     result;
    sum = 0;
    for (int j = 0; j < MF_TAPS; j++) begin
      int m;
      m = (j > 8) ? j - 8 : 8 - j;
      sum += longint'($signed(cfg.coef[set][m])) * longint'(samples[j]);
    end
    sum = (sum + 8192) >>> 14;
    if (sum > 32767) begin
      result = 32767;
      saturated++;
    end else if (sum < -32768) begin
      result = -32768;
      saturated++;
    end else begin
      result = int'(sum);
    end
    return result;
  endfunction

  beat_t expected_queue[$];
  int    expected_cycle[$];
  int    cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      expected_queue.delete();
      expected_cycle.delete();
      for (int c = 0; c < CHANNELS; c++) begin
        history_i[c].delete();
        history_q[c].delete();
        repeat (MF_TAPS - 1) begin
          history_i[c].push_back(0);
          history_q[c].push_back(0);
        end
        next_index[c] = 0;
      end
    end else begin
      if (raw.valid) begin
        int    c;
        int    set;
        beat_t out;
        c   = int'(raw.beat.channel);
        set = int'(rate.coef_now[c]);
        if (rate.switch_pending[c] && $signed(raw.beat.index - rate.switch_index[c]) >= 0) begin
          set = int'(rate.coef_next[c]);
          switched++;
        end
        history_i[c].push_front(int'(raw.beat.iq.i));
        history_q[c].push_front(int'(raw.beat.iq.q));
        out = raw.beat;
        out.iq.i = SAMPLE_W'(fir(history_i[c], set));
        out.iq.q = SAMPLE_W'(fir(history_q[c], set));
        void'(history_i[c].pop_back());
        void'(history_q[c].pop_back());
        expected_queue.push_back(out);
        expected_cycle.push_back(cycle);
      end

      if (filtered.valid) begin
        if (expected_queue.size() == 0) begin
          $error("filtered beat without input");
          errors++;
        end else begin
          beat_t expected;
          int    sent;
          expected = expected_queue.pop_front();
          sent = expected_cycle.pop_front();
          checked++;
          if (filtered.beat !== expected || cycle - sent != LATENCY) begin
            $error("ch %0d index %0d: got %h %h expected %h %h latency %0d", expected.channel,
                   expected.index, filtered.beat.iq.i, filtered.beat.iq.q, expected.iq.i,
                   expected.iq.q, cycle - sent);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic send_beat(int channel, int mode);
    int i;
    int q;
    case (mode)
      0: begin
        i = int'($urandom_range(0, 65535)) - 32768;
        q = int'($urandom_range(0, 65535)) - 32768;
      end
      1: begin
        i = int'($urandom_range(0, 4000)) - 2000;
        q = int'($urandom_range(0, 4000)) - 2000;
      end
      default: begin
        i = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
        q = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
      end
    endcase
    raw.valid        <= 1'b1;
    raw.beat.channel <= CHANNEL_W'(channel);
    raw.beat.sync    <= ($urandom_range(0, 15) == 0);
    raw.beat.index   <= IDX_W'(next_index[channel]);
    raw.beat.iq.i    <= SAMPLE_W'(i);
    raw.beat.iq.q    <= SAMPLE_W'(q);
    next_index[channel]++;
    @(posedge clk);
    raw.valid <= 1'b0;
  endtask

  task automatic traffic(int beats, bit with_switches);
    int channel;
    channel = 0;
    for (int n = 0; n < beats; n++) begin
      case ($urandom_range(
          0, 5
      ))
        0, 1: channel = int'($urandom_range(0, CHANNELS - 1));
        2: channel = channel;
        3: channel = (channel + 1) % CHANNELS;
        default: channel = int'($urandom_range(0, 3));
      endcase

      // Switch a channel's set at a nearby index, or complete a switch.
      if (with_switches && $urandom_range(0, 199) == 0) begin
        int c;
        c = int'($urandom_range(0, CHANNELS - 1));
        if (rate.switch_pending[c]) begin
          rate.coef_now[c]       <= rate.coef_next[c];
          rate.switch_pending[c] <= 1'b0;
        end else begin
          rate.coef_next[c]      <= COEF_SET_W'($urandom_range(0, COEF_SETS - 1));
          rate.switch_index[c]   <= IDX_W'(next_index[c] + int'($urandom_range(0, 40)) - 10);
          rate.switch_pending[c] <= 1'b1;
        end
      end

      send_beat(channel, (n % 97 == 0) ? 2 : int'($urandom_range(0, 1)));
      if ($urandom_range(0, 9) == 0) begin
        @(posedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "mf_random";
    end
    for (int set = 0; set < COEF_SETS; set++) begin
      for (int m = 0; m < MF_UNIQUE; m++) begin
        cfg.coef[set][m] = COEF_W'(int'($urandom_range(0, 16383)) - 8192);
      end
    end
    raw.valid = 1'b0;
    raw.beat = '0;
    rate.coef_now = '0;
    rate.coef_next = '0;
    rate.switch_pending = '0;
    rate.switch_index = '0;
    rate.k_now = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "mf_random": traffic(BEATS, 1'b0);
      "mf_switch": begin
        traffic(BEATS, 1'b1);
        if (switched == 0) begin
          $error("no beat took the next set");
          errors++;
        end
      end
      "mf_reset": begin
        traffic(BEATS / 3, 1'b1);
        fork
          traffic(200, 1'b0);
          begin
            repeat (50) @(posedge clk);
            rst_n <= 1'b0;
            repeat (3) @(posedge clk);
            rst_n <= 1'b1;
          end
        join
        for (int c = 0; c < CHANNELS; c++) begin
          next_index[c] = 0;
        end
        traffic(BEATS / 3, 1'b1);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    repeat (LATENCY + 4) @(posedge clk);

    if (expected_queue.size() != 0) begin
      $error("%0d beats never came out", expected_queue.size());
      errors++;
    end
    if (saturated == 0) begin
      $error("saturation not exercised");
      errors++;
    end
    if (errors == 0 && checked > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s errors=%0d checked=%0d", test_name, errors, checked);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s watchdog", test_name);
    $finish;
  end

endmodule
