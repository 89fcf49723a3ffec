// =============================================================================
// ftr_grant_prove.sv
// Bounded proof harness for the grant queues
// =============================================================================

module ftr_grant_prove
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 4,
    parameter int COUNT_W  = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_tvalid,
    input logic     [GRANT_TDATA_W-1:0]            s_tdata,
    input logic     [       TICK_W-1:0]            now_tick,
    input logic                                    change,
    input logic     [    CHANNEL_W-1:0]            change_channel,
    input logic                                    resp_valid,
    input logic     [    CHANNEL_W-1:0]            resp_channel,
    input idx_fix_t                                resp_index,
    input logic                                    resp_anchored,
    input logic     [     CHANNELS-1:0][  K_W-1:0] k_now,
    input logic     [     CHANNELS-1:0]            switch_pending,
    input logic     [     CHANNELS-1:0][IDX_W-1:0] write_index,
    input logic                                    det_valid,
    input logic     [    CHANNEL_W-1:0]            det_channel,
    input logic                                    job0_ready,
    input logic                                    job1_ready,
    input logic                                    done_valid,
    input logic     [    CHANNEL_W-1:0]            done_channel
);

  localparam int CH_W = $clog2(CHANNELS);
  localparam int SLOT_W = $clog2(GRANT_DEPTH);
  localparam int PTR_W = SLOT_W + 1;

  // ===========================================================================
  // Unit and its interfaces
  // ===========================================================================

  ftr_cfg_if #(.CHANNELS(CHANNELS)) cfg ();
  ftr_ts_if ts ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();
  ftr_level_if #(.CHANNELS(CHANNELS)) level ();
  ftr_win_if win ();
  ftr_job_if job0 ();
  ftr_job_if job1 ();
  ftr_done_if done ();

  logic s_tready;

  ftr_grant #(
      .CHANNELS(CHANNELS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata (s_tdata),
      .cfg     (cfg),
      .ts      (ts),
      .anchor  (anchor),
      .conv    (conv),
      .rate    (rate),
      .level   (level),
      .win     (win),
      .job0    (job0),
      .job1    (job1),
      .done    (done)
  );

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Profile index p has rate 1 + p mod 6, and the last profile has no preamble, so invalid grants
  // occur. Minislot shifts and the burst registers are symbolic but constant: each register below
  // holds whatever value it starts with.
  profile_t [PROFILES-1:0]                       profiles;
  logic     [CHANNELS-1:0][MINISLOT_SHIFT_W-1:0] shifts;
  logic     [        15:0]                       horizon;
  logic     [        15:0]                       deadline_margin;

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      profiles[p]             = '0;
      profiles[p].k           = K_W'(K_MIN + p % K_MAX);
      profiles[p].modulation  = MOD_QPSK;
      profiles[p].window_pre  = WINDOW_SYM_W'(4);
      profiles[p].window_post = WINDOW_SYM_W'(4);
      profiles[p].pre_length  = (p == PROFILES - 1) ? '0 : PRE_LEN_W'(PDET_SYMS);
    end
  end

  always_ff @(posedge clk) begin
    shifts          <= shifts;
    horizon         <= horizon;
    deadline_margin <= deadline_margin;
  end

  always_comb begin
    cfg.preamble        = '0;
    cfg.profile         = profiles;
    cfg.horizon         = horizon;
    cfg.deadline_margin = deadline_margin;
    for (int c = 0; c < CHANNELS; c++) begin
      cfg.chan[c]                = '0;
      cfg.chan[c].minislot_shift = shifts[c];
    end
  end

  // ===========================================================================
  // Free neighbours
  // ===========================================================================

  assign ts.now                 = {now_tick, FRAC_W'(0)};
  assign ts.jump                = 1'b0;
  assign ts.jump_amount         = '0;
  assign ts.epoch               = '0;

  assign anchor.sync_valid      = 1'b0;
  assign anchor.sync_channel    = '0;
  assign anchor.sync_index      = '0;
  assign anchor.anchored        = '0;
  assign anchor.change          = change;
  assign anchor.change_channel  = change_channel;
  assign anchor.slip            = 1'b0;
  assign anchor.slip_channel    = '0;

  assign conv.resp_valid        = resp_valid;
  assign conv.resp_channel      = resp_channel;
  assign conv.resp_index        = resp_index;
  assign conv.resp_anchored     = resp_anchored;

  assign rate.k_now             = k_now;
  assign rate.switch_pending    = switch_pending;
  assign rate.coef_now          = '0;
  assign rate.coef_next         = '0;
  assign rate.switch_index      = '0;

  assign level.write_index      = write_index;
  assign level.overflow         = 1'b0;
  assign level.overflow_channel = '0;
  assign level.stray            = 1'b0;

  assign win.det_valid          = det_valid;
  assign win.det_channel        = det_channel;
  assign win.det                = '0;

  assign job0.ready             = job0_ready;
  assign job1.ready             = job1_ready;

  assign done.valid             = done_valid;
  assign done.channel           = done_channel;

  // ===========================================================================
  // Reset at the start
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ===========================================================================
  // Reference queues
  // ===========================================================================

  grant_t            grant_in;
  logic   [CH_W-1:0] in_channel;
  logic              accept;
  logic              job0_taken;
  logic              job1_taken;
  logic   [CH_W-1:0] job0_channel;
  logic   [CH_W-1:0] job1_channel;
  logic   [CH_W-1:0] done_queue;

  assign grant_in     = grant_t'(s_tdata);
  assign in_channel   = CH_W'(grant_in.channel);
  assign accept       = s_tvalid && s_tready;
  assign job0_taken   = job0.valid && job0.ready;
  assign job1_taken   = job1.valid && job1.ready;
  assign job0_channel = CH_W'(job0.desc.channel);
  assign job1_channel = CH_W'(job1.desc.channel);
  assign done_queue   = CH_W'(done_channel);

  // Per channel: grants accepted, jobs issued and reports done, each counted from reset.
  logic [CHANNELS-1:0][COUNT_W-1:0] accepted;
  logic [CHANNELS-1:0][COUNT_W-1:0] jobs;
  logic [CHANNELS-1:0][COUNT_W-1:0] reported;
  logic [CHANNELS-1:0][COUNT_W-1:0] held;
  logic [CHANNELS-1:0][COUNT_W-1:0] in_demod;
  logic [CHANNELS-1:0]              conv_open;
  logic [CHANNELS-1:0]              window_open;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      held[c]     = accepted[c] - reported[c];
      in_demod[c] = jobs[c] - reported[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted    <= '0;
      jobs        <= '0;
      reported    <= '0;
      conv_open   <= '0;
      window_open <= '0;
    end else begin
      if (accept) begin
        accepted[in_channel] <= accepted[in_channel] + 1'b1;
      end
      if (job0_taken) begin
        jobs[job0_channel] <= jobs[job0_channel] + 1'b1;
      end
      if (job1_taken) begin
        jobs[job1_channel] <= jobs[job1_channel] + 1'b1;
      end
      if (done_valid) begin
        reported[done_queue] <= reported[done_queue] + 1'b1;
      end
      if (conv.req_valid) begin
        conv_open[CH_W'(conv.req_channel)] <= 1'b1;
      end
      if (resp_valid) begin
        conv_open[CH_W'(resp_channel)] <= 1'b0;
      end
      if (win.open_valid) begin
        window_open[CH_W'(win.open_channel)] <= 1'b1;
      end
      if (det_valid) begin
        window_open[CH_W'(det_channel)] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  // Grant tags number the grants of each queue, so a job names the grant it came from. The
  // conversion, detector and report sides answer only what they were asked.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (s_tvalid) begin
      assume (grant_in.tag == TAG_W'({in_channel, accepted[in_channel]}));
    end
    if (resp_valid) begin
      assume (int'(resp_channel) < CHANNELS);
      assume (conv_open[CH_W'(resp_channel)]);
    end
    if (det_valid) begin
      assume (int'(det_channel) < CHANNELS);
      assume (window_open[CH_W'(det_channel)]);
    end
    if (change) begin
      assume (int'(change_channel) < CHANNELS);
    end
    if (done_valid) begin
      assume (int'(done_channel) < CHANNELS);
      assume (in_demod[done_queue] != '0);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_ready_unless_full :
  assert property (@(posedge clk) !rst_n || s_tready == (held[in_channel] < COUNT_W'(GRANT_DEPTH)));

  a_ready_low_in_reset :
  assert property (@(posedge clk) rst_n || !s_tready);

  // Tags come from the entry RAM, which the control proof replaces with free data.
`ifndef FTR_CONTROL
  a_job0_order :
  assert property (@(posedge clk) !rst_n || !job0_taken
                   || job0.desc.tag == TAG_W'({job0_channel, jobs[job0_channel]}));

  a_job1_order :
  assert property (@(posedge clk) !rst_n || !job1_taken
                   || job1.desc.tag == TAG_W'({job1_channel, jobs[job1_channel]}));

`endif

  // Queue pointers against the reference counts, modulo the pointer width. These also serve as
  // induction invariants for the properties below.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_pointers
    a_tail :
    assert property (@(posedge clk) !rst_n || dut.tail[c] == PTR_W'(accepted[c]));

    a_head :
    assert property (@(posedge clk) !rst_n || dut.head[c] == PTR_W'(reported[c]));

    a_demod :
    assert property (@(posedge clk) !rst_n || dut.demod_ptr[c] == PTR_W'(jobs[c]));

    logic [PTR_W-1:0] to_demod;
    logic [PTR_W-1:0] to_window;
    logic [PTR_W-1:0] to_rate;
    logic [PTR_W-1:0] to_tail;

    assign to_demod  = dut.demod_ptr[c] - dut.head[c];
    assign to_window = dut.win_ptr[c] - dut.head[c];
    assign to_rate   = dut.rate_ptr[c] - dut.head[c];
    assign to_tail   = dut.tail[c] - dut.head[c];

    a_pointer_order :
    assert property (@(posedge clk) !rst_n
                     || (to_demod <= to_window && to_window <= to_rate && to_rate <= to_tail));

    a_conv_behind_rate :
    assert property (@(posedge clk) !rst_n || dut.conv_state[c] == 2'd0
                     || dut.win_ptr[c] != dut.rate_ptr[c]);

    a_held_bound :
    assert property (@(posedge clk) !rst_n || held[c] <= COUNT_W'(GRANT_DEPTH));

    a_one_in_demod :
    assert property (@(posedge clk) !rst_n || in_demod[c] <= COUNT_W'(1));

    a_jobs_behind :
    assert property (@(posedge clk) !rst_n || jobs[c] <= accepted[c]);
  end

  logic [CH_W-1:0] lane0_channel;
  logic            lane0_busy;

  assign lane0_channel = dut.u_lane0.channel;
  assign lane0_busy    = (dut.u_lane0.state != 3'd0);

  a_lane0_slot :
  assert property (@(posedge clk) !rst_n || !lane0_busy
                   || dut.u_lane0.slot == dut.demod_ptr[lane0_channel][SLOT_W-1:0]);

  a_lane0_free :
  assert property (@(posedge clk) !rst_n || !lane0_busy || (in_demod[lane0_channel] == '0
                   && jobs[lane0_channel] != accepted[lane0_channel]));

  a_lane0_parity :
  assert property (@(posedge clk) !rst_n || !lane0_busy || lane0_channel[0] == 1'b0);

  a_lane0_state :
  assert property (@(posedge clk) !rst_n || dut.u_lane0.state <= 3'd4);

  logic [CH_W-1:0] lane1_channel;
  logic            lane1_busy;

  assign lane1_channel = dut.u_lane1.channel;
  assign lane1_busy    = (dut.u_lane1.state != 3'd0);

  a_lane1_slot :
  assert property (@(posedge clk) !rst_n || !lane1_busy
                   || dut.u_lane1.slot == dut.demod_ptr[lane1_channel][SLOT_W-1:0]);

  a_lane1_free :
  assert property (@(posedge clk) !rst_n || !lane1_busy || (in_demod[lane1_channel] == '0
                   && jobs[lane1_channel] != accepted[lane1_channel]));

  a_lane1_parity :
  assert property (@(posedge clk) !rst_n || !lane1_busy || lane1_channel[0] == 1'b1);

  a_lane1_state :
  assert property (@(posedge clk) !rst_n || dut.u_lane1.state <= 3'd4);

  // Slots are taken in grant order, so the k-th grant of a queue sits in slot k mod GRANT_DEPTH.
  a_enqueue_slot :
  assert property (@(posedge clk) !rst_n || !dut.enq_valid
                   || dut.enq_slot == SLOT_W'(accepted[dut.enq_channel] - 1'b1));

  a_job0_slot :
  assert property (@(posedge clk) !rst_n || !dut.lane_issued[0]
                   || dut.lane_issued_slot[0] == SLOT_W'(jobs[dut.lane_issued_channel[0]]));

  a_job1_slot :
  assert property (@(posedge clk) !rst_n || !dut.lane_issued[1]
                   || dut.lane_issued_slot[1] == SLOT_W'(jobs[dut.lane_issued_channel[1]]));

  a_job0_accepted :
  assert property (@(posedge clk) !rst_n || !job0_taken
                   || jobs[job0_channel] != accepted[job0_channel]);

  a_job1_accepted :
  assert property (@(posedge clk) !rst_n || !job1_taken
                   || jobs[job1_channel] != accepted[job1_channel]);

  a_job0_lane :
  assert property (@(posedge clk) !rst_n || !job0.valid || !job0.desc.channel[0]);

  a_job1_lane :
  assert property (@(posedge clk) !rst_n || !job1.valid || job1.desc.channel[0]);

  a_jobs_apart :
  assert property (@(posedge clk) !rst_n || !job0_taken || !job1_taken
                   || job0_channel != job1_channel);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_full :
  cover property (@(posedge clk) rst_n && held[0] == COUNT_W'(GRANT_DEPTH));

  c_job :
  cover property (@(posedge clk) rst_n && job0_taken);

endmodule
