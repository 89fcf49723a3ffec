// =============================================================================
// ftr_derot_if.sv
// Derotated interpolants to the timing error detector
// =============================================================================

interface ftr_derot_if;
  import ftr_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;

  modport carrier(output valid, output channel);
  modport ted(input valid, input channel);
endinterface
