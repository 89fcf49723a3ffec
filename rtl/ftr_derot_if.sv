// =============================================================================
// ftr_derot_if.sv
// Derotated interpolants to the timing error detector
// =============================================================================

interface ftr_derot_if;
  import ftr_pkg::*;

  // ===========================================================================
  // Symbols in Q2.13 on the unit constellation
  // ===========================================================================

  logic                        valid;
  logic        [CHANNEL_W-1:0] channel;
  logic                        first;
  logic                        last;
  logic                        preamble;
  logic                        pre_last;
  logic                        zero;
  qpsk_t                       pre_symbol;
  logic        [  FLAGS_W-1:0] flags;
  logic                        free;
  iq_t                         on_time;
  iq_t                         mid;
  iq_t                         derivative;
  iq_t                         soft_symbol;

  // on-time interpolant before derotation, and the carrier frequency
  iq_t                         raw;
  logic signed [    CFO_W-1:0] cfo;

  // ===========================================================================
  // Job start, passed on by the carrier
  // ===========================================================================

  logic                        start_valid;
  job_t                        start_job;

  // Carrier estimate landed, with the start pass ranging sum: the sum over the
  // counted start symbols of Re(conj(c) D), D the derotated derivative (Q2.13)
  localparam int RANGE_SUM_W = 26;

  logic                          started_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic        [  CHANNEL_W-1:0] started_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [RANGE_SUM_W-1:0] started_range;

  modport carrier(
      output valid,
      output channel,
      output first,
      output last,
      output preamble,
      output pre_last,
      output zero,
      output pre_symbol,
      output flags,
      output free,
      output on_time,
      output mid,
      output derivative,
      output soft_symbol,
      output raw,
      output cfo,
      output start_valid,
      output start_job,
      output started_valid,
      output started_channel,
      output started_range
  );
  modport ted(
      input valid,
      input channel,
      input first,
      input last,
      input preamble,
      input pre_last,
      input zero,
      input pre_symbol,
      input flags,
      input free,
      input on_time,
      input mid,
      input derivative,
      input soft_symbol,
      input raw,
      input cfo,
      input start_valid,
      input start_job,
      input started_valid,
      input started_channel,
      input started_range
  );
endinterface
