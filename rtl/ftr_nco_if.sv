// =============================================================================
// ftr_nco_if.sv
// Servo control of the timestamp NCO
// =============================================================================

interface ftr_nco_if;
  import ftr_pkg::*;

  logic signed [NCO_CORR_W-1:0] correction;
  logic                         step;
  ts_t                          step_amount;

  modport servo(output correction, output step, output step_amount);
  modport nco(input correction, input step, input step_amount);
endinterface
