// =============================================================================
// ftr_gate_xcheck.sv
// Known outputs after reset in netlist runs
// =============================================================================

module ftr_gate_xcheck
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pclk,
    input logic                           presetn,
    input logic [              LINKS-1:0] link_tx_bit,
    input logic                           s_sample_tready,
    input logic                           s_grant_tready,
    input logic                           m_sym_tvalid,
    input logic [         2*SAMPLE_W-1:0] m_sym_tdata,
    input logic [TAG_W+CHANNEL_FIELD_W:0] m_sym_tuser,
    input logic                           m_sym_tlast,
    input logic                           m_rpt_tvalid,
    input logic [           REPORT_W-1:0] m_rpt_tdata,
    input logic [             TICK_W-1:0] ts_tick,
    input logic [             FRAC_W-1:0] ts_frac,
    input logic [           CHANNELS-1:0] sym_strobe,
    input logic [           CHANNELS-1:0] minislot_strobe,
    input logic                           ts_locked,
    input logic                           ts_holdover,
    input logic                           ts_active_link,
    input logic                           irq,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [         APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr
);

  localparam int REPORTED = 8;

  int clk_checked;
  int pclk_checked;
  int unknown;
  int unknown_at_start = -1;

  task automatic flag(input string name);
    unknown++;
    if (unknown <= REPORTED) $error("xcheck: %s unknown at %0t", name, $time);
  endtask

  // =============================================================================
  // Core clock outputs
  // =============================================================================

  // Outputs without a valid are checked on every edge out of reset, and the rest while valid. The
  // unknown outputs at the first edge show that the netlist starts from X.
  always @(posedge clk) begin
    if (unknown_at_start < 0) begin
      unknown_at_start = $countbits(
          {
            link_tx_bit,
            s_sample_tready,
            s_grant_tready,
            m_sym_tvalid,
            m_rpt_tvalid,
            ts_tick,
            ts_frac,
            sym_strobe,
            minislot_strobe,
            ts_locked,
            ts_holdover,
            ts_active_link,
            irq
          },
          'x
      );
    end
    if (rst_n === 1'b1) begin
      clk_checked++;
      if ($isunknown(link_tx_bit)) flag("link_tx_bit");
      if ($isunknown(s_sample_tready)) flag("s_sample_tready");
      if ($isunknown(s_grant_tready)) flag("s_grant_tready");
      if ($isunknown(m_sym_tvalid)) flag("m_sym_tvalid");
      if ($isunknown(m_rpt_tvalid)) flag("m_rpt_tvalid");
      if ($isunknown(ts_tick)) flag("ts_tick");
      if ($isunknown(ts_frac)) flag("ts_frac");
      if ($isunknown(sym_strobe)) flag("sym_strobe");
      if ($isunknown(minislot_strobe)) flag("minislot_strobe");
      if ($isunknown(ts_locked)) flag("ts_locked");
      if ($isunknown(ts_holdover)) flag("ts_holdover");
      if ($isunknown(ts_active_link)) flag("ts_active_link");
      if ($isunknown(irq)) flag("irq");
      if (m_sym_tvalid === 1'b1 && $isunknown({m_sym_tdata, m_sym_tuser, m_sym_tlast})) begin
        flag("m_sym_tdata, m_sym_tuser or m_sym_tlast");
      end
      if (m_rpt_tvalid === 1'b1 && $isunknown(m_rpt_tdata)) flag("m_rpt_tdata");
    end
  end

  // =============================================================================
  // Register port
  // =============================================================================

  always @(posedge pclk) begin
    if (presetn === 1'b1) begin
      pclk_checked++;
      if ($isunknown(pready)) flag("pready");
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
        if ($isunknown(pslverr)) flag("pslverr");
        if (pwrite === 1'b0 && $isunknown(prdata)) flag("prdata");
      end
    end
  end

  // =============================================================================
  // Summary
  // =============================================================================

  final begin
    $display("xcheck: %0d unknown output bits at the first edge", unknown_at_start);
    $display("xcheck: %0d clk and %0d pclk edges out of reset, %0d unknown outputs", clk_checked,
             pclk_checked, unknown);
    if (clk_checked == 0 || pclk_checked == 0) $error("xcheck: no edge out of reset was checked");
  end

endmodule

bind ftr_tb_top ftr_gate_xcheck #(
    .CHANNELS(CHANNELS),
    .LINKS   (LINKS)
) u_gate_xcheck (.*);
