// =============================================================================
// ftr_carrier_chk.sv
// Assertions on carrier context readiness
// =============================================================================

module ftr_carrier_chk
  import ftr_pkg::*;
#(
    parameter int LANE_CHANNELS = 16,
    parameter int LC_W          = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            start_take,
    input logic [LC_W-1:0] start_lc,
    input logic            start_second,
    input logic            estimate_valid,
    input logic [LC_W-1:0] estimate_lc,
    input logic            second_valid,
    input logic [LC_W-1:0] second_lc,
    input logic            symbol_valid,
    input logic [LC_W-1:0] symbol_lc,
    input logic            symbol_start,
    input logic            symbol_held,
    input logic            held_phasor_valid,
    input logic            update_valid,
    input logic [LC_W-1:0] update_lc,
    input logic            rotate_valid,
    input logic [LC_W-1:0] rotate_lc,
    input logic            track_valid,
    input logic [LC_W-1:0] track_lc,
    input logic [    31:0] track_step,
    input logic            pick_valid,
    input logic [LC_W-1:0] pick_lc,
    input logic [    31:0] pick_freq,
    input logic            held_read_valid,
    input logic [LC_W-1:0] held_read_lc,
    input logic [LANE_CHANNELS-1:0][31:0] issue_phase
);

  // Shadow state: estimate loaded, second estimate due, phasor update outstanding
  logic [LANE_CHANNELS-1:0] loaded;
  logic [LANE_CHANNELS-1:0] awaiting;
  logic [LANE_CHANNELS-1:0] updating;
  logic [LANE_CHANNELS-1:0] second_landed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded   <= '0;
      awaiting <= '0;
      updating <= '0;
      second_landed <= '0;
    end else begin
      if (start_take) begin
        loaded[start_lc]   <= 1'b0;
        awaiting[start_lc] <= start_second;
        second_landed[start_lc] <= 1'b0;
      end
      if (estimate_valid) begin
        loaded[estimate_lc] <= 1'b1;
      end
      if (second_valid) begin
        awaiting[second_lc] <= 1'b0;
        second_landed[second_lc] <= 1'b1;
      end
      if (update_valid) begin
        updating[update_lc] <= 1'b1;
      end
      if (rotate_valid) begin
        updating[rotate_lc] <= 1'b0;
      end
    end
  end

  // An output symbol only meets a loaded context. A symbol that reads the
  // context phasor finds its last update landed.
  a_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && !symbol_start |-> loaded[symbol_lc]);

  a_phasor_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && !symbol_start && !symbol_held |-> !updating[symbol_lc]);

  // The held phasor leaves its rotation in the cycle its symbol leaves the Farrow.
  a_held_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_phasor_valid == (symbol_valid && symbol_held));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> !updating[start_lc] && !awaiting[start_lc]);

  // No loop symbol of a job with a second estimate reaches the carrier before
  // the load, and the load comes after the tracked symbol's own phase update.
  a_second_before_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_valid && !symbol_start && !symbol_held |-> !awaiting[symbol_lc]);

  a_second_after_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_valid |-> awaiting[second_lc] && !updating[second_lc]
      && !(update_valid && (update_lc == second_lc)));

  // Held preamble tracking writes only a loaded context, and no tracking
  // update of a job lands in or after the cycle of its second estimate.
  a_track_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> loaded[track_lc]);

  a_track_before_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> !second_landed[track_lc]
      && !(second_valid && (second_lc == track_lc)));

  // A held symbol reads the issue phase after the update of the symbol before it.
  a_track_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_read_valid |-> !(track_valid && (track_lc == held_read_lc)));

  // A pick and an update in one cycle both land, on one channel or on two.
  a_pick_and_track_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid && pick_valid && (pick_lc == track_lc)
      |=> issue_phase[$past(track_lc)]
          == $past(issue_phase[track_lc] + pick_freq + track_step));

  a_pick_and_track_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid && pick_valid && (pick_lc != track_lc)
      |=> (issue_phase[$past(track_lc)] == $past(issue_phase[track_lc] + track_step))
          && (issue_phase[$past(pick_lc)] == $past(issue_phase[pick_lc] + pick_freq)));

endmodule

bind ftr_carrier ftr_carrier_chk #(
    .LANE_CHANNELS(LANE_CHANNELS),
    .LC_W         (LC_W)
) u_carrier_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start_take    (start_take),
    .start_lc      (start_lc),
    .start_second  (farrow.start_job.det.found && (start_pre_symbols >= LENGTH_W'(2))
        && (farrow.start_job.length > start_pre_symbols)),
    .estimate_valid(estimate_valid),
    .estimate_lc   (estimate_lc),
    .second_valid  (turn_valid),
    .second_lc     (turn_lc),
    .symbol_valid  (farrow.valid),
    .symbol_lc     (farrow_lc),
    .symbol_start  (farrow.start_pass),
    .symbol_held   (farrow.held),
    .held_phasor_valid(held_out_valid),
    .update_valid  (u2_valid),
    .update_lc     (u2_lc),
    .rotate_valid  (rotate_valid),
    .rotate_lc     (rotate_lc),
    .track_valid   (track_valid),
    .track_lc      (track_lc),
    .track_step    (track_phase_step),
    .pick_valid    (farrow.held_valid),
    .pick_lc       (held_lc),
    .pick_freq     (freq[held_lc]),
    .held_read_valid(stage_valid[4] && stage_token[4].held),
    .held_read_lc  (derot_lc),
    .issue_phase   (issue_phase)
);
