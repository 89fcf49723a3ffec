// =============================================================================
// ftr_grant_request.sv
// Entry RAM requests and their channel picks
// =============================================================================

module ftr_grant_request
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic         [CHANNELS-1:0][      PTR_W-1:0] tail,
    input  logic         [CHANNELS-1:0][      PTR_W-1:0] rate_ptr,
    input  logic         [CHANNELS-1:0][      PTR_W-1:0] win_ptr,
    input  logic         [CHANNELS-1:0][      PTR_W-1:0] demod_ptr,
    input  logic         [CHANNELS-1:0][      PTR_W-1:0] head,
    input  entry_state_e [CHANNELS-1:0][GRANT_DEPTH-1:0] state,
    input  logic         [CHANNELS-1:0]                  rate_busy,
    input  logic         [CHANNELS-1:0]                  switch_pending,
    input  conv_state_e  [CHANNELS-1:0]                  conv_state,
    input  logic         [CHANNELS-1:0]                  window_busy,
    input  logic         [CHANNELS-1:0]                  writeback_pending,
    input  logic         [CHANNELS-1:0]                  deferred,
    input  access_e                                      access,
    output logic                                         rate_found,
    output logic         [    CH_W-1:0]                  rate_pick,
    output logic                                         conv_found,
    output logic         [    CH_W-1:0]                  conv_pick,
    output logic                                         decide_found,
    output logic         [    CH_W-1:0]                  decide_pick,
    output logic         [CHANNELS-1:0]                  job_eligible
);

  logic [CHANNELS-1:0] rate_request;
  logic [CHANNELS-1:0] conv_request;
  logic [CHANNELS-1:0] decide_request;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      rate_request[c] = (rate_ptr[c] != tail[c])
          && (state[c][rate_ptr[c][SLOT_W-1:0]] == ENTRY_QUEUED)
          && !rate_busy[c] && !switch_pending[c];
      // The grant behind a pending switch is converted once the switch is installed, so its
      // index is taken with the new anchor and its window opens after the boundary.
      conv_request[c] = (win_ptr[c] != rate_ptr[c]) && (conv_state[c] == CONV_IDLE)
          && !rate_busy[c] && !(switch_pending[c] && (win_ptr[c] + 1'b1 == rate_ptr[c]));
      decide_request[c] = (conv_state[c] == CONV_READY) && !window_busy[c] && !writeback_pending[c]
          && !deferred[c];
      job_eligible[c] = (head[c] == demod_ptr[c]) && (demod_ptr[c] != win_ptr[c])
          && (state[c][demod_ptr[c][SLOT_W-1:0]] == ENTRY_DETECTED) && !writeback_pending[c];
    end
  end

  ftr_grant_pick #(
      .N(CHANNELS)
  ) u_rate_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rate_request),
      .advance(access == ACCESS_RATE),
      .found  (rate_found),
      .index  (rate_pick)
  );

  ftr_grant_pick #(
      .N(CHANNELS)
  ) u_conv_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(conv_request),
      .advance(access == ACCESS_CONVERT),
      .found  (conv_found),
      .index  (conv_pick)
  );

  ftr_grant_pick #(
      .N(CHANNELS)
  ) u_decide_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(decide_request),
      .advance(access == ACCESS_DECIDE),
      .found  (decide_found),
      .index  (decide_pick)
  );

endmodule
