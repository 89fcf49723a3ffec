// =============================================================================
// ftr_grant_lane.sv
// Job assembly for one demodulator lane
// =============================================================================

module ftr_grant_lane
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LANE     = 0,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic            [CHANNELS-1:0]            eligible,
    input  logic            [CHANNELS-1:0][PTR_W-1:0] demod_ptr,
    output logic                                      read_request,
    output logic                                      read_word,
    output logic            [    CH_W-1:0]            read_channel,
    output logic            [  SLOT_W-1:0]            read_slot,
    input  logic                                      read_grant,
    input  logic                                      return_entry,
    input  logic                                      return_det,
    input  logic            [  WORD_W-1:0]            return_data,
    output logic                                      issued,
    output logic            [    CH_W-1:0]            issued_channel,
    output logic            [  SLOT_W-1:0]            issued_slot,
           ftr_job_if.grant                           job
);

  localparam int LANE_CHANNELS = CHANNELS / LANES;
  localparam int LANE_W = (LANE_CHANNELS > 1) ? $clog2(LANE_CHANNELS) : 1;

  typedef enum logic [2:0] {
    LANE_IDLE  = 3'd0,
    LANE_ENTRY = 3'd1,
    LANE_DET   = 3'd2,
    LANE_WAIT  = 3'd3,
    LANE_VALID = 3'd4
  } lane_state_e;

  lane_state_e                     state;
  logic        [LANE_CHANNELS-1:0] lane_eligible;
  logic                            found;
  logic        [       LANE_W-1:0] pick;
  logic        [         CH_W-1:0] pick_channel;
  logic        [         CH_W-1:0] channel;
  logic        [       SLOT_W-1:0] slot;
  entry_t                          entry;
  det_t                            det;

  // ===========================================================================
  // Channel pick
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < LANE_CHANNELS; i++) begin
      lane_eligible[i] = eligible[LANES*i+LANE];
    end
  end

  ftr_grant_pick #(
      .N(LANE_CHANNELS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(lane_eligible),
      .advance(state == LANE_IDLE),
      .found  (found),
      .index  (pick)
  );

  assign pick_channel = CH_W'(LANES * int'(pick) + LANE);

  // ===========================================================================
  // Entry and detection reads
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LANE_IDLE;
    end else begin
      case (state)
        LANE_IDLE:  if (found) state <= LANE_ENTRY;
        LANE_ENTRY: if (read_grant) state <= LANE_DET;
        LANE_DET:   if (read_grant) state <= LANE_WAIT;
        LANE_WAIT:  state <= LANE_VALID;
        LANE_VALID: if (job.ready) state <= LANE_IDLE;
        default:    state <= LANE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == LANE_IDLE && found) begin
      channel <= pick_channel;
      slot    <= demod_ptr[pick_channel][SLOT_W-1:0];
    end
    if (return_entry) begin
      entry <= entry_t'(return_data[ENTRY_W-1:0]);
    end
    if (return_det) begin
      det <= det_t'(return_data[DET_W-1:0]);
    end
  end

  assign read_request = (state == LANE_ENTRY) || (state == LANE_DET);
  assign read_word    = (state == LANE_DET) ? WORD_DET : WORD_ENTRY;
  assign read_channel = channel;
  assign read_slot    = slot;

  // ===========================================================================
  // Job
  // ===========================================================================

  always_comb begin
    job.desc               = '0;
    job.desc.channel       = CHANNEL_W'(channel);
    job.desc.tag           = entry.grant.tag;
    job.desc.length        = entry.grant.length;
    job.desc.skip          = entry.skip;
    job.desc.flags         = entry.flags;
    job.desc.expected      = entry.expected;
    job.desc.deadline      = entry.deadline;
    job.desc.profile       = entry.profile;
    job.desc.det           = entry.skip ? '0 : det;
    job.desc.pre_reference = entry.pre_reference;
  end

  assign job.valid      = (state == LANE_VALID);
  assign issued         = job.valid && job.ready;
  assign issued_channel = channel;
  assign issued_slot    = slot;

endmodule
