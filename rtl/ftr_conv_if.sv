// =============================================================================
// ftr_conv_if.sv
// Timestamp to sample index conversion
// =============================================================================

interface ftr_conv_if;
  import ftr_pkg::*;

  logic                     req_valid;
  logic     [CHANNEL_W-1:0] req_channel;
  logic     [   TICK_W-1:0] req_tick;

  logic                     resp_valid;
  logic     [CHANNEL_W-1:0] resp_channel;
  idx_fix_t                 resp_index;
  logic                     resp_anchored;

  modport client(
      output req_valid,
      output req_channel,
      output req_tick,
      input resp_valid,
      input resp_channel,
      input resp_index,
      input resp_anchored
  );
  modport server(
      input req_valid,
      input req_channel,
      input req_tick,
      output resp_valid,
      output resp_channel,
      output resp_index,
      output resp_anchored
  );
endinterface
