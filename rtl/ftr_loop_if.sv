// =============================================================================
// ftr_loop_if.sv
// Timing loop write-back to the interpolator
// =============================================================================

interface ftr_loop_if;
  import ftr_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;

  modport ted(output valid, output channel);
  modport interp(input valid, input channel);
endinterface
