// =============================================================================
// ftr_ts_if.sv
// Timestamp from the timebase
// =============================================================================

interface ftr_ts_if;
  import ftr_pkg::*;

  ts_t                now;
  logic               jump;
  ts_t                jump_amount;
  logic [EPOCH_W-1:0] epoch;

  modport source(output now, output jump, output jump_amount, output epoch);
  modport sink(input now, input jump, input jump_amount, input epoch);
endinterface
