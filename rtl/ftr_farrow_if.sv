// =============================================================================
// ftr_farrow_if.sv
// Interpolants from the Farrow to the carrier stage
// =============================================================================

interface ftr_farrow_if;
  import ftr_pkg::*;

  // ===========================================================================
  // Symbol interpolants
  // ===========================================================================

  // Interpolants are 0.75 of the sample scale; the carrier gain absorbs the factor.
  // soft_symbol is the on-time value from the quintic nodes, for the symbol output.
  logic                  valid;
  logic  [CHANNEL_W-1:0] channel;
  logic                  first;
  logic                  last;
  logic                  preamble;
  logic                  pre_last;
  logic                  zero;
  qpsk_t                 pre_symbol;
  logic  [  FLAGS_W-1:0] flags;
  logic                  held;
  logic                  free;
  logic                  start_pass;
  logic                  start_last;
  logic                  second;
  logic                  second_last;
  iq_t                   on_time;
  iq_t                   mid;
  iq_t                   derivative;
  iq_t                   soft_symbol;

  // ===========================================================================
  // Held symbol notice, seven cycles ahead of its interpolants
  // ===========================================================================

  logic                  held_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic  [CHANNEL_W-1:0] held_channel;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic                  start_valid;
  logic                  start_ready;
  job_t                  start_job;

  // ===========================================================================
  // Second carrier estimate landed, the first loop symbol may issue
  // ===========================================================================

  logic                  resume_valid;
  // The lane bit of a channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic  [CHANNEL_W-1:0] resume_channel;
  // verilator lint_on UNUSEDSIGNAL

  modport interp(
      output valid,
      output channel,
      output first,
      output last,
      output preamble,
      output pre_last,
      output zero,
      output pre_symbol,
      output flags,
      output held,
      output free,
      output start_pass,
      output start_last,
      output second,
      output second_last,
      output on_time,
      output mid,
      output derivative,
      output soft_symbol,
      output held_valid,
      output held_channel,
      output start_valid,
      input start_ready,
      output start_job,
      input resume_valid,
      input resume_channel
  );
  modport carrier(
      input valid,
      input channel,
      input first,
      input last,
      input preamble,
      input pre_last,
      input zero,
      input pre_symbol,
      input flags,
      input held,
      input free,
      input start_pass,
      input start_last,
      input second,
      input second_last,
      input on_time,
      input mid,
      input derivative,
      input soft_symbol,
      input held_valid,
      input held_channel,
      input start_valid,
      output start_ready,
      input start_job,
      output resume_valid,
      output resume_channel
  );
endinterface
