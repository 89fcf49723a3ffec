// =============================================================================
// ftr_grant.sv
// Per-channel grant queues and window control
// =============================================================================

module ftr_grant
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     s_tvalid,
    output logic                                     s_tready,
    input  logic                 [GRANT_TDATA_W-1:0] s_tdata,
           ftr_cfg_if.grant_unit                     cfg,
           ftr_ts_if.sink                            ts,
           ftr_anchor_if.grant                       anchor,
           ftr_conv_if.client                        conv,
           ftr_rate_if.grant                         rate,
           ftr_level_if.reader                       level,
           ftr_win_if.grant                          win,
           ftr_job_if.grant                          job0,
           ftr_job_if.grant                          job1,
           ftr_done_if.grant                         done
);

  localparam int CH_W = $clog2(CHANNELS);
  localparam int ADDR_W = 1 + CH_W + SLOT_W;
  localparam int DEPTH = 2 * CHANNELS * GRANT_DEPTH;
  localparam int WRITEBACK_DEPTH = 4;
  localparam int WRITEBACK_W = CH_W + SLOT_W + ENTRY_W;
  localparam int CREDIT_W = $clog2(WRITEBACK_DEPTH + 1);

  // ===========================================================================
  // Queue state
  // ===========================================================================

  logic         [CHANNELS-1:0][      PTR_W-1:0] tail;
  logic         [CHANNELS-1:0][      PTR_W-1:0] rate_ptr;
  logic         [CHANNELS-1:0][      PTR_W-1:0] win_ptr;
  logic         [CHANNELS-1:0][      PTR_W-1:0] demod_ptr;
  logic         [CHANNELS-1:0][      PTR_W-1:0] head;
  entry_state_e [CHANNELS-1:0][GRANT_DEPTH-1:0] state;

  logic         [CHANNELS-1:0]                  full;
  logic         [CHANNELS-1:0]                  rate_busy;
  conv_state_e  [CHANNELS-1:0]                  conv_state;
  idx_fix_t     [CHANNELS-1:0]                  expected;
  logic         [CHANNELS-1:0]                  anchored;
  logic         [CHANNELS-1:0]                  writeback_pending;
  logic         [CHANNELS-1:0]                  deferred;

  // ===========================================================================
  // Timestamp and deadline time
  // ===========================================================================

  logic         [  TICK_W-1:0]                  now_tick;
  logic                                         jump_now;
  ts_t                                          jump_amount;
  logic         [  TICK_W-1:0]                  jump_tick;
  logic         [  TICK_W-1:0]                  deadline_now;

  ftr_deadline_time u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts          (ts),
      .now_tick    (now_tick),
      .jump_now    (jump_now),
      .jump_amount (jump_amount),
      .jump_tick   (jump_tick),
      .deadline_now(deadline_now)
  );

  // ===========================================================================
  // Grant port
  // ===========================================================================

  grant_t            grant_in;
  logic   [CH_W-1:0] in_channel;
  logic              accept;

  assign grant_in   = grant_t'(s_tdata);
  assign in_channel = CH_W'(grant_in.channel);
  assign s_tready   = rst_n && !full[in_channel];
  assign accept     = s_tvalid && s_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done.accepted <= 1'b0;
    end else begin
      done.accepted <= accept;
    end
  end

  always_ff @(posedge clk) begin
    done.accepted_channel <= CHANNEL_W'(in_channel);
  end

  // The beat is taken as it arrives, and its profile is looked up a cycle later. The store stage
  // loads under enq_valid, so the port sees no fanout of accept.
  logic                enq_valid;
  logic   [  CH_W-1:0] enq_channel;
  logic   [SLOT_W-1:0] enq_slot;
  grant_t              enq_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_valid <= 1'b0;
    end else begin
      enq_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    enq_channel <= in_channel;
    enq_slot    <= tail[in_channel][SLOT_W-1:0];
    enq_grant   <= grant_in;
  end

  // ===========================================================================
  // Profile lookup
  // ===========================================================================

  profile_t                        enq_profile;
  logic     [MINISLOT_SHIFT_W-1:0] enq_shift;
  logic                            enq_invalid;
  queued_t                         enq_queued;

  assign enq_profile = cfg.profile[enq_grant.profile];
  assign enq_shift   = cfg.chan[enq_channel].minislot_shift;

  always_comb begin
    enq_invalid = (enq_grant.grant_class == CLASS_RESERVED)
        || (int'(enq_grant.channel) >= CHANNELS)
        || (enq_grant.length == '0)
        || (enq_profile.pre_length == '0)
        || (int'(enq_profile.k) < K_MIN)
        || (int'(enq_profile.k) > K_MAX);
    if (enq_grant.grant_class == CLASS_INITIAL) begin
      enq_invalid = enq_invalid || (enq_grant.ir_window == '0)
          || (int'(enq_grant.ir_window) > IR_WINDOW_MAX);
    end
  end

  logic unused_grant_bits;

  assign unused_grant_bits = ^{enq_grant.reserved_hi, enq_grant.reserved_lo, enq_profile};

  // The timestamp registered at the input is ts_tick of the acceptance cycle here.
  always_comb begin
    enq_queued             = '0;
    enq_queued.tag         = enq_grant.tag;
    enq_queued.length      = enq_grant.length;
    enq_queued.t_start     = enq_grant.minislot << (MINISLOT_BASE_SHIFT + int'(enq_shift));
    enq_queued.grant_class = enq_grant.grant_class;
    enq_queued.profile     = enq_grant.profile;
    enq_queued.ir_window   = enq_grant.ir_window;
    enq_queued.invalid     = enq_invalid;
    enq_queued.k           = enq_profile.k;
    enq_queued.coef_set    = enq_profile.coef_set;
    enq_queued.window_pre  = enq_profile.window_pre;
    enq_queued.window_post = enq_profile.window_post;
    enq_queued.accepted    = now_tick;
  end

  // store stage
  logic                 store_valid;
  logic    [  CH_W-1:0] store_channel;
  logic    [SLOT_W-1:0] store_slot;
  queued_t              store_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else begin
      store_valid <= enq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      store_channel <= enq_channel;
      store_slot    <= enq_slot;
      store_grant   <= enq_queued;
    end
  end

  // ===========================================================================
  // Requests for the entry RAM
  // ===========================================================================

  logic                              rate_found;
  logic    [    CH_W-1:0]            rate_pick;
  logic                              conv_found;
  logic    [    CH_W-1:0]            conv_pick;
  logic                              decide_found;
  logic    [    CH_W-1:0]            decide_pick;
  logic    [CHANNELS-1:0]            job_eligible;
  logic    [CHANNELS-1:0]            window_busy;
  logic    [CHANNELS-1:0]            last_valid;
  logic    [CHANNELS-1:0][IDX_W-1:0] last_stop;
  access_e                           access;

  ftr_grant_request #(
      .CHANNELS(CHANNELS)
  ) u_request (
      .clk              (clk),
      .rst_n            (rst_n),
      .tail             (tail),
      .rate_ptr         (rate_ptr),
      .win_ptr          (win_ptr),
      .demod_ptr        (demod_ptr),
      .head             (head),
      .state            (state),
      .rate_busy        (rate_busy),
      .switch_pending   (rate.switch_pending),
      .conv_state       (conv_state),
      .window_busy      (window_busy),
      .writeback_pending(writeback_pending),
      .deferred         (deferred),
      .access           (access),
      .rate_found       (rate_found),
      .rate_pick        (rate_pick),
      .conv_found       (conv_found),
      .conv_pick        (conv_pick),
      .decide_found     (decide_found),
      .decide_pick      (decide_pick),
      .job_eligible     (job_eligible)
  );

  // ===========================================================================
  // Entry RAM arbitration
  // ===========================================================================

  // detection staging
  logic                     det_stage_valid;
  logic   [       CH_W-1:0] det_stage_channel;
  logic   [     SLOT_W-1:0] det_stage_slot;
  det_t                     det_stage_data;

  // decision write-back queue
  logic                     writeback_out_valid;
  logic   [WRITEBACK_W-1:0] writeback_out_data;
  logic   [   CREDIT_W-1:0] writeback_count;
  logic   [   CREDIT_W-1:0] decide_inflight;
  logic                     decide_credit;
  logic   [       CH_W-1:0] writeback_channel;
  logic   [     SLOT_W-1:0] writeback_slot;
  entry_t                   writeback_entry;

  assign {writeback_channel, writeback_slot, writeback_entry} = writeback_out_data;
  assign decide_credit = (writeback_count + decide_inflight) < CREDIT_W'(WRITEBACK_DEPTH);

  // lanes
  logic [LANES-1:0]             lane_read_request;
  logic [LANES-1:0]             lane_read_word;
  logic [LANES-1:0][  CH_W-1:0] lane_read_channel;
  logic [LANES-1:0][SLOT_W-1:0] lane_read_slot;
  logic [LANES-1:0]             lane_read_grant;
  logic [LANES-1:0]             lane_issued;
  logic [LANES-1:0][  CH_W-1:0] lane_issued_channel;
  logic [LANES-1:0][SLOT_W-1:0] lane_issued_slot;
  logic                         lane_first;
  logic                         access_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_first <= 1'b0;
    end else if (access == ACCESS_JOB_ENTRY || access == ACCESS_JOB_DET) begin
      lane_first <= !access_lane;
    end
  end

  always_comb begin
    access      = ACCESS_NONE;
    access_lane = lane_first;
    if (store_valid) begin
      access = ACCESS_ENQUEUE;
    end else if (det_stage_valid) begin
      access = ACCESS_DET;
    end else if (writeback_out_valid) begin
      access = ACCESS_WRITEBACK;
    end else if (lane_read_request[lane_first] || lane_read_request[!lane_first]) begin
      access_lane = lane_read_request[lane_first] ? lane_first : !lane_first;
      access = (lane_read_word[access_lane] == WORD_DET) ? ACCESS_JOB_DET : ACCESS_JOB_ENTRY;
    end else if (decide_found && decide_credit) begin
      access = ACCESS_DECIDE;
    end else if (conv_found) begin
      access = ACCESS_CONVERT;
    end else if (rate_found) begin
      access = ACCESS_RATE;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_read_grant[lane] = (access == ACCESS_JOB_ENTRY || access == ACCESS_JOB_DET)
          && (access_lane == 1'(lane));
    end
  end

  logic                ram_en;
  logic                ram_we;
  logic   [ADDR_W-1:0] ram_addr;
  logic   [WORD_W-1:0] ram_wdata;
  logic   [WORD_W-1:0] ram_rdata;
  entry_t              enq_entry;

  always_comb begin
    enq_entry       = '0;
    enq_entry.grant = store_grant;
  end

  always_comb begin
    ram_en    = (access != ACCESS_NONE);
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    case (access)
      ACCESS_ENQUEUE: begin
        ram_we    = 1'b1;
        ram_addr  = {WORD_ENTRY, store_channel, store_slot};
        ram_wdata = WORD_W'(enq_entry);
      end
      ACCESS_DET: begin
        ram_we    = 1'b1;
        ram_addr  = {WORD_DET, det_stage_channel, det_stage_slot};
        ram_wdata = WORD_W'(det_stage_data);
      end
      ACCESS_WRITEBACK: begin
        ram_we    = 1'b1;
        ram_addr  = {WORD_ENTRY, writeback_channel, writeback_slot};
        ram_wdata = WORD_W'(writeback_entry);
      end
      ACCESS_JOB_ENTRY, ACCESS_JOB_DET: begin
        ram_addr = {
          lane_read_word[access_lane], lane_read_channel[access_lane], lane_read_slot[access_lane]
        };
      end
      ACCESS_DECIDE: ram_addr = {WORD_ENTRY, decide_pick, win_ptr[decide_pick][SLOT_W-1:0]};
      ACCESS_CONVERT: ram_addr = {WORD_ENTRY, conv_pick, win_ptr[conv_pick][SLOT_W-1:0]};
      ACCESS_RATE: ram_addr = {WORD_ENTRY, rate_pick, rate_ptr[rate_pick][SLOT_W-1:0]};
      default: ;
    endcase
  end

  ftr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_entries (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read return
  access_e              read_access;
  logic                 read_lane;
  logic    [  CH_W-1:0] read_channel;
  logic    [SLOT_W-1:0] read_slot;
  queued_t              read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_access <= ACCESS_NONE;
    end else begin
      read_access <= ram_we ? ACCESS_NONE : access;
    end
  end

  always_ff @(posedge clk) begin
    read_lane    <= access_lane;
    read_channel <= ram_addr[SLOT_W+:CH_W];
    read_slot    <= ram_addr[SLOT_W-1:0];
  end

  assign read_grant = queued_t'(ram_rdata[ENTRY_W-1-:$bits(queued_t)]);

  // ===========================================================================
  // Rate boundaries
  // ===========================================================================

  logic                           rate_advance;
  logic [     CH_W-1:0]           rate_advance_channel;
  logic                           rate_advance_early;
  logic                           rate_advance_late;
  logic [RATE_HOLD-1:0]           hold_valid;
  logic [RATE_HOLD-1:0][CH_W-1:0] hold_channel;
  logic [ CHANNELS-1:0][ K_W-1:0] k_now;
  logic [CHANNEL_W-1:0]           rate_req_channel;

  logic [ CHANNELS-1:0][    15:0] calibration;

  assign k_now = rate.k_now;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      calibration[c] = cfg.chan[c].calibration;
    end
  end

  ftr_grant_rate #(
      .CHANNELS(CHANNELS)
  ) u_rate (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (read_access == ACCESS_RATE),
      .in_channel     (read_channel),
      .in_grant       (read_grant),
      .k_now          (k_now),
      .coef_now       (rate.coef_now),
      .switch_dropped (rate.switch_dropped),
      .calibration    (calibration),
      .now            (now_tick),
      .jump           (jump_now),
      .jump_amount    (jump_amount),
      .horizon        (cfg.horizon),
      .advance_valid  (rate_advance),
      .advance_channel(rate_advance_channel),
      .advance_early  (rate_advance_early),
      .advance_late   (rate_advance_late),
      .req_valid      (rate.req_valid),
      .req_channel    (rate_req_channel),
      .req_boundary   (rate.req_boundary),
      .req_k          (rate.req_k),
      .req_coef_set   (rate.req_coef_set),
      .req_slack      (rate.req_slack),
      .req_open       (rate.req_open)
  );

  assign rate.req_channel = rate_req_channel;

  // marks kept beside each entry
  logic [CHANNELS-1:0][GRANT_DEPTH-1:0] marked_early;
  logic [CHANNELS-1:0][GRANT_DEPTH-1:0] marked_late;
  logic [  SLOT_W-1:0]                  rate_slot;

  assign rate_slot = rate_ptr[rate_advance_channel][SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_early <= '0;
      marked_late  <= '0;
    end else begin
      // A switch dropped after a jump makes the grant behind it early.
      for (int c = 0; c < CHANNELS; c++) begin
        if (rate.switch_dropped[c]) begin
          marked_early[c][SLOT_W'(rate_ptr[c]-1'b1)] <= 1'b1;
        end
      end
      if (rate_advance) begin
        marked_early[rate_advance_channel][rate_slot] <= rate_advance_early;
        marked_late[rate_advance_channel][rate_slot]  <= rate_advance_late;
      end
    end
  end

  // Keep the channel busy until a scheduled switch shows as pending, so that
  // neither a further request nor a conversion overtakes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
    end else begin
      hold_valid <= {hold_valid[RATE_HOLD-2:0], rate_advance};
    end
  end

  always_ff @(posedge clk) begin
    hold_channel <= {hold_channel[RATE_HOLD-2:0], rate_advance_channel};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_busy <= '0;
    end else begin
      if (hold_valid[RATE_HOLD-1]) begin
        rate_busy[hold_channel[RATE_HOLD-1]] <= 1'b0;
      end
      if (access == ACCESS_RATE) begin
        rate_busy[rate_pick] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic                                writeback_ready_unused;
  logic                                decided;
  logic   [       CH_W-1:0]            decided_channel;
  logic   [     SLOT_W-1:0]            decided_slot;
  entry_t                              decided_entry;
  logic   [      IDX_W-1:0]            decided_start;
  logic   [      IDX_W-1:0]            decided_stop;
  logic   [2*PDET_SYMS-1:0]            decided_reference;
  logic                                decided_due;
  logic                                decided_settled;
  logic   [     TICK_W-1:0]            decided_open_tick;
  logic                                commit;
  logic                                commit_open;

  // Installed rate boundaries, a cycle late. A window's opening instant is only bounded to 64 ticks,
  // so a boundary installed in the cycle before a decision may bound it or not either way, and the
  // register keeps the port off the decision's cut compare.
  logic   [   CHANNELS-1:0][IDX_W-1:0] boundary_index_q;
  logic   [   CHANNELS-1:0]            boundary_recent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_recent_q <= '0;
    end else begin
      boundary_recent_q <= rate.boundary_recent;
    end
  end

  always_ff @(posedge clk) begin
    boundary_index_q <= rate.boundary_index;
  end

  ftr_grant_decide #(
      .CHANNELS(CHANNELS)
  ) u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (read_access == ACCESS_DECIDE),
      .in_channel     (read_channel),
      .in_slot        (read_slot),
      .in_grant       (read_grant),
      .in_expected    (expected[read_channel]),
      .in_anchored    (anchored[read_channel]),
      .in_early       (marked_early[read_channel][read_slot]),
      .in_late        (marked_late[read_channel][read_slot]),
      .profiles       (cfg.profile),
      .preamble       (cfg.preamble),
      .write_index    (level.write_index),
      .last_valid     (last_valid),
      .last_stop      (last_stop),
      .boundary_index (boundary_index_q),
      .boundary_recent(boundary_recent_q),
      .horizon        (cfg.horizon),
      .deadline_margin(cfg.deadline_margin),
      .now            (now_tick),
      .out_valid      (decided),
      .out_channel    (decided_channel),
      .out_slot       (decided_slot),
      .out_entry      (decided_entry),
      .out_start      (decided_start),
      .out_stop       (decided_stop),
      .out_reference  (decided_reference),
      .out_due        (decided_due),
      .out_settled    (decided_settled),
      .out_open_tick  (decided_open_tick)
  );

  ftr_grant_convert #(
      .CHANNELS(CHANNELS)
  ) u_convert (
      .clk                  (clk),
      .rst_n                (rst_n),
      .convert_read         (access == ACCESS_CONVERT),
      .convert_channel      (conv_pick),
      .request              (read_access == ACCESS_CONVERT),
      .request_channel      (read_channel),
      .request_tick         (read_grant.t_start),
      .decide_read          (access == ACCESS_DECIDE),
      .decide_channel       (decide_pick),
      .decided              (decided),
      .decided_channel      (decided_channel),
      .decided_settled      (decided_settled),
      .decided_due          (decided_due),
      .decided_open_tick    (decided_open_tick),
      .jump                 (ts.jump),
      .anchor_change        (anchor.change),
      .anchor_change_channel(CH_W'(anchor.change_channel)),
      .now                  (now_tick),
      .conv_state           (conv_state),
      .expected             (expected),
      .anchored             (anchored),
      .deferred             (deferred),
      .commit               (commit),
      .conv                 (conv)
  );

  assign commit_open = commit && !decided_entry.skip;

  // A committed decision saw no jump since its read, so the total matches its time scale.
  entry_t committed_entry;

  always_comb begin
    committed_entry          = decided_entry;
    committed_entry.deadline = decided_entry.deadline - jump_tick;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_inflight <= '0;
    end else begin
      case ({
        access == ACCESS_DECIDE, decided
      })
        2'b10:   decide_inflight <= decide_inflight + 1'b1;
        2'b01:   decide_inflight <= decide_inflight - 1'b1;
        default: decide_inflight <= decide_inflight;
      endcase
    end
  end

  ftr_fifo #(
      .WIDTH(WRITEBACK_W),
      .DEPTH(WRITEBACK_DEPTH)
  ) u_writeback (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit),
      .in_ready (writeback_ready_unused),
      .in_data  ({decided_channel, decided_slot, committed_entry}),
      .out_valid(writeback_out_valid),
      .out_ready(access == ACCESS_WRITEBACK),
      .out_data (writeback_out_data),
      .count    (writeback_count)
  );

  ftr_grant_window #(
      .CHANNELS(CHANNELS)
  ) u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (deadline_now),
      .write_index       (level.write_index),
      .open              (commit_open),
      .open_channel      (decided_channel),
      .open_slot         (decided_slot),
      .open_start        (decided_start),
      .open_stop         (decided_stop),
      .open_reference    (decided_reference),
      .open_energy_thr   (decided_entry.profile.energy_thr),
      .open_peak_thr     (decided_entry.profile.peak_thr),
      .open_collision_thr(decided_entry.profile.collision_thr),
      .open_deadline     (committed_entry.deadline),
      .det_written       (access == ACCESS_DET),
      .window_busy       (window_busy),
      .last_valid        (last_valid),
      .last_stop         (last_stop),
      .det_stage_valid   (det_stage_valid),
      .det_stage_channel (det_stage_channel),
      .det_stage_slot    (det_stage_slot),
      .det_stage_data    (det_stage_data),
      .win               (win)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_pending <= '0;
    end else begin
      if (commit) begin
        writeback_pending[decided_channel] <= 1'b1;
      end
      if (access == ACCESS_WRITEBACK) begin
        writeback_pending[writeback_channel] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  ftr_grant_lane #(
      .CHANNELS(CHANNELS),
      .LANE    (0)
  ) u_lane0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .eligible      (job_eligible),
      .demod_ptr     (demod_ptr),
      .read_request  (lane_read_request[0]),
      .read_word     (lane_read_word[0]),
      .read_channel  (lane_read_channel[0]),
      .read_slot     (lane_read_slot[0]),
      .read_grant    (lane_read_grant[0]),
      .return_entry  (read_access == ACCESS_JOB_ENTRY && !read_lane),
      .return_det    (read_access == ACCESS_JOB_DET && !read_lane),
      .return_data   (ram_rdata),
      .issued        (lane_issued[0]),
      .issued_channel(lane_issued_channel[0]),
      .issued_slot   (lane_issued_slot[0]),
      .job           (job0)
  );

  ftr_grant_lane #(
      .CHANNELS(CHANNELS),
      .LANE    (1)
  ) u_lane1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .eligible      (job_eligible),
      .demod_ptr     (demod_ptr),
      .read_request  (lane_read_request[1]),
      .read_word     (lane_read_word[1]),
      .read_channel  (lane_read_channel[1]),
      .read_slot     (lane_read_slot[1]),
      .read_grant    (lane_read_grant[1]),
      .return_entry  (read_access == ACCESS_JOB_ENTRY && read_lane),
      .return_det    (read_access == ACCESS_JOB_DET && read_lane),
      .return_data   (ram_rdata),
      .issued        (lane_issued[1]),
      .issued_channel(lane_issued_channel[1]),
      .issued_slot   (lane_issued_slot[1]),
      .job           (job1)
  );

  // ===========================================================================
  // Pointers and entry states
  // ===========================================================================

  logic [CH_W-1:0] done_channel;

  assign done_channel = CH_W'(done.channel);

  ftr_grant_queue #(
      .CHANNELS(CHANNELS)
  ) u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept              (accept),
      .accept_channel      (in_channel),
      .enqueue             (access == ACCESS_ENQUEUE),
      .enqueue_channel     (store_channel),
      .enqueue_slot        (store_slot),
      .rate_advance        (rate_advance),
      .rate_advance_channel(rate_advance_channel),
      .commit              (commit),
      .commit_channel      (decided_channel),
      .commit_slot         (decided_slot),
      .commit_skip         (decided_entry.skip),
      .det_written         (access == ACCESS_DET),
      .det_channel         (det_stage_channel),
      .det_slot            (det_stage_slot),
      .issued              (lane_issued),
      .issued_channel      (lane_issued_channel),
      .issued_slot         (lane_issued_slot),
      .done_valid          (done.valid),
      .done_channel        (done_channel),
      .tail                (tail),
      .rate_ptr            (rate_ptr),
      .win_ptr             (win_ptr),
      .demod_ptr           (demod_ptr),
      .head                (head),
      .state               (state),
      .full                (full)
  );

endmodule
