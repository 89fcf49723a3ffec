// =============================================================================
// ftr_tbase_sync.sv
// Sync beat checks against the channel anchors
// =============================================================================

module ftr_tbase_sync
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_valid,
    input  logic     [        CH_W-1:0]            beat_channel,
    input  logic     [       IDX_W-1:0]            beat_index,
    input  logic     [        TS_W-1:0]            now_c,
    input  logic     [      TICK_W-1:0]            jump_tick_c,
    input  logic     [      FRAC_W-1:0]            jump_frac_neg_c,
    input  logic     [SYNC_SHIFT_W-1:0]            sync_shift,
    input  logic     [    CHANNELS-1:0][     23:0] latency,
    input  logic     [    CHANNELS-1:0]            pend_valid,
    input  logic     [    CHANNELS-1:0][IDX_W-1:0] pend_index,
    input  logic     [    CHANNELS-1:0]            boundary_recent,
    input  logic     [    CHANNELS-1:0][IDX_W-1:0] boundary_index,
    input  logic                                   install,
    input  logic     [        CH_W-1:0]            install_channel,
    output logic                                   core_valid,
    output logic     [        CH_W-1:0]            core_channel,
    output logic     [        TS_W-1:0]            core_time,
    input  idx_fix_t                               core_out_index,
    input  logic                                   core_out_anchored,
    input  logic                                   core_out_pending,
    output logic                                   sync_write,
    output logic                                   sync_to_pending,
    output logic                                   sync_slip,
    output logic                                   sync_installed,
    output logic     [        CH_W-1:0]            sync_channel_last,
    output logic     [       IDX_W-1:0]            sync_index_last,
    output logic     [       IDX_W-1:0]            sync_delta,
    output logic     [        TS_W-1:0]            sync_bound_last
);

  typedef logic [TS_W-1:0] time_t;

  localparam int LATENCY_FRAC_W = 8;
  localparam int LATENCY_TOP = 32;

  localparam int SYNC_SHIFT_MAX = 30;

  // Ingest presents a sync beat this many cycles after its port cycle.
  localparam int SYNC_STAMP_DELAY = 2;

  localparam int SYNC_STAGES = 7;

  // Stamp and jump total of the port cycle of each sync beat
  time_t [SYNC_STAMP_DELAY-1:0] stamp_pipe;
  time_t [SYNC_STAMP_DELAY-1:0] stamp_jump_pipe;

  always_ff @(posedge clk) begin
    stamp_pipe      <= {stamp_pipe[SYNC_STAMP_DELAY-2:0], now_c};
    stamp_jump_pipe <= {stamp_jump_pipe[SYNC_STAMP_DELAY-2:0], {jump_tick_c, jump_frac_neg_c}};
  end

  logic  [       SYNC_STAGES:1]            sync_valid;
  logic  [       SYNC_STAGES:1][ CH_W-1:0] sync_channel;
  logic  [       SYNC_STAGES:1][IDX_W-1:0] sync_index;
  time_t                                   sync_time_1;
  logic  [          TICK_W-1:0]            sync_time_2;
  logic  [       LATENCY_TOP:0]            sync_low;
  logic  [TS_W-LATENCY_TOP-1:0]            sync_high;
  time_t                                   sync_jump_1;
  time_t                                   sync_jump_2;
  time_t [       SYNC_STAGES:3]            sync_bound;
  logic  [          TICK_W-1:0]            sync_mask;
  time_t                                   sync_half;
  logic  [     LATENCY_TOP-1:0]            sync_latency_1;
  logic                                    sync_anchored;
  logic                                    sync_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_valid <= '0;
    end else begin
      sync_valid <= {sync_valid[SYNC_STAGES-1:1], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    sync_channel <= {sync_channel[SYNC_STAGES-1:1], beat_channel};
    sync_index   <= {sync_index[SYNC_STAGES-1:1], beat_index};
  end

  // Rounding constants of SYNC_SHIFT, registered so that no shifter sits in front of an add. A
  // shift of 31 is taken as 30, because a sync interval of 2^31 ticks would wrap t - B.
  logic [SYNC_SHIFT_W-1:0] shift_used;

  assign shift_used = (sync_shift > SYNC_SHIFT_W'(SYNC_SHIFT_MAX)) ?
      SYNC_SHIFT_W'(SYNC_SHIFT_MAX) : sync_shift;

  always_ff @(posedge clk) begin
    sync_mask <= {TICK_W{1'b1}} << int'(shift_used);
    sync_half <= TS_W'(1) << (FRAC_W + int'(shift_used) - 1);
  end

  // T + half a step, minus latency, then down to a multiple of 2^S (ties round up). The latency
  // is selected in the first stage and subtracted in the second. It spans bits 31:8, so the bits
  // above take only the borrow, chosen between two precomputed values.
  assign sync_low = {1'b0, sync_time_1[LATENCY_TOP-1:0]} - {1'b0, sync_latency_1[LATENCY_TOP-1:0]};
  assign sync_high = sync_low[LATENCY_TOP] ? sync_time_1[TS_W-1:LATENCY_TOP] - 1'b1
                                           : sync_time_1[TS_W-1:LATENCY_TOP];


  always_ff @(posedge clk) begin
    sync_time_1 <= stamp_pipe[SYNC_STAMP_DELAY-1] + sync_half;
    sync_latency_1 <= LATENCY_TOP'({latency[beat_channel], LATENCY_FRAC_W'(0)});
    sync_jump_1 <= stamp_jump_pipe[SYNC_STAMP_DELAY-1];
    sync_time_2 <= {sync_high, sync_low[LATENCY_TOP-1:FRAC_W]};
    sync_jump_2 <= sync_jump_1;
    sync_bound <= {
      sync_bound[SYNC_STAGES-1:3],
      (sync_time_2 & sync_mask) - sync_jump_2[FRAC_W+:TICK_W],
      sync_jump_2[FRAC_W-1:0]
    };
  end

  // B in NCO time into the core
  assign core_valid   = sync_valid[3];
  assign core_channel = sync_channel[3];
  assign core_time    = sync_bound[3];

  // Slip, rounding as the carry
  always_ff @(posedge clk) begin
    sync_delta <= sync_index[SYNC_STAGES-1] + ~core_out_index[IDX_FRAC_W+:IDX_W] +
        IDX_W'(!core_out_index[IDX_FRAC_W-1]);
    sync_anchored <= core_out_anchored;
    sync_pending <= core_out_pending;
  end

  // The first new-rate sample after a switch carries sync but sits on the rate boundary rather
  // than on a multiple of 2^S, so a beat at the switch index, pending or installed, is taken as
  // confirmation.
  always_comb begin
    logic confirm;
    confirm = (pend_valid[sync_channel[SYNC_STAGES]] &&
        (sync_index[SYNC_STAGES] == pend_index[sync_channel[SYNC_STAGES]])) ||
        (boundary_recent[sync_channel[SYNC_STAGES]] &&
        (sync_index[SYNC_STAGES] == boundary_index[sync_channel[SYNC_STAGES]]));
    sync_write = sync_valid[SYNC_STAGES] && !confirm && !(sync_anchored && (sync_delta == '0));
    sync_to_pending = sync_pending;
    sync_slip = sync_write && sync_anchored;
  end

  assign sync_channel_last = sync_channel[SYNC_STAGES];
  assign sync_index_last   = sync_index[SYNC_STAGES];
  assign sync_bound_last   = sync_bound[SYNC_STAGES];

  // The core reads the anchors with the beat in stage 3, and the beat is written in the last
  // stage. A switch of the beat's channel installed in between has made the pending anchor the
  // current one, so the anchor table writes a pending beat there instead. The install is
  // registered first to keep its compare off the scan path, and one in the write cycle itself is
  // seen by the anchor table.
  localparam int READ_STAGE = 3;

  logic                            install_d;
  logic [                CH_W-1:0] install_channel_d;
  logic [SYNC_STAGES:READ_STAGE+2] installed_since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_d <= 1'b0;
    end else begin
      install_d <= install;
    end
  end

  always_ff @(posedge clk) begin
    install_channel_d <= install_channel;
    installed_since[READ_STAGE+2] <= install_d && (install_channel_d == sync_channel[READ_STAGE+1]);
    for (int s = READ_STAGE + 3; s <= SYNC_STAGES; s++) begin
      installed_since[s] <= installed_since[s-1] ||
          (install_d && (install_channel_d == sync_channel[s-1]));
    end
  end

  assign sync_installed = installed_since[SYNC_STAGES] ||
      (install_d && (install_channel_d == sync_channel[SYNC_STAGES]));

endmodule
