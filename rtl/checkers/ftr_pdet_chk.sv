// =============================================================================
// ftr_pdet_chk.sv
// Correlator window and record assertions
// =============================================================================

module ftr_pdet_chk
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic [CHANNEL_W-1:0] beat_channel,
    input logic                 beat_parity,
    input logic                 open_valid,
    input logic [CHANNEL_W-1:0] open_channel,
    input logic [    IDX_W-1:0] open_start,
    input logic [    IDX_W-1:0] open_stop,
    input logic                 det_valid,
    input logic [CHANNEL_W-1:0] det_channel,
    input det_t                 det,
    input logic [ CHANNELS-1:0] window_open,
    input logic [ CHANNELS-1:0] deadline_pending
);

  localparam int CH_W = $clog2(CHANNELS);
  localparam int WINDOW_MAX = 2 * IR_WINDOW_MAX;
  localparam int REFINE_MAX = (1 << (IDX_FRAC_W - 1)) - 1;
  localparam int REFINE_MIN = -(1 << (IDX_FRAC_W - 1));

  // A closed window waits at most for a free peak-context slot plus the refinement pipeline.
  localparam int CLOSE_LIMIT = 8192;
  localparam int AGE_W = $clog2(CLOSE_LIMIT + 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Windows outstanding until their record
  // ===========================================================================

  logic [CHANNELS-1:0] outstanding;
  logic [    CH_W-1:0] open_index;
  logic [    CH_W-1:0] det_index;

  assign open_index = open_channel[CH_W-1:0];
  assign det_index  = det_channel[CH_W-1:0];
  logic [CHANNELS-1:0][AGE_W-1:0] closing_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (det_valid && (int'(det_channel) < CHANNELS)) begin
        outstanding[det_index] <= 1'b0;
      end
      if (open_valid && (int'(open_channel) < CHANNELS)) begin
        outstanding[open_index] <= 1'b1;
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    always_ff @(posedge clk) begin
      if (!rst_n || !outstanding[channel] || window_open[channel]) begin
        closing_age[channel] <= '0;
      end else if (closing_age[channel] != AGE_W'(CLOSE_LIMIT)) begin
        closing_age[channel] <= closing_age[channel] + 1'b1;
      end
    end

    a_no_lost_close :
    assert property (closing_age[channel] < AGE_W'(CLOSE_LIMIT));
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  a_beat_channel :
  assert property (beat_valid |-> int'(beat_channel) < CHANNELS);

  // The history rows rely on this instead of a write-to-read bypass.
  logic                 last_valid;
  logic [CHANNEL_W-1:0] last_channel;
  logic                 last_parity;

  always_ff @(posedge clk) begin
    last_valid   <= rst_n && beat_valid;
    last_channel <= beat_channel;
    last_parity  <= beat_parity;
  end

  a_beat_parity :
  assert property (beat_valid && last_valid && (beat_channel == last_channel)
      |-> beat_parity != last_parity);

  a_open_channel :
  assert property (open_valid |-> int'(open_channel) < CHANNELS);

  a_open_length :
  assert property (open_valid |-> (open_stop - open_start) <= IDX_W'(WINDOW_MAX));

  a_one_window :
  assert property (open_valid |-> !outstanding[open_index]);

  // ===========================================================================
  // Records
  // ===========================================================================

  a_det_for_open :
  assert property (det_valid |-> (int'(det_channel) < CHANNELS) && outstanding[det_index]);

  a_det_known :
  assert property (det_valid |-> !$isunknown(det) && !$isunknown(det_channel));

  a_refine_range :
  assert property (det_valid |-> (det.refine >= REFINE_W'(REFINE_MIN))
      && (det.refine <= REFINE_W'(REFINE_MAX)));

  a_flags :
  assert property (det_valid |-> !(det.found && det.no_energy) && (!det.out_of_window || det.found)
      && (!det.collision || det.found));

  // ===========================================================================
  // Window state
  // ===========================================================================

  a_open_outstanding :
  assert property ((window_open & ~outstanding) == '0);

  a_pending_closed :
  assert property ((deadline_pending & window_open) == '0);

endmodule

bind ftr_pdet ftr_pdet_chk #(
    .CHANNELS(CHANNELS)
) u_pdet_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .beat_valid      (filtered.valid),
    .beat_channel    (filtered.beat.channel),
    .beat_parity     (filtered.beat.index[0]),
    .open_valid      (win.open_valid),
    .open_channel    (win.open_channel),
    .open_start      (win.open_start),
    .open_stop       (win.open_stop),
    .det_valid       (win.det_valid),
    .det_channel     (win.det_channel),
    .det             (win.det),
    .window_open     (window_open),
    .deadline_pending(deadline_pending)
);
