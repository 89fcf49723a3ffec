// =============================================================================
// ftr_interp_chk.sv
// Assertions on the scheduler, prefetch and loop write-back
// =============================================================================

module ftr_interp_chk
  import ftr_pkg::*;
#(
    parameter int LANE          = 0,
    parameter int CHANNELS      = 32,
    parameter int LANE_CHANNELS = 16,
    parameter int LC_W          = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [LANE_CHANNELS-1:0]               active,
    input logic [LANE_CHANNELS-1:0]               in_flight,
    input logic [LANE_CHANNELS-1:0]               resume_wait,
    input logic                                   resume_valid,
    input logic [    CHANNEL_W-1:0]               resume_channel,
    input logic                                   issue_take,
    input logic [         LC_W-1:0]               issue_lc,
    input logic                                   loop_valid,
    input logic                                   loop_free,
    input logic [             31:0]               loop_step,
    input logic [    CHANNEL_W-1:0]               loop_channel,
    input logic [              7:0]               loop_advance,
    input logic                                   ring_req_valid,
    input logic                                   ring_req_ready,
    input logic [    CHANNEL_W-1:0]               ring_req_channel,
    input logic [        IDX_W-1:0]               ring_req_index,
    input logic                                   ring_resp_valid,
    input logic                                   fetch_fifo_valid,
    input logic                                   back_valid_q,
    input logic [         LC_W-1:0]               back_lc_q,
    input logic [LANE_CHANNELS-1:0]               zero_mode,
    input logic [LANE_CHANNELS-1:0]               deadline_hit,
    input logic [LANE_CHANNELS-1:0]               boundary_hit,
    input logic [LANE_CHANNELS-1:0]               truncated,
    input logic [              2:0]               classify_valid,
    input logic [              2:0][    LC_W-1:0] classify_lc,
    input logic [LANE_CHANNELS-1:0][   IDX_W-1:0] lower_index,
    input logic [LANE_CHANNELS-1:0]               lower_valid,
    input logic [LANE_CHANNELS-1:0][   IDX_W-1:0] upper_index,
    input logic [LANE_CHANNELS-1:0]               upper_valid,
    input logic [LANE_CHANNELS-1:0][   IDX_W-1:0] base,
    input logic [     CHANNELS-1:0][   IDX_W-1:0] write_index,
    input logic [LANE_CHANNELS-1:0][LENGTH_W-1:0] count,
    input logic [LANE_CHANNELS-1:0][LENGTH_W-1:0] length,
    input logic [              9:0]               symbol_credits,
    input logic [              9:0]               summary_credits
);

  // The round trip adds three cycles to issue-to-write-back (two context
  // stages and the ready register), so 21 here bounds it at 24.
  localparam int ISSUE_TO_WRITE_BACK_MAX = 21;

  // ===========================================================================
  // One symbol in flight per channel
  // ===========================================================================

  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_take |-> active[issue_lc] && !in_flight[issue_lc]);

  // The first loop symbol of a job waits for its second carrier estimate.
  a_issue_resumed :
  assert property (@(posedge clk) disable iff (!rst_n) issue_take |-> !resume_wait[issue_lc]);

  a_resume_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid |-> (resume_channel[0] == LANE[0]) && resume_wait[resume_channel[LC_W:1]]);

  a_write_back_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_valid && !loop_free |-> (loop_channel[0] == LANE[0]) && in_flight[loop_channel[LC_W:1]]);

  // A free symbol's base moved by exactly two samples at issue.
  a_free_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_valid && loop_free |-> loop_step == 32'h0200_0000);

  // ===========================================================================
  // Step within one sample of nominal, so mu stays in [0, 1) with one pair
  // ===========================================================================

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_valid |-> (loop_advance == 8'd1) || (loop_advance == 8'd2));

  // ===========================================================================
  // Symbols per burst
  // ===========================================================================

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_valid_q |-> count[back_lc_q] <= length[back_lc_q]);

  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_channel
    // A reset clears active but not count and length, and after a one-cycle reset $fell still
    // compares with the sample taken at the reset edge, so that first cycle is left out.
    a_end_at_length :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        active[lc]
    ) |-> count[lc] == length[lc]);

    // Loop round trip bound. The reset edge is left out by rst_n in the antecedent, because
    // disable iff sees the new value in the cycle that reset ends, and after a one-cycle reset
    // that edge still samples the state from before the reset.
    a_round_trip :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && $rose(
        in_flight[lc]
    ) |-> ##[1:ISSUE_TO_WRITE_BACK_MAX] (loop_valid && loop_channel[LC_W:1] == LC_W'(lc)));
  end

  // ===========================================================================
  // Deadline zeroing
  // ===========================================================================

  // The deadline acts only on a channel whose next samples are not in the ring.
  // Zero mode follows the wait two cycles later, and by then sample base + 7
  // must still have been unwritten, whatever the symbol reaches.
  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_deadline
    a_deadline_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        deadline_hit[lc]
    ) |-> $rose(
        zero_mode[lc]
    ) && $signed(
        $past(write_index[2*lc+LANE], 2) - $past(base[lc], 2)
    ) <= 8'sd7);
  end

  // ===========================================================================
  // Rate boundary zeroing
  // ===========================================================================

  // The limits of a job are chosen over three cycles after its take, before
  // its first symbol can issue.
  for (genvar stage = 0; stage < 3; stage++) begin : g_classify
    a_bound_classified :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_take |-> !(classify_valid[stage] && (classify_lc[stage] == issue_lc)));
  end

  // Later installs never move a job's limits. The upper one is taken once, at
  // the first install after the lower one, and both hold up to the next job.
  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_limits
    logic choosing;

    always_comb begin
      choosing = 1'b0;
      for (int stage = 0; stage < 3; stage++) begin
        choosing |= classify_valid[stage] && (classify_lc[stage] == LC_W'(lc));
      end
    end

    a_bound_lower_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && lower_valid[lc] && !choosing |=> lower_valid[lc] && $stable(
        lower_index[lc]
    ));

    a_bound_upper_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && upper_valid[lc] && !choosing |=> upper_valid[lc] && $stable(
        upper_index[lc]
    ));
  end

  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_bound
    a_bound_truncated :
    assert property (@(posedge clk) disable iff (!rst_n) boundary_hit[lc] |-> truncated[lc]);

    a_bound_zero_mode :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        zero_mode[lc]
    ) |-> deadline_hit[lc] || boundary_hit[lc]);
  end

  // ===========================================================================
  // Ring port and credits
  // ===========================================================================

  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ring_req_valid && !ring_req_ready |=> ring_req_valid && $stable(
      ring_req_channel
  ) && $stable(
      ring_req_index
  ));

  a_ring_even :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid |-> !ring_req_index[0]);

  a_ring_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ring_resp_valid |-> fetch_fifo_valid);

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (symbol_credits <= 10'd512) && (summary_credits <= 10'd4));

endmodule

bind ftr_interp ftr_interp_chk #(
    .LANE         (LANE),
    .CHANNELS     (CHANNELS),
    .LANE_CHANNELS(LANE_CHANNELS),
    .LC_W         (LC_W)
) u_interp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (active),
    .in_flight       (in_flight),
    .resume_wait     (resume_wait),
    .resume_valid    (farrow.resume_valid),
    .resume_channel  (farrow.resume_channel),
    .issue_take      (issue_take),
    .issue_lc        (issue_pick[LC_W-1:0]),
    .loop_valid      (loop.valid),
    .loop_free       (loop.free),
    .loop_step       (loop.step),
    .loop_channel    (loop.channel),
    .loop_advance    (loop.step[31:24]),
    .ring_req_valid  (ring.req_valid),
    .ring_req_ready  (ring.req_ready),
    .ring_req_channel(ring.req_channel),
    .ring_req_index  (ring.req_index),
    .ring_resp_valid (ring.resp_valid),
    .fetch_fifo_valid(u_fetch.fetch_fifo_valid),
    .back_valid_q    (back_valid_q),
    .back_lc_q       (back_lc_q),
    .zero_mode       (zero_mode),
    .deadline_hit    (deadline_hit),
    .boundary_hit    (boundary_hit),
    .truncated       (truncated),
    .classify_valid  (classify_valid_q),
    .classify_lc     (classify_lc_q),
    .lower_index     (lower_index),
    .lower_valid     (lower_valid),
    .upper_index     (upper_index),
    .upper_valid     (upper_valid),
    .base            (base),
    .write_index     (level.write_index),
    .count           (count),
    .length          (length),
    .symbol_credits  (symbol_credits),
    .summary_credits (summary_credits)
);
