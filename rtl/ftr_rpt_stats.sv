// =============================================================================
// ftr_rpt_stats.sv
// Per-channel statistics counters
// =============================================================================

module ftr_rpt_stats
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // events
    input logic                 grant_valid,
    input logic [CHANNEL_W-1:0] grant_channel,
    input logic                 report_valid,
    input logic [CHANNEL_W-1:0] report_channel,
    input logic [  FLAGS_W-1:0] report_flags,
    input logic                 overflow_valid,
    input logic [CHANNEL_W-1:0] overflow_channel,
    input logic                 slip_valid,
    input logic [CHANNEL_W-1:0] slip_channel,

    // counter read
    input  logic                 read_valid,
    input  logic [CHANNEL_W-1:0] read_channel,
    input  logic [          2:0] read_counter,
    output logic                 read_done,
    output logic [         63:0] read_value
);

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int COUNTERS = 8;

  localparam int STAT_GRANTS = 0;
  localparam int STAT_REPORTS = 1;
  localparam int STAT_FOUND = 2;
  localparam int STAT_NO_ENERGY = 3;
  localparam int STAT_COLLISION = 4;
  localparam int STAT_TRUNCATED = 5;
  localparam int STAT_OVERFLOW = 6;
  localparam int STAT_SYNC_SLIP = 7;

  // ===========================================================================
  // Event registers
  // ===========================================================================

  // Each counter has its own bank and gets at most one event per cycle, so simultaneous events never
  // wait for each other.
  logic [COUNTERS-1:0]           event_valid;
  logic [COUNTERS-1:0][CH_W-1:0] event_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= '0;
    end else begin
      event_valid[STAT_GRANTS]    <= grant_valid;
      event_valid[STAT_REPORTS]   <= report_valid;
      event_valid[STAT_FOUND]     <= report_valid && report_flags[FLAG_FOUND];
      event_valid[STAT_NO_ENERGY] <= report_valid && report_flags[FLAG_NO_ENERGY];
      event_valid[STAT_COLLISION] <= report_valid && report_flags[FLAG_COLLISION];
      event_valid[STAT_TRUNCATED] <= report_valid && report_flags[FLAG_TRUNCATED];
      event_valid[STAT_OVERFLOW]  <= overflow_valid;
      event_valid[STAT_SYNC_SLIP] <= slip_valid;
    end
  end

  always_ff @(posedge clk) begin
    event_channel[STAT_GRANTS]    <= grant_channel[CH_W-1:0];
    event_channel[STAT_REPORTS]   <= report_channel[CH_W-1:0];
    event_channel[STAT_FOUND]     <= report_channel[CH_W-1:0];
    event_channel[STAT_NO_ENERGY] <= report_channel[CH_W-1:0];
    event_channel[STAT_COLLISION] <= report_channel[CH_W-1:0];
    event_channel[STAT_TRUNCATED] <= report_channel[CH_W-1:0];
    event_channel[STAT_OVERFLOW]  <= overflow_channel[CH_W-1:0];
    event_channel[STAT_SYNC_SLIP] <= slip_channel[CH_W-1:0];
  end

  // ===========================================================================
  // Read request
  // ===========================================================================

  logic                      pending;
  logic [         2:0]       pending_counter;
  logic [    CH_W-1:0]       pending_channel;
  logic [COUNTERS-1:0]       read_taken;
  logic [COUNTERS-1:0]       result_valid;
  logic [COUNTERS-1:0][63:0] result_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (read_valid) begin
      pending <= 1'b1;
    end else if (|read_taken) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      pending_counter <= read_counter;
      pending_channel <= read_channel[CH_W-1:0];
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_bank
    ftr_rpt_stats_bank #(
        .CHANNELS(CHANNELS),
        .CH_W    (CH_W)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .event_valid  (event_valid[counter]),
        .event_channel(event_channel[counter]),
        .read_pending (pending && (pending_counter == 3'(counter))),
        .read_channel (pending_channel),
        .read_taken   (read_taken[counter]),
        .result_valid (result_valid[counter]),
        .result_value (result_value[counter])
    );
  end

  assign read_done  = |result_valid;
  assign read_value = result_value[pending_counter];

  // Channel bits above the build's channel count are ignored.
  logic unused_inputs;

  assign unused_inputs = ^{
    grant_channel, report_channel, report_flags, overflow_channel, slip_channel, read_channel
  };

endmodule
