// =============================================================================
// ftr_tb_top.sv
// Top-level testbench of ftr_top
// =============================================================================

module ftr_tb_top
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
  import ftr_tb_file_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
);

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic   clk = 1'b0;
  logic   pclk = 1'b0;
  logic   rst_n = 1'b0;
  logic   presetn = 1'b0;
  longint cycle = 0;
  int     pclk_start;
  int     pclk_half = PCLK_HALF;

  always #(CLK_HALF) clk = ~clk;

  // +pclk_half sets the pclk half period in the units of CLK_HALF
  initial begin
    void'($value$plusargs("pclk_half=%d", pclk_half));
    #(pclk_start);
    forever #(pclk_half) pclk = ~pclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // DUT ports
  // ===========================================================================

  logic [              LINKS-1:0] link_rx_strobe;
  logic [              LINKS-1:0] link_rx_bit;
  logic [ LINKS*LINK_PHASE_W-1:0] link_rx_phase;
  logic [              LINKS-1:0] link_tx_strobe;
  logic [              LINKS-1:0] link_tx_bit;
  logic [ LINKS*LINK_PHASE_W-1:0] link_tx_phase;

  logic                           s_sample_tvalid;
  logic                           s_sample_tready;
  logic [         2*SAMPLE_W-1:0] s_sample_tdata;
  logic [            CHANNEL_W:0] s_sample_tuser;

  logic                           s_grant_tvalid;
  logic                           s_grant_tready;
  logic [      GRANT_TDATA_W-1:0] s_grant_tdata;

  logic                           m_sym_tvalid;
  logic                           m_sym_tready;
  logic [         2*SAMPLE_W-1:0] m_sym_tdata;
  logic [TAG_W+CHANNEL_FIELD_W:0] m_sym_tuser;
  logic                           m_sym_tlast;

  logic                           m_rpt_tvalid;
  logic                           m_rpt_tready;
  logic [           REPORT_W-1:0] m_rpt_tdata;

  logic [             TICK_W-1:0] ts_tick;
  logic [             FRAC_W-1:0] ts_frac;
  logic [           CHANNELS-1:0] sym_strobe;
  logic [           CHANNELS-1:0] minislot_strobe;
  logic                           ts_locked;
  logic                           ts_holdover;
  logic                           ts_active_link;
  logic                           irq;

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [         APB_ADDR_W-1:0] paddr;
  logic [         APB_DATA_W-1:0] pwdata;
  logic [                    3:0] pstrb;
  logic [                    2:0] pprot;
  logic [         APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  ftr_top #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .link_rx_strobe (link_rx_strobe),
      .link_rx_bit    (link_rx_bit),
      .link_rx_phase  (link_rx_phase),
      .link_tx_strobe (link_tx_strobe),
      .link_tx_bit    (link_tx_bit),
      .link_tx_phase  (link_tx_phase),
      .s_sample_tvalid(s_sample_tvalid),
      .s_sample_tready(s_sample_tready),
      .s_sample_tdata (s_sample_tdata),
      .s_sample_tuser (s_sample_tuser),
      .s_grant_tvalid (s_grant_tvalid),
      .s_grant_tready (s_grant_tready),
      .s_grant_tdata  (s_grant_tdata),
      .m_sym_tvalid   (m_sym_tvalid),
      .m_sym_tready   (m_sym_tready),
      .m_sym_tdata    (m_sym_tdata),
      .m_sym_tuser    (m_sym_tuser),
      .m_sym_tlast    (m_sym_tlast),
      .m_rpt_tvalid   (m_rpt_tvalid),
      .m_rpt_tready   (m_rpt_tready),
      .m_rpt_tdata    (m_rpt_tdata),
      .ts_tick        (ts_tick),
      .ts_frac        (ts_frac),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe),
      .ts_locked      (ts_locked),
      .ts_holdover    (ts_holdover),
      .ts_active_link (ts_active_link),
      .irq            (irq),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================

  int server_errors[LINKS];

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    ftr_tb_tserver #(
        .NAME($sformatf("link %0d", l))
    ) u_server (
        .clk        (clk),
        .rx_strobe  (link_rx_strobe[l]),
        .rx_bit     (link_rx_bit[l]),
        .rx_phase   (link_rx_phase[l*LINK_PHASE_W+:LINK_PHASE_W]),
        .tx_strobe  (link_tx_strobe[l]),
        .tx_bit     (link_tx_bit[l]),
        .tx_phase   (link_tx_phase[l*LINK_PHASE_W+:LINK_PHASE_W]),
        .error_count(server_errors[l])
    );
  end

  ftr_tb_chan u_chan (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_sample_tvalid(s_sample_tvalid),
      .s_sample_tready(s_sample_tready),
      .s_sample_tdata (s_sample_tdata),
      .s_sample_tuser (s_sample_tuser)
  );

  ftr_tb_grant u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_grant_tvalid(s_grant_tvalid),
      .s_grant_tready(s_grant_tready),
      .s_grant_tdata (s_grant_tdata)
  );

  ftr_tb_apb u_apb (
      .pclk   (pclk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  ftr_tb_sink #(
      .WIDTH(2 * SAMPLE_W + TAG_W + CHANNEL_FIELD_W + 2),
      .NAME ("symbol sink")
  ) u_sym_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_sym_tvalid),
      .tready(m_sym_tready),
      .tdata ({m_sym_tlast, m_sym_tuser, m_sym_tdata})
  );

  ftr_tb_sink #(
      .WIDTH(REPORT_W),
      .NAME ("report sink")
  ) u_rpt_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_rpt_tvalid),
      .tready(m_rpt_tready),
      .tdata (m_rpt_tdata)
  );

  ftr_tb_timing #(
      .CHANNELS(CHANNELS)
  ) u_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .ts_tick        (ts_tick),
      .ts_frac        (ts_frac),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe)
  );

  ftr_tb_counts #(
      .CHANNELS(CHANNELS)
  ) u_counts (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_grant_tvalid(s_grant_tvalid),
      .s_grant_tready(s_grant_tready),
      .s_grant_tdata (s_grant_tdata),
      .m_rpt_tvalid  (m_rpt_tvalid),
      .m_rpt_tready  (m_rpt_tready),
      .m_rpt_tdata   (m_rpt_tdata)
  );

  ftr_tb_scoreboard #(
      .CHANNELS(CHANNELS)
  ) u_board (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_sym_tvalid(m_sym_tvalid),
      .m_sym_tready(m_sym_tready),
      .m_sym_tdata (m_sym_tdata),
      .m_sym_tuser (m_sym_tuser),
      .m_sym_tlast (m_sym_tlast),
      .m_rpt_tvalid(m_rpt_tvalid),
      .m_rpt_tready(m_rpt_tready),
      .m_rpt_tdata (m_rpt_tdata)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  string  test_name = "ftr_tb_top";
  string  case_dir = "";
  int     seed;
  longint timeout_cycles = 2_000_000;
  int     errors = 0;
  bit     finished = 1'b0;

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (!finished && cycle >= timeout_cycles) begin
      $error("watchdog: no end after %0d cycles", timeout_cycles);
      errors++;
      if (case_dir != "") case_summary();
      finish();
    end
  end

  // ===========================================================================
  // End of test
  // ===========================================================================

  task automatic finish();
    int total;
    finished = 1'b1;
    total = errors + u_apb.errors + u_chan.errors + u_grant.errors + u_sym_sink.errors +
        u_rpt_sink.errors + u_board.errors + u_timing.errors;
    foreach (server_errors[l]) total += server_errors[l];
    if (total == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %0d errors", test_name, total);
    $finish;
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================

  task automatic reset_both();
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(posedge pclk);
    presetn <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Smoke test
  // ===========================================================================

  // The first read is set up in the first pclk cycle after presetn rises,
  // one pclk cycle at most after rst_n.
  task automatic run_smoke();
    logic [APB_DATA_W-1:0] id;
    int                    idle_errors;

    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    presetn <= 1'b1;
    u_apb.read(REG_ID, id, 1'b1);
    $display("smoke: identification 0x%08h", id);

    if ($test$plusargs("check_regs")) begin
      u_apb.read_expect(REG_ID, ID_VALUE, '1);
      u_apb.read_expect(REG_VERSION, VERSION_VALUE, '1);
      u_apb.read_expect(REG_BUILD, APB_DATA_W'((LINKS << 8) | CHANNELS), 32'h0000_0FFF);
      u_apb.read_expect(REG_CTRL, CTRL_RESET, '1);
      u_apb.read_expect(REG_STATUS, '0, '1);
      u_apb.read_expect(REG_BURST_CTRL, BURST_CTRL_RESET, '1);
      u_apb.read_expect(REG_LINK_BASE, LINK_CTRL_RESET, '1);
    end

    idle_errors = 0;
    repeat (SMOKE_CYCLES) begin
      @(posedge clk);
      if (m_sym_tvalid !== 1'b0 || m_rpt_tvalid !== 1'b0 || irq !== 1'b0 || ts_locked !== 1'b0)
        idle_errors++;
    end
    check(idle_errors == 0, $sformatf("smoke: output activity in %0d idle cycles", idle_errors));
  endtask

  // ===========================================================================
  // Access after a reset at the set pclk period
  // ===========================================================================

  localparam int RECOVER_PCLK_CYCLES = 24;
  localparam int RECOVER_CLK_CYCLES = 24;
  localparam int RESET_ACCESS_WAIT_LIMIT = 400;
  localparam logic [APB_ADDR_W-1:0] CALIBRATION_REG =
      APB_ADDR_W'(16'h0408 + 16'h10 * (CHANNELS - 1));

  // A transfer set up two pclk cycles after presetn rises, timed against the
  // access bound plus the recovery bound
  task automatic access_after_reset(input string what, input logic write,
                                    input logic [APB_ADDR_W-1:0] address,
                                    input logic [APB_DATA_W-1:0] data);
    logic    [APB_DATA_W-1:0] read_data;
    logic                     error;
    realtime                  waited;
    realtime                  bound;

    bound = 2.0 * ((ACCESS_PCLK_CYCLES + RECOVER_PCLK_CYCLES) * pclk_half +
                   (ACCESS_CLK_CYCLES + RECOVER_CLK_CYCLES) * CLK_HALF);
    repeat (2) @(posedge pclk);
    u_apb.transfer(write, address, data, 4'hF, 1'b1, read_data, error);
    waited = u_apb.done_time - u_apb.access_time;
    $display("reset access: %s, %s of 0x%04h answered after %0.1f pclk cycles%s", what,
             write ? "write" : "read", address, waited / (2.0 * pclk_half),
             pready ? "" : " (none)");
    check(pready === 1'b1 && waited <= bound, $sformatf(
          "reset access: %s, %s of 0x%04h not answered within %0.1f pclk cycles", what,
          write ? "write" : "read", address, bound / (2.0 * pclk_half)));
    if (pready !== 1'b1) return;
    check(error === 1'b0, $sformatf("reset access: %s, PSLVERR at 0x%04h", what, address));
    if (!write)
      check(read_data === data, $sformatf("reset access: %s, 0x%04h read 0x%08h, expected 0x%08h",
                                          what, address, read_data, data));
  endtask

  // Both resets, then presetn alone for 1 to 4 pclk cycles, each followed by
  // a read of ID and a write of a channel's CHAN_CALIBRATION
  task automatic run_reset_access();
    logic [APB_DATA_W-1:0] value;
    u_apb.wait_limit = RESET_ACCESS_WAIT_LIMIT;
    $display("reset access: pclk period %0d, clk period %0d", 2 * pclk_half, 2 * CLK_HALF);
    for (int n = 0; n < 2; n++) begin
      rst_n   = 1'b0;
      presetn = 1'b0;
      // presetn spans two pclk edges, which 16 clk cycles need not hold at pclk = clk / 32
      repeat (RESET_CYCLES) @(posedge clk);
      repeat (2) @(posedge pclk);
      presetn <= 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      if (n == 0) access_after_reset("both resets", 1'b0, REG_ID, ID_VALUE);
      else access_after_reset("both resets", 1'b1, CALIBRATION_REG, 32'h0000_1234 + n);
    end
    for (int length = 1; length <= 4; length++) begin
      for (int n = 0; n < 2; n++) begin
        repeat (20) @(posedge pclk);
        presetn <= 1'b0;
        repeat (length) @(posedge pclk);
        presetn <= 1'b1;
        if (n == 0)
          access_after_reset($sformatf("presetn for %0d pclk cycles", length), 1'b0, REG_ID,
                             ID_VALUE);
        else
          access_after_reset($sformatf("presetn for %0d pclk cycles", length), 1'b1,
                             CALIBRATION_REG, APB_DATA_W'(16'h0100 * length + 16'h0055));
      end
    end
    u_apb.wait_limit = APB_WAIT_LIMIT;
    u_apb.read(CALIBRATION_REG, value);
    check(value[15:0] === 16'h0455,
          $sformatf("reset access: CHAN_CALIBRATION reads 0x%08h", value));
  endtask

  // ===========================================================================
  // Unaligned addresses in the first page
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_TIMESTAMP_LO = 16'h0044;

  task automatic run_unaligned();
    logic [APB_DATA_W-1:0] earlier;
    logic [APB_DATA_W-1:0] later;
    logic [APB_DATA_W-1:0] data;

    reset_both();
    for (int b = 1; b < 4; b++) u_apb.read_expect(REG_ID + APB_ADDR_W'(b), ID_VALUE, '1);
    for (int b = 1; b < 4; b++) u_apb.read_expect(REG_VERSION + APB_ADDR_W'(b), VERSION_VALUE, '1);
    for (int b = 1; b < 4; b++) begin
      u_apb.read(REG_TIMESTAMP_LO, earlier);
      u_apb.read(REG_TIMESTAMP_LO + APB_ADDR_W'(b), data);
      u_apb.read(REG_TIMESTAMP_LO, later);
      check(data >= earlier && data <= later, $sformatf(
            "unaligned: TS_LO at 0x%04h read 0x%08h, aligned reads 0x%08h and 0x%08h",
            REG_TIMESTAMP_LO + APB_ADDR_W'(b), data, earlier, later));
    end
    u_apb.write(REG_IRQ_ENABLE, 32'h0000_00A5);
    for (int b = 1; b < 4; b++)
      u_apb.read_expect(REG_IRQ_ENABLE + APB_ADDR_W'(b), 32'h0000_00A5, '1);

    // Writes at each unaligned address of IRQ_ENABLE, CTRL and the jump amount
    for (int b = 1; b < 4; b++) begin
      u_apb.write(REG_IRQ_ENABLE + APB_ADDR_W'(b), APB_DATA_W'(8'h10 + b));
      u_apb.read_expect(REG_IRQ_ENABLE, APB_DATA_W'(8'h10 + b), '1);
      u_apb.write(REG_CTRL + APB_ADDR_W'(b), b[0] ? 32'h0000_0010 : 32'h0000_0001);
      u_apb.read_expect(REG_CTRL, b[0] ? 32'h0000_0010 : 32'h0000_0001, 32'h0000_0011);
      u_apb.write(REG_JUMP_LO + APB_ADDR_W'(b), APB_DATA_W'(32'h1234_5600 + b));
      u_apb.read_expect(REG_JUMP_LO, APB_DATA_W'(32'h1234_5600 + b), '1);
    end
    u_apb.write(REG_IRQ_ENABLE, '0);
  endtask

  // ===========================================================================
  // Case files
  // ===========================================================================

  string  case_path;
  string  case_keys            [string];
  longint ts_start = 0;
  longint case_origin = 0;
  bit     link_time = 1'b0;
  longint lock_seen_cycle = -1;

  // Sum of the commanded jumps of the case, 1/65536 tick
  longint ts_shift = 0;

  always @(posedge clk)
    if (link_time && lock_seen_cycle < 0 && ts_locked === 1'b1)
      lock_seen_cycle <= cycle - case_origin;

  function automatic bit readable(input string path);
    int file;
    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    $fclose(file);
    return 1'b1;
  endfunction

  // Runs start in build/<area>/<test>, so a relative case folder is also
  // looked up from the parent folders up to the repository root.
  function automatic string find_case(input string folder);
    string prefix;
    prefix = "";
    for (int up = 0; up < 5; up++) begin
      if (readable({prefix, folder, "/case.txt"})) return {prefix, folder};
      prefix = {prefix, "../"};
    end
    return "";
  endfunction

  task automatic read_case_keys(input string path);
    string lines [$];
    string key;
    string value;
    if (!read_lines(path, lines)) begin
      $error("case: cannot open %s", path);
      errors++;
      return;
    end
    foreach (lines[n]) begin
      if ($sscanf(lines[n], "%s %s", key, value) != 2) begin
        $error("case: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      case_keys[key] = value;
    end
  endtask

  function automatic longint key_value(input string key, input longint default_value);
    longint value;
    if (!case_keys.exists(key)) return default_value;
    if ($sscanf(case_keys[key], "%d", value) != 1) return default_value;
    return value;
  endfunction

  function automatic real key_real(input string key, input real default_value);
    real value;
    if (!case_keys.exists(key)) return default_value;
    if ($sscanf(case_keys[key], "%f", value) != 1) begin
      $error("case: %s is not a number: %s", key, case_keys[key]);
      errors++;
      return default_value;
    end
    return value;
  endfunction

  task automatic program_registers(input string path);
    string                  lines   [$];
    int                     writes;
    logic  [APB_ADDR_W-1:0] address;
    logic  [APB_DATA_W-1:0] data;

    if (!read_lines(path, lines)) begin
      $error("case: cannot open %s", path);
      errors++;
      return;
    end
    writes = 0;
    foreach (lines[n]) begin
      if ($sscanf(lines[n], "%h %h", address, data) != 2) begin
        $error("case: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      u_apb.write(address, data);
      writes++;
    end
    $display("case: %0d register writes from %s", writes, path);
  endtask

  // ===========================================================================
  // Timeline
  // ===========================================================================

  // Timestamp of a case cycle in 1/65536 tick: ts_start + 2c/75 ticks
  function automatic longint timeline(input longint case_cycle);
    longint scaled;
    scaled = case_cycle * 2 * 65536;
    return (ts_start << 16) + ts_shift + (scaled >= 0 ? scaled / 75 : -((-scaled + 74) / 75));
  endfunction

  // Server time when the timestamp is locked over the link, else the timeline
  function automatic longint reference_ts();
    longint case_cycle;
    case_cycle = cycle - case_origin;
    if (!link_time) return timeline(case_cycle);
    return longint'(g_link[0].u_server.server_time(real'(cycle)) * 65536.0) + ts_shift;
  endfunction

  function automatic longint observed_ts();
    return longint'({ts_tick, ts_frac});
  endfunction

  // Signed difference of two 48-bit timestamps
  function automatic longint ts_difference(input longint a, input longint b);
    logic [TS_W-1:0] wrapped;
    wrapped = TS_W'(a - b);
    return longint'(signed'(wrapped));
  endfunction

  // Samples the timestamp in the middle of a cycle and jumps it onto the
  // case timeline. The jump lands a few cycles later, which the amount does
  // not depend on.
  task automatic align_timestamp();
    longint            now_case;
    logic   [TS_W-1:0] amount;

    @(negedge clk);
    u_timing.jumps_allowed = 1'b1;
    u_timing.quiet(2 * SETTLE_CYCLE);
    now_case = cycle - case_origin;
    amount   = TS_W'(ts_difference(timeline(now_case), observed_ts()));
    u_apb.write(REG_JUMP_LO, amount[31:0]);
    u_apb.write(REG_JUMP_HI, APB_DATA_W'(amount[TS_W-1:32]));
    u_apb.write(REG_JUMP_CMD, 32'h1);
    $display("case: software jump by 0x%012h at case cycle %0d", amount, now_case);
  endtask

  task automatic check_timeline(input string when, input longint tolerance);
    longint error;
    @(negedge clk);
    error = ts_difference(observed_ts(), reference_ts());
    if (error > tolerance || error < -tolerance) begin
      $error("case: timestamp 0x%08h.%04h is %0d/65536 tick off the case timeline %s", ts_tick,
             ts_frac, error, when);
      errors++;
    end else begin
      $display("case: timestamp within %0d/65536 tick of the case timeline %s", error, when);
    end
  endtask

  // Returns at the clock edge that starts the given case cycle
  task automatic wait_case_cycle(input longint case_cycle);
    do @(negedge clk); while (cycle - case_origin < case_cycle - 1);
    @(posedge clk);
  endtask

  // ===========================================================================
  // Time sources
  // ===========================================================================

  task automatic start_software_time();
    align_timestamp();
    wait_case_cycle(SETTLE_CYCLE);
    check_timeline("after the software jump", JUMP_TOLERANCE);
    arm_timing();
  endtask

  // No jump at all: the case starts in the cycle in which the free-running
  // timestamp reaches ts_start, and what is left below one cycle's advance is
  // carried in ts_shift.
  bit free_time = 1'b0;

  task automatic wait_free_start();
    longint behind;
    free_time = 1'b1;
    do begin
      @(negedge clk);
      behind = ts_difference(longint'(ts_start) << 16, observed_ts());
    end while (behind > 0);
    check(behind > -2 * 65536, $sformatf(
          "case: timestamp 0x%08h.%04h already past ts_start when the case begins", ts_tick,
          ts_frac));
    ts_shift = -behind;
    $display("case: free-running timestamp reaches ts_start at cycle %0d", cycle);
  endtask

  // From here on every jump must be commanded by the case
  task automatic arm_timing();
    u_timing.armed         = 1'b1;
    u_timing.jumps_allowed = 1'b0;
  endtask

  // Server time runs on the case timeline, so the servo has to pull the
  // timestamp onto it before lock_cycle.
  task automatic start_link_time();
    longint lock_cycle;
    longint exchanges;
    real    forward_cycles;
    real    reverse_cycles;
    real    tolerance_ticks;

    lock_cycle      = key_value("lock_cycle", 600_000);
    forward_cycles  = real'(key_value("cable_ns", 1000)) * 0.384;
    reverse_cycles  = real'(key_value("cable_reverse_ns", key_value("cable_ns", 1000))) * 0.384;
    tolerance_ticks = real'(key_value("lock_tolerance_ps", 2000)) * 1.0e-12 * 10.24e6;
    g_link[0].u_server.set_cable(forward_cycles, reverse_cycles);
    g_link[0].u_server.jitter_ticks  = real'(key_value("jitter_ps", 0)) * 1.0e-12 * 10.24e6;
    g_link[0].u_server.ppm           = real'(key_value("ppm_milli", 0)) * 1.0e-3;
    g_link[0].u_server.error_percent = int'(key_value("frame_error_percent", 0));
    if (key_value("link1_late", 0) > 0) set_line(1, 1'b1);
    g_link[0].u_server.start(real'(ts_start), real'(case_origin));
    if (key_value("links", 1) > 1) start_second_link();
    link_time = 1'b1;
    u_timing.quiet(lock_cycle);

    while (cycle - case_origin < lock_cycle - LOCK_REPORT_CYCLES) begin
      repeat (LOCK_REPORT_CYCLES) @(posedge clk);
      @(negedge clk);
      $display("case: cycle %0d, timestamp %0d/65536 tick off the server, locked %b",
               cycle - case_origin, ts_difference(observed_ts(), reference_ts()), ts_locked);
    end
    wait_case_cycle(lock_cycle);
    check(ts_locked === 1'b1, $sformatf("case: ts_locked low at case cycle %0d", lock_cycle));
    check_timeline("at lock_cycle", longint'(tolerance_ticks * 65536.0));
    arm_timing();

    if (lock_seen_cycle >= 0) begin
      exchanges = lock_seen_cycle / CYCLES_PER_EXCHANGE;
      $display("case: ts_locked rose at case cycle %0d, after %0d exchange periods",
               lock_seen_cycle, exchanges);
    end
    if (case_keys.exists("measure_exchanges")) measure_phase();
    if (case_keys.exists("link_down_cycle")) drop_link();
  endtask

  // RMS of the timestamp error against the server, sampled once per exchange
  task automatic measure_phase();
    longint exchanges;
    real    limit_ticks;
    real    error;
    real    square_sum;
    real    rms_ps;
    string  message;

    exchanges   = key_value("measure_exchanges", 0);
    limit_ticks = real'(key_value("rms_limit_ps", 500)) * 1.0e-12 * 10.24e6;
    square_sum  = 0.0;
    for (longint n = 0; n < exchanges; n++) begin
      repeat (CYCLES_PER_EXCHANGE) @(posedge clk);
      @(negedge clk);
      error = real'(ts_difference(observed_ts(), reference_ts())) / 65536.0;
      square_sum += error * error;
    end
    rms_ps = $sqrt(square_sum / real'(exchanges)) / 10.24e6 * 1.0e12;
    $display("case: RMS phase error %0.1f ps over %0d exchanges", rms_ps, exchanges);
    message = $sformatf("case: RMS phase error %0.1f ps over the limit", rms_ps);
    check(rms_ps <= limit_ticks / 10.24e6 * 1.0e12, message);
  endtask

  // The servo must be in holdover once DOWN_FRAMES frame periods have passed
  // without a good frame.
  task automatic drop_link();
    longint down_cycle;
    longint down_length;
    longint holdover_cycle;
    string  message;

    down_cycle     = key_value("link_down_cycle", 0);
    down_length    = key_value("link_down_cycles", 0);
    holdover_cycle = down_cycle + (key_value("down_frames", 4) + 2) * CYCLES_PER_EXCHANGE;

    wait_case_cycle(down_cycle);
    g_link[0].u_server.line_down = 1'b1;
    if (down_length > holdover_cycle - down_cycle) begin
      wait_case_cycle(holdover_cycle);
      message = $sformatf("case: ts_holdover low %0d cycles into the link drop",
                          holdover_cycle - down_cycle);
      check(ts_holdover === 1'b1, message);
    end
    wait_case_cycle(down_cycle + down_length);
    g_link[0].u_server.line_down = 1'b0;
    $display("case: link 0 down from case cycle %0d for %0d cycles", down_cycle, down_length);
  endtask

  // Link 1 serves the same time over its own cable. Its asymmetry is
  // programmed by the case, so a wrong value shows as an offset between links.
  task automatic start_second_link();
    real forward_cycles;
    real reverse_cycles;
    if (LINKS < 2) begin
      $error("case: two links asked for in a build with one");
      errors++;
      return;
    end
    forward_cycles = real'(key_value("cable1_ns", 1000)) * 0.384;
    reverse_cycles = real'(key_value("cable1_reverse_ns", key_value("cable1_ns", 1000))) * 0.384;
    g_link[LINKS-1].u_server.set_cable(forward_cycles, reverse_cycles);
    g_link[LINKS-1].u_server.jitter_ticks = g_link[0].u_server.jitter_ticks;
    g_link[LINKS-1].u_server.ppm = g_link[0].u_server.ppm;
    g_link[LINKS-1].u_server.start(real'(ts_start), real'(case_origin));
  endtask

  // g_link[LINKS-1] keeps the reference legal in a build with one link
  task automatic forget_link(input int link);
    if (link == 0) g_link[0].u_server.forget_client();
    if (LINKS > 1 && link == 1) g_link[LINKS-1].u_server.forget_client();
  endtask

  // ===========================================================================
  // Timing events
  // ===========================================================================

  typedef struct {
    longint at;
    string  name;
    longint values[3];
  } event_rec_t;

  event_rec_t events[$];
  int         timing_events = 0;

  // Phase error that the watch expects, where a link's asymmetry is
  // deliberately left out of its register
  real        phase_reference_ps = 0.0;

  // Lines: <case cycle> <event> [up to three decimal values], or
  // <case cycle> write <address hex> <data hex>
  task automatic load_events(input string path, output int count);
    string      lines  [$];
    int         fields;
    string      line;
    event_rec_t record;

    count = 0;
    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      line = lines[n];
      // Under Verilator $sscanf returns -1 when the line has fewer fields than the format, so the
      // values are read from the line padded with zeros.
      record.values = '{default: 0};
      fields = $sscanf(line, "%d %s", record.at, record.name);
      void'($sscanf({line, " 0 0 0"}, "%d %s %d %d %d", record.at, record.name, record.values[0],
                    record.values[1], record.values[2]));
      if (fields == 2 && record.name == "write" &&
          $sscanf(line, "%d %s %h %h", record.at, record.name, record.values[0],
                  record.values[1]) != 4)
        fields = 0;
      if (fields < 2 || (events.size() > 0 && record.at < events[$].at)) begin
        $error("case: bad line in %s: %s", path, line);
        errors++;
        continue;
      end
      if (record.name != "write") timing_events++;
      events.push_back(record);
      count++;
    end
  endtask

  task automatic play_events();
    foreach (events[n]) begin
      wait_case_cycle(events[n].at);
      run_event(events[n]);
    end
    wait fork;
  endtask

  task automatic run_event(input event_rec_t record);
    string text;
    text = $sformatf("case: cycle %0d, %s %0d %0d %0d", record.at, record.name, record.values[0],
                     record.values[1], record.values[2]);
    case (record.name)
      "link_down": set_line(int'(record.values[0]), 1'b1);
      "link_up": set_line(int'(record.values[0]), 1'b0);
      "server_ppm": begin
        for (int l = 0; l < LINKS; l++) set_server_ppm(l, real'(record.values[0]) * 1.0e-3);
      end
      "jump": commanded_jump(record.values[0]);
      "reference": phase_reference_ps = real'(record.values[0]);
      "expect": expect_status(int'(record.values[0]), int'(record.values[1]));
      "watch":
      fork
        watch_phase(record.values[0], record.values[1], record.values[2]);
      join_none
      "irq": check_interrupts(APB_DATA_W'(record.values[0]), APB_DATA_W'(record.values[1]));
      "clk_reset": clk_reset(int'(record.values[0]), int'(record.values[1]));
      "pclk_sweep": pclk_reset_sweep(int'(record.values[0]));
      "pclk_reset": pclk_reset_read(int'(record.values[0]));
      "watch_change":
      fork
        watch_change(record.values[0], record.values[1]);
      join_none
      "watch_locked":
      fork
        watch_locked(record.values[0], record.values[1]);
      join_none
      "pclk_jump_sweep": pclk_jump_sweep(int'(record.values[0]), record.values[1]);
      "clk_apb_sweep": clk_apb_sweep(int'(record.values[0]));
      "link_check": check_link(int'(record.values[0]));
      "stall": begin
        if (record.values[0] == 0) u_sym_sink.hold(record.values[1]);
        else u_rpt_sink.hold(record.values[1]);
      end
      "apb_poll":
      fork
        apb_poll(record.values[0], int'(record.values[1]), int'(record.values[2]));
      join_none
      "write": begin
        text = $sformatf("case: cycle %0d, write 0x%08h to 0x%04h", record.at,
                         APB_DATA_W'(record.values[1]), APB_ADDR_W'(record.values[0]));
        u_apb.write(APB_ADDR_W'(record.values[0]), APB_DATA_W'(record.values[1]));
      end
      default: begin
        $error("case: unknown event %s", record.name);
        errors++;
        return;
      end
    endcase
    $display("%s", text);
  endtask

  task automatic set_line(input int link, input bit down);
    if (link == 0) g_link[0].u_server.line_down = down;
    else if (LINKS > 1 && link == 1) g_link[LINKS-1].u_server.line_down = down;
  endtask

  task automatic set_server_ppm(input int link, input real ppm);
    if (link == 0) g_link[0].u_server.set_ppm(ppm, real'(cycle));
    else if (LINKS > 1 && link == 1) g_link[LINKS-1].u_server.set_ppm(ppm, real'(cycle));
  endtask

  // Software jump by amount/65536 tick. The timeline moves with it, and the
  // timestamp must be on the new timeline by SETTLE_CYCLE cycles later.
  task automatic commanded_jump(input longint amount);
    logic [TS_W-1:0] value;
    value = TS_W'(amount);
    u_timing.jumps_allowed = 1'b1;
    u_timing.quiet(SETTLE_CYCLE);
    u_apb.write(REG_JUMP_LO, value[31:0]);
    u_apb.write(REG_JUMP_HI, APB_DATA_W'(value[TS_W-1:32]));
    u_apb.write(REG_JUMP_CMD, 32'h1);
    ts_shift += amount;
    repeat (SETTLE_CYCLE) @(posedge clk);
    u_timing.jumps_allowed = 1'b0;
    check_timeline("after the commanded jump", JUMP_TOLERANCE);
  endtask

  // Status codes: 0 ts_locked, 1 ts_holdover, 2 ts_active_link, 3 STATUS.ACTIVE_LINK,
  // 4 and 5 LINK_STATUS.UP of link 0 and link 1
  localparam int STATUS_ACTIVE_LINK_BIT = 8;

  task automatic expect_status(input int which, input int value);
    logic                  seen;
    string                 name;
    logic [APB_DATA_W-1:0] status;
    case (which)
      3: begin
        u_apb.read(REG_STATUS, status);
        seen = status[STATUS_ACTIVE_LINK_BIT];
        name = $sformatf("STATUS.ACTIVE_LINK (STATUS 0x%08h)", status);
      end
      4, 5: begin
        u_apb.read(REG_LINK_BASE + APB_ADDR_W'(32'h20 * (which - 4) + 32'h08), status);
        seen = status[0];
        name = $sformatf("LINK_STATUS.UP of link %0d (0x%08h)", which - 4, status);
      end
      0: begin
        seen = ts_locked;
        name = "ts_locked";
      end
      1: begin
        seen = ts_holdover;
        name = "ts_holdover";
      end
      default: begin
        seen = ts_active_link;
        name = "ts_active_link";
      end
    endcase
    check(seen === value[0], $sformatf("case: %s is %b in case cycle %0d, expected %0d", name,
                                       seen, cycle - case_origin, value));
  endtask

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Timestamp against the server's reference, in ps
  function automatic real phase_error_ps();
    return real'(ts_difference(observed_ts(), reference_ts())) / 65536.0 / 10.24e6 * 1.0e12;
  endfunction

  // Phase error against the server once per exchange period for a number of
  // periods, less the reference. A limit of zero is not checked.
  task automatic watch_phase(input longint periods, input longint max_ps, input longint rms_ps);
    real    error_ps;
    real    last_ps;
    real    largest;
    real    largest_change;
    real    sum;
    real    square_sum;
    real    rms;
    longint first;
    first          = cycle - case_origin;
    largest        = 0.0;
    largest_change = 0.0;
    sum            = 0.0;
    square_sum     = 0.0;
    for (longint n = 0; n < periods; n++) begin
      @(negedge clk);
      error_ps = phase_error_ps();
      if (n > 0 && magnitude(error_ps - last_ps) > largest_change)
        largest_change = magnitude(error_ps - last_ps);
      last_ps = error_ps;
      $display("phase: cycle %0d error %0.1f ps locked %b holdover %b link %b", cycle - case_origin,
               error_ps, ts_locked, ts_holdover, ts_active_link);
      error_ps -= phase_reference_ps;
      if (magnitude(error_ps) > largest) largest = magnitude(error_ps);
      sum += error_ps;
      square_sum += error_ps * error_ps;
      repeat (CYCLES_PER_EXCHANGE - 1) @(posedge clk);
    end
    rms = $sqrt(square_sum / real'(periods));
    $display("phase: from case cycle %0d over %0d periods against %0.1f ps: largest %0.1f ps, mean %0.1f ps, RMS %0.1f ps, largest change per period %0.1f ps",
             first, periods, phase_reference_ps, largest, sum / real'(periods), rms,
             largest_change);
    if (max_ps > 0)
      check(largest <= real'(max_ps), $sformatf("phase: error %0.1f ps over the %0d ps limit",
                                                largest, max_ps));
    if (rms_ps > 0)
      check(rms <= real'(rms_ps), $sformatf("phase: RMS error %0.1f ps over the %0d ps limit", rms,
                                            rms_ps));
  endtask

  // Largest change of the phase error from one exchange period to the next
  task automatic watch_change(input longint periods, input longint max_change_ps);
    real error_ps;
    real last_ps;
    real largest_change;
    largest_change = 0.0;
    for (longint n = 0; n < periods; n++) begin
      @(negedge clk);
      error_ps = phase_error_ps();
      if (n > 0 && magnitude(error_ps - last_ps) > largest_change)
        largest_change = magnitude(error_ps - last_ps);
      last_ps = error_ps;
      repeat (CYCLES_PER_EXCHANGE - 1) @(posedge clk);
    end
    $display("phase: largest change per period %0.1f ps over %0d periods", largest_change, periods);
    check(largest_change <= real'(max_change_ps), $sformatf(
          "phase: change of %0.1f ps in one exchange period, limit %0d ps", largest_change,
          max_change_ps));
  endtask

  // Phase error in every cycle with ts_locked high, over a number of exchange
  // periods, less the reference. A window in which ts_locked is never seen
  // high fails as well.
  task automatic watch_locked(input longint periods, input longint max_ps);
    real    error_ps;
    real    largest;
    longint first;
    longint largest_cycle;
    longint locked_cycles;
    logic   locked_last;
    first         = cycle - case_origin;
    largest       = 0.0;
    largest_cycle = -1;
    locked_cycles = 0;
    locked_last   = 1'b0;
    for (longint n = 0; n < periods * CYCLES_PER_EXCHANGE; n++) begin
      @(negedge clk);
      if (ts_locked === 1'b1) begin
        error_ps = phase_error_ps() - phase_reference_ps;
        if (!locked_last)
          $display("phase: ts_locked high from case cycle %0d with error %0.1f ps",
                   cycle - case_origin, error_ps);
        if (magnitude(error_ps) > largest) begin
          largest       = magnitude(error_ps);
          largest_cycle = cycle - case_origin;
        end
        locked_cycles++;
      end else if (locked_last) begin
        $display("phase: ts_locked low from case cycle %0d", cycle - case_origin);
      end
      locked_last = ts_locked === 1'b1;
    end
    $display("phase: from case cycle %0d over %0d periods, ts_locked high in %0d cycles, largest error while locked %0.1f ps at case cycle %0d",
             first, periods, locked_cycles, largest, largest_cycle);
    check(locked_cycles > 0, $sformatf(
          "phase: ts_locked never high in the %0d periods from case cycle %0d", periods, first));
    check(largest <= real'(max_ps), $sformatf(
          "phase: error %0.1f ps with ts_locked high at case cycle %0d, limit %0d ps", largest,
          largest_cycle, max_ps));
  endtask

  // Reads IRQ_STATUS, compares it under a mask, clears the masked bits and
  // checks that irq follows the enabled bits that are left.
  task automatic check_interrupts(input logic [APB_DATA_W-1:0] mask,
                                  input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] enable;
    u_apb.read(REG_IRQ_ENABLE, enable);
    u_apb.read(REG_IRQ_STATUS, status);
    check((status & mask) === (expected & mask),
          $sformatf("case: IRQ_STATUS 0x%08h, expected 0x%08h under 0x%08h", status, expected, mask));
    check(irq === |(status & enable), $sformatf("case: irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h",
                                               irq, status, enable));
    u_apb.write(REG_IRQ_STATUS, status & mask);
    u_apb.read(REG_IRQ_STATUS, status);
    check((status & mask) === '0, $sformatf("case: IRQ_STATUS 0x%08h after clearing 0x%08h", status,
                                            mask));
    repeat (4) @(posedge clk);
    check(irq === |(status & enable), $sformatf("case: irq %b after clearing, IRQ_STATUS 0x%08h",
                                               irq, status));
  endtask

  // Link l must be up with no CRC or framing error counted
  task automatic check_link(input int link);
    logic [APB_ADDR_W-1:0] base;
    base = APB_ADDR_W'(REG_LINK_BASE + 16'h20 * link);
    u_apb.read_expect(base + 16'h08, 32'h1, 32'h1);
    u_apb.read_expect(base + 16'h10, 32'h0, 32'hFFFF);
    u_apb.read_expect(base + 16'h14, 32'h0, 32'hFFFF);
  endtask

  // ===========================================================================
  // Resets of one domain against APB transfers
  // ===========================================================================

  // CHAN_CALIBRATION of the last channel serves as a scratch register
  localparam logic [APB_ADDR_W-1:0] SCRATCH = APB_ADDR_W'(16'h0408 + 16'h10 * (CHANNELS - 1));

  // presetn is low for two pclk cycles from the given pclk edge after the
  // setup phase of the transfer in progress
  task automatic pulse_presetn(input int edges);
    @(posedge u_apb.psel);
    repeat (edges) @(posedge pclk);
    presetn <= 1'b0;
    repeat (2) @(posedge pclk);
    presetn <= 1'b1;
  endtask

  // Read in the first pclk cycle after presetn rises, which must be served
  task automatic read_after_presetn(input logic [APB_ADDR_W-1:0] address,
                                    output logic [APB_DATA_W-1:0] data);
    logic error;
    u_apb.transfer(1'b0, address, '0, 4'h0, 1'b1, data, error);
    check(error === 1'b0 && !$isunknown(data),
          $sformatf("case: read of 0x%04h in the first pclk cycle after presetn gave 0x%08h, error %b",
                    address, data, error));
  endtask

  // presetn low for the given number of pclk cycles between transfers, then a
  // read of ID in the first pclk cycle after it rises
  task automatic pclk_reset_read(input int length);
    logic [APB_DATA_W-1:0] data;
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (length) @(posedge pclk);
    presetn <= 1'b1;
    read_after_presetn(REG_ID, data);
    check(data === ID_VALUE, $sformatf(
          "case: ID read 0x%08h after a pclk reset of %0d cycles", data, length));
  endtask

  // Writes of the scratch register cut by a pclk reset at every pclk edge of
  // the transfer. The register must hold the old or the new value afterwards.
  task automatic pclk_reset_sweep(input int count);
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] old_value;
    logic [APB_DATA_W-1:0] new_value;
    logic                  error;
    bit                    aborted;
    int                    applied;
    int                    dropped;
    int                    completed;

    applied   = 0;
    dropped   = 0;
    completed = 0;
    u_apb.read(SCRATCH, old_value);
    for (int n = 0; n < count; n++) begin
      new_value = APB_DATA_W'(16'h1000 + n);
      fork
        u_apb.abortable(1'b1, SCRATCH, new_value, data, error, aborted);
        pulse_presetn(1 + n % 8);
      join
      read_after_presetn(SCRATCH, data);
      if (!aborted) begin
        completed++;
        check(!error && data === new_value, $sformatf(
              "case: completed write 0x%08h to the scratch register reads 0x%08h, error %b",
              new_value, data, error));
      end else if (data === new_value) begin
        applied++;
      end else begin
        dropped++;
        check(data === old_value, $sformatf(
              "case: scratch register 0x%08h after a cut write of 0x%08h, was 0x%08h", data,
              new_value, old_value));
      end
      old_value = data;
    end
    $display("case: %0d writes cut by a pclk reset: %0d completed, %0d executed, %0d dropped", count,
             completed, applied, dropped);
  endtask

  // JUMP_CMD writes cut by a pclk reset. The timestamp must move by the jump
  // amount or not at all, never twice.
  task automatic pclk_jump_sweep(input int count, input longint amount);
    logic   [APB_DATA_W-1:0] data;
    logic   [      TS_W-1:0] value;
    logic                    error;
    bit                      aborted;
    longint                  moved;
    bit                      jumped;
    int                      jumps;

    jumps = 0;
    value = TS_W'(amount);
    u_timing.jumps_allowed = 1'b1;
    u_timing.quiet(longint'(count) * 4000);
    u_apb.write(REG_JUMP_LO, value[31:0]);
    u_apb.write(REG_JUMP_HI, APB_DATA_W'(value[TS_W-1:32]));
    for (int n = 0; n < count; n++) begin
      fork
        u_apb.abortable(1'b1, REG_JUMP_CMD, 32'h1, data, error, aborted);
        pulse_presetn(1 + n % 8);
      join
      read_after_presetn(REG_ID, data);
      check(data === ID_VALUE, $sformatf("case: ID read 0x%08h after a pclk reset", data));
      repeat (200) @(posedge clk);
      @(negedge clk);
      moved  = ts_difference(observed_ts(), reference_ts());
      jumped = moved >= amount - JUMP_TOLERANCE && moved <= amount + JUMP_TOLERANCE;
      if (jumped) jumps++;
      else
        check(moved >= -JUMP_TOLERANCE && moved <= JUMP_TOLERANCE, $sformatf(
              "case: JUMP_CMD cut by a pclk reset moved the timestamp by %0d/65536 tick, jump %0d",
              moved, amount));
      if (!aborted) check(!error && jumped, "case: completed JUMP_CMD write did not jump once");
      if (jumped) ts_shift += amount;
      else if (moved < -JUMP_TOLERANCE || moved > JUMP_TOLERANCE) ts_shift += moved;
    end
    u_timing.jumps_allowed = 1'b0;
    $display("case: %0d JUMP_CMD writes cut by a pclk reset, %0d jumped once", count, jumps);
  endtask

  // Writes of the scratch register with a 4-cycle clk reset starting n clk
  // cycles after the setup phase, each followed by a read of the register.
  // doc/interface.rst (Resets of one domain) gives the outcomes, checked as:
  // a write answered OKAY must read back unless the reset came after its
  // answer or the next transfer is refused with PSLVERR; a write answered
  // PSLVERR has no effect and is not followed by a refusal; and a reset seen
  // three pclk cycles or more before the answer either ends the write with
  // PSLVERR or is followed by its execution.
  task automatic clk_apb_sweep(input int count);
    logic    [APB_DATA_W-1:0] data;
    logic    [APB_DATA_W-1:0] written;
    logic    [APB_DATA_W-1:0] value;
    logic                     error;
    logic                     refused;
    logic                     retry_error;
    realtime                  seen;
    realtime                  answer;
    int                       errors_seen;
    int                       executed;
    int                       refusals;

    errors_seen = 0;
    executed    = 0;
    refusals    = 0;
    u_timing.jumps_allowed = 1'b1;
    for (int n = 0; n < count; n++) begin
      written = APB_DATA_W'(16'h2000 + n);
      fork
        u_apb.transfer(1'b1, SCRATCH, written, 4'hF, 1'b0, data, error);
        begin
          @(posedge u_apb.psel);
          repeat (n) @(posedge clk);
          rst_n <= 1'b0;
          seen = $realtime + 2 * CLK_HALF;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      answer = u_apb.done_time;
      repeat (40) @(posedge pclk);
      u_apb.transfer(1'b0, SCRATCH, '0, 4'h0, 1'b0, value, refused);
      if (refused) begin
        refusals++;
        u_apb.transfer(1'b0, SCRATCH, '0, 4'h0, 1'b0, value, retry_error);
        check(!retry_error, "case: read after a refused read answered with PSLVERR");
      end
      value &= 32'h0000_FFFF;
      $display("case: write %0d, reset seen %0.1f pclk cycles before its answer: %s, reads 0x%04h%s",
               n, (answer - seen) / (2 * PCLK_HALF), error ? "PSLVERR" : "OKAY", value,
               refused ? ", next read refused" : "");
      if (error) errors_seen++;
      if (value == written) executed++;

      if (error) begin
        check(value == 0, $sformatf(
              "case: write %0d answered PSLVERR but the register reads 0x%04h", n, value));
        check(!refused, $sformatf("case: read after write %0d (PSLVERR) refused", n));
      end else if (value == written) begin
        check(!refused, $sformatf("case: read after write %0d (executed) refused", n));
      end else begin
        check(value == 0, $sformatf("case: register reads 0x%04h after write %0d", value, n));
        check(refused || seen > answer, $sformatf(
              "case: write %0d answered OKAY, undone by a clk reset before its answer, next read not refused",
              n));
      end
      if (seen <= answer - 6 * PCLK_HALF)
        check(error || value == written, $sformatf(
              "case: write %0d met a clk reset three pclk cycles before its answer, OKAY without effect",
              n));
      u_apb.read_expect(REG_ID, ID_VALUE, '1);
    end
    $display("case: %0d writes met a clk reset: %0d PSLVERR, %0d executed, %0d next reads refused",
             count, errors_seen, executed, refusals);
    u_board.forget_channel_state();
    for (int l = 0; l < LINKS; l++) forget_link(l);
    program_registers({case_path, "/regs.txt"});
    align_timestamp();
    repeat (SETTLE_CYCLE) @(posedge clk);
    check_timeline("after the jump that follows the clk resets", JUMP_TOLERANCE);
    u_timing.jumps_allowed = 1'b0;
  endtask

  // ===========================================================================
  // clk reset in mid-case
  // ===========================================================================

  // A read of ID either starts in the first pclk cycle after rst_n rises, or
  // two cycles into the reset. The second waits for the reset to end and is
  // served, unless the reset lasts 16 pclk cycles beyond its start, in which
  // case it ends with PSLVERR.
  localparam int RESET_ACCESS_AFTER = 0;
  localparam int RESET_ACCESS_DURING = 1;

  // rst_n is low from case cycle at_case_cycle for length cycles
  task automatic reset_core(input longint at_case_cycle, input int length);
    wait_case_cycle(at_case_cycle);
    clk_reset(length, RESET_ACCESS_AFTER);
  endtask

  task automatic clk_reset(input int length, input int access);
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    longint                start;
    real                   reset_pclk;

    u_timing.jumps_allowed = 1'b1;
    rst_n <= 1'b0;
    start = cycle - case_origin;
    if (access == RESET_ACCESS_DURING) begin
      fork
        release_clk_reset(length);
        begin
          repeat (2) @(posedge clk);
          u_apb.transfer(1'b0, REG_ID, '0, 4'h0, 1'b0, data, error);
        end
      join
      reset_pclk = real'((length - 2) * CLK_HALF) / real'(PCLK_HALF);
      $display("case: read of ID started %0.1f pclk cycles before the end of the clk reset: %s",
               reset_pclk, error ? "PSLVERR" : "OKAY");
      if (reset_pclk >= 18.0) check(error === 1'b1, "case: read in a long clk reset without PSLVERR");
      else if (reset_pclk <= 12.0)
        check(error === 1'b0 && data === ID_VALUE,
              $sformatf("case: read in a short clk reset gave 0x%08h, error %b", data, error));
    end else begin
      repeat (length) @(posedge clk);
      if (link_time) begin
        // Release with link 0's next receive strobe, so that it falls in the
        // first cycle after the reset
        @(negedge clk);
        while (g_link[0].u_server.rx_cycle != g_link[0].u_server.edge_count + 1) @(negedge clk);
        @(posedge clk);
        fork
          begin
            @(negedge clk);
            check(link_rx_strobe[0] === 1'b1,
                  "case: no receive strobe in the first cycle after the reset");
          end
        join_none
      end
      rst_n <= 1'b1;
      @(posedge pclk);
      u_apb.transfer(1'b0, REG_ID, '0, 4'h0, 1'b1, data, error);
      check(error === 1'b0 && data === ID_VALUE,
            $sformatf("case: read of ID in the first pclk cycle after the clk reset gave 0x%08h, error %b",
                      data, error));
    end
    u_board.forget_channel_state();
    for (int l = 0; l < LINKS; l++) forget_link(l);
    $display("case: clk reset for %0d cycles at case cycle %0d", length, start);

    program_registers({case_path, "/regs.txt"});
    align_timestamp();
    repeat (SETTLE_CYCLE) @(posedge clk);
    check_timeline("after the jump that follows the clk reset", JUMP_TOLERANCE);
    u_timing.jumps_allowed = 1'b0;
  endtask

  // Ends the clk reset of RESET_ACCESS_DURING after the given length
  task automatic release_clk_reset(input int length);
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // During a clk reset link_tx_bit is held at 0. The edge that first samples
  // rst_n low may still show the last bit.
  logic rst_n_q = 1'b1;
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && case_dir != "" && link_tx_bit !== '0) begin
      $error("case: link_tx_bit %b during the clk reset", link_tx_bit);
      errors++;
    end
  end

  // ===========================================================================
  // Case run
  // ===========================================================================

  task automatic run_case();
    int     count;
    longint reset_cycle;

    case_path = find_case(case_dir);
    if (case_path == "") begin
      $error("case: no case.txt under %s or its parents", case_dir);
      errors++;
      return;
    end
    read_case_keys({case_path, "/case.txt"});
    ts_start    = key_value("ts_start", 0);
    reset_cycle = key_value("reset_cycle", -1);
    if (reset_cycle >= 0) u_grant.prompt_cycle = reset_cycle + key_value("reset_length", 16);

    u_chan.load({case_path, "/samples.txt"}, count);
    $display("case: %0d sample beats", count);
    u_grant.load({case_path, "/grants.txt"}, count);
    $display("case: %0d grants", count);
    u_board.load_expect({case_path, "/expect.txt"}, count);
    $display("case: %0d expected reports", count);
    u_board.load_symbols({case_path, "/symbols.txt"}, count);
    if (count > 0) $display("case: %0d expected symbols", count);
    u_board.load_flagged({case_path, "/flagged.txt"}, count);
    if (count > 0) $display("case: %0d grants that may be flagged instead", count);
    u_board.load_fields({case_path, "/fields.txt"}, count);
    if (count > 0) $display("case: %0d expected report values", count);
    u_board.rms_limit_symbol = key_real("rms_limit_symbol", -1.0);
    u_board.model_rms_symbol = key_real("model_rms_symbol", -1.0);
    u_board.symbol_ticks     = key_real("symbol_ticks", 0.0);
    u_board.soft_e0          = key_real("soft_e0", -1.0);
    if (case_keys.exists("esn0_db") && case_keys["esn0_db"] != "inf")
      u_board.esn0_db = key_real("esn0_db", 0.0);
    if (u_board.rms_limit_symbol >= 0.0 && u_board.symbol_ticks <= 0.0) begin
      $error("case: rms_limit_symbol needs symbol_ticks");
      errors++;
    end
    u_timing.load({case_path, "/strobes.txt"}, count);
    if (count > 0) $display("case: %0d strobe windows", count);
    load_events({case_path, "/events.txt"}, count);
    if (count > 0) $display("case: %0d timing events", count);

    u_apb.wait_limit = int'(key_value("apb_wait_limit", APB_WAIT_LIMIT));
    program_registers({case_path, "/regs.txt"});

    if (case_keys.exists("time_source") && case_keys["time_source"] == "free") begin
      wait_free_start();
      case_origin = cycle;
    end else begin
      @(negedge clk);
      case_origin = cycle + 1;
    end
    u_board.case_origin = case_origin;
    u_timing.case_origin = case_origin;
    @(posedge clk);
    fork
      u_chan.play();
      u_grant.play();
      play_events();
      begin
        if (case_keys.exists("time_source") && case_keys["time_source"] == "link")
          start_link_time();
        else if (free_time) begin
          check_timeline("at the start of the free-running case", JUMP_TOLERANCE);
          arm_timing();
        end else start_software_time();
        if (reset_cycle >= 0) reset_core(reset_cycle, int'(key_value("reset_length", 16)));
      end
    join

    while (!u_board.done()) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    check_statistics();
    check_end_interrupts();
    check_overflow();
    case_summary();
  endtask

  // ===========================================================================
  // Statistics and interrupts at the end of a case
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_STATS = 16'h2000;
  localparam int STAT_OVERFLOW = 6;
  localparam int STAT_SYNC_SLIP = 7;
  localparam int IRQ_JUMP = 5;
  localparam int IRQ_OVERFLOW = 6;
  localparam int IRQ_SYNC_SLIP = 7;

  // Every counter of every channel is read, low word first. The counts seen
  // at the ports are compared, and OVERFLOW and SYNC_SLIP must be zero
  // because no case overruns a ring unless it truncates. A case whose
  // channelizer slips gives the count of each channel as sync_slips_C.
  task automatic check_statistics();
    logic   [APB_DATA_W-1:0] low;
    logic   [APB_DATA_W-1:0] high;
    longint                  value;
    longint                  expected;
    int                      compared;
    bit                      truncated;

    compared = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      truncated = u_counts.counts[c][u_counts.STAT_TRUNCATED] > 0;
      for (int t = 0; t < 8; t++) begin
        u_apb.read(APB_ADDR_W'(REG_STATS + 16'h40 * c + 8 * t), low);
        u_apb.read(APB_ADDR_W'(REG_STATS + 16'h40 * c + 8 * t + 4), high);
        value = longint'({high, low});
        if (t == STAT_OVERFLOW && truncated) continue;
        expected = t < STAT_OVERFLOW ? u_counts.counts[c][t] : 0;
        if (t == STAT_SYNC_SLIP) expected = key_value($sformatf("sync_slips_%0d", c), 0);
        compared++;
        check(value == expected, $sformatf(
              "case: statistics counter %0d of channel %0d reads %0d, %0d seen at the ports", t, c,
              value, expected));
      end
    end
    $display("case: %0d statistics counters read and compared", compared);
  endtask

  // JUMP is set by the software jump of a case without a link or timing events. OVERFLOW and
  // SYNC_SLIP stay clear as the statistics do. The link events are checked by
  // the case's own irq events.
  task automatic check_end_interrupts();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] expected;
    bit                    truncated;

    truncated = u_counts.any_truncated();
    mask = APB_DATA_W'(1 << IRQ_SYNC_SLIP);
    if (!truncated) mask[IRQ_OVERFLOW] = 1'b1;
    expected = '0;
    for (int c = 0; c < CHANNELS; c++)
      if (key_value($sformatf("sync_slips_%0d", c), 0) > 0) expected[IRQ_SYNC_SLIP] = 1'b1;
    if (!link_time && timing_events == 0) begin
      mask[IRQ_JUMP:0] = '1;
      expected[IRQ_JUMP] = !free_time;
    end
    u_apb.read(REG_IRQ_STATUS, status);
    check((status & mask) === (expected & mask), $sformatf(
          "case: IRQ_STATUS 0x%08h at the end, expected 0x%08h under 0x%08h", status, expected, mask));
  endtask

  // ===========================================================================
  // Register reads under traffic
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_TS_LO = 16'h0044;
  localparam int STAT_GRANTS = 0;
  localparam int LATE_READS_SHOWN = 10;

  longint                  poll_reads = 0;
  longint                  poll_late = 0;
  realtime                 poll_longest = 0;
  logic   [APB_ADDR_W-1:0] poll_longest_address;
  longint                  poll_longest_cycle;

  function automatic logic [APB_ADDR_W-1:0] stat_address(input int channel, input int counter);
    return APB_ADDR_W'(REG_STATS + 16'h40 * channel + 8 * counter);
  endfunction

  // The wait runs from the pclk edge that ends the setup phase to the edge
  // that samples PREADY high.
  task automatic timed_read(input logic [APB_ADDR_W-1:0] address,
                            output logic [APB_DATA_W-1:0] data);
    realtime waited;
    realtime bound;
    longint  started;

    bound = 2.0 * (ACCESS_PCLK_CYCLES * PCLK_HALF + ACCESS_CLK_CYCLES * CLK_HALF);
    if (address >= REG_STATS && address < REG_STATS + 16'h40 * CHANNELS && !address[2])
      bound = 2.0 * (ACCESS_PCLK_CYCLES * PCLK_HALF + ACCESS_STATS_CLK_CYCLES * CLK_HALF);
    started = cycle - case_origin;
    u_apb.read(address, data);
    waited = u_apb.done_time - u_apb.access_time;
    poll_reads++;
    if (waited > poll_longest) begin
      poll_longest = waited;
      poll_longest_address = address;
      poll_longest_cycle = started;
    end
    if (waited > bound) begin
      poll_late++;
      errors++;
      if (poll_late <= LATE_READS_SHOWN)
        $error("apb: read of 0x%04h from case cycle %0d waited %0.1f clk cycles, bound %0.1f",
               address, started, waited / (2.0 * CLK_HALF), bound / (2.0 * CLK_HALF));
    end
  endtask

  // Reads OVERFLOW of each channel in turn, low word first, until a case
  // cycle, with an identification, status, timestamp or GRANTS read between
  // them. A counter never decreases, and ID and a settled GRANTS are known.
  task automatic apb_poll(input longint last_cycle, input int first, input int count);
    logic   [APB_DATA_W-1:0] low;
    logic   [APB_DATA_W-1:0] high;
    longint                  value;
    longint                  overflow     [int];
    longint                  grants;
    int                      channel;
    int                      step;

    step = 0;
    while (cycle - case_origin < last_cycle) begin
      channel = first + step % count;

      timed_read(stat_address(channel, STAT_OVERFLOW), low);
      timed_read(stat_address(channel, STAT_OVERFLOW) + 4, high);
      value = longint'({high, low});
      if (overflow.exists(channel))
        check(value >= overflow[channel], $sformatf(
              "apb: OVERFLOW of channel %0d fell from %0d to %0d", channel, overflow[channel],
              value));
      overflow[channel] = value;

      case (step % 4)
        0: begin
          timed_read(REG_ID, low);
          check(low === ID_VALUE, $sformatf("apb: ID read 0x%08h under traffic", low));
        end
        1: timed_read(REG_STATUS, low);
        2: begin
          timed_read(REG_TS_LO, low);
          timed_read(REG_TS_LO + 4, high);
        end
        default: begin
          grants = u_counts.counts[channel][STAT_GRANTS];
          timed_read(stat_address(channel, STAT_GRANTS), low);
          timed_read(stat_address(channel, STAT_GRANTS) + 4, high);
          if (grants == u_counts.counts[channel][STAT_GRANTS])
            check(longint'({high, low}) == grants, $sformatf(
                  "apb: GRANTS of channel %0d reads %0d under traffic, %0d taken", channel,
                  longint'({high, low}), grants));
        end
      endcase
      step++;
    end
  endtask

  // Every truncation of a channel without deadline comes from a ring overrun,
  // so its OVERFLOW counter and the interrupt bit must have counted it.
  task automatic check_overflow();
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    int                    overrun;

    if (poll_reads == 0) return;
    overrun = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (u_counts.counts[c][u_counts.STAT_TRUNCATED] == 0 || u_counts.deadline_reports[c] > 0)
        continue;
      overrun++;
      u_apb.read(stat_address(c, STAT_OVERFLOW), low);
      u_apb.read(stat_address(c, STAT_OVERFLOW) + 4, high);
      $display("case: channel %0d, %0d truncated reports, OVERFLOW %0d", c,
               u_counts.counts[c][u_counts.STAT_TRUNCATED], longint'({high, low}));
      check({high, low} != 0, $sformatf(
            "case: OVERFLOW of channel %0d is zero after %0d reports truncated by an overrun", c,
            u_counts.counts[c][u_counts.STAT_TRUNCATED]));
    end
    if (overrun > 0) begin
      u_apb.read(REG_IRQ_STATUS, low);
      check(low[IRQ_OVERFLOW], $sformatf("case: IRQ_STATUS 0x%08h without OVERFLOW", low));
    end
    $display("apb: %0d reads under traffic, %0d over the bound, longest %0.1f clk cycles at 0x%04h",
             poll_reads, poll_late, poll_longest / (2.0 * CLK_HALF), poll_longest_address);
    $display("apb: longest read started at case cycle %0d", poll_longest_cycle);
  endtask

  task automatic case_summary();
    $display("case: %0d beats played (%0d during reset), %0d grants taken, %0d stall cycles",
             u_chan.played, u_chan.dropped_in_reset, u_grant.sent, u_grant.stall_cycles);
    if (link_time)
      $display(
          "case: link 0 sent %0d server frames (%0d corrupted), took %0d client frames, %0d echoed",
          g_link[0].u_server.server_frames,
          g_link[0].u_server.corrupted_frames,
          g_link[0].u_server.client_frames,
          g_link[0].u_server.echoes
      );
    u_board.summary();
    u_timing.summary();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string build;
    int    sym_ready;
    int    rpt_ready;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    pclk_start = $urandom_range(2 * PCLK_HALF - 1);
    if ($value$plusargs("build=%s", build)) test_name = base_name(build);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("timeout_cycles=%d", timeout_cycles));
    if ($value$plusargs("sym_ready=%d", sym_ready)) u_sym_sink.set_ready_percent(sym_ready);
    if ($value$plusargs("rpt_ready=%d", rpt_ready)) begin
      u_rpt_sink.set_ready_percent(rpt_ready);
      u_board.check_latency = rpt_ready >= 100;
    end
    u_board.verbose = $test$plusargs("verbose");

    check(crc32_check_value() == 32'h0376_E6E7, "CRC-32 of the check string is wrong");

    if ($test$plusargs("reset_access")) begin
      run_reset_access();
    end else if ($test$plusargs("unaligned")) begin
      run_unaligned();
    end else if (case_dir == "") begin
      run_smoke();
    end else begin
      reset_both();
      run_case();
    end
    finish();
  end

endmodule
