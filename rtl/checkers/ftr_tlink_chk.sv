// =============================================================================
// ftr_tlink_chk.sv
// Link framer and deframer assertions
// =============================================================================

module ftr_tlink_chk (
    input logic clk,
    input logic rst_n,
    input logic rx_strobe,
    input logic tx_strobe,
    input logic rx_delimiter,
    input logic rx_frame,
    input logic rx_drop,
    input logic tx_delimiter,
    input logic link_up,
    input logic enable
);

  logic open_q;
  logic delimiter_q;

  // Frame and drop are registered, so the delimiter is delayed to line up with them. A drop for
  // a delimiter that broke into a frame comes with the delayed delimiter of the new frame.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      delimiter_q <= 1'b0;
    end else begin
      delimiter_q <= rx_delimiter;
      if (delimiter_q) begin
        open_q <= 1'b1;
      end else if (rx_frame || rx_drop) begin
        open_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_frame_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_frame && rx_drop));

  a_frame_after_delimiter :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame |-> open_q);

  a_rx_delimiter_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) rx_delimiter |-> rx_strobe);

  a_tx_delimiter_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) tx_delimiter |-> tx_strobe);

  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame |=> !rx_frame);

  a_up_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(link_up) |-> rx_frame);

  a_disabled_down :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !link_up);

endmodule

bind ftr_tlink ftr_tlink_chk u_tlink_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_strobe   (rx_strobe),
    .tx_strobe   (tx_strobe),
    .rx_delimiter(frame.rx_delimiter),
    .rx_frame    (frame.rx_frame),
    .rx_drop     (frame.rx_drop),
    .tx_delimiter(frame.tx_delimiter),
    .link_up     (frame.link_up),
    .enable      (enable)
);
