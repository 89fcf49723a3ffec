// =============================================================================
// ftr_rpt_chk.sv
// Assertions for the report unit and APB bridge
// =============================================================================

module ftr_rpt_chk
  import ftr_pkg::*;
#(
    parameter int CHANNELS   = 32,
    parameter int FIFO_DEPTH = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pclk,
    input logic                presetn,
    input logic                psel,
    input logic                penable,
    input logic                pready,
    input logic                pslverr,
    input logic                op_valid,
    input logic                op_done,
    input logic                sum0_valid,
    input logic                sum0_ready,
    input logic                sum1_valid,
    input logic                sum1_ready,
    input logic                m_tvalid,
    input logic                m_tready,
    input logic [REPORT_W-1:0] m_tdata,
    input logic                done_valid,
    input logic                stats_read_valid,
    input logic                stats_read_done
);

  // ===========================================================================
  // APB completer
  // ===========================================================================

  property p_ready_in_access;
    @(posedge pclk) disable iff (!presetn) pready |-> psel && penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  property p_error_with_ready;
    @(posedge pclk) disable iff (!presetn) pslverr |-> pready;
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready);

  property p_ready_one_cycle;
    @(posedge pclk) disable iff (!presetn) pready |=> !pready;
  endproperty
  a_ready_one_cycle :
  assert property (p_ready_one_cycle);

  // ===========================================================================
  // Register operations
  // ===========================================================================

  logic op_open;
  logic stats_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_open    <= 1'b0;
      stats_open <= 1'b0;
    end else begin
      if (op_valid) begin
        op_open <= 1'b1;
      end else if (op_done) begin
        op_open <= 1'b0;
      end
      if (stats_read_valid) begin
        stats_open <= 1'b1;
      end else if (stats_read_done) begin
        stats_open <= 1'b0;
      end
    end
  end

  property p_one_op;
    @(posedge clk) disable iff (!rst_n) op_valid |-> !op_open;
  endproperty
  a_one_op :
  assert property (p_one_op);

  property p_done_after_op;
    @(posedge clk) disable iff (!rst_n) op_done |-> op_open;
  endproperty
  a_done_after_op :
  assert property (p_done_after_op);

  property p_one_stats_read;
    @(posedge clk) disable iff (!rst_n) stats_read_valid |-> !stats_open;
  endproperty
  a_one_stats_read :
  assert property (p_one_stats_read);

  property p_stats_done_after_read;
    @(posedge clk) disable iff (!rst_n) stats_read_done |-> stats_open;
  endproperty
  a_stats_done_after_read :
  assert property (p_stats_done_after_read);

  // Four pipeline cycles, plus one cycle for each held event of another channel.
  localparam int STATS_READ_CYCLES = CHANNELS + 3;

  // The reset edge is left out by rst_n in the antecedent, because disable iff sees the new value
  // in the cycle that reset ends, and after a one-cycle reset that edge still samples the state
  // from before the reset.
  property p_stats_read_bound;
    @(posedge clk) disable iff (!rst_n)
        rst_n && stats_read_valid |-> ##[1:STATS_READ_CYCLES] stats_read_done;
  endproperty
  a_stats_read_bound :
  assert property (p_stats_read_bound);

  // ===========================================================================
  // Summaries and report FIFO
  // ===========================================================================

  localparam int HELD_W = $clog2(FIFO_DEPTH + 2);

  logic              accept;
  logic              sent;
  logic [HELD_W-1:0] held;

  assign accept = (sum0_valid && sum0_ready) || (sum1_valid && sum1_ready);
  assign sent   = m_tvalid && m_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(accept) - HELD_W'(sent);
    end
  end

  property p_one_lane;
    @(posedge clk) disable iff (!rst_n) !(sum0_ready && sum1_ready);
  endproperty
  a_one_lane :
  assert property (p_one_lane);

  property p_fifo_bound;
    @(posedge clk) disable iff (!rst_n) held <= HELD_W'(FIFO_DEPTH);
  endproperty
  a_fifo_bound :
  assert property (p_fifo_bound);

  property p_report_from_summary;
    @(posedge clk) disable iff (!rst_n) m_tvalid |-> held != '0;
  endproperty
  a_report_from_summary :
  assert property (p_report_from_summary);

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) rst_n && m_tvalid && !m_tready |=> m_tvalid && $stable(
        m_tdata
    );
  endproperty
  a_valid_held :
  assert property (p_valid_held);

  property p_report_zero_field;
    @(posedge clk) disable iff (!rst_n) m_tvalid |-> m_tdata[REPORT_W-1-:16] == '0;
  endproperty
  a_report_zero_field :
  assert property (p_report_zero_field);

  // ===========================================================================
  // Completions
  // ===========================================================================

  property p_done_per_report;
    @(posedge clk) disable iff (!rst_n) rst_n && sent |=> done_valid;
  endproperty
  a_done_per_report :
  assert property (p_done_per_report);

  property p_report_per_done;
    @(posedge clk) disable iff (!rst_n) done_valid |-> $past(
        sent
    );
  endproperty
  a_report_per_done :
  assert property (p_report_per_done);

endmodule

bind ftr_rpt ftr_rpt_chk #(
    .CHANNELS(CHANNELS)
) u_ftr_rpt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pclk            (pclk),
    .presetn         (presetn),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .op_valid        (op_valid),
    .op_done         (op_done),
    .sum0_valid      (sum0.valid),
    .sum0_ready      (sum0.ready),
    .sum1_valid      (sum1.valid),
    .sum1_ready      (sum1.ready),
    .m_tvalid        (m_tvalid),
    .m_tready        (m_tready),
    .m_tdata         (m_tdata),
    .done_valid      (done.valid),
    .stats_read_valid(stats_read_valid),
    .stats_read_done (stats_read_done)
);
