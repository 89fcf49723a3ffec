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
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start_take,
    input logic [         LC_W-1:0]       start_lc,
    input logic                           start_second,
    input logic                           estimate_valid,
    input logic [         LC_W-1:0]       estimate_lc,
    input logic                           second_valid,
    input logic [         LC_W-1:0]       second_lc,
    input logic                           symbol_valid,
    input logic [         LC_W-1:0]       symbol_lc,
    input logic                           symbol_start,
    input logic                           symbol_held,
    input logic                           held_phasor_valid,
    input logic                           update_valid,
    input logic [         LC_W-1:0]       update_lc,
    input logic                           rotate_valid,
    input logic [         LC_W-1:0]       rotate_lc,
    input logic                           pick_valid,
    input logic [         LC_W-1:0]       pick_lc,
    input logic [             31:0]       pick_freq,
    input logic                           add_valid,
    input logic [         LC_W-1:0]       add_lc,
    input logic [             31:0]       add_phase,
    input logic [LANE_CHANNELS-1:0][31:0] issue_phase
);

  // Shadow state: estimate loaded, second estimate due, phasor update outstanding
  logic [LANE_CHANNELS-1:0] loaded;
  logic [LANE_CHANNELS-1:0] awaiting;
  logic [LANE_CHANNELS-1:0] updating;
  logic [LANE_CHANNELS-1:0] second_landed;

  // The phasor rotation starts one cycle after the phase update (stage U2).
  logic                     rotate_start_valid;
  logic [         LC_W-1:0] rotate_start_lc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_start_valid <= 1'b0;
    end else begin
      rotate_start_valid <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    rotate_start_lc <= update_lc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
      awaiting <= '0;
      updating <= '0;
      second_landed <= '0;
    end else begin
      if (start_take) begin
        loaded[start_lc] <= 1'b0;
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
      if (rotate_start_valid) begin
        updating[rotate_start_lc] <= 1'b1;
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
      && !(rotate_start_valid && (rotate_start_lc == second_lc)));

  // Held preamble tracking writes only a loaded context, never in or after the
  // cycle of the job's second estimate, and never in the cycle of a held pick
  // of the same channel.
  a_add_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> loaded[add_lc]);

  a_add_before_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid |-> !second_landed[add_lc] && !(second_valid && (second_lc == add_lc)));

  a_add_apart_from_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid |-> !(pick_valid && (pick_lc == add_lc)));

  // A pick and a block add of two channels in one cycle both land.
  logic [LC_W-1:0] add_lc_q;
  logic [LC_W-1:0] pick_lc_q;
  logic [    31:0] add_expected_q;
  logic [    31:0] pick_expected_q;

  always_ff @(posedge clk) begin
    add_lc_q        <= add_lc;
    pick_lc_q       <= pick_lc;
    add_expected_q  <= issue_phase[add_lc] + add_phase;
    pick_expected_q <= issue_phase[pick_lc] + pick_freq;
  end

  a_pick_and_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid && pick_valid
      |=> (issue_phase[add_lc_q] == add_expected_q) && (issue_phase[pick_lc_q] == pick_expected_q));

endmodule

bind ftr_carrier ftr_carrier_chk #(
    .LANE_CHANNELS(LANE_CHANNELS),
    .LC_W         (LC_W)
) u_carrier_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_take(start_take),
    .start_lc(start_lc),
    .start_second  (farrow.start_job.det.found && (start_pre_symbols >= LENGTH_W'(2))
        && (farrow.start_job.length > start_pre_symbols)),
    .estimate_valid(estimate_valid),
    .estimate_lc(estimate_lc),
    .second_valid(turn_valid),
    .second_lc(turn_lc),
    .symbol_valid(farrow.valid),
    .symbol_lc(farrow_lc),
    .symbol_start(farrow.start_pass),
    .symbol_held(farrow.held),
    .held_phasor_valid(held_out_valid),
    .update_valid(update_valid),
    .update_lc(update_lc),
    .rotate_valid(rotate_valid),
    .rotate_lc(rotate_lc),
    .pick_valid(farrow.held_valid),
    .pick_lc(held_lc),
    .pick_freq(freq[held_lc]),
    .add_valid(add_valid),
    .add_lc(add_lc),
    .add_phase(add_phase),
    .issue_phase(issue_phase)
);
