// =============================================================================
// ftr_sum_if.sv
// Burst summaries from a lane to the report unit
// =============================================================================

interface ftr_sum_if;
  import ftr_pkg::*;

  logic     valid;
  logic     ready;
  summary_t summary;

  modport lane(output valid, input ready, output summary);
  modport rpt(input valid, output ready, input summary);
endinterface
