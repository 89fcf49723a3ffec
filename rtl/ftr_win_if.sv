// =============================================================================
// ftr_win_if.sv
// Search windows and detection records
// =============================================================================

interface ftr_win_if;
  import ftr_pkg::*;

  // window open from the grant unit
  logic                   open_valid;
  logic [  CHANNEL_W-1:0] open_channel;
  logic [      IDX_W-1:0] open_start;
  logic [      IDX_W-1:0] open_stop;
  logic [2*PDET_SYMS-1:0] open_reference;
  logic [           15:0] open_energy_thr;
  logic [            7:0] open_peak_thr;
  logic [            7:0] open_collision_thr;

  // window closed early by the grant deadline
  logic                   close_valid;
  logic [  CHANNEL_W-1:0] close_channel;

  // detection record back to the grant entry
  logic                   det_valid;
  logic [  CHANNEL_W-1:0] det_channel;
  det_t                   det;

  modport grant(
      output open_valid,
      output open_channel,
      output open_start,
      output open_stop,
      output open_reference,
      output open_energy_thr,
      output open_peak_thr,
      output open_collision_thr,
      output close_valid,
      output close_channel,
      input det_valid,
      input det_channel,
      input det
  );
  modport pdet(
      input open_valid,
      input open_channel,
      input open_start,
      input open_stop,
      input open_reference,
      input open_energy_thr,
      input open_peak_thr,
      input open_collision_thr,
      input close_valid,
      input close_channel,
      output det_valid,
      output det_channel,
      output det
  );
endinterface
