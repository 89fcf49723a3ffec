// =============================================================================
// ftr_deadline_time_chk.sv
// Assertions on the deadline time
// =============================================================================

module ftr_deadline_time_chk
  import ftr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input ts_t               ts_now,
    input logic              jump,
    input ts_t               jump_amount,
    input logic [TICK_W-1:0] deadline_now
);

  // ===========================================================================
  // Deadline time
  // ===========================================================================

  // Deadline time is the timestamp less every jump since reset, two cycles late, and holds in the
  // cycle after a jump. A jump therefore never moves it. The sum is kept here from the timestamp
  // port.
  ts_t               jumps_seen;
  ts_t               jumps_last;
  ts_t               time_last;
  ts_t               time_second;
  logic              jump_last;
  logic              jump_second;
  logic [TICK_W-1:0] deadline_last;
  logic [       2:0] deadline_armed;
  ts_t               time_less_jumps;

  always_ff @(posedge clk) begin
    time_last     <= ts_now;
    time_second   <= time_last;
    jump_last     <= jump;
    jump_second   <= jump_last;
    jumps_last    <= jumps_seen;
    deadline_last <= deadline_now;
    if (!rst_n) begin
      jumps_seen     <= '0;
      deadline_armed <= '0;
    end else begin
      deadline_armed <= {deadline_armed[1:0], 1'b1};
      if (jump) begin
        jumps_seen <= ts_t'(jumps_seen + jump_amount);
      end
    end
  end

  assign time_less_jumps = ts_t'(time_second - jumps_last);

`ifdef FORMAL
  // The proof reads a clocked assertion of one expression only. These are the same two
  // properties in that form.
  a_deadline_time_follows :
  assert property (@(posedge clk) !rst_n || !deadline_armed[2] || jump_second
                   || deadline_now == time_less_jumps.tick);

  a_deadline_time_holds :
  assert property (@(posedge clk) !rst_n || !deadline_armed[2] || !jump_second
                   || deadline_now == deadline_last);
`else
  a_deadline_time_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      deadline_armed[2] && !jump_second |-> deadline_now == time_less_jumps.tick);

  a_deadline_time_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      deadline_armed[2] && jump_second |-> deadline_now == deadline_last);
`endif

endmodule

bind ftr_deadline_time ftr_deadline_time_chk u_deadline_time_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ts_now      (ts.now),
    .jump        (ts.jump),
    .jump_amount (ts.jump_amount),
    .deadline_now(deadline_now)
);
