// =============================================================================
// ftr_rpt_tb.sv
// Report unit testbench
// =============================================================================

module ftr_rpt_tb #(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
);
  import ftr_pkg::*;

  localparam int CLK_HALF_PS = 1302;
  localparam int PCLK_HALF_PS = 5000;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam longint TS_STEP = 64'h0000_4000_0000;
  localparam int STATS_COUNTERS = 8;
  localparam int STAT_GRANTS = 0;
  localparam int STAT_REPORTS = 1;
  localparam int STAT_FOUND = 2;
  localparam int STAT_NO_ENERGY = 3;
  localparam int STAT_COLLISION = 4;
  localparam int STAT_TRUNCATED = 5;
  localparam int STAT_OVERFLOW = 6;
  localparam int STAT_SYNC_SLIP = 7;
  localparam longint FIX_MOD = 64'd1 << IDX_FIX_W;
  localparam longint MF_DELAY_FIX = 64'd8 * 8192;

  // ===========================================================================
  // Clocks, resets and test state
  // ===========================================================================

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  // +pclk_half_ps runs the APB clock at another rate, also faster than clk, to stress the bridge.
  int   pclk_half_ps = PCLK_HALF_PS;

  initial forever #(CLK_HALF_PS) clk = ~clk;
  initial begin
    void'($value$plusargs("pclk_half_ps=%d", pclk_half_ps));
    #3100;
    forever #(pclk_half_ps) pclk = ~pclk;
  end

  string test_name;
  string report_name;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL %s watchdog", report_name);
      $finish;
    end
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  m_tvalid;
  logic                  m_tready = 1'b1;
  logic [  REPORT_W-1:0] m_tdata;
  logic                  irq;

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) cfg ();
  ftr_ts_if ts ();
  ftr_sum_if sum0 ();
  ftr_sum_if sum1 ();
  ftr_done_if done ();
  ftr_link_status_if link0 ();
  ftr_link_status_if link1 ();
  ftr_servo_status_if servo_status ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();

  ftr_rpt #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pclk        (pclk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .irq         (irq),
      .cfg         (cfg),
      .ts          (ts),
      .sum0        (sum0),
      .sum1        (sum1),
      .done        (done),
      .link0       (link0),
      .link1       (link1),
      .servo_status(servo_status),
      .anchor      (anchor),
      .level       (level)
  );

  // ===========================================================================
  // Status sources
  // ===========================================================================

  initial begin
    ts.now = '0;
    ts.jump = 1'b0;
    ts.jump_amount = '0;
    ts.epoch = '0;
    sum0.valid = 1'b0;
    sum0.summary = '0;
    sum1.valid = 1'b0;
    sum1.summary = '0;
    done.accepted = 1'b0;
    done.accepted_channel = '0;
    link0.up = 1'b0;
    link0.frames = 16'h1234;
    link0.crc_errors = 16'h0056;
    link0.framing_errors = 16'h0078;
    link0.missing = 16'h009A;
    link0.tod = 48'h0123_4567_89AB;
    link1.up = 1'b0;
    link1.frames = 16'h4321;
    link1.crc_errors = 16'h0065;
    link1.framing_errors = 16'h0087;
    link1.missing = 16'h00A9;
    link1.tod = 48'hFEDC_BA98_7654;
    servo_status.state = SERVO_FREE;
    servo_status.locked = 1'b0;
    servo_status.holdover = 1'b0;
    servo_status.active_link = 1'b0;
    servo_status.failover = 1'b0;
    servo_status.jumped = 1'b0;
    servo_status.offset = -48'sd123456789;
    servo_status.delay = 48'h0001_2345_6789;
    servo_status.correction = -32'sd4660;
    anchor.sync_valid = 1'b0;
    anchor.sync_channel = '0;
    anchor.sync_index = '0;
    anchor.slip = 1'b0;
    anchor.slip_channel = '0;
    level.overflow = 1'b0;
    level.overflow_channel = '0;
    level.stray = 1'b0;
  end

  // Only the timestamp's low tick bits and fraction change quickly, so a torn read shows.
  always @(posedge clk) begin
    ts.now <= ts.now + TS_STEP[TS_W-1:0];
  end

  int jump_pulses = 0;
  always @(posedge clk) begin
    if (cfg.jump_valid) begin
      jump_pulses++;
    end
  end

  // ===========================================================================
  // APB requester
  // ===========================================================================

  // Requests change on the falling edge and answers are read on the rising edge, so no update races
  // the unit's sampling. A transfer starts on the next falling edge and leaves the bus idle.
  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                              output bit aborted);
    aborted = 1'b0;
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        aborted = 1'b1;
        break;
      end
      if (pready) begin
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output bit error);
    logic [31:0] ignored;
    bit aborted;
    apb_transfer(1'b1, addr, data, strb, ignored, error, aborted);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit error);
    bit aborted;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error, aborted);
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit error;
    apb_write(addr, data, 4'hF, error);
    check(!error, $sformatf("write 0x%04h gave PSLVERR", addr));
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb_read(addr, data, error);
    check(!error, $sformatf("read 0x%04h gave PSLVERR", addr));
  endtask

  task automatic read_pair(input logic [15:0] low_addr, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_ok(low_addr, low);
    read_ok(low_addr + 16'd4, high);
    value = {high, low};
  endtask

  // ===========================================================================
  // Register map model
  // ===========================================================================

  localparam int PRE_WORDS = 64;
  localparam int STAT_BASE = 'h2000;
  localparam int PROF_BASE = 'h800;
  localparam int PROF_STRIDE = 'h40;
  localparam int PROF_WORDS = 9;

  logic [31:0] coef_table[4][9];
  logic [31:0] lag_table[4][4];
  logic [31:0] preamble_table[PRE_WORDS];

  initial begin
    static
    int
    values[3][9] = '{
        '{12379, 7205, -744, -1973, 615, 757, -435, -212, 246},
        '{13169, 6704, -1229, -869, 492, -174, 35, 124, -117},
        '{14751, 4917, -983, 421, -234, 149, -103, 76, -58}
    };
    static
    int
    lags[3][8] = '{
        '{-10140, 2830, -1374, 760, -391, 171, -52, -8},
        '{-10281, 2681, -575, -141, 158, -18, -23, -1},
        '{-7773, -342, -82, -30, 50, 13, 3, 0}
    };
    bit prbs_bits[PRE_WORDS*32];
    for (int n = 0; n < 9; n++) begin
      coef_table[0][n] = values[0][n] & 32'hFFFF;
      coef_table[1][n] = values[1][n] & 32'hFFFF;
      coef_table[2][n] = values[2][n] & 32'hFFFF;
      coef_table[3][n] = values[0][n] & 32'hFFFF;
    end
    for (int w = 0; w < 4; w++) begin
      for (int s = 0; s < 3; s++) begin
        lag_table[s][w] = {16'(lags[s][2*w+1]), 16'(lags[s][2*w])};
      end
      lag_table[3][w] = lag_table[0][w];
    end
    for (int n = 0; n < PRE_WORDS * 32; n++) begin
      prbs_bits[n] = (n < 7) ? 1'b1 : prbs_bits[n-6] ^ prbs_bits[n-7];
    end
    for (int w = 0; w < PRE_WORDS; w++) begin
      preamble_table[w] = '0;
      for (int b = 0; b < 32; b++) begin
        preamble_table[w][b] = prbs_bits[32*w+b];
      end
    end
  end

  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_WO,
    KIND_W1C,
    KIND_LIVE
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_info_t;

  function automatic reg_info_t info(input int addr);
    reg_info_t r;
    r.kind  = KIND_NONE;
    r.reset = '0;
    r.mask  = '0;
    if (addr < 'h100) begin
      case (addr)
        'h00: r = '{KIND_RO, 32'h4654_5231, 0};
        'h04: r = '{KIND_RO, 32'h0001_0000, 0};
        'h08: r = '{KIND_RO, (LINKS << 8) | CHANNELS, 0};
        'h10: r = '{KIND_RW, 32'h1, 32'h11};
        'h14: r = '{KIND_RW, 0, 32'hFFFF_FFFF};
        'h18: r = '{KIND_RW, 0, 32'hFFFF};
        'h1C: r = '{KIND_WO, 0, 0};
        'h40, 'h44, 'h48, 'h4C, 'h50, 'h54, 'h58, 'h5C, 'h60, 'h64: r = '{KIND_LIVE, 0, 0};
        'h68: r = '{KIND_RO, 0, 0};
        'h80: r = '{KIND_W1C, 0, 32'hFF};
        'h84: r = '{KIND_RW, 0, 32'hFF};
        default: ;
      endcase
    end else if (addr < 'h200) begin
      case (addr)
        'h100:   r = '{KIND_RW, 32'h0005_1EB8, 32'hFFFF_FFFF};
        'h104:   r = '{KIND_RW, 32'h0000_029F, 32'hFFFF_FFFF};
        'h108:   r = '{KIND_RW, 32'h0020_0000, 32'hFFFF_FFFF};
        'h10C:   r = '{KIND_RW, 32'h0000_D683, 32'hFFFF};
        'h110:   r = '{KIND_RW, 32'h0000_4040, 32'hFFFF};
        'h114:   r = '{KIND_RW, 32'h0000_0FBB, 32'hFFFF_FFFF};
        'h140:   r = '{KIND_RW, 32'h0000_060A, 32'h071F};
        'h144:   r = '{KIND_RW, 32'h0000_2000, 32'hFFFF};
        'h148:   r = '{KIND_RW, 32'h0000_0100, 32'hFFFF};
        default: ;
      endcase
    end else if (addr >= 'h200 && addr < 'h200 + 'h20 * LINKS) begin
      case (addr & 'h1F)
        'h00: r = '{KIND_RW, 32'h0000_0401, 32'hFF01};
        'h04: r = '{KIND_RW, 0, 32'hFFFF_FFFF};
        'h08, 'h0C, 'h10, 'h14, 'h18: r = '{KIND_LIVE, 0, 0};
        default: ;
      endcase
    end else if (addr >= 'h400 && addr < 'h400 + 'h10 * CHANNELS) begin
      case (addr & 'hF)
        'h0: r = '{KIND_RW, 32'h1, 32'h71};
        'h4: r = '{KIND_RW, 0, 32'hFF_FFFF};
        'h8: r = '{KIND_RW, 0, 32'hFFFF};
        default: ;
      endcase
    end else if (addr >= PROF_BASE && addr < PROF_BASE + PROF_STRIDE * PROFILES) begin
      case (addr & (PROF_STRIDE - 1))
        'h00: r = '{KIND_RW, 32'h10 | (((addr - PROF_BASE) / PROF_STRIDE) % 6 + 1), 32'h3737};
        'h04: r = '{KIND_RW, 32'h0020_0000, 32'h01FF_03FF};
        'h08: r = '{KIND_RW, 32'h0000_0404, 32'hFFFF};
        'h0C: r = '{KIND_RW, 32'h8080_0100, 32'hFFFF_FFFF};
        'h10: r = '{KIND_RW, 32'h0000_9573, 32'hFFFF};
        'h14: r = '{KIND_RW, 32'h0000_0083, 32'hFF};
        'h18: r = '{KIND_RW, 32'h551F_4A5C, 32'hFFFF_FFFF};
        'h1C: r = '{KIND_RW, 32'hFDDE_067A, 32'hFFFF_FFFF};
        'h20: r = '{KIND_RW, 32'hFDDE_067A, 32'hFFFF_FFFF};
        default: ;
      endcase
    end else if (addr >= 'hC00 && addr < 'hD00) begin
      if (((addr & 'h3F) >> 2) < 9) begin
        r = '{KIND_RW, coef_table[(addr-'hC00)>>6][(addr&'h3F)>>2], 32'hFFFF};
      end else if (((addr & 'h3F) >> 2) < 13) begin
        r = '{KIND_RW, lag_table[(addr-'hC00)>>6][((addr&'h3F)>>2)-9], 32'hFFFF_FFFF};
      end
    end else if (addr >= 'h1000 && addr < 'h1100) begin
      r = '{KIND_RW, preamble_table[(addr-'h1000)>>2], 32'hFFFF_FFFF};
    end else if (addr >= STAT_BASE && addr < STAT_BASE + 'h40 * CHANNELS) begin
      r = '{KIND_RO, 0, 0};
    end
    return r;
  endfunction

  // ===========================================================================
  // Register test
  // ===========================================================================

  logic [31:0] shadow[int];

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic check_live_registers();
    logic [31:0] data;
    logic [63:0] pair;
    read_ok('h40, data);
    check(
        data == {14'd0, link1.up, link0.up, 7'd0, servo_status.active_link, 2'd0,
                   servo_status.holdover, servo_status.locked, 1'b0, servo_status.state},
        $sformatf("STATUS 0x%08h", data));
    read_pair('h4C, pair);
    check(pair == {16'd0, servo_status.active_link ? link1.tod : link0.tod}, $sformatf(
          "TOD 0x%016h", pair));
    read_pair('h54, pair);
    check(pair == 64'(signed'(servo_status.offset)), $sformatf("OFFSET 0x%016h", pair));
    read_pair('h5C, pair);
    check(pair == {16'd0, servo_status.delay}, $sformatf("DELAY 0x%016h", pair));
    read_ok('h64, data);
    check(data == servo_status.correction, $sformatf("CORRECTION 0x%08h", data));
    for (int l = 0; l < LINKS; l++) begin
      int base = 'h200 + 'h20 * l;
      read_ok(16'(base + 'h08), data);
      check(data == 32'(l ? link1.up : link0.up), "LINK_STATUS");
      read_ok(16'(base + 'h0C), data);
      check(data == 32'(l ? link1.frames : link0.frames), "LINK_FRAMES");
      read_ok(16'(base + 'h10), data);
      check(data == 32'(l ? link1.crc_errors : link0.crc_errors), "LINK_CRC_ERRORS");
      read_ok(16'(base + 'h14), data);
      check(data == 32'(l ? link1.framing_errors : link0.framing_errors), "LINK_FRAMING_ERRORS");
      read_ok(16'(base + 'h18), data);
      check(data == 32'(l ? link1.missing : link0.missing), "LINK_MISSING");
    end
  endtask

  task automatic check_timestamp_snapshot();
    logic [31:0] low;
    logic [31:0] high;
    logic [47:0] ts_before;
    logic [47:0] ts_after;
    logic [47:0] seen;
    for (int n = 0; n < 20; n++) begin
      ts_before = ts.now;
      read_ok('h44, low);
      ts_after = ts.now;
      repeat (n % 5) @(posedge pclk);
      read_ok('h48, high);
      seen = {high[15:0], low};
      check(high[31:16] == 0 && seen >= ts_before && seen <= ts_after, $sformatf(
            "TS 0x%012h outside 0x%012h..0x%012h", seen, ts_before, ts_after));
    end
  endtask

  task automatic check_cfg_outputs();
    for (int c = 0; c < CHANNELS; c++) begin
      logic [31:0] w0 = shadow['h400+16*c];
      logic [31:0] w1 = shadow['h404+16*c];
      logic [31:0] w2 = shadow['h408+16*c];
      check(
          cfg.chan[c].minislot_shift == w0[6:4] && cfg.latency[c] == w1[23:0]
            && cfg.chan[c].calibration == w2[15:0],
          $sformatf("cfg.chan[%0d]", c));
    end
    for (int p = 0; p < PROFILES; p++) begin
      int b = PROF_BASE + PROF_STRIDE * p;
      profile_t e;
      e.k = shadow[b][2:0];
      e.modulation = modulation_e'(shadow[b][5:4]);
      e.detector = ted_e'(shadow[b][10:8]);
      e.coef_set = shadow[b][13:12];
      e.pre_offset = shadow[b+4][9:0];
      e.pre_length = shadow[b+4][24:16];
      e.window_pre = shadow[b+8][7:0];
      e.window_post = shadow[b+8][15:8];
      e.energy_thr = shadow[b+12][15:0];
      e.peak_thr = shadow[b+12][23:16];
      e.collision_thr = shadow[b+12][31:24];
      e.kp_pre = shadow[b+16][3:0];
      e.ki_pre = shadow[b+16][7:4];
      e.kp_data = shadow[b+16][11:8];
      e.ki_data = shadow[b+16][15:12];
      e.kc_phase = shadow[b+20][3:0];
      e.kc_freq = shadow[b+20][7:4];
      e.detector_gain = shadow[b+24][15:0];
      e.range_gain = shadow[b+24][31:16];
      e.range_slope = shadow[b+28][15:0];
      e.range_offset = shadow[b+28][31:16];
      e.start_slope = shadow[b+32][15:0];
      e.start_offset = shadow[b+32][31:16];
      check(cfg.profile[p] == e, $sformatf("cfg.profile[%0d]", p));
    end
    for (int s = 0; s < 4; s++) begin
      for (int n = 0; n < 9; n++) begin
        check(cfg.coef[s][n] == shadow['hC00+64*s+4*n][15:0], $sformatf("cfg.coef[%0d][%0d]", s, n
              ));
      end
      for (int k = 0; k < 8; k++) begin
        logic [31:0] word = shadow['hC24+64*s+4*(k/2)];
        check(cfg.lag[s][k] == word[16*(k%2)+:16], $sformatf("cfg.lag[%0d][%0d]", s, k));
      end
    end
    for (int m = 0; m < PRE_STORE_SYMS; m++) begin
      logic [31:0] word = shadow['h1000+4*(m/16)];
      check(cfg.preamble[m] == word[2*(m%16)+:2], $sformatf("cfg.preamble[%0d]", m));
    end
    check(
        cfg.servo.servo_enable == shadow['h10][0]
          && cfg.servo.preferred_link == shadow['h10][4]
          && cfg.servo.step_threshold == shadow['h100]
          && cfg.servo.lock_threshold == shadow['h104]
          && cfg.servo.slew_limit == shadow['h108]
          && {cfg.servo.ki_track, cfg.servo.kp_track, cfg.servo.ki_acquire, cfg.servo.kp_acquire}
             == shadow['h10C][15:0]
          && {cfg.servo.lock_exchanges, cfg.servo.freq_exchanges} == shadow['h110][15:0],
        "cfg.servo");
    check(cfg.delay_margin == shadow['h114], "cfg.delay_margin");
    check(
        cfg.sync_shift == shadow['h140][4:0] && cfg.pdet_shift == shadow['h140][10:8]
          && cfg.horizon == shadow['h144][15:0] && cfg.deadline_margin == shadow['h148][15:0],
        "burst fields");
    for (int l = 0; l < LINKS; l++) begin
      check(
          cfg.link[l].enable == shadow['h200+32*l][0]
            && cfg.link[l].down_frames == shadow['h200+32*l][15:8]
            && cfg.asymmetry[l] == shadow['h204+32*l],
          $sformatf("cfg.link[%0d]", l));
    end
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] value;
    bit error;
    reg_info_t r;
    int sweep_end = STAT_BASE + 'h40 * CHANNELS + 'h40;

    // reset values and decode over the whole map
    for (int addr = 0; addr < sweep_end; addr += 4) begin
      r = info(addr);
      apb_read(16'(addr), data, error);
      check(error == (r.kind == KIND_NONE), $sformatf("0x%04h PSLVERR %0b", addr, error));
      if (r.kind != KIND_NONE && r.kind != KIND_LIVE) begin
        check(data == r.reset, $sformatf("0x%04h reset 0x%08h, expected 0x%08h", addr, data, r.reset
              ));
      end
      if (r.kind == KIND_RW) begin
        shadow[addr] = r.reset;
      end
    end
    apb_read(16'hFFFC, data, error);
    check(error, "0xFFFC must give PSLVERR");
    apb_write(16'h3000, 32'h1, 4'hF, error);
    check(error, "write 0x3000 must give PSLVERR");
    apb_write(16'h0C34, 32'h1, 4'hF, error);
    check(error, "write to offset 0x34 of a coefficient set must give PSLVERR");
    check_cfg_outputs();

    // status sources
    servo_status.state = SERVO_LOCKED;
    servo_status.locked = 1'b1;
    servo_status.active_link = 1'b1;
    link0.up = 1'b1;
    link1.up = 1'b1;
    repeat (4) @(posedge clk);
    check_live_registers();
    check_timestamp_snapshot();

    // read-only registers ignore writes
    apb_write(16'h0000, 32'hFFFF_FFFF, 4'hF, error);
    check(!error, "write to ID must complete without error");
    read_ok(16'h0000, data);
    check(data == 32'h4654_5231, "ID changed by a write");
    apb_write(16'h2000, 32'hFFFF_FFFF, 4'hF, error);
    check(!error, "write to a counter must complete without error");

    // masks and byte strobes
    for (int addr = 0; addr < sweep_end; addr += 4) begin
      r = info(addr);
      if (r.kind != KIND_RW) continue;
      value = $urandom;
      write_ok(16'(addr), value);
      shadow[addr] = value & r.mask;
      read_ok(16'(addr), data);
      check(data == shadow[addr], $sformatf(
            "0x%04h read 0x%08h, expected 0x%08h", addr, data, shadow[addr]));
      if (addr % 64 == 0 || addr < 'h200) begin
        logic [3:0] strb = 4'($urandom);
        value = $urandom;
        apb_write(16'(addr), value, strb, error);
        check(!error, "strobed write");
        shadow[addr] = (shadow[addr] & ~strobe_mask(strb)) | (value & strobe_mask(strb) & r.mask);
        read_ok(16'(addr), data);
        check(data == shadow[addr], $sformatf(
              "0x%04h strobe %04b read 0x%08h, expected 0x%08h", addr, strb, data, shadow[addr]));
      end
    end

    // ranging constants of every profile under byte strobes
    for (int p = 0; p < PROFILES; p++) begin
      for (int word = 'h18; word <= 'h20; word += 4) begin
        int addr = PROF_BASE + PROF_STRIDE * p + word;
        logic [3:0] strb = 4'($urandom);
        value = $urandom;
        apb_write(16'(addr), value, strb, error);
        check(!error, "strobed profile write");
        shadow[addr] = (shadow[addr] & ~strobe_mask(strb)) | (value & strobe_mask(strb));
        read_ok(16'(addr), data);
        check(data == shadow[addr], $sformatf(
              "0x%04h strobe %04b read 0x%08h, expected 0x%08h", addr, strb, data, shadow[addr]));
      end
    end

    // profile stride and reserved profile words
    for (int p = 0; p < PROFILES; p++) begin
      int addr = PROF_BASE + PROF_STRIDE * p + 4 * (PROF_WORDS - 1);
      write_ok(16'(addr), {8'hA5, 8'(p), 8'h5A, 8'(~p)});
      shadow[addr] = {8'hA5, 8'(p), 8'h5A, 8'(~p)};
    end
    for (int p = 0; p < PROFILES; p++) begin
      for (int word = PROF_WORDS; word < PROF_STRIDE / 4; word++) begin
        int addr = PROF_BASE + PROF_STRIDE * p + 4 * word;
        apb_write(16'(addr), $urandom, 4'hF, error);
        check(error, $sformatf("write 0x%04h, reserved profile word, must give PSLVERR", addr));
        apb_read(16'(addr), data, error);
        check(error, $sformatf("read 0x%04h, reserved profile word, must give PSLVERR", addr));
      end
    end
    for (int p = 0; p < PROFILES; p++) begin
      for (int word = 0; word < PROF_WORDS; word++) begin
        int addr = PROF_BASE + PROF_STRIDE * p + 4 * word;
        read_ok(16'(addr), data);
        check(data == shadow[addr], $sformatf("0x%04h read 0x%08h, expected 0x%08h", addr, data,
                                              shadow[addr]));
      end
    end
    repeat (4) @(posedge clk);
    check_cfg_outputs();

    // software jump
    begin
      int ts_before = jump_pulses;
      write_ok(16'h0014, 32'h89AB_CDEF);
      write_ok(16'h0018, 32'h0000_4567);
      shadow['h14] = 32'h89AB_CDEF;
      shadow['h18] = 32'h0000_4567;
      check(jump_pulses == ts_before, "jump without command");
      apb_write(16'h001C, 32'h1, 4'hE, error);
      check(jump_pulses == ts_before, "jump with byte 0 not strobed");
      fork
        write_ok(16'h001C, 32'h1);
        begin
          do @(posedge clk); while (!cfg.jump_valid);
          check(cfg.jump_amount == 48'h4567_89AB_CDEF, "jump amount");
        end
      join
      repeat (4) @(posedge clk);
      check(jump_pulses == ts_before + 1, $sformatf("%0d jump pulses", jump_pulses - ts_before));
      read_ok(16'h001C, data);
      check(data == 0, "JUMP_CMD reads zero");
    end

    // interrupts
    begin
      write_ok(16'h0080, 32'hFF);
      read_ok(16'h0080, data);
      check(data == 32'h0, $sformatf("IRQ_STATUS after clear 0x%02h", data));
      write_ok(16'h0084, 32'h0);
      @(posedge clk);
      servo_status.locked <= 1'b0;
      servo_status.holdover <= 1'b1;
      link0.up <= 1'b0;
      level.overflow <= 1'b1;
      level.overflow_channel <= 5'd3;
      anchor.slip <= 1'b1;
      anchor.slip_channel <= 5'd3;
      ts.jump <= 1'b1;
      servo_status.failover <= 1'b1;
      @(posedge clk);
      level.overflow <= 1'b0;
      anchor.slip <= 1'b0;
      ts.jump <= 1'b0;
      servo_status.failover <= 1'b0;
      repeat (4) @(posedge clk);
      check(!irq, "irq with no enable");
      read_ok(16'h0080, data);
      check(data == 32'hFE, $sformatf("IRQ_STATUS 0x%02h, expected 0xFE", data));
      write_ok(16'h0084, 32'h40);
      repeat (4) @(posedge clk);
      check(irq, "irq with OVERFLOW enabled");
      apb_write(16'h0080, 32'hFFFF_FF40, 4'h1, error);
      repeat (4) @(posedge clk);
      check(!irq, "irq after clearing OVERFLOW");
      read_ok(16'h0080, data);
      check(data == 32'hBE, $sformatf("IRQ_STATUS 0x%02h, expected 0xBE", data));
      servo_status.locked <= 1'b1;
      repeat (4) @(posedge clk);
      read_ok(16'h0080, data);
      check(data == 32'hBF, $sformatf("IRQ_STATUS 0x%02h, expected 0xBF", data));
      servo_status.holdover <= 1'b0;
      link0.up <= 1'b1;
      repeat (4) @(posedge clk);
      write_ok(16'h0080, 32'hFF);
      servo_status.active_link <= 1'b0;
      repeat (4) @(posedge clk);
      read_ok(16'h0080, data);
      check(data == 32'h08, $sformatf("IRQ_STATUS 0x%02h after a change of active link", data));
      servo_status.active_link <= 1'b1;
    end

    // stray samples
    begin
      repeat (5) begin
        @(posedge clk);
        level.stray <= 1'b1;
        @(posedge clk);
        level.stray <= 1'b0;
      end
      repeat (4) @(posedge clk);
      read_ok(16'h0068, data);
      check(data == 5, $sformatf("STRAY_SAMPLES %0d", data));
      write_ok(16'h0010, shadow['h10] | 32'h100);
      read_ok(16'h0068, data);
      check(data == 0, "STRAY_SAMPLES after STATS_CLEAR");
      read_ok(16'h0010, data);
      check(data == shadow['h10], "CTRL after STATS_CLEAR");
    end
  endtask

  // ===========================================================================
  // Unaligned addresses
  // ===========================================================================

  // paddr[1:0] is ignored, so every page-0 register answers at its word address plus 1 to 3.
  task automatic test_regs_unaligned();
    logic [31:0] data;
    logic [31:0] high;
    logic [63:0] ts_first;
    logic [63:0] ts_last;
    logic [31:0] value;
    int pulses;

    for (int low = 1; low < 4; low++) begin
      read_ok(16'(low), data);
      check(data == 32'h4654_5231, $sformatf("ID at 0x%04h: 0x%08h", low, data));

      // the low word read at an unaligned address loads the snapshot for TS_HI
      read_pair(16'h0044, ts_first);
      read_ok(16'(16'h0044 + low), data);
      read_ok(16'h0048, high);
      read_pair(16'h0044, ts_last);
      check({high, data} - ts_first <= ts_last - ts_first, $sformatf(
            "TS at 0x%04h: 0x%016h outside 0x%016h..0x%016h", 16'h0044 + low, {high, data},
            ts_first, ts_last));

      value = 32'(8'h5A ^ 8'(low));
      write_ok(16'h0084, value);
      read_ok(16'(16'h0084 + low), data);
      check(data == value, $sformatf("IRQ_ENABLE at 0x%04h: 0x%08h", 16'h0084 + low, data));
      write_ok(16'(16'h0084 + low), ~value);
      read_ok(16'h0084, data);
      check(data == (~value & 32'hFF), $sformatf(
            "IRQ_ENABLE written at 0x%04h: 0x%08h", 16'h0084 + low, data));

      // CTRL keeps its register bits, the clear command bit is left low
      value = (low % 2 == 1) ? 32'h10 : 32'h11;
      write_ok(16'(16'h0010 + low), value);
      read_ok(16'h0010, data);
      check(data == value, $sformatf("CTRL written at 0x%04h: 0x%08h", 16'h0010 + low, data));
      check(cfg.servo.preferred_link == value[4] && cfg.servo.servo_enable == value[0], $sformatf(
            "CTRL fields ts_last a write at 0x%04h", 16'h0010 + low));

      value = $urandom;
      write_ok(16'(16'h0014 + low), value);
      read_ok(16'(16'h0014 + low), data);
      check(data == value, $sformatf("JUMP_LO at 0x%04h: 0x%08h", 16'h0014 + low, data));
      write_ok(16'(16'h0018 + low), value);
      read_ok(16'h0018, data);
      check(data == (value & 32'hFFFF), $sformatf(
            "JUMP_HI written at 0x%04h: 0x%08h", 16'h0018 + low, data));

      pulses = jump_pulses;
      write_ok(16'(16'h001C + low), 32'h1);
      repeat (10) @(posedge clk);
      check(jump_pulses - pulses == 1, $sformatf("JUMP_CMD at 0x%04h gave %0d jumps",
                                                  16'h001C + low, jump_pulses - pulses));
    end
    write_ok(16'h0010, 32'h1);
    write_ok(16'h0084, 32'h0);
  endtask

  // ===========================================================================
  // Report scoreboard and ranging model
  // ===========================================================================

  typedef struct {
    summary_t summary;
    report_t  report;
  } expect_t;

  expect_t lane_expect[2][$];
  int reports_seen = 0;
  int done_seen = 0;
  int channel_queue[$];
  longint count_model[CHANNELS][STATS_COUNTERS];
  bit scoreboard_on = 1'b0;

  function automatic longint floor_div32(input longint value);
    if (value >= 0) return value / 32;
    return -((-value + 31) / 32);
  endfunction

  // Offset from the summary fields, written from the interface specification.
  function automatic report_t expected_report(input summary_t s);
    report_t r;
    longint arrival;
    longint difference;
    longint offset;
    bit saturated;
    r = '0;
    r.tag = s.tag;
    r.channel = 8'(s.channel);
    r.flags = s.flags;
    arrival = longint'(s.peak_index) * 8192 + longint'(s.refine) + longint'(s.correction)
        - MF_DELAY_FIX;
    difference = (arrival - longint'(s.expected)) % FIX_MOD;
    if (difference < 0) difference += FIX_MOD;
    if (difference >= FIX_MOD / 2) difference -= FIX_MOD;
    offset = floor_div32(difference * (64'd1 << (s.k - 1)));
    saturated = 1'b0;
    if (offset > 8388607) begin
      offset = 8388607;
      saturated = 1'b1;
    end else if (offset < -8388608) begin
      offset = -8388608;
      saturated = 1'b1;
    end
    if (s.flags[FLAG_FOUND]) begin
      r.offset = 24'(offset);
      r.cfo = s.cfo;
      r.power = s.power;
      r.mer = s.mer;
      r.flags[FLAG_OUT_OF_WINDOW] = s.flags[FLAG_OUT_OF_WINDOW] | saturated;
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      report_t got;
      int lane;
      got  = report_t'(m_tdata);
      lane = got.channel[0];
      reports_seen++;
      channel_queue.push_back(got.channel);
      if (scoreboard_on) begin
        if (lane_expect[lane].size() == 0) begin
          check(1'b0, $sformatf("report tag %0d with nothing expected", got.tag));
        end else begin
          automatic expect_t e = lane_expect[lane].pop_front();
          check(got == e.report, $sformatf(
                "report lane %0d: got %h, expected %h (k %0d)", lane, got, e.report, e.summary.k));
        end
      end
      if (got.channel < CHANNELS) begin
        count_model[got.channel][STAT_REPORTS]++;
        if (got.flags[FLAG_FOUND]) count_model[got.channel][STAT_FOUND]++;
        if (got.flags[FLAG_NO_ENERGY]) count_model[got.channel][STAT_NO_ENERGY]++;
        if (got.flags[FLAG_COLLISION]) count_model[got.channel][STAT_COLLISION]++;
        if (got.flags[FLAG_TRUNCATED]) count_model[got.channel][STAT_TRUNCATED]++;
      end
    end
    if (rst_n && done.valid) begin
      done_seen++;
      if (channel_queue.size() == 0) begin
        check(1'b0, "done without a report");
      end else begin
        automatic int channel = channel_queue.pop_front();
        check(done.channel == CHANNEL_W'(channel), "done channel");
      end
    end
  end

  // Lane drivers present the head of their queue and pop it when the unit takes it.
  summary_t lane_queue[2][$];

  always @(posedge clk) begin
    if (sum0.valid && sum0.ready) void'(lane_queue[0].pop_front());
    if (sum1.valid && sum1.ready) void'(lane_queue[1].pop_front());
    sum0.valid <= lane_queue[0].size() != 0;
    sum1.valid <= lane_queue[1].size() != 0;
    if (lane_queue[0].size() != 0) sum0.summary <= lane_queue[0][0];
    if (lane_queue[1].size() != 0) sum1.summary <= lane_queue[1][0];
  end

  task automatic send_summary(input int lane, input summary_t s);
    expect_t e;
    e.summary = s;
    e.report  = expected_report(s);
    lane_expect[lane].push_back(e);
    lane_queue[lane].push_back(s);
    while (lane_queue[lane].size() > 1) @(posedge clk);
  endtask

  function automatic summary_t random_summary(input int lane, input int k);
    summary_t s;
    s = '0;
    s.channel = CHANNEL_W'((($urandom % (CHANNELS / 2)) * 2) + lane);
    s.tag = 16'($urandom);
    s.k = K_W'(k);
    s.flags = 16'($urandom) & 16'h03FF;
    if ($urandom % 4 != 0) s.flags[FLAG_FOUND] = 1'b1;
    s.expected = {$urandom, 13'($urandom)};
    s.peak_index = s.expected[IDX_FIX_W-1:IDX_FRAC_W] + 32'd8 +
        32'($signed($urandom % 4096) - 2048);
    s.refine = 14'($signed($urandom % 8192) - 4096);
    s.correction = 16'($signed($urandom % 16384) - 8192);
    s.cfo = 16'($urandom);
    s.power = 16'($urandom);
    s.mer = 16'($urandom);
    if ($urandom % 8 == 0) s.peak_index = $urandom;
    return s;
  endfunction

  // Summary for an exact arrival in 1/8192 sample, split as the demodulator would.
  function automatic summary_t placed_summary(input int channel, input int k, input longint x,
                                              input longint arrival);
    summary_t s;
    longint   raw;
    s = '0;
    s.channel = CHANNEL_W'(channel);
    s.tag = 16'($urandom);
    s.k = K_W'(k);
    s.flags = 16'h0001;
    s.expected = IDX_FIX_W'(x);
    raw = arrival + MF_DELAY_FIX;
    s.peak_index = 32'((raw + 4096) >>> 13);
    s.refine = 14'(raw - ((raw + 4096) >>> 13) * 8192);
    s.correction = '0;
    return s;
  endfunction

  task automatic wait_reports();
    int guard = 0;
    while ((lane_expect[0].size() != 0 || lane_expect[1].size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    check(lane_expect[0].size() == 0 && lane_expect[1].size() == 0, "reports missing");
    check(done_seen == reports_seen, $sformatf("%0d done for %0d reports", done_seen, reports_seen
          ));
  endtask

  // ===========================================================================
  // Ranging test
  // ===========================================================================

  task automatic test_range();
    longint x;
    longint anchor_index;
    longint anchor_tick;
    longint start_tick;
    int calibration;
    scoreboard_on = 1'b1;

    // DR-3: on-time bursts with calibration and latency are at offset zero
    for (int k = 1; k <= K_MAX; k += K_MAX - 1) begin
      calibration = 1234;
      anchor_index = 64'd100_000;
      anchor_tick = 64'h0000_0000_1234_0000;
      start_tick = anchor_tick + 64'd5000 * (64'd1 << k);
      // x = n + (t_start + cal/256 - B) / 2^(k-1), in 1/8192 sample
      x = (anchor_index * 8192 + ((start_tick - anchor_tick) * 256 + calibration) * 32 / (64'd1 << (k - 1)))
          % FIX_MOD;
      send_summary(0, placed_summary(4 % CHANNELS, k, x, x));
      check(lane_expect[0][$].report.offset == 0, "model offset for an on-time burst");
      send_summary(1, placed_summary(5 % CHANNELS, k, x, x + 8192 * 3));
      send_summary(0, placed_summary(6 % CHANNELS, k, x, x - 8192 * 3 + 77));
    end
    wait_reports();

    // saturation edges at k = 1 and k = 6
    for (int k = 1; k <= K_MAX; k += K_MAX - 1) begin
      longint unit = 32 / (64'd1 << (k - 1));
      x = 64'h0000_1FFF_FFF0_0000;
      send_summary(0, placed_summary(0, k, x, x + (64'd8388607) * unit));
      send_summary(0, placed_summary(0, k, x, x + (64'd8388608) * unit));
      send_summary(1, placed_summary(1, k, x, x - (64'd8388608) * unit));
      send_summary(1, placed_summary(1, k, x, x - (64'd8388609) * unit));
      send_summary(0, placed_summary(2, k, x, x + 64'd1 << 40));
    end
    wait_reports();

    // random summaries on both lanes with report backpressure
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          send_summary(0, random_summary(0, 1 + $urandom % K_MAX));
          repeat ($urandom % 3) @(posedge clk);
        end
      end
      begin
        for (int n = 0; n < 400; n++) begin
          send_summary(1, random_summary(1, 1 + $urandom % K_MAX));
          repeat ($urandom % 3) @(posedge clk);
        end
      end
      begin
        for (int n = 0; n < 4000; n++) begin
          @(posedge clk);
          m_tready <= ($urandom % 10) < 6;
          if (n % 1000 == 500) begin
            m_tready <= 1'b0;
            repeat (100) @(posedge clk);
          end
        end
        m_tready <= 1'b1;
      end
    join
    m_tready <= 1'b1;
    wait_reports();
  endtask

  // ===========================================================================
  // Statistics test
  // ===========================================================================

  task automatic read_counter(input int channel, input int counter, output logic [63:0] value);
    read_pair(16'(STAT_BASE + 'h40 * channel + 8 * counter), value);
  endtask

  task automatic check_all_counters();
    logic [63:0] value;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int t = 0; t < STATS_COUNTERS; t++) begin
        read_counter(c, t, value);
        check(value == 64'(count_model[c][t]), $sformatf(
              "counter %0d of channel %0d: %0d, expected %0d", t, c, value, count_model[c][t]));
      end
    end
  endtask

  bit event_run = 1'b0;

  task automatic drive_events(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      int pick = $urandom % 4;
      int channel = (pick == 0) ? 0 : (pick == 1) ? CHANNELS - 1 : $urandom % CHANNELS;
      bit same = ($urandom % 3) == 0;
      done.accepted <= ($urandom % 3) == 0;
      done.accepted_channel <= CHANNEL_W'(channel);
      level.overflow <= ($urandom % 3) == 0;
      level.overflow_channel <= CHANNEL_W'(same ? channel : $urandom % CHANNELS);
      anchor.slip <= ($urandom % 3) == 0;
      anchor.slip_channel <= CHANNEL_W'(same ? channel : $urandom % CHANNELS);
      @(posedge clk);
    end
    done.accepted <= 1'b0;
    level.overflow <= 1'b0;
    anchor.slip <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && event_run) begin
      if (done.accepted) count_model[done.accepted_channel][STAT_GRANTS]++;
      if (level.overflow) count_model[level.overflow_channel][STAT_OVERFLOW]++;
      if (anchor.slip) count_model[anchor.slip_channel][STAT_SYNC_SLIP]++;
    end
  end

  task automatic clear_model();
    for (int c = 0; c < CHANNELS; c++) begin
      for (int t = 0; t < STATS_COUNTERS; t++) begin
        count_model[c][t] = 0;
      end
    end
  endtask

  task automatic test_stats();
    logic [63:0] value;
    logic [63:0] low_bound;
    logic [63:0] high_bound;
    scoreboard_on = 1'b1;
    event_run = 1'b1;

    // a cleared block reads zero
    check_all_counters();

    // every source at once, often on one channel, with reports and reads in flight
    fork
      drive_events(3000);
      begin
        for (int n = 0; n < 300; n++) begin
          summary_t s = random_summary(n % 2, 1 + $urandom % K_MAX);
          if (n % 3 == 0) s.channel = CHANNEL_W'(n % 2 ? CHANNELS - 1 : 0);
          send_summary(n % 2, s);
        end
      end
      begin
        for (int n = 0; n < 30; n++) begin
          int channel = (n % 2) ? 0 : $urandom % CHANNELS;
          int counter = $urandom % STATS_COUNTERS;
          low_bound = 64'(count_model[channel][counter]);
          read_counter(channel, counter, value);
          high_bound = 64'(count_model[channel][counter]);
          check(value >= low_bound && value <= high_bound, $sformatf(
                "counter %0d of channel %0d read %0d in flight, outside %0d..%0d",
                counter,
                channel,
                value,
                low_bound,
                high_bound
                ));
        end
      end
    join
    wait_reports();
    repeat (10) @(posedge clk);
    check_all_counters();

    // clear, then count again
    write_ok(16'h0010, 32'h0000_0101);
    clear_model();
    repeat (4) @(posedge clk);
    check_all_counters();
    drive_events(500);
    repeat (10) @(posedge clk);
    check_all_counters();

    // carry into the high word, forced through the counter memory
    begin
      int channel = 5 % CHANNELS;
      clear_model();
      write_ok(16'h0010, 32'h0000_0101);
      repeat (4) @(posedge clk);
      done.accepted <= 1'b1;
      done.accepted_channel <= CHANNEL_W'(channel);
      @(posedge clk);
      done.accepted <= 1'b0;
      repeat (10) @(posedge clk);
      u_dut.u_stats.g_bank[STAT_GRANTS].u_bank.u_ram.g_flops.mem[channel] = 64'h0000_0000_FFFF_FFFE;
      count_model[channel][STAT_GRANTS] = 64'h0000_0000_FFFF_FFFE;
      repeat (3) begin
        done.accepted <= 1'b1;
        @(posedge clk);
      end
      done.accepted <= 1'b0;
      repeat (10) @(posedge clk);
      read_counter(channel, STAT_GRANTS, value);
      check(value == 64'h0000_0001_0000_0001, $sformatf("carry: 0x%016h", value));
    end
    event_run = 1'b0;
  endtask

  // ===========================================================================
  // Statistics reads under an event in every cycle
  // ===========================================================================

  localparam int ACCESS_PCLK = 7;
  localparam int ACCESS_CLK = 46;
  localparam int RECOVERY_PCLK = 24;
  localparam int RECOVERY_CLK = 24;

  typedef enum int {
    BUSY_READ_CHANNEL,
    BUSY_ROUND_ROBIN,
    BUSY_RANDOM
  } busy_pattern_e;

  busy_pattern_e busy_pattern;
  int            busy_channel = 0;
  bit            busy_stop = 1'b0;

  // clk cycles from each statistics read to its answer
  int stats_read_start;
  int stats_read_longest = 0;

  always @(posedge clk) begin
    if (u_dut.stats_read_valid) begin
      stats_read_start = int'(cycle);
    end
    if (u_dut.stats_read_done && int'(cycle) - stats_read_start > stats_read_longest) begin
      stats_read_longest = int'(cycle) - stats_read_start;
    end
  end

  task automatic drive_overflow();
    int turn = 0;
    while (!busy_stop) begin
      int channel;
      case (busy_pattern)
        BUSY_READ_CHANNEL: channel = busy_channel;
        BUSY_ROUND_ROBIN:  channel = turn % CHANNELS;
        default:           channel = ($urandom % 4 == 0) ? busy_channel : $urandom % CHANNELS;
      endcase
      level.overflow <= 1'b1;
      level.overflow_channel <= CHANNEL_W'(channel);
      turn++;
      @(posedge clk);
    end
    level.overflow <= 1'b0;
  endtask

  // The wait runs from the rising pclk edge that ends the setup phase to the edge that samples PREADY.
  task automatic timed_read(input logic [15:0] addr, output logic [31:0] data, output realtime wait_time);
    realtime setup_end;
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = '0;
    pstrb   = 4'h0;
    @(posedge pclk);
    setup_end = $realtime;
    @(negedge pclk);
    penable = 1'b1;
    do @(posedge pclk); while (!pready);
    data = prdata;
    check(!pslverr, $sformatf("read 0x%04h gave PSLVERR", addr));
    wait_time = $realtime - setup_end;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_stats_busy();
    realtime bound = 2.0 * (ACCESS_PCLK * pclk_half_ps + ACCESS_CLK * CLK_HALF_PS);
    realtime longest = 0;
    event_run = 1'b1;

    for (int pattern = BUSY_READ_CHANNEL; pattern <= BUSY_RANDOM; pattern++) begin
      busy_pattern = busy_pattern_e'(pattern);
      busy_stop = 1'b0;
      fork
        drive_overflow();
        begin
          for (int n = 0; n < 40; n++) begin
            int channel = (n % 4 == 0) ? CHANNELS - 1 : $urandom % CHANNELS;
            int counter = (n % 5 == 4) ? STAT_GRANTS : STAT_OVERFLOW;
            logic [15:0] addr = 16'(STAT_BASE + 'h40 * channel + 8 * counter);
            logic [31:0] low;
            logic [31:0] high;
            logic [63:0] value;
            longint low_bound;
            longint high_bound;
            realtime wait_time;

            busy_channel = channel;
            low_bound = count_model[channel][counter];
            timed_read(addr, low, wait_time);
            high_bound = count_model[channel][counter];
            read_ok(addr + 16'd4, high);
            value = {high, low};
            check(wait_time <= bound, $sformatf(
                  "read of counter %0d of channel %0d took %0t, bound %0t", counter, channel,
                  wait_time, bound));
            check(value >= 64'(low_bound) && value <= 64'(high_bound), $sformatf(
                  "counter %0d of channel %0d read %0d, outside %0d..%0d", counter, channel, value,
                  low_bound, high_bound));
            if (wait_time > longest) begin
              longest = wait_time;
            end
          end
          busy_stop = 1'b1;
        end
      join
      repeat (10) @(posedge clk);
      check_all_counters();
    end
    // a read right after a reset of each domain alone waits for the bridge to recover
    for (int domain = 0; domain < 2; domain++) begin
      realtime recovery = 2.0 * (RECOVERY_PCLK * pclk_half_ps + RECOVERY_CLK * CLK_HALF_PS);
      logic [31:0] low;
      realtime wait_time;

      // far enough from the last answer that the reset is not a late one
      repeat (20) @(posedge pclk);
      if (domain == 0) begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        clear_model();
      end else begin
        @(posedge pclk);
        presetn <= 1'b0;
        repeat (3) @(posedge pclk);
        presetn <= 1'b1;
      end
      timed_read(16'(STAT_BASE + 8 * STAT_OVERFLOW), low, wait_time);
      check(wait_time <= bound + recovery, $sformatf(
            "read after the %s reset took %0t, bound %0t", domain ? "pclk" : "clk", wait_time,
            bound + recovery));
      check(low == 32'(count_model[0][STAT_OVERFLOW]), $sformatf(
            "counter after the %s reset read %0d, expected %0d", domain ? "pclk" : "clk", low,
            count_model[0][STAT_OVERFLOW]));
      $display("read after the %s reset %0t", domain ? "pclk" : "clk", wait_time);
    end

    $display("longest register read %0t, bound %0t, longest statistics read %0d clk cycles", longest,
             bound, stats_read_longest);
    event_run = 1'b0;
  endtask

  // ===========================================================================
  // Reset tests
  // ===========================================================================

  // Times of the last clk reset, register operation and PREADY, for the late-reset rules. A reset
  // counts from the first clk edge that sees rst_n low.
  realtime reset_time = 0;
  realtime operation_time = 0;
  realtime ready_time = 0;
  int operations = 0;
  real clk_period = 2.0 * CLK_HALF_PS;
  real pclk_period;

  always @(posedge clk) begin
    if (rst_n && u_dut.op_valid && u_dut.op_write) begin
      operations++;
      operation_time = $realtime;
    end
  end

  always @(posedge pclk) begin
    if (presetn && pready) begin
      ready_time = $realtime;
    end
  end

  task automatic clk_reset_pulse(input int delay, input int length);
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    reset_time = $realtime + clk_period;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // A reset seen by clk after the write was executed and before PREADY is sampled is late: the write
  // is answered OKAY, undone by the reset, and the next transfer is refused. Only a late reset, or
  // one seen within a pclk cycle after PREADY, may refuse the next transfer.
  function automatic bit late_reset(input bit error, input int executed);
    return !error && executed == 1 && operation_time < reset_time && reset_time < ready_time;
  endfunction

  function automatic bit refusal_allowed(input bit error);
    return !error && reset_time < ready_time + pclk_period;
  endfunction

  task automatic test_clk_reset();
    logic [31:0] data;
    bit error;
    bit aborted;
    int pulses;
    int served = 0;
    int refused = 0;
    int late_count = 0;
    int lengths[3] = '{1, 2, 4};

    // short resets at every phase of a transfer, then an access in the first cycle after
    for (int length_index = 0; length_index < 3; length_index++) begin
      for (int delay = 0; delay < 56; delay++) begin
        int first_operations;
        bit first_error;
        bit late;
        bit may_refuse;
        @(posedge pclk);
        pulses = operations;
        fork
          begin
            apb_transfer(1'b1, 16'h001C, 32'h1, 4'hF, data, first_error, aborted);
            first_operations = operations - pulses;
            check(first_operations <= 1, $sformatf(
                  "write executed %0d times (delay %0d, length %0d)",
                  first_operations,
                  delay,
                  lengths[length_index]
                  ));
            check(first_error || first_operations == 1, $sformatf(
                  "write answered OKAY but not executed (delay %0d)", delay));
          end
          clk_reset_pulse(delay, lengths[length_index]);
        join
        late = late_reset(first_error, first_operations);
        may_refuse = refusal_allowed(first_error);
        if (first_error) refused++;
        else if (late) late_count++;
        else served++;
        check(!late || ready_time - reset_time < 3 * pclk_period, $sformatf(
              "late reset %0.0f ps before PREADY (delay %0d)", ready_time - reset_time, delay));

        // the next access, in the first pclk cycle after the transfer
        pulses = operations;
        @(posedge pclk);
        apb_transfer(1'b1, 16'h001C, 32'h1, 4'hF, data, error, aborted);
        repeat (40) @(posedge clk);
        check(!late || error, $sformatf("access after a late reset not refused (delay %0d)", delay
              ));
        check(!error || may_refuse, $sformatf("first access after reset refused (delay %0d)", delay
              ));
        check(operations - pulses == (error ? 0 : 1), $sformatf(
              "first access after reset executed %0d times", operations - pulses));
        if (error) begin
          pulses = operations;
          write_ok(16'h001C, 32'h1);
          repeat (40) @(posedge clk);
          check(operations - pulses == 1, "access after a refused one");
        end
      end
    end
    $display("clk reset sweep: %0d transfers served, %0d refused, %0d late", served, refused,
             late_count);
    check(served > 0 && refused > 0, "sweep must hit both outcomes");

    // An access in the first pclk cycle after a reset that ended with no transfer in flight. The
    // reset starts two pclk cycles after the last answer, past the window of a late reset.
    for (int n = 0; n < 8; n++) begin
      repeat (2) @(posedge pclk);
      rst_n <= 1'b0;
      repeat (3 + n) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge pclk);
      apb_read(16'h0000, data, error);
      check(!error && data == 32'h4654_5231, $sformatf("ID after reset: 0x%08h %0b", data, error));
    end

    // a long reset refuses a transfer that starts inside it
    fork
      begin
        rst_n <= 1'b0;
        repeat (400) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        repeat (40) @(posedge clk);
        apb_read(16'h0000, data, error);
        check(error, "read during a long clk reset must give PSLVERR");
        check(!rst_n, "refusal must come during the reset");
      end
    join
    @(posedge pclk);
    apb_read(16'h0000, data, error);
    check(!error && data == 32'h4654_5231, "ID after a long reset");

    // the reset restores register values
    write_ok(16'h0104, 32'h1234_5678);
    repeat (2) @(posedge pclk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    read_ok(16'h0104, data);
    check(data == 32'h0000_029F, "LOCK_THRESHOLD after reset");
  endtask

  // A register write meeting a 4-cycle clk reset at every clk cycle of its transfer. The answers must
  // tell software whether the write is in effect: OKAY with the value kept, PSLVERR with the reset
  // value, or OKAY followed by a refused access when the reset came too late to be answered.
  task automatic test_clk_reset_late();
    localparam logic [15:0] ADDR = 16'h0104;
    localparam logic [31:0] RESET_VALUE = 32'h0000_029F;
    logic [31:0] value;
    logic [31:0] next_data;
    logic [31:0] data;
    bit first_error;
    bit next_error;
    bit error;
    bit aborted;
    int start_count;
    bit late;
    bit may_refuse;
    realtime first_ready_time;
    int executed;
    int kept = 0;
    int refused = 0;
    int late_count = 0;
    int after = 0;

    for (int delay = 0; delay < 64; delay++) begin
      value = 32'h0001_0000 + 32'(delay);
      @(posedge pclk);
      start_count = operations;
      fork
        apb_transfer(1'b1, ADDR, value, 4'hF, data, first_error, aborted);
        clk_reset_pulse(delay, 4);
      join
      executed = operations - start_count;
      late = late_reset(first_error, executed);
      may_refuse = refusal_allowed(first_error);
      first_ready_time = ready_time;
      @(posedge pclk);
      apb_read(ADDR, next_data, next_error);
      read_ok(ADDR, data);

      if (reset_time >= first_ready_time) begin
        // reset after the answer: a normal write, then a reset
        check(!first_error && executed == 1, $sformatf("write before the reset (delay %0d)", delay
              ));
        check(!next_error || may_refuse, $sformatf(
              "read after a reset past PREADY refused (delay %0d)", delay));
        check(data == RESET_VALUE, $sformatf("value 0x%08h after the reset (delay %0d)", data, delay
              ));
        after++;
      end else if (first_error) begin
        check(executed <= 1 && !next_error, $sformatf("refused write (delay %0d)", delay));
        check(data == RESET_VALUE, $sformatf("refused write left 0x%08h (delay %0d)", data, delay));
        refused++;
      end else if (late) begin
        check(next_error, $sformatf("read after a late reset not refused (delay %0d)", delay));
        check(first_ready_time - reset_time < 3 * pclk_period, $sformatf(
              "late reset %0.0f ps before PREADY (delay %0d)", first_ready_time - reset_time, delay
              ));
        check(data == RESET_VALUE, $sformatf("late reset left 0x%08h (delay %0d)", data, delay));
        late_count++;
      end else begin
        check(executed == 1 && !next_error && next_data == value && data == value, $sformatf(
              "write served after the reset: read 0x%08h, %0d executions (delay %0d)",
              next_data,
              executed,
              delay
              ));
        kept++;
      end
    end
    $display("late clk reset: %0d kept, %0d refused, %0d late, %0d after", kept, refused,
             late_count, after);
    // With pclk faster than clk a request reaches clk before the first reset of the sweep, so no
    // write waits for the reset there.
    check((kept > 0 || pclk_period < clk_period) && refused > 0 && late_count > 0 && after > 0,
          "sweep must hit every outcome");
  endtask

  // ===========================================================================
  // First transfer after a reset
  // ===========================================================================

  localparam int FIRST_PCLK = 7 + 24;
  localparam int FIRST_CLK = 15 + 24;
  localparam int FIRST_GIVE_UP = 2000;

  // Like timed_read, for either direction, and it gives up after FIRST_GIVE_UP pclk cycles so that a
  // bridge that never answers fails the test instead of the watchdog.
  task automatic first_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                output logic [31:0] rdata, output bit error,
                                output realtime wait_time);
    realtime setup_end;
    int waited = 0;
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(posedge pclk);
    setup_end = $realtime;
    @(negedge pclk);
    penable = 1'b1;
    do begin
      @(posedge pclk);
      waited++;
    end while (!pready && waited < FIRST_GIVE_UP);
    rdata = prdata;
    error = pslverr || !pready;
    wait_time = $realtime - setup_end;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Resets of both domains and of pclk alone, each followed by a read of ID or a write of
  // CHAN_CALIBRATION set up two pclk cycles after presetn rises. Run at whole and near-whole clock
  // ratios, where a wait that sampled a clk-side count every pclk cycle could see it standing still.
  task automatic test_apb_first();
    realtime bound = 2.0 * (FIRST_PCLK * pclk_half_ps + FIRST_CLK * CLK_HALF_PS);
    realtime longest = 0;
    logic [31:0] data;
    logic [31:0] value;
    realtime wait_time;
    bit error;
    int channel;
    logic [15:0] addr;

    for (int round = 0; round < 32; round++) begin
      int length = 1 + round % 4;
      bit both = (round / 4) % 2 == 0;
      bit write = (round / 8) % 2 == 1;
      bit clk_last = (round / 16) == 1;

      repeat (30) @(posedge pclk);
      if (both) begin
        fork
          begin
            rst_n <= 1'b0;
            if (clk_last) begin
              @(posedge presetn);
              repeat (2) @(posedge clk);
            end else begin
              repeat (4) @(posedge clk);
            end
            rst_n <= 1'b1;
          end
          begin
            @(posedge pclk);
            presetn <= 1'b0;
            repeat (length) @(posedge pclk);
            presetn <= 1'b1;
          end
        join
      end else begin
        @(posedge pclk);
        presetn <= 1'b0;
        repeat (length) @(posedge pclk);
        presetn <= 1'b1;
      end
      while (!presetn) @(posedge pclk);
      repeat (2) @(posedge pclk);

      channel = $urandom % CHANNELS;
      addr = write ? 16'('h408 + 'h10 * channel) : 16'h0000;
      value = $urandom & 32'hFFFF;
      first_transfer(write, addr, value, data, error, wait_time);
      check(!error, $sformatf("%s of 0x%04h after the %s reset of %0d pclk cycles: %s",
                              write ? "write" : "read", addr, both ? "clk and pclk" : "pclk",
                              length, pready ? "PSLVERR" : "no answer"));
      check(wait_time <= bound, $sformatf(
            "%s of 0x%04h after the %s reset of %0d pclk cycles took %0t, bound %0t",
            write ? "write" : "read", addr, both ? "clk and pclk" : "pclk", length, wait_time,
            bound));
      if (write) begin
        read_ok(addr, data);
        check(data == value, $sformatf("CHAN_CALIBRATION of channel %0d: 0x%08h, wrote 0x%08h",
                                       channel, data, value));
      end else begin
        check(data == 32'h4654_5231, $sformatf("ID after reset: 0x%08h", data));
      end
      if (wait_time > longest) begin
        longest = wait_time;
      end
    end
    $display("first transfer after reset: longest %0t, bound %0t", longest, bound);
  endtask

  task automatic test_pclk_reset();
    logic [31:0] data;
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit error;
    bit aborted;
    int pulses;
    int executed = 0;
    int dropped = 0;

    for (int delay = 0; delay < 24; delay++) begin
      for (int length = 1; length <= 2; length++) begin
        // command register
        pulses = jump_pulses;
        fork
          apb_transfer(1'b1, 16'h001C, 32'h1, 4'hF, data, error, aborted);
          begin
            repeat (delay) @(posedge pclk);
            presetn <= 1'b0;
            repeat (length) @(posedge pclk);
            presetn <= 1'b1;
          end
        join
        if (!aborted) begin
          do @(posedge pclk); while (!presetn);
        end
        new_value = $urandom;
        apb_transfer(1'b1, 16'h0014, new_value, 4'hF, data, error, aborted);
        check(!error && !aborted, "first access after pclk reset");
        read_ok(16'h0014, data);
        check(data == new_value, $sformatf("first write after pclk reset lost: 0x%08h", data));
        repeat (60) @(posedge clk);
        check(jump_pulses - pulses <= 1, $sformatf(
              "aborted write executed %0d times", jump_pulses - pulses));
        if (jump_pulses - pulses == 1) executed++;
        else dropped++;

        // data register, never half written, then an access in the first cycle after reset
        read_ok(16'h1014, old_value);
        new_value = ~old_value ^ 32'h5A5A_A5A5;
        fork
          apb_transfer(1'b1, 16'h1014, new_value, 4'hF, data, error, aborted);
          begin
            repeat (delay) @(posedge pclk);
            presetn <= 1'b0;
            repeat (length) @(posedge pclk);
            presetn <= 1'b1;
          end
        join
        if (!aborted) begin
          do @(posedge pclk); while (!presetn);
        end
        pulses = jump_pulses;
        apb_transfer(1'b1, 16'h001C, 32'h1, 4'hF, data, error, aborted);
        check(!error && !aborted, "first access after pclk reset");
        repeat (40) @(posedge clk);
        check(jump_pulses - pulses == 1, "first access after pclk reset executed once");
        read_ok(16'h1014, data);
        check(data == old_value || data == new_value, $sformatf(
              "partial write: 0x%08h, old 0x%08h, new 0x%08h", data, old_value, new_value));
      end
    end
    $display("pclk reset sweep: %0d aborted writes executed, %0d dropped", executed, dropped);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "rpt_regs";
    end
    for (int c = 0; c < CHANNELS; c++) begin
      for (int t = 0; t < STATS_COUNTERS; t++) begin
        count_model[c][t] = 0;
      end
    end

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    repeat (4) @(posedge pclk);

    // +name gives the pass line its test-list name when one test runs in several settings
    if (!$value$plusargs("name=%s", report_name)) begin
      report_name = test_name;
    end
    pclk_period = 2.0 * pclk_half_ps;

    case (test_name)
      "rpt_regs":           test_regs();
      "rpt_range":          test_range();
      "rpt_stats":          test_stats();
      "rpt_stats_busy":     test_stats_busy();
      "rpt_clk_reset":      test_clk_reset();
      "rpt_clk_reset_late": test_clk_reset_late();
      "rpt_pclk_reset":     test_pclk_reset();
      "rpt_apb_first":      test_apb_first();
      "rpt_regs_unaligned": test_regs_unaligned();
      default:              check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(posedge clk);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s (%0d checks)", report_name, checks);
    end else begin
      $display("FAIL %s %0d of %0d checks failed", report_name, errors, checks);
    end
    $finish;
  end

endmodule
