// =============================================================================
// ftr_sym_if.sv
// Soft symbol stream from a lane
// =============================================================================

interface ftr_sym_if;
  import ftr_pkg::*;

  logic    valid;
  logic    ready;
  symbol_t symbol;

  modport tx(output valid, input ready, output symbol);
  modport rx(input valid, output ready, input symbol);
endinterface
