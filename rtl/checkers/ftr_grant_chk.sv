// =============================================================================
// ftr_grant_chk.sv
// Grant queue ordering and handshake assertions
// =============================================================================

module ftr_grant_chk
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          s_tvalid,
    input logic                                          s_tready,
    input logic         [     CH_W-1:0]                  in_channel,
    input logic         [ CHANNELS-1:0]                  full,
    input logic                                          accept,
    input logic         [ CHANNELS-1:0][      PTR_W-1:0] tail,
    input logic         [ CHANNELS-1:0][      PTR_W-1:0] rate_ptr,
    input logic         [ CHANNELS-1:0][      PTR_W-1:0] win_ptr,
    input logic         [ CHANNELS-1:0][      PTR_W-1:0] demod_ptr,
    input logic         [ CHANNELS-1:0][      PTR_W-1:0] head,
    input entry_state_e [ CHANNELS-1:0][GRANT_DEPTH-1:0] state,
    input logic                                          open_valid,
    input logic         [CHANNEL_W-1:0]                  open_channel,
    input logic                                          det_valid,
    input logic         [CHANNEL_W-1:0]                  det_channel,
    input logic                                          done_valid,
    input logic         [CHANNEL_W-1:0]                  done_channel,
    input logic                                          release_entry,
    input logic         [    LANES-1:0]                  job_valid,
    input logic         [    LANES-1:0]                  job_ready,
    input job_t         [    LANES-1:0]                  job_desc,
    input logic         [    LANES-1:0]                  lane_issued,
    input logic         [    LANES-1:0][       CH_W-1:0] lane_issued_channel,
    input logic         [    LANES-1:0][     SLOT_W-1:0] lane_issued_slot,
    input logic                                          decide_read,
    input logic         [     CH_W-1:0]                  decide_channel,
    input logic                                          defer,
    input logic         [     CH_W-1:0]                  defer_channel,
    input logic         [   TICK_W-1:0]                  defer_open_tick,
    input logic         [   TICK_W-1:0]                  now
);

  int failures = 0;

  // ===========================================================================
  // Grant port
  // ===========================================================================

  // Reset sits in the antecedent as well, because disable iff sees the new
  // value in the cycle that reset ends.
  a_ready_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_tvalid && !s_tready |-> full[in_channel])
  else begin
    failures++;
    $error("a_ready_only_when_full");
  end

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready)
  else begin
    failures++;
    $error("a_no_accept_in_reset");
  end

  // ===========================================================================
  // Pointer order and occupancy
  // ===========================================================================

  logic [CHANNELS-1:0][PTR_W:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        occupancy[c] <= occupancy[c] + (PTR_W + 1)'(accept && in_channel == CH_W'(c))
            - (PTR_W + 1)'(release_entry && CH_W'(done_channel) == CH_W'(c));
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic [PTR_W-1:0] to_demod;
    logic [PTR_W-1:0] to_window;
    logic [PTR_W-1:0] to_rate;
    logic [PTR_W-1:0] to_tail;

    assign to_demod  = demod_ptr[c] - head[c];
    assign to_window = win_ptr[c] - head[c];
    assign to_rate   = rate_ptr[c] - head[c];
    assign to_tail   = tail[c] - head[c];

    a_pointer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        to_demod <= to_window && to_window <= to_rate && to_rate <= to_tail
        && to_tail <= PTR_W'(GRANT_DEPTH))
    else begin
      failures++;
      $error("a_pointer_order");
    end

    a_one_job_per_channel :
    assert property (@(posedge clk) disable iff (!rst_n) to_demod <= PTR_W'(1))
    else begin
      failures++;
      $error("a_one_job_per_channel");
    end

    a_nothing_lost :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[c] == (PTR_W + 1)'(to_tail))
    else begin
      failures++;
      $error("a_nothing_lost");
    end

    a_head_entry_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        to_rate != '0 |-> state[c][head[c][SLOT_W-1:0]] != ENTRY_FREE
        && state[c][head[c][SLOT_W-1:0]] != ENTRY_REPORTED)
    else begin
      failures++;
      $error("a_head_entry_busy");
    end
  end

  // ===========================================================================
  // Windows
  // ===========================================================================

  logic [CHANNELS-1:0] window_seen_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_seen_open <= '0;
    end else begin
      if (det_valid) begin
        window_seen_open[CH_W'(det_channel)] <= 1'b0;
      end
      if (open_valid) begin
        window_seen_open[CH_W'(open_channel)] <= 1'b1;
      end
    end
  end

  a_one_window_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> !window_seen_open[CH_W'(open_channel)])
  else begin
    failures++;
    $error("a_one_window_per_channel");
  end

  a_channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> int'(open_channel) < CHANNELS)
  else begin
    failures++;
    $error("a_channel_in_range");
  end

  // ===========================================================================
  // Jobs and reports
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_job_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] |-> job_desc[lane].channel[0] == 1'(lane))
    else begin
      failures++;
      $error("a_job_lane");
    end

    a_job_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && job_valid[lane] && !job_ready[lane] |=> job_valid[lane] && $stable(
        job_desc[lane]
    ))
    else begin
      failures++;
      $error("a_job_held");
    end

    a_job_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_issued[lane] |-> lane_issued_slot[lane]
        == head[lane_issued_channel[lane]][SLOT_W-1:0]
        && demod_ptr[lane_issued_channel[lane]] == head[lane_issued_channel[lane]])
    else begin
      failures++;
      $error("a_job_in_order");
    end
  end

  a_done_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> release_entry)
  else begin
    failures++;
    $error("a_done_with_job");
  end

  // ===========================================================================
  // Deferred windows
  // ===========================================================================

  // A deferred entry is read for a decision again only once its opening time has come.
  logic [CHANNELS-1:0]             held;
  logic [CHANNELS-1:0][TICK_W-1:0] held_tick;
  logic [  TICK_W-1:0]             held_wait;

  assign held_wait = now - held_tick[decide_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (decide_read) begin
        held[decide_channel] <= 1'b0;
      end
      if (defer) begin
        held[defer_channel]      <= 1'b1;
        held_tick[defer_channel] <= defer_open_tick;
      end
    end
  end

  a_defer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && decide_read |-> !held[decide_channel] || !held_wait[TICK_W-1])
  else begin
    failures++;
    $error("a_defer_holds");
  end

endmodule

bind ftr_grant ftr_grant_chk #(
    .CHANNELS(CHANNELS)
) u_grant_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_tvalid           (s_tvalid),
    .s_tready           (s_tready),
    .in_channel         (in_channel),
    .full               (full),
    .accept             (accept),
    .tail               (tail),
    .rate_ptr           (rate_ptr),
    .win_ptr            (win_ptr),
    .demod_ptr          (demod_ptr),
    .head               (head),
    .state              (state),
    .open_valid         (win.open_valid),
    .open_channel       (win.open_channel),
    .det_valid          (win.det_valid),
    .det_channel        (win.det_channel),
    .done_valid         (done.valid),
    .done_channel       (done.channel),
    .release_entry      (u_queue.release_entry),
    .job_valid          ({job1.valid, job0.valid}),
    .job_ready          ({job1.ready, job0.ready}),
    .job_desc           ({job1.desc, job0.desc}),
    .lane_issued        (lane_issued),
    .lane_issued_channel(lane_issued_channel),
    .lane_issued_slot   (lane_issued_slot),
    .decide_read        (access == ACCESS_DECIDE),
    .decide_channel     (decide_pick),
    .defer              (u_convert.defer),
    .defer_channel      (decided_channel),
    .defer_open_tick    (decided_open_tick),
    .now                (now_tick)
);
