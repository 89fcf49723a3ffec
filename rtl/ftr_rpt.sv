// =============================================================================
// ftr_rpt.sv
// Ranging arithmetic, reports and register file
// =============================================================================

module ftr_rpt
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     pclk,
    input  logic                                     presetn,
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic                    [APB_ADDR_W-1:0] paddr,
    input  logic                    [APB_DATA_W-1:0] pwdata,
    input  logic                    [           3:0] pstrb,
    input  logic                    [           2:0] pprot,
    output logic                    [APB_DATA_W-1:0] prdata,
    output logic                                     pready,
    output logic                                     pslverr,
    output logic                                     m_tvalid,
    input  logic                                     m_tready,
    output logic                    [  REPORT_W-1:0] m_tdata,
    output logic                                     irq,
           ftr_cfg_if.regs                           cfg,
           ftr_ts_if.sink                            ts,
           ftr_sum_if.rpt                            sum0,
           ftr_sum_if.rpt                            sum1,
           ftr_done_if.rpt                           done,
           ftr_link_status_if.regs                   link0,
           ftr_link_status_if.regs                   link1,
           ftr_servo_status_if.regs                  servo_status,
           ftr_anchor_if.regs                        anchor,
           ftr_level_if.regs                         level
);

  // ===========================================================================
  // APB bridge
  // ===========================================================================

  logic                  op_valid;
  logic                  op_write;
  logic [APB_ADDR_W-1:0] op_addr;
  logic [APB_DATA_W-1:0] op_wdata;
  logic [           3:0] op_strb;
  logic                  op_done;
  logic [APB_DATA_W-1:0] op_rdata;
  logic                  op_error;

  ftr_rpt_apb u_apb (
      .pclk    (pclk),
      .presetn (presetn),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .clk     (clk),
      .rst_n   (rst_n),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_addr (op_addr),
      .op_wdata(op_wdata),
      .op_strb (op_strb),
      .op_done (op_done),
      .op_rdata(op_rdata),
      .op_error(op_error)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [    IRQ_W-1:0] irq_status;
  logic [    IRQ_W-1:0] irq_enable;
  logic                 irq_clear_valid;
  logic [    IRQ_W-1:0] irq_clear;
  logic                 irq_enable_valid;
  logic [    IRQ_W-1:0] irq_enable_data;
  logic                 stats_clear;
  logic                 stats_read_valid;
  logic [CHANNEL_W-1:0] stats_read_channel;
  logic [          2:0] stats_read_counter;
  logic                 stats_read_done;
  logic [         63:0] stats_read_value;

  ftr_rpt_regs #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .op_valid          (op_valid),
      .op_write          (op_write),
      .op_addr           (op_addr),
      .op_wdata          (op_wdata),
      .op_strb           (op_strb),
      .op_done           (op_done),
      .op_rdata          (op_rdata),
      .op_error          (op_error),
      .cfg               (cfg),
      .ts_now            (ts.now),
      .servo_status      (servo_status),
      .link0             (link0),
      .link1             (link1),
      .stray             (level.stray),
      .irq_status        (irq_status),
      .irq_enable        (irq_enable),
      .irq_clear_valid   (irq_clear_valid),
      .irq_clear         (irq_clear),
      .irq_enable_valid  (irq_enable_valid),
      .irq_enable_data   (irq_enable_data),
      .stats_clear       (stats_clear),
      .stats_read_valid  (stats_read_valid),
      .stats_read_channel(stats_read_channel),
      .stats_read_counter(stats_read_counter),
      .stats_read_done   (stats_read_done),
      .stats_read_value  (stats_read_value)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [LINKS-1:0] link_up;

  assign link_up[0] = link0.up;
  if (LINKS > 1) begin : g_link1_up
    assign link_up[LINKS-1] = link1.up;
  end

  ftr_rpt_irq #(
      .LINKS(LINKS)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .locked      (servo_status.locked),
      .holdover    (servo_status.holdover),
      .failover    (servo_status.failover),
      .active_link (servo_status.active_link),
      .link_up     (link_up),
      .jump        (ts.jump),
      .overflow    (level.overflow),
      .sync_slip   (anchor.slip),
      .clear_valid (irq_clear_valid),
      .clear       (irq_clear),
      .enable_valid(irq_enable_valid),
      .enable_data (irq_enable_data),
      .status      (irq_status),
      .enable      (irq_enable),
      .irq         (irq)
  );

  // ===========================================================================
  // Reports
  // ===========================================================================

  logic                 sent_valid;
  logic [CHANNEL_W-1:0] sent_channel;
  logic [  FLAGS_W-1:0] sent_flags;

  ftr_rpt_range u_range (
      .clk         (clk),
      .rst_n       (rst_n),
      .sum0        (sum0),
      .sum1        (sum1),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .sent_valid  (sent_valid),
      .sent_channel(sent_channel),
      .sent_flags  (sent_flags)
  );

  assign done.valid   = sent_valid;
  assign done.channel = sent_channel;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  ftr_rpt_stats #(
      .CHANNELS(CHANNELS)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (stats_clear),
      .grant_valid     (done.accepted),
      .grant_channel   (done.accepted_channel),
      .report_valid    (sent_valid),
      .report_channel  (sent_channel),
      .report_flags    (sent_flags),
      .overflow_valid  (level.overflow),
      .overflow_channel(level.overflow_channel),
      .slip_valid      (anchor.slip),
      .slip_channel    (anchor.slip_channel),
      .read_valid      (stats_read_valid),
      .read_channel    (stats_read_channel),
      .read_counter    (stats_read_counter),
      .read_done       (stats_read_done),
      .read_value      (stats_read_value)
  );

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{pprot, ts.jump_amount, ts.epoch, servo_status.jumped};

endmodule
