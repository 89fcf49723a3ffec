// =============================================================================
// ftr_loop_if.sv
// Timing loop write-back to the interpolator
// =============================================================================

interface ftr_loop_if;
  import ftr_pkg::*;

  // Step to the next symbol in samples, unsigned Q8.24, within [1, 3).
  localparam int STEP_W = 32;

  logic                 valid;
  // The lane bit of the channel is implied by the lane.
  // verilator lint_off UNUSEDSIGNAL
  logic [CHANNEL_W-1:0] channel;
  // verilator lint_on UNUSEDSIGNAL
  logic [   STEP_W-1:0] step;
  // step of a free symbol, already taken at issue
  logic                 free;

  // Start offset of a burst after its start pass, signed Q8.24 sample, which
  // also lets its output symbols issue
  logic                 start_valid;
  // The lane bit is implied by the lane, as for channel.
  // verilator lint_off UNUSEDSIGNAL
  logic [CHANNEL_W-1:0] start_channel;
  // verilator lint_on UNUSEDSIGNAL
  logic [   STEP_W-1:0] start_offset;

  // one output FIFO entry freed
  logic                 symbol_credit;
  logic                 summary_credit;

  modport ted(
      output valid,
      output channel,
      output step,
      output free,
      output start_valid,
      output start_channel,
      output start_offset,
      output symbol_credit,
      output summary_credit
  );
  modport interp(
      input valid,
      input channel,
      input step,
      input free,
      input start_valid,
      input start_channel,
      input start_offset,
      input symbol_credit,
      input summary_credit
  );
endinterface
