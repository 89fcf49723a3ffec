// =============================================================================
// ftr_top.sv
// Fafe-TR upstream burst timing subsystem top level
// =============================================================================

module ftr_top
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS = 2
) (
    // core clock and reset
    input logic clk,
    input logic rst_n,

    // register clock and reset
    input logic pclk,
    input logic presetn,

    // timing links
    input  logic [             LINKS-1:0] link_rx_strobe,
    input  logic [             LINKS-1:0] link_rx_bit,
    input  logic [LINKS*LINK_PHASE_W-1:0] link_rx_phase,
    input  logic [             LINKS-1:0] link_tx_strobe,
    output logic [             LINKS-1:0] link_tx_bit,
    input  logic [LINKS*LINK_PHASE_W-1:0] link_tx_phase,

    // samples
    input  logic                  s_sample_tvalid,
    output logic                  s_sample_tready,
    input  logic [2*SAMPLE_W-1:0] s_sample_tdata,
    input  logic [   CHANNEL_W:0] s_sample_tuser,

    // grants
    input  logic                     s_grant_tvalid,
    output logic                     s_grant_tready,
    input  logic [GRANT_TDATA_W-1:0] s_grant_tdata,

    // soft symbols
    output logic                           m_sym_tvalid,
    input  logic                           m_sym_tready,
    output logic [         2*SAMPLE_W-1:0] m_sym_tdata,
    output logic [TAG_W+CHANNEL_FIELD_W:0] m_sym_tuser,
    output logic                           m_sym_tlast,

    // reports
    output logic                m_rpt_tvalid,
    input  logic                m_rpt_tready,
    output logic [REPORT_W-1:0] m_rpt_tdata,

    // timestamp and strobes
    output logic [  TICK_W-1:0] ts_tick,
    output logic [  FRAC_W-1:0] ts_frac,
    output logic [CHANNELS-1:0] sym_strobe,
    output logic [CHANNELS-1:0] minislot_strobe,

    // status
    output logic ts_locked,
    output logic ts_holdover,
    output logic ts_active_link,
    output logic irq,

    // APB4 registers
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) cfg ();
  ftr_ts_if ts ();
  ftr_nco_if nco ();
  ftr_servo_status_if servo_status ();
  ftr_xchg_if xchg[LINKS_MAX] ();
  ftr_link_status_if link_status[LINKS_MAX] ();

  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_beat_if raw ();
  ftr_beat_if filtered ();
  ftr_win_if win ();
  ftr_done_if done ();

  ftr_job_if job[LANES] ();
  ftr_ring_if ring[LANES] ();
  ftr_sum_if sum[LANES] ();
  ftr_sym_if sym[LANES] ();

  // ===========================================================================
  // Timing half
  // ===========================================================================

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    ftr_frame_if frame ();
    delay_cfg_t delay_cfg;

    assign delay_cfg.asymmetry    = cfg.asymmetry[link];
    assign delay_cfg.delay_margin = cfg.delay_margin;

    ftr_tlink u_tlink (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_strobe(link_rx_strobe[link]),
        .rx_bit   (link_rx_bit[link]),
        .rx_phase (link_rx_phase[link*LINK_PHASE_W+:LINK_PHASE_W]),
        .tx_strobe(link_tx_strobe[link]),
        .tx_bit   (link_tx_bit[link]),
        .tx_phase (link_tx_phase[link*LINK_PHASE_W+:LINK_PHASE_W]),
        .cfg      (cfg.link[link]),
        .frame    (frame),
        .status   (link_status[link])
    );

    ftr_tdelay u_tdelay (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (delay_cfg),
        .ts   (ts),
        .frame(frame),
        .xchg (xchg[link])
    );
  end

  // Absent second link reads as down and idle.
  for (genvar link = LINKS; link < LINKS_MAX; link++) begin : g_no_link
    assign xchg[link].valid                 = 1'b0;
    assign xchg[link].offset                = '0;
    assign xchg[link].delay                 = '0;
    assign xchg[link].clean                 = 1'b0;
    assign xchg[link].link_up               = 1'b0;
    assign link_status[link].up             = 1'b0;
    assign link_status[link].frames         = '0;
    assign link_status[link].crc_errors     = '0;
    assign link_status[link].framing_errors = '0;
    assign link_status[link].missing        = '0;
    assign link_status[link].tod            = '0;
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
      .status(servo_status)
  );

  ftr_tbase #(
      .CHANNELS(CHANNELS)
  ) u_tbase (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .nco            (nco),
      .ts             (ts),
      .anchor         (anchor),
      .conv           (conv),
      .rate           (rate),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe)
  );

  // ===========================================================================
  // Burst front end
  // ===========================================================================

  ftr_ingest #(
      .CHANNELS(CHANNELS)
  ) u_ingest (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_sample_tvalid),
      .s_tready(s_sample_tready),
      .s_tdata (s_sample_tdata),
      .s_tuser (s_sample_tuser),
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

  ftr_pdet #(
      .CHANNELS(CHANNELS)
  ) u_pdet (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .filtered(filtered),
      .win     (win)
  );

  ftr_grant #(
      .CHANNELS(CHANNELS)
  ) u_grant (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_grant_tvalid),
      .s_tready(s_grant_tready),
      .s_tdata (s_grant_tdata),
      .cfg     (cfg),
      .ts      (ts),
      .anchor  (anchor),
      .conv    (conv),
      .rate    (rate),
      .level   (level),
      .win     (win),
      .job0    (job[0]),
      .job1    (job[1]),
      .done    (done)
  );

  // ===========================================================================
  // Demodulator lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ftr_farrow_if farrow ();
    ftr_derot_if derot ();
    ftr_loop_if loop ();

    ftr_interp #(
        .LANE    (lane),
        .CHANNELS(CHANNELS)
    ) u_interp (
        .clk   (clk),
        .rst_n (rst_n),
        .cfg   (cfg),
        .ts    (ts),
        .level (level),
        .job   (job[lane]),
        .ring  (ring[lane]),
        .farrow(farrow),
        .loop  (loop),
        .rate  (rate)
    );

    ftr_carrier #(
        .LANE    (lane),
        .CHANNELS(CHANNELS)
    ) u_carrier (
        .clk   (clk),
        .rst_n (rst_n),
        .farrow(farrow),
        .derot (derot)
    );

    ftr_ted #(
        .LANE    (lane),
        .CHANNELS(CHANNELS)
    ) u_ted (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .derot(derot),
        .loop (loop),
        .sym  (sym[lane]),
        .sum  (sum[lane])
    );
  end

  ftr_sym_merge u_sym_merge (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane0   (sym[0]),
      .lane1   (sym[1]),
      .m_tvalid(m_sym_tvalid),
      .m_tready(m_sym_tready),
      .m_tdata (m_sym_tdata),
      .m_tuser (m_sym_tuser),
      .m_tlast (m_sym_tlast)
  );

  // ===========================================================================
  // Reports and registers
  // ===========================================================================

  ftr_rpt #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_rpt (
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
      .m_tvalid    (m_rpt_tvalid),
      .m_tready    (m_rpt_tready),
      .m_tdata     (m_rpt_tdata),
      .irq         (irq),
      .cfg         (cfg),
      .ts          (ts),
      .sum0        (sum[0]),
      .sum1        (sum[1]),
      .done        (done),
      .link0       (link_status[0]),
      .link1       (link_status[1]),
      .servo_status(servo_status),
      .anchor      (anchor),
      .level       (level)
  );

  // ===========================================================================
  // Status outputs
  // ===========================================================================

  assign ts_tick        = ts.now.tick;
  assign ts_frac        = ts.now.frac;
  assign ts_locked      = servo_status.locked;
  assign ts_holdover    = servo_status.holdover;
  assign ts_active_link = servo_status.active_link;

endmodule
