// =============================================================================
// ftr_done_if.sv
// Report issued, entry freed
// =============================================================================

interface ftr_done_if;
  import ftr_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;
  logic                 accepted;
  logic [CHANNEL_W-1:0] accepted_channel;

  modport rpt(output valid, output channel, input accepted, input accepted_channel);
  modport grant(input valid, input channel, output accepted, output accepted_channel);
endinterface
