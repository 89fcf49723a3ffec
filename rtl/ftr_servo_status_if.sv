// =============================================================================
// ftr_servo_status_if.sv
// Servo state for status and interrupts
// =============================================================================

interface ftr_servo_status_if;
  import ftr_pkg::*;

  servo_state_e                  state;
  logic                          locked;
  logic                          holdover;
  logic         [    LINK_W-1:0] active_link;
  logic                          failover;
  logic                          jumped;
  logic signed  [      TS_W-1:0] offset;
  logic         [      TS_W-1:0] delay;
  logic signed  [NCO_CORR_W-1:0] correction;

  modport servo(
      output state,
      output locked,
      output holdover,
      output active_link,
      output failover,
      output jumped,
      output offset,
      output delay,
      output correction
  );
  modport regs(
      input state,
      input locked,
      input holdover,
      input active_link,
      input failover,
      input jumped,
      input offset,
      input delay,
      input correction
  );
endinterface
