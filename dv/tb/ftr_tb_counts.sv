// =============================================================================
// ftr_tb_counts.sv
// Per-channel grant and report counts at the ports
// =============================================================================

module ftr_tb_counts
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_grant_tvalid,
    input logic                     s_grant_tready,
    input logic [GRANT_TDATA_W-1:0] s_grant_tdata,
    input logic                     m_rpt_tvalid,
    input logic                     m_rpt_tready,
    input logic [     REPORT_W-1:0] m_rpt_tdata
);

  // Counters in the order of the statistics registers
  localparam int COUNTERS = 8;
  localparam int STAT_GRANTS = 0;
  localparam int STAT_REPORTS = 1;
  localparam int STAT_FOUND = 2;
  localparam int STAT_NO_ENERGY = 3;
  localparam int STAT_COLLISION = 4;
  localparam int STAT_TRUNCATED = 5;

  longint counts[CHANNELS][COUNTERS];

  // Reports with deadline set, which truncate without a ring overrun
  longint deadline_reports[CHANNELS];

  // A clk reset clears the statistics, so it clears the counts too
  always @(posedge clk) begin
    report_t report;
    grant_t  grant;
    int      channel;

    if (!rst_n) begin
      foreach (counts[c, t]) counts[c][t] = 0;
      foreach (deadline_reports[c]) deadline_reports[c] = 0;
    end else begin
      if (s_grant_tvalid === 1'b1 && s_grant_tready === 1'b1) begin
        grant   = grant_t'(s_grant_tdata);
        channel = int'(grant.channel) % CHANNELS;
        counts[channel][STAT_GRANTS]++;
      end
      if (m_rpt_tvalid === 1'b1 && m_rpt_tready === 1'b1) begin
        report  = report_t'(m_rpt_tdata);
        channel = int'(report.channel) % CHANNELS;
        counts[channel][STAT_REPORTS]++;
        if (report.flags[FLAG_FOUND]) counts[channel][STAT_FOUND]++;
        if (report.flags[FLAG_NO_ENERGY]) counts[channel][STAT_NO_ENERGY]++;
        if (report.flags[FLAG_COLLISION]) counts[channel][STAT_COLLISION]++;
        if (report.flags[FLAG_TRUNCATED]) counts[channel][STAT_TRUNCATED]++;
        if (report.flags[FLAG_DEADLINE]) deadline_reports[channel]++;
      end
    end
  end

  function automatic bit any_truncated();
    for (int c = 0; c < CHANNELS; c++) if (counts[c][STAT_TRUNCATED] > 0) return 1'b1;
    return 1'b0;
  endfunction

endmodule
