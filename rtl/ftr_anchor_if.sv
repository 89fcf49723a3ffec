// =============================================================================
// ftr_anchor_if.sv
// Sync beats to the timebase and anchor state
// =============================================================================

interface ftr_anchor_if #(
    parameter int CHANNELS = 32
);
  import ftr_pkg::*;

  // sync beats from ingest
  logic                 sync_valid;
  logic [CHANNEL_W-1:0] sync_channel;
  logic [    IDX_W-1:0] sync_index;

  // anchor state from the timebase
  logic [ CHANNELS-1:0] anchored;
  logic                 change;
  logic [CHANNEL_W-1:0] change_channel;
  logic                 slip;
  logic [CHANNEL_W-1:0] slip_channel;

  modport ingest(output sync_valid, output sync_channel, output sync_index);
  modport tbase(
      input sync_valid,
      input sync_channel,
      input sync_index,
      output anchored,
      output change,
      output change_channel,
      output slip,
      output slip_channel
  );
  modport grant(input anchored, input change, input change_channel);
  modport regs(input slip, input slip_channel);
endinterface
