// =============================================================================
// ftr_cfg_if.sv
// Configuration from the register file
// =============================================================================

interface ftr_cfg_if #(
    parameter int CHANNELS = 32,
    parameter int LINKS = 2
);
  import ftr_pkg::*;

  servo_cfg_t                                                 servo;
  burst_cfg_t                                                 burst;
  link_cfg_t  [         LINKS-1:0]                            link;
  chan_cfg_t  [      CHANNELS-1:0]                            chan;
  profile_t   [      PROFILES-1:0]                            profile;
  logic       [     COEF_SETS-1:0][MF_UNIQUE-1:0][COEF_W-1:0] coef;
  lag_set_t   [     COEF_SETS-1:0]                            lag;
  logic       [PRE_STORE_SYMS-1:0][          1:0]             preamble;

  // software jump command
  logic                                                       jump_valid;
  ts_t                                                        jump_amount;

  modport regs(
      output servo,
      output burst,
      output link,
      output chan,
      output profile,
      output coef,
      output lag,
      output preamble,
      output jump_valid,
      output jump_amount
  );
  modport unit(
      input servo,
      input burst,
      input link,
      input chan,
      input profile,
      input coef,
      input lag,
      input preamble,
      input jump_valid,
      input jump_amount
  );
endinterface
