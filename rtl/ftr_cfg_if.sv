// =============================================================================
// ftr_cfg_if.sv
// Configuration from the register file
// =============================================================================

interface ftr_cfg_if #(
    parameter int CHANNELS = 32,
    parameter int LINKS = 2
);
  import ftr_pkg::*;

  // timing links and servo
  link_cfg_t  [         LINKS-1:0]                            link;
  logic       [         LINKS-1:0][         31:0]             asymmetry;
  logic       [              31:0]                            delay_margin;
  servo_cfg_t                                                 servo;

  // software jump command
  logic                                                       jump_valid;
  ts_t                                                        jump_amount;

  // timebase and grants
  chan_cfg_t  [      CHANNELS-1:0]                            chan;
  logic       [      CHANNELS-1:0][         23:0]             latency;
  logic       [  SYNC_SHIFT_W-1:0]                            sync_shift;
  logic       [              15:0]                            horizon;
  logic       [              15:0]                            deadline_margin;
  profile_t   [      PROFILES-1:0]                            profile;

  // burst front end and demodulator
  logic       [               2:0]                            pdet_shift;
  logic       [     COEF_SETS-1:0][MF_UNIQUE-1:0][COEF_W-1:0] coef;
  lag_set_t   [     COEF_SETS-1:0]                            lag;
  logic       [PRE_STORE_SYMS-1:0][          1:0]             preamble;

  modport regs(
      output link,
      output asymmetry,
      output delay_margin,
      output servo,
      output jump_valid,
      output jump_amount,
      output chan,
      output latency,
      output sync_shift,
      output horizon,
      output deadline_margin,
      output profile,
      output pdet_shift,
      output coef,
      output lag,
      output preamble
  );

  // Each unit sees only the fields that it reads, so that a unit laid out alone has no pins for the
  // others. ftr_tlink and ftr_tdelay take their own link's fields as struct ports from the top level.
  modport servo_unit(input servo, input jump_valid, input jump_amount);
  modport tbase_unit(input chan, input latency, input sync_shift, input horizon);
  modport grant_unit(
      input chan,
      input horizon,
      input deadline_margin,
      input profile,
      input preamble
  );
  modport mf_unit(input coef);
  modport pdet_unit(input pdet_shift);
  modport interp_unit(input preamble);
  modport ted_unit(input lag);
endinterface
