// =============================================================================
// ftr_tb_apb_regs.sv
// Register map testbench of the profile area
// =============================================================================

module ftr_tb_apb_regs
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
);

  // ===========================================================================
  // Profile map
  // ===========================================================================

  localparam int PROFILE_COUNT = 16;
  localparam int WORDS = 9;
  localparam int START_WORD = 8;
  localparam logic [APB_ADDR_W-1:0] PROFILE_BASE = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] PROFILE_STRIDE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] COEF_BASE = 16'h0C00;
  localparam int FIRST_UNMAPPED = 'h24;

  localparam logic [APB_DATA_W-1:0] PREAMBLE_RESET = 32'h0020_0000;
  localparam logic [APB_DATA_W-1:0] WINDOW_RESET = 32'h0000_0404;
  localparam logic [APB_DATA_W-1:0] DETECT_RESET = 32'h8080_0100;
  localparam logic [APB_DATA_W-1:0] LOOP_RESET = 32'h0000_9573;
  localparam logic [APB_DATA_W-1:0] CARRIER_RESET = 32'h0000_0083;
  localparam logic [APB_DATA_W-1:0] GAINS_RESET = 32'h551F_4A5C;
  localparam logic [APB_DATA_W-1:0] RANGING_RESET = 32'hFDDE_067A;
  localparam logic [APB_DATA_W-1:0] START_RESET = RANGING_RESET;
  localparam logic [APB_DATA_W-1:0] COEF_0_RESET = 32'h0000_305B;

  localparam longint TIMEOUT_CYCLES = 4_000_000;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic   clk = 1'b0;
  logic   pclk = 1'b0;
  logic   rst_n = 1'b0;
  logic   presetn = 1'b0;
  longint cycle = 0;
  int     pclk_start;

  always #(CLK_HALF) clk = ~clk;

  initial begin
    #(pclk_start);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic [              LINKS-1:0] link_tx_bit;
  logic                           s_sample_tready;
  logic                           s_grant_tready;
  logic                           m_sym_tvalid;
  logic [         2*SAMPLE_W-1:0] m_sym_tdata;
  logic [TAG_W+CHANNEL_FIELD_W:0] m_sym_tuser;
  logic                           m_sym_tlast;
  logic                           m_rpt_tvalid;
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

  // Links, samples and grants stay idle
  ftr_top #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .link_rx_strobe ('0),
      .link_rx_bit    ('0),
      .link_rx_phase  ('0),
      .link_tx_strobe ('0),
      .link_tx_bit    (link_tx_bit),
      .link_tx_phase  ('0),
      .s_sample_tvalid(1'b0),
      .s_sample_tready(s_sample_tready),
      .s_sample_tdata ('0),
      .s_sample_tuser ('0),
      .s_grant_tvalid (1'b0),
      .s_grant_tready (s_grant_tready),
      .s_grant_tdata  ('0),
      .m_sym_tvalid   (m_sym_tvalid),
      .m_sym_tready   (1'b1),
      .m_sym_tdata    (m_sym_tdata),
      .m_sym_tuser    (m_sym_tuser),
      .m_sym_tlast    (m_sym_tlast),
      .m_rpt_tvalid   (m_rpt_tvalid),
      .m_rpt_tready   (1'b1),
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

  // ===========================================================================
  // Test state
  // ===========================================================================

  string test_name = "ftr_tb_apb_regs";
  int    seed;
  int    errors = 0;
  bit    finished = 1'b0;

  // Expected content of every mapped profile word
  logic [APB_DATA_W-1:0] image[PROFILE_COUNT][WORDS];

  always @(posedge clk) begin
    if (!finished && cycle >= TIMEOUT_CYCLES) begin
      $error("watchdog: no end after %0d cycles", TIMEOUT_CYCLES);
      errors++;
      finish();
    end
    if (rst_n && (m_sym_tvalid !== 1'b0 || m_rpt_tvalid !== 1'b0)) begin
      $error("regs: output stream active without grants");
      errors++;
    end
  end

  task automatic finish();
    int total;
    finished = 1'b1;
    total = errors + u_apb.errors;
    $display("regs: %0d APB transfers", u_apb.transfers);
    if (total == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %0d errors", test_name, total);
    $finish;
  endtask

  // ===========================================================================
  // Addresses and values
  // ===========================================================================

  function automatic logic [APB_ADDR_W-1:0] word_address(input int profile, input int word);
    return PROFILE_BASE + APB_ADDR_W'(profile) * PROFILE_STRIDE + APB_ADDR_W'(4 * word);
  endfunction

  function automatic logic [APB_DATA_W-1:0] mode_reset(input int profile);
    logic [APB_DATA_W-1:0] rate;
    rate = APB_DATA_W'(profile % 6 + 1);
    return rate | 32'h0000_0010;
  endfunction

  function automatic void reset_image();
    for (int p = 0; p < PROFILE_COUNT; p++) begin
      image[p] = '{
          mode_reset(p),
          PREAMBLE_RESET,
          WINDOW_RESET,
          DETECT_RESET,
          LOOP_RESET,
          CARRIER_RESET,
          GAINS_RESET,
          RANGING_RESET,
          START_RESET
      };
    end
  endfunction

  // A value of every profile that differs from every other profile's in each byte
  function automatic logic [APB_DATA_W-1:0] pattern(input int profile, input int round);
    logic [7:0] base;
    base = 8'(16 * round + profile + 1);
    return {base ^ 8'h5A, base ^ 8'hC3, base, ~base};
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================

  task automatic check_profile(input int profile, input string step);
    logic [APB_DATA_W-1:0] data;
    if (profile < 0 || profile >= PROFILE_COUNT) return;
    for (int w = 0; w < WORDS; w++) begin
      u_apb.read(word_address(profile, w), data);
      if (data !== image[profile][w]) begin
        $error("regs: %s, profile %0d word 0x%02h read 0x%08h, expected 0x%08h", step, profile,
               4 * w, data, image[profile][w]);
        errors++;
      end
    end
  endtask

  task automatic expect_refused(input logic write, input logic [APB_ADDR_W-1:0] address,
                                input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    logic                  error;
    u_apb.transfer(write, address, data, write ? 4'hF : 4'h0, 1'b0, unused, error);
    if (error !== 1'b1) begin
      $error("regs: %s of unmapped 0x%04h completed without pslverr", write ? "write" : "read",
             address);
      errors++;
    end
  endtask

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

  // A clk reset within one pclk cycle of an answer may refuse the next
  // transfer, so the bus is left idle on both sides of the reset.
  task automatic clk_reset_alone();
    repeat (8) @(posedge pclk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (64) @(posedge pclk);
  endtask

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic check_reset_values(input string step);
    reset_image();
    for (int p = 0; p < PROFILE_COUNT; p++) check_profile(p, step);
    u_apb.read_expect(COEF_BASE, COEF_0_RESET, 32'h0000_FFFF);
  endtask

  // Each profile's PROF_START gets its own value, and its neighbours must
  // keep theirs. Every word of the three profiles is read back.
  task automatic check_start_stride(input int round);
    for (int p = 0; p < PROFILE_COUNT; p++) begin
      image[p][START_WORD] = pattern(p, round);
      u_apb.write(word_address(p, START_WORD), image[p][START_WORD]);
      for (int q = p - 1; q <= p + 1; q++) begin
        check_profile(q, $sformatf("after PROF_START of profile %0d", p));
      end
    end
    for (int p = 0; p < PROFILE_COUNT; p++) check_profile(p, "after every PROF_START");
  endtask

  // Only the strobed bytes of PROF_START change
  task automatic check_start_strobes();
    logic [APB_DATA_W-1:0] unused;
    logic [APB_DATA_W-1:0] value;
    logic                  error;
    for (int s = 1; s < 16; s += 5) begin
      value = ~image[s][START_WORD];
      u_apb.transfer(1'b1, word_address(s, START_WORD), value, 4'(s), 1'b0, unused, error);
      if (error) begin
        $error("regs: strobed write of PROF_START of profile %0d answered with pslverr", s);
        errors++;
      end
      for (int b = 0; b < 4; b++) if (s[b]) image[s][START_WORD][8*b+:8] = value[8*b+:8];
      check_profile(s, $sformatf("after PROF_START with strobes %4b", 4'(s)));
    end
  endtask

  // Reads and writes of the unmapped words are refused and change nothing
  task automatic check_unmapped();
    for (int p = 0; p < PROFILE_COUNT; p++) begin
      for (int offset = FIRST_UNMAPPED; offset < PROFILE_STRIDE; offset += 4) begin
        expect_refused(1'b0, PROFILE_BASE + APB_ADDR_W'(p) * PROFILE_STRIDE + APB_ADDR_W'(offset),
                       '0);
        expect_refused(1'b1, PROFILE_BASE + APB_ADDR_W'(p) * PROFILE_STRIDE + APB_ADDR_W'(offset),
                       32'hFFFF_FFFF);
      end
      for (int q = p - 1; q <= p + 1; q++) begin
        check_profile(q, $sformatf("after the unmapped words of profile %0d", p));
      end
    end
    u_apb.read_expect(COEF_BASE, COEF_0_RESET, 32'h0000_FFFF);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string build;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    pclk_start = $urandom_range(2 * PCLK_HALF - 1);
    if ($value$plusargs("build=%s", build)) test_name = base_name(build);
    void'($value$plusargs("test=%s", test_name));

    reset_both();
    $display("regs: reset values");
    check_reset_values("at reset");

    $display("regs: PROF_START write, read back and stride");
    check_start_stride(0);
    check_start_stride(1);
    check_start_strobes();

    $display("regs: unmapped words 0x24 to 0x3C");
    check_unmapped();

    $display("regs: clk reset alone");
    clk_reset_alone();
    check_reset_values("after a clk reset");

    finish();
  end

endmodule
