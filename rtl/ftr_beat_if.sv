// =============================================================================
// ftr_beat_if.sv
// Sample beat stream between burst units
// =============================================================================

interface ftr_beat_if;
  import ftr_pkg::*;

  logic  valid;
  beat_t beat;

  modport tx(output valid, output beat);
  modport rx(input valid, input beat);
endinterface
