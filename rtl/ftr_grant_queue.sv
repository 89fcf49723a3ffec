// =============================================================================
// ftr_grant_queue.sv
// Channel pointers and entry states
// =============================================================================

module ftr_grant_queue
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         accept,
    input  logic         [    CH_W-1:0]                  accept_channel,
    input  logic                                         enqueue,
    input  logic         [    CH_W-1:0]                  enqueue_channel,
    input  logic         [  SLOT_W-1:0]                  enqueue_slot,
    input  logic                                         rate_advance,
    input  logic         [    CH_W-1:0]                  rate_advance_channel,
    input  logic                                         commit,
    input  logic         [    CH_W-1:0]                  commit_channel,
    input  logic         [  SLOT_W-1:0]                  commit_slot,
    input  logic                                         commit_skip,
    input  logic                                         det_written,
    input  logic         [    CH_W-1:0]                  det_channel,
    input  logic         [  SLOT_W-1:0]                  det_slot,
    input  logic         [   LANES-1:0]                  issued,
    input  logic         [   LANES-1:0][       CH_W-1:0] issued_channel,
    input  logic         [   LANES-1:0][     SLOT_W-1:0] issued_slot,
    input  logic                                         done_valid,
    input  logic         [    CH_W-1:0]                  done_channel,
    output logic         [CHANNELS-1:0][      PTR_W-1:0] tail,
    output logic         [CHANNELS-1:0][      PTR_W-1:0] rate_ptr,
    output logic         [CHANNELS-1:0][      PTR_W-1:0] win_ptr,
    output logic         [CHANNELS-1:0][      PTR_W-1:0] demod_ptr,
    output logic         [CHANNELS-1:0][      PTR_W-1:0] head,
    output entry_state_e [CHANNELS-1:0][GRANT_DEPTH-1:0] state,
    output logic         [CHANNELS-1:0]                  full
);

  localparam logic [PTR_W-1:0] FULL_DISTANCE = PTR_W'(GRANT_DEPTH);

  logic release_entry;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      full[c] = (tail[c] - head[c]) == FULL_DISTANCE;
    end
  end

  assign release_entry = done_valid && (head[done_channel] != demod_ptr[done_channel]);

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail      <= '0;
      rate_ptr  <= '0;
      win_ptr   <= '0;
      demod_ptr <= '0;
      head      <= '0;
    end else begin
      if (accept) begin
        tail[accept_channel] <= tail[accept_channel] + 1'b1;
      end
      if (rate_advance) begin
        rate_ptr[rate_advance_channel] <= rate_ptr[rate_advance_channel] + 1'b1;
      end
      if (commit) begin
        win_ptr[commit_channel] <= win_ptr[commit_channel] + 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (issued[lane]) begin
          demod_ptr[issued_channel[lane]] <= demod_ptr[issued_channel[lane]] + 1'b1;
        end
      end
      if (release_entry) begin
        head[done_channel] <= head[done_channel] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry states
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int e = 0; e < GRANT_DEPTH; e++) begin
          state[c][e] <= ENTRY_FREE;
        end
      end
    end else begin
      if (enqueue) begin
        state[enqueue_channel][enqueue_slot] <= ENTRY_QUEUED;
      end
      if (commit) begin
        state[commit_channel][commit_slot] <= commit_skip ? ENTRY_DETECTED : ENTRY_OPEN;
      end
      if (det_written) begin
        state[det_channel][det_slot] <= ENTRY_DETECTED;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (issued[lane]) begin
          state[issued_channel[lane]][issued_slot[lane]] <= ENTRY_DEMOD;
        end
      end
      if (release_entry) begin
        state[done_channel][head[done_channel][SLOT_W-1:0]] <= ENTRY_REPORTED;
      end
    end
  end

endmodule
