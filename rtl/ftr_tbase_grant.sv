// =============================================================================
// ftr_tbase_grant.sv
// Grant start into NCO time for conversion
// =============================================================================

module ftr_tbase_grant
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       req_valid,
    input  logic [     CH_W-1:0]       req_channel,
    input  logic [   TICK_W-1:0]       req_tick,
    input  logic [ CHANNELS-1:0][15:0] calibration,
    input  logic [   TICK_W-1:0]       jump_tick_c,
    input  logic [   FRAC_W-1:0]       jump_frac_neg_c,
    output logic                       core_valid,
    output logic [     CH_W-1:0]       core_channel,
    output logic [     TS_W-1:0]       core_time,
    output logic [CHANNEL_W-1:0]       resp_channel
);

  typedef logic [TS_W-1:0] time_t;

  logic                               grant_valid_1;
  logic  [        CH_W-1:0]           grant_channel_1;
  time_t                              grant_time_1;
  time_t                              grant_calibration_1;
  time_t                              grant_calibrated;
  logic  [CONV_LATENCY-2:0][CH_W-1:0] grant_channel_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_1 <= 1'b0;
    end else begin
      grant_valid_1 <= req_valid;
    end
  end

  // Expected start in NCO time, then the calibration in 1/256 tick. The calibration is selected
  // in the first stage and added in the second, so neither stage has a mux in front of its add.
  always_ff @(posedge clk) begin
    grant_channel_1     <= req_channel;
    grant_time_1        <= {req_tick - jump_tick_c, jump_frac_neg_c};
    grant_calibration_1 <= TS_W'($signed({calibration[req_channel], 8'h00}));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_valid <= 1'b0;
    end else begin
      core_valid <= grant_valid_1;
    end
  end

  // The calibration spans bits 23:8 and is sign-extended above, so the upper bits only step by
  // one either way. They are chosen from precomputed steps by the carry of the lower sum.
  localparam int CAL_TOP = 24;

  logic [       CAL_TOP:0] calibrated_low;
  logic [TS_W-CAL_TOP-1:0] calibrated_high;

  assign calibrated_low = {1'b0, grant_time_1[CAL_TOP-1:0]}
      + {1'b0, grant_calibration_1[CAL_TOP-1:0]};

  always_comb begin
    case ({
      grant_calibration_1[TS_W-1], calibrated_low[CAL_TOP]
    })
      2'b01:   calibrated_high = grant_time_1[TS_W-1:CAL_TOP] + 1'b1;
      2'b10:   calibrated_high = grant_time_1[TS_W-1:CAL_TOP] - 1'b1;
      default: calibrated_high = grant_time_1[TS_W-1:CAL_TOP];
    endcase
  end

  assign grant_calibrated = {calibrated_high, calibrated_low[CAL_TOP-1:0]};

  always_ff @(posedge clk) begin
    core_channel       <= grant_channel_1;
    core_time          <= grant_calibrated;
    grant_channel_pipe <= {grant_channel_pipe[CONV_LATENCY-3:0], grant_channel_1};
  end

  assign resp_channel = CHANNEL_W'(grant_channel_pipe[CONV_LATENCY-2]);

endmodule
