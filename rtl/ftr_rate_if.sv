// =============================================================================
// ftr_rate_if.sv
// Rate boundaries and the profile in effect
// =============================================================================

interface ftr_rate_if #(
    parameter int CHANNELS = 32
);
  import ftr_pkg::*;

  // boundary scheduled by the grant unit
  logic                                  req_valid;
  logic [ CHANNEL_W-1:0]                 req_channel;
  logic [    TICK_W-1:0]                 req_boundary;
  logic [       K_W-1:0]                 req_k;
  logic [COEF_SET_W-1:0]                 req_coef_set;
  logic [    TICK_W-1:0]                 req_slack;
  logic [    TICK_W-1:0]                 req_open;

  // profile in effect, per channel
  logic [  CHANNELS-1:0][       K_W-1:0] k_now;
  logic [  CHANNELS-1:0][COEF_SET_W-1:0] coef_now;
  logic [  CHANNELS-1:0][COEF_SET_W-1:0] coef_next;
  logic [  CHANNELS-1:0]                 switch_pending;
  logic [  CHANNELS-1:0]                 switch_dropped;
  logic [  CHANNELS-1:0][     IDX_W-1:0] switch_index;

  // first new-rate sample of the last installed switch
  logic [  CHANNELS-1:0][     IDX_W-1:0] boundary_index;
  logic [  CHANNELS-1:0]                 boundary_recent;

  modport grant(
      output req_valid,
      output req_channel,
      output req_boundary,
      output req_k,
      output req_coef_set,
      output req_slack,
      output req_open,
      input k_now,
      input coef_now,
      input switch_pending,
      input switch_dropped,
      input boundary_index,
      input boundary_recent
  );
  modport tbase(
      input req_valid,
      input req_channel,
      input req_boundary,
      input req_k,
      input req_coef_set,
      input req_slack,
      input req_open,
      output k_now,
      output coef_now,
      output coef_next,
      output switch_pending,
      output switch_dropped,
      output switch_index,
      output boundary_index,
      output boundary_recent
  );
  modport mf(input coef_now, input coef_next, input switch_pending, input switch_index);
  modport interp(
      input switch_pending,
      input switch_dropped,
      input switch_index,
      input boundary_index,
      input boundary_recent
  );
endinterface
