// =============================================================================
// ftr_rpt_irq.sv
// Interrupt events, status and enable
// =============================================================================

module ftr_rpt_irq
  import ftr_pkg::*;
#(
    parameter int LINKS = 2
) (
    input logic clk,
    input logic rst_n,

    // event sources
    input logic             locked,
    input logic             holdover,
    input logic             failover,
    input logic             active_link,
    input logic [LINKS-1:0] link_up,
    input logic             jump,
    input logic             overflow,
    input logic             sync_slip,

    // register access
    input  logic             clear_valid,
    input  logic [IRQ_W-1:0] clear,
    input  logic             enable_valid,
    input  logic [IRQ_W-1:0] enable_data,
    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  // ===========================================================================
  // Edge detection
  // ===========================================================================

  logic             locked_q;
  logic             holdover_q;
  logic             failover_q;
  logic             active_link_q;
  logic [LINKS-1:0] link_up_q;
  logic [IRQ_W-1:0] events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q      <= 1'b0;
      holdover_q    <= 1'b0;
      failover_q    <= 1'b0;
      active_link_q <= 1'b0;
      link_up_q     <= '0;
      events        <= '0;
    end else begin
      locked_q              <= locked;
      holdover_q            <= holdover;
      failover_q            <= failover;
      active_link_q         <= active_link;
      link_up_q             <= link_up;
      events[IRQ_LOCK]      <= locked && !locked_q;
      events[IRQ_UNLOCK]    <= !locked && locked_q;
      events[IRQ_HOLDOVER]  <= holdover && !holdover_q;
      events[IRQ_FAILOVER]  <= (failover && !failover_q) || (active_link != active_link_q);
      events[IRQ_LINK_DOWN] <= |(link_up_q & ~link_up);
      events[IRQ_JUMP]      <= jump;
      events[IRQ_OVERFLOW]  <= overflow;
      events[IRQ_SYNC_SLIP] <= sync_slip;
    end
  end

  // ===========================================================================
  // Status and enable
  // ===========================================================================

  // An event in the cycle of a clearing write sets its bit again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= (status & ~(clear_valid ? clear : '0)) | events;
      if (enable_valid) begin
        enable <= enable_data;
      end
      irq <= |(status & enable);
    end
  end

endmodule
