// =============================================================================
// ftr_ring_if.sv
// Demodulator read port of the sample rings
// =============================================================================

interface ftr_ring_if;
  import ftr_pkg::*;

  logic                 req_valid;
  logic                 req_ready;
  logic [CHANNEL_W-1:0] req_channel;
  logic [    IDX_W-1:0] req_index;

  logic                 resp_valid;
  logic                 resp_ok;
  iq_t  [          1:0] resp_data;

  modport reader(
      output req_valid,
      input req_ready,
      output req_channel,
      output req_index,
      input resp_valid,
      input resp_ok,
      input resp_data
  );
  modport ring(
      input req_valid,
      output req_ready,
      input req_channel,
      input req_index,
      output resp_valid,
      output resp_ok,
      output resp_data
  );
endinterface
