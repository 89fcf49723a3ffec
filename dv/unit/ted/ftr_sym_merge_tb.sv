// =============================================================================
// ftr_sym_merge_tb.sv
// Lane merge order, markers and backpressure
// =============================================================================

`timescale 1ns / 1ps

module ftr_sym_merge_tb;
  import ftr_pkg::*;

  localparam int SYMBOLS = 4000;

  string name;
  int    seed;
  int    errors;
  int    stall;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;

  always #1.302 clk = ~clk;

  ftr_sym_if lane[LANES] ();

  logic                           m_tvalid;
  logic                           m_tready;
  logic [         2*SAMPLE_W-1:0] m_tdata;
  logic [TAG_W+CHANNEL_FIELD_W:0] m_tuser;
  logic                           m_tlast;

  ftr_sym_merge u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane0   (lane[0]),
      .lane1   (lane[1]),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata (m_tdata),
      .m_tuser (m_tuser),
      .m_tlast (m_tlast)
  );

  // ===========================================================================
  // Sources: symbol k of lane l carries channel 2 (k % 8) + l and data k
  // ===========================================================================

  function automatic symbol_t make_symbol(int lane_index, int k);
    symbol_t symbol;
    symbol.channel = CHANNEL_W'(2 * (k % 8) + lane_index);
    symbol.tag = TAG_W'(k / 8);
    symbol.first = (k % 5) == 0;
    symbol.last = (k % 5) == 4;
    symbol.iq = '{q: SAMPLE_W'(-k), i: SAMPLE_W'(k)};
    return symbol;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_source
    int sent;

    always @(posedge clk) begin
      if (!rst_n) begin
        sent <= 0;
        lane[l].valid <= 1'b0;
      end else begin
        if (lane[l].valid && lane[l].ready) begin
          sent <= sent + 1;
        end
        if (!lane[l].valid || lane[l].ready) begin
          lane[l].valid  <= ((lane[l].valid && lane[l].ready) ? sent + 1 : sent) < SYMBOLS
              && ($urandom % 4 != 0);
          lane[l].symbol <= make_symbol(l, (lane[l].valid && lane[l].ready) ? sent + 1 : sent);
        end
      end
    end
  end

  // ===========================================================================
  // Sink
  // ===========================================================================

  int received[LANES];

  always @(posedge clk) begin
    m_tready <= ($urandom % 100) >= stall;
  end

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      int      l;
      symbol_t expected;
      l = int'(m_tuser[TAG_W]);
      expected = make_symbol(l, received[l]);
      if (m_tdata != expected.iq || m_tlast != expected.last
          || m_tuser != {expected.first, CHANNEL_FIELD_W'(expected.channel), expected.tag}) begin
        $error("lane %0d symbol %0d: data %h user %h last %0b", l, received[l], m_tdata, m_tuser,
               m_tlast);
        errors++;
      end
      received[l]++;
    end
  end

  initial begin
    errors   = 0;
    received = '{default: 0};
    if (!$value$plusargs("name=%s", name)) name = "sym_merge";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("stall=%d", stall)) stall = 30;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      while (received[0] != SYMBOLS || received[1] != SYMBOLS) begin
        @(posedge clk);
      end
      begin
        repeat (40 * SYMBOLS) @(posedge clk);
        $error("watchdog: received %0d and %0d", received[0], received[1]);
        errors++;
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);
    if (m_tvalid) begin
      $error("extra symbol after the end");
      errors++;
    end
    $display("%s %s", (errors == 0) ? "PASS" : "FAIL", name);
    $finish;
  end

endmodule
