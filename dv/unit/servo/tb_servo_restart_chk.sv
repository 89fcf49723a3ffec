// =============================================================================
// tb_servo_restart_chk.sv
// Stamp and restart checks bound into ftr_tdelay
// =============================================================================

module tb_servo_restart_chk (
    input logic clk,
    input logic rst_n,
    input logic rx_delimiter,
    input logic rx_term_valid,
    input logic jump,
    input logic restart
);

  // ===========================================================================
  // Receive stamp pipeline
  // ===========================================================================

  a_rx_stamp_after_delimiter :
  assert property (@(posedge clk) disable iff (!rst_n) rx_term_valid |-> $past(rx_delimiter, 2));

  // ===========================================================================
  // Restart of the delay window
  // ===========================================================================

  a_restart_after_jump :
  assert property (@(posedge clk) disable iff (!rst_n) jump |=> restart);

  a_restart_only_after_jump :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> $past(jump));

endmodule

bind ftr_tdelay tb_servo_restart_chk u_restart_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_delimiter (frame.rx_delimiter),
    .rx_term_valid(rx_term_valid_q),
    .jump         (ts.jump),
    .restart      (xchg.restart)
);
