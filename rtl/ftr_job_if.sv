// =============================================================================
// ftr_job_if.sv
// Demodulation jobs from the grant unit to a lane
// =============================================================================

interface ftr_job_if;
  import ftr_pkg::*;

  logic valid;
  logic ready;
  job_t desc;

  modport grant(output valid, input ready, output desc);
  modport lane(input valid, output ready, input desc);
endinterface
