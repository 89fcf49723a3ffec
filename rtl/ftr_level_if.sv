// =============================================================================
// ftr_level_if.sv
// Per-channel write index of the sample rings
// =============================================================================

interface ftr_level_if #(
    parameter int CHANNELS = 32
);
  import ftr_pkg::*;

  logic [ CHANNELS-1:0][IDX_W-1:0] write_index;
  logic                            overflow;
  logic [CHANNEL_W-1:0]            overflow_channel;
  logic                            stray;

  modport ingest(output write_index, output overflow, output overflow_channel, output stray);
  modport reader(input write_index);
  modport regs(input overflow, input overflow_channel, input stray);
endinterface
