// =============================================================================
// tb_ftr_ingest.sv
// Sample port, ring and overflow tests
// =============================================================================

module tb_ftr_ingest #(
    parameter int CHANNELS = 32
);
  import ftr_pkg::*;

  localparam int SYNC_PORT_DELAY = 2;
  localparam int RING_READ_LATENCY = 4;
  localparam int READ_LIMIT = RING_SAMPLES - RING_GUARD;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_tvalid;
  logic                   s_tready;
  logic  [2*SAMPLE_W-1:0] s_tdata;
  logic  [   CHANNEL_W:0] s_tuser;
  string                  test_name;
  int                     errors = 0;
  int                     cycle = 0;
  bit                     traffic_done = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (1)
  ) cfg ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_beat_if raw ();
  ftr_beat_if filtered ();
  ftr_ring_if ring[LANES] ();

  ftr_ingest #(
      .CHANNELS(CHANNELS)
  ) dut (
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
  // Port and counter model
  // ===========================================================================

  beat_t  raw_expected   [       $];
  beat_t  sync_expected  [       $];
  int     sync_cycle     [       $];
  longint port_count     [CHANNELS];
  longint filtered_count [CHANNELS];
  iq_t    store          [longint];
  int     stray_sent = 0;
  int     stray_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // ready follows reset
    if (s_tready !== rst_n) begin
      $error("tready %b with rst_n %b", s_tready, rst_n);
      errors++;
    end

    if (!rst_n) begin
      raw_expected.delete();
      sync_expected.delete();
      sync_cycle.delete();
      store.delete();
      for (int c = 0; c < CHANNELS; c++) begin
        port_count[c]     = 0;
        filtered_count[c] = 0;
      end
    end else begin
      if (s_tvalid) begin
        beat_t beat;
        beat.channel = s_tuser[CHANNEL_W-1:0];
        beat.sync    = s_tuser[CHANNEL_W];
        beat.iq      = s_tdata;
        if (int'(beat.channel) >= CHANNELS) begin
          stray_sent++;
        end else begin
          beat.index = IDX_W'(port_count[beat.channel]);
          port_count[beat.channel]++;
          raw_expected.push_back(beat);
          if (beat.sync) begin
            sync_expected.push_back(beat);
            sync_cycle.push_back(cycle);
          end
        end
      end

      if (raw.valid) begin
        if (raw_expected.size() == 0 || raw.beat !== raw_expected[0]) begin
          $error("raw beat %h unexpected", raw.beat);
          errors++;
        end
        if (raw_expected.size() != 0) begin
          void'(raw_expected.pop_front());
        end
      end

      if (anchor.sync_valid) begin
        if (sync_expected.size() == 0 || anchor.sync_channel != sync_expected[0].channel ||
            anchor.sync_index != sync_expected[0].index ||
            cycle - sync_cycle[0] != SYNC_PORT_DELAY) begin
          $error("sync beat ch %0d index %0d unexpected", anchor.sync_channel, anchor.sync_index);
          errors++;
        end
        if (sync_expected.size() != 0) begin
          void'(sync_expected.pop_front());
          void'(sync_cycle.pop_front());
        end
      end

      stray_seen += int'(level.stray);

      // ring contents are the filtered stream
      if (filtered.valid) begin
        int c;
        c = int'(filtered.beat.channel);
        if (longint'(filtered.beat.index) != filtered_count[c]) begin
          $error("filtered beat ch %0d out of order", c);
          errors++;
        end
        store[(longint'(c)<<32)|longint'(filtered.beat.index)] = filtered.beat.iq;
        filtered_count[c]++;
      end

      // the write index never runs ahead of the filtered stream
      for (int c = 0; c < CHANNELS; c++) begin
        if (longint'(level.write_index[c]) > filtered_count[c]) begin
          $error("write index of ch %0d ahead of the filtered stream", c);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Ring readers
  // ===========================================================================

  int reads_ok = 0;
  int reads_refused = 0;
  int reads_lost = 0;
  int reads_staged = 0;
  int overflow_seen[CHANNELS];
  int overflow_expected[CHANNELS];
  int blocked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_seen     = '{default: 0};
      overflow_expected = '{default: 0};
    end else if (level.overflow) begin
      overflow_seen[level.overflow_channel]++;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_reader
    typedef struct {
      int     channel;
      longint index;
      bit     ok;
      bit     ok_pair;
      int     sent;
    } read_t;

    read_t pending[$];
    bit    active = 1'b0;
    int    mode;

    // request side
    always @(posedge clk) begin
      if (!rst_n) begin
        ring[lane].req_valid <= 1'b0;
        pending.delete();
      end else begin
        if (ring[lane].req_valid) begin
          bit ready_expected;
          ready_expected = !(filtered.valid && filtered.beat.index[0] &&
                             filtered.beat.channel[1:0] == ring[lane].req_channel[1:0]);
          if (ring[lane].req_ready !== ready_expected) begin
            $error("lane %0d ready %b expected %b", lane, ring[lane].req_ready, ready_expected);
            errors++;
          end
          blocked += int'(!ring[lane].req_ready);
        end

        if (ring[lane].req_valid && ring[lane].req_ready) begin
          read_t  read;
          longint age;
          longint pair_age;
          read.channel = int'(ring[lane].req_channel);
          read.index = longint'(ring[lane].req_index);
          age = longint'($signed(level.write_index[read.channel] - ring[lane].req_index));
          pair_age =
              longint'($signed(level.write_index[read.channel] - (ring[lane].req_index ^ 32'd1)));
          read.ok = (age > 0) && (age < READ_LIMIT) &&
              store.exists((longint'(read.channel) << 32) | read.index);
          read.ok_pair = (pair_age > 0) && (pair_age < READ_LIMIT) &&
              store.exists((longint'(read.channel) << 32) | (read.index ^ 1));
          read.sent = cycle;
          if (age >= READ_LIMIT) begin
            overflow_expected[read.channel]++;
            reads_lost++;
          end
          if (age == 1 && read.index[0] == 1'b0) begin
            reads_staged++;
          end
          pending.push_back(read);
          ring[lane].req_valid <= 1'b0;
        end

        // next request
        if ((!ring[lane].req_valid || ring[lane].req_ready) && !traffic_done && $urandom_range(
                0, 2
            ) != 0) begin
          int     channel;
          longint write_index;
          longint index;
          channel = 2 * int'($urandom_range(0, CHANNELS / 2 - 1)) + lane;
          write_index = longint'(level.write_index[channel]);
          mode = int'($urandom_range(0, 9));
          case (mode)
            0, 1, 2: index = write_index - 1;
            3, 4, 5: index = write_index - 1 - longint'($urandom_range(0, 16));
            6: index = write_index + longint'($urandom_range(0, 3));
            7: index = write_index - READ_LIMIT + longint'($urandom_range(0, 8)) - 4;
            default: index = write_index - longint'($urandom_range(0, RING_SAMPLES + 100));
          endcase
          ring[lane].req_valid   <= 1'b1;
          ring[lane].req_channel <= CHANNEL_W'(channel);
          ring[lane].req_index   <= IDX_W'(index);
        end
      end
    end

    // response side
    always @(posedge clk) begin
      if (rst_n && ring[lane].resp_valid) begin
        if (pending.size() == 0) begin
          $error("lane %0d response without request", lane);
          errors++;
        end else begin
          read_t  read;
          longint key;
          int     slot;
          read = pending.pop_front();
          key  = (longint'(read.channel) << 32) | (read.index & 64'hFFFF_FFFF);
          slot = int'(read.index & 1);
          if (cycle - read.sent != RING_READ_LATENCY || ring[lane].resp_ok !== read.ok) begin
            $error("lane %0d ch %0d index %0d: ok %b expected %b latency %0d", lane, read.channel,
                   read.index, ring[lane].resp_ok, read.ok, cycle - read.sent);
            errors++;
          end else if (read.ok) begin
            reads_ok++;
            if (ring[lane].resp_data[slot] !== store[key]) begin
              $error("lane %0d ch %0d index %0d: data %h expected %h", lane, read.channel,
                     read.index, ring[lane].resp_data[slot], store[key]);
              errors++;
            end
            if (read.ok_pair && ring[lane].resp_data[1-slot] !== store[key^1]) begin
              $error("lane %0d ch %0d index %0d: pair data %h expected %h", lane, read.channel,
                     read.index ^ 1, ring[lane].resp_data[1-slot], store[key^1]);
              errors++;
            end
          end else begin
            reads_refused++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sample source
  // ===========================================================================

  // Channels get unequal shares so some rings wrap long before others.
  task automatic send_samples(int beats, int load_percent);
    for (int n = 0; n < beats; n++) begin
      int channel;
      if ($urandom_range(0, 99) < load_percent) begin
        case ($urandom_range(
            0, 7
        ))
          0, 1, 2: channel = int'($urandom_range(0, 3)) % CHANNELS;
          3:
          channel = (CHANNELS < 32 && $urandom_range(0, 3) == 0) ?
              int'($urandom_range(CHANNELS, 31)) : int'($urandom_range(0, CHANNELS - 1));
          default: channel = int'($urandom_range(0, CHANNELS - 1));
        endcase
        s_tvalid <= 1'b1;
        s_tdata  <= $urandom();
        s_tuser  <= {($urandom_range(0, 31) == 0), CHANNEL_W'(channel)};
      end else begin
        s_tvalid <= 1'b0;
      end
      @(posedge clk);
    end
    s_tvalid <= 1'b0;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "ingest_ring";
    end
    for (int set = 0; set < COEF_SETS; set++) begin
      for (int m = 0; m < MF_UNIQUE; m++) begin
        cfg.coef[set][m] = COEF_W'(int'($urandom_range(0, 8191)) - 4096);
      end
    end
    rate.coef_now = '0;
    rate.coef_next = '0;
    rate.switch_pending = '0;
    rate.switch_index = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    repeat (5) @(posedge clk);

    // a beat in the first cycle after reset
    rst_n    <= 1'b1;
    s_tvalid <= 1'b1;
    s_tdata  <= 32'h1234_5678;
    s_tuser  <= '0;
    @(posedge clk);

    case (test_name)
      "ingest_ring", "ingest_reduced": send_samples(300_000, 95);
      "ingest_reset": begin
        send_samples(50_000, 90);
        fork
          send_samples(400, 100);
          begin
            repeat (100) @(posedge clk);
            rst_n <= 1'b0;
            repeat (4) @(posedge clk);
            rst_n <= 1'b1;
          end
        join
        send_samples(100_000, 90);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    traffic_done = 1'b1;
    repeat (40) @(posedge clk);

    // drained: every sample is in the ring
    for (int c = 0; c < CHANNELS; c++) begin
      if (longint'(level.write_index[c]) != port_count[c] || overflow_seen[c] !=
          overflow_expected[c]) begin
        $error("ch %0d: write index %0d of %0d, overflow events %0d of %0d", c,
               level.write_index[c], port_count[c], overflow_seen[c], overflow_expected[c]);
        errors++;
      end
    end
    if (stray_seen != stray_sent || (CHANNELS < 32 && stray_sent == 0)) begin
      $error("stray beats counted %0d of %0d", stray_seen, stray_sent);
      errors++;
    end
    if (reads_ok == 0 || reads_refused == 0 || reads_lost == 0 || reads_staged == 0 ||
        blocked == 0) begin
      $error("coverage: ok %0d refused %0d lost %0d staged %0d blocked %0d", reads_ok,
             reads_refused, reads_lost, reads_staged, blocked);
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

// Reduced build: four channels, one per bank, and stray channel numbers
module tb_ftr_ingest_reduced;
  tb_ftr_ingest #(.CHANNELS(4)) bench ();
endmodule
