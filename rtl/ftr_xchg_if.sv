// =============================================================================
// ftr_xchg_if.sv
// Filtered exchanges from a delay unit to the servo
// =============================================================================

interface ftr_xchg_if;
  import ftr_pkg::*;

  logic                   valid;
  logic signed [TS_W-1:0] offset;
  logic        [TS_W-1:0] delay;
  logic                   clean;
  logic                   link_up;
  logic                   restart;
  logic                   locked;

  modport tdelay(
      output valid,
      output offset,
      output delay,
      output clean,
      output link_up,
      input restart,
      input locked
  );
  modport servo(
      input valid,
      input offset,
      input delay,
      input clean,
      input link_up,
      output restart,
      output locked
  );
endinterface
