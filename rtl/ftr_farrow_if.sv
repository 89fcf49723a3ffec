// =============================================================================
// ftr_farrow_if.sv
// Interpolants from the Farrow to the carrier stage
// =============================================================================

interface ftr_farrow_if;
  import ftr_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;

  modport interp(output valid, output channel);
  modport carrier(input valid, input channel);
endinterface
