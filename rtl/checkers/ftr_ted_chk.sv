// =============================================================================
// ftr_ted_chk.sv
// Assertions on the detector output FIFOs and summaries
// =============================================================================

module ftr_ted_chk
  import ftr_pkg::*;
#(
    parameter int LANE_CHANNELS = 16,
    parameter int LC_W          = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         symbol_push,
    input logic                         symbol_room,
    input logic                         summary_push,
    input logic                         summary_room,
    input logic                         sym_valid,
    input logic                         sym_ready,
    input symbol_t                      sym_symbol,
    input logic                         sum_valid,
    input logic                         sum_ready,
    input summary_t                     sum_summary,
    input logic                         start_valid,
    input logic     [         LC_W-1:0] start_lc,
    input logic     [LANE_CHANNELS-1:0] pending,
    input logic                         last_valid,
    input logic     [         LC_W-1:0] last_lc,
    input logic                         sum_read_valid,
    input logic     [         LC_W-1:0] sum_read_lc,
    input logic                         load_read_valid,
    input logic     [         LC_W-1:0] load_read_lc,
    input logic                         low_write_valid,
    input logic     [         LC_W-1:0] low_write_lc,
    input logic                         high_write_valid,
    input logic     [         LC_W-1:0] high_write_lc,
    input logic                         divide_valid,
    input logic     [         LC_W-1:0] divide_lc,
    input logic                         inverse_valid,
    input logic     [         LC_W-1:0] inverse_lc,
    input logic                         inverse_range,
    input logic                         inverse_start,
    input logic                         offset_read_valid,
    input logic     [         LC_W-1:0] offset_read_lc
);

  // ===========================================================================
  // Credits keep the FIFOs from overflowing
  // ===========================================================================

  a_symbol_room :
  assert property (@(posedge clk) disable iff (!rst_n) symbol_push |-> symbol_room);

  a_summary_room :
  assert property (@(posedge clk) disable iff (!rst_n) summary_push |-> summary_room);

  // ===========================================================================
  // Stream handshakes
  // ===========================================================================

  // The reset edge is left out by rst_n in the antecedent, because disable iff sees the new value
  // in the cycle that reset ends, and after a one-cycle reset that edge still samples the state
  // from before the reset.
  a_sym_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sym_valid && !sym_ready |=> sym_valid && $stable(
      sym_symbol
  ));

  a_sum_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sum_valid && !sum_ready |=> sum_valid && $stable(
      sum_summary
  ));

  // ===========================================================================
  // One summary per burst
  // ===========================================================================

  a_start_after_summary :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !pending[start_lc]);

  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> !pending[last_lc]);


  // ===========================================================================
  // Preamble sums read after the last write of the channel's symbol before
  // ===========================================================================

  a_sum_read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_read_valid |-> !(low_write_valid && (low_write_lc == sum_read_lc))
      && !(high_write_valid && (high_write_lc == sum_read_lc)));

  a_load_read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_read_valid |-> !(low_write_valid && (low_write_lc == load_read_lc))
      && !(high_write_valid && (high_write_lc == load_read_lc)));

  // ===========================================================================
  // One divider for both inverses of a job
  // ===========================================================================

  // Requests follow the job start by a fixed delay, and the second request of a
  // job goes in the cycle after its first.
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |=> !start_valid);

  logic [LANE_CHANNELS-1:0] range_due;
  logic [LANE_CHANNELS-1:0] start_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_due <= '0;
      start_due <= '0;
    end else begin
      if (divide_valid) begin
        range_due[divide_lc] <= 1'b1;
        start_due[divide_lc] <= 1'b1;
      end
      if (inverse_valid && inverse_range) begin
        range_due[inverse_lc] <= 1'b0;
      end
      if (inverse_valid && inverse_start) begin
        start_due[inverse_lc] <= 1'b0;
      end
    end
  end

  a_range_inverse_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_read_valid |-> !range_due[load_read_lc]);

  a_start_inverse_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_read_valid |-> !start_due[offset_read_lc]);

endmodule

bind ftr_ted ftr_ted_chk #(
    .LANE_CHANNELS(LANE_CHANNELS),
    .LC_W         (LC_W)
) u_ted_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .symbol_push      (symbol_push),
    .symbol_room      (symbol_room),
    .summary_push     (summary_valid),
    .summary_room     (summary_room),
    .sym_valid        (sym.valid),
    .sym_ready        (sym.ready),
    .sym_symbol       (sym.symbol),
    .sum_valid        (sum.valid),
    .sum_ready        (sum.ready),
    .sum_summary      (sum.summary),
    .start_valid      (derot.start_valid),
    .start_lc         (start_lc),
    .pending          (pending),
    .last_valid       (stage_valid[5] && stage_token[5].last),
    .last_lc          (stage_token[5].lc),
    .sum_read_valid   (stage_valid[3]),
    .sum_read_lc      (stage_token[3].lc),
    .load_read_valid  (stage_valid[1] && stage_token[1].pre_last),
    .load_read_lc     (stage_token[1].lc),
    .low_write_valid  (u_range.sum_low_enable),
    .low_write_lc     (stage_token[4].lc),
    .high_write_valid (u_range.high_q.enable),
    .high_write_lc    (u_range.high_q.lc),
    .divide_valid     (u_range.request_valid),
    .divide_lc        (u_range.first_lc),
    .inverse_valid    (u_range.inverse_valid),
    .inverse_lc       (u_range.inverse_user.lc),
    .inverse_range    (u_range.inverse_user.range),
    .inverse_start    (u_range.inverse_user.start),
    .offset_read_valid(u_range.o0_valid),
    .offset_read_lc   (u_range.o0_lc)
);
