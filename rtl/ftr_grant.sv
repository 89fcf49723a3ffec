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
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   s_tvalid,
    output logic                                   s_tready,
    input  logic               [GRANT_TDATA_W-1:0] s_tdata,
           ftr_cfg_if.unit                         cfg,
           ftr_ts_if.sink                          ts,
           ftr_anchor_if.grant                     anchor,
           ftr_conv_if.client                      conv,
           ftr_rate_if.grant                       rate,
           ftr_level_if.reader                     level,
           ftr_win_if.grant                        win,
           ftr_job_if.grant                        job0,
           ftr_job_if.grant                        job1,
           ftr_done_if.grant                       done
);

  localparam int CH_W = $clog2(CHANNELS);
  localparam int ADDR_W = 1 + CH_W + SLOT_W;
  localparam int DEPTH = 2 * CHANNELS * GRANT_DEPTH;
  localparam int WRITEBACK_DEPTH = 4;
  localparam int WRITEBACK_W = CH_W + SLOT_W + ENTRY_W;
  localparam int CREDIT_W = $clog2(WRITEBACK_DEPTH + 1);
  localparam logic [PTR_W-1:0] FULL_DISTANCE = PTR_W'(GRANT_DEPTH);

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
  logic         [CHANNELS-1:0]                  stale;
  idx_fix_t     [CHANNELS-1:0]                  expected;
  logic         [CHANNELS-1:0]                  anchored;
  logic         [CHANNELS-1:0]                  writeback_pending;
  logic         [CHANNELS-1:0]                  deferred;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      full[c] = (tail[c] - head[c]) == FULL_DISTANCE;
    end
  end

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  // Every user takes the timestamp a cycle late from here, to keep the unit's input port, which
  // carries 30% of the period as input delay, off the rate and deadline arithmetic.
  ts_t  now_q;
  logic jump_q;
  ts_t  jump_amount_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_q <= 1'b0;
    end else begin
      jump_q <= ts.jump;
    end
  end

  always_ff @(posedge clk) begin
    now_q         <= ts.now;
    jump_amount_q <= ts.jump_amount;
  end

  // ===========================================================================
  // Grant port
  // ===========================================================================

  grant_t                          grant_in;
  logic     [            CH_W-1:0] in_channel;
  logic                            accept;
  profile_t                        in_profile;
  logic     [MINISLOT_SHIFT_W-1:0] in_shift;
  logic                            in_invalid;
  queued_t                         in_queued;

  assign grant_in   = grant_t'(s_tdata);
  assign in_channel = CH_W'(grant_in.channel);
  assign s_tready   = rst_n && !full[in_channel];
  assign accept     = s_tvalid && s_tready;
  assign in_profile = cfg.profile[grant_in.profile];
  assign in_shift   = cfg.chan[in_channel].minislot_shift;

  always_comb begin
    in_invalid = (grant_in.grant_class == CLASS_RESERVED)
        || (int'(grant_in.channel) >= CHANNELS)
        || (grant_in.length == '0)
        || (in_profile.pre_length == '0)
        || (int'(in_profile.k) < K_MIN)
        || (int'(in_profile.k) > K_MAX);
    if (grant_in.grant_class == CLASS_INITIAL) begin
      in_invalid = in_invalid || (grant_in.ir_window == '0)
          || (int'(grant_in.ir_window) > IR_WINDOW_MAX);
    end
  end

  logic unused_grant_bits;

  assign unused_grant_bits = ^{grant_in.reserved_hi, grant_in.reserved_lo, in_profile};

  always_comb begin
    in_queued             = '0;
    in_queued.tag         = grant_in.tag;
    in_queued.length      = grant_in.length;
    in_queued.t_start     = grant_in.minislot << (MINISLOT_BASE_SHIFT + int'(in_shift));
    in_queued.grant_class = grant_in.grant_class;
    in_queued.profile     = grant_in.profile;
    in_queued.ir_window   = grant_in.ir_window;
    in_queued.invalid     = in_invalid;
    in_queued.k           = in_profile.k;
    in_queued.coef_set    = in_profile.coef_set;
    in_queued.window_pre  = in_profile.window_pre;
    in_queued.window_post = in_profile.window_post;
  end

  // enqueue stage
  logic                 enq_valid;
  logic    [  CH_W-1:0] enq_channel;
  logic    [SLOT_W-1:0] enq_slot;
  queued_t              enq_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_valid <= 1'b0;
    end else begin
      enq_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      enq_channel <= in_channel;
      enq_slot    <= tail[in_channel][SLOT_W-1:0];
      enq_grant   <= in_queued;
    end
  end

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

  // ===========================================================================
  // Requests for the entry RAM
  // ===========================================================================

  logic [CHANNELS-1:0] rate_request;
  logic [CHANNELS-1:0] conv_request;
  logic [CHANNELS-1:0] decide_request;
  logic [CHANNELS-1:0] job_eligible;
  logic [CHANNELS-1:0] window_busy;
  logic [CHANNELS-1:0] last_valid;
  logic [CHANNELS-1:0][IDX_W-1:0] last_stop;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      rate_request[c] = (rate_ptr[c] != tail[c])
          && (state[c][rate_ptr[c][SLOT_W-1:0]] == ENTRY_QUEUED)
          && !rate_busy[c] && !rate.switch_pending[c];
      conv_request[c] = (win_ptr[c] != rate_ptr[c]) && (conv_state[c] == CONV_IDLE)
          && !rate_busy[c];
      decide_request[c] = (conv_state[c] == CONV_READY) && !window_busy[c] && !writeback_pending[c]
          && !deferred[c];
      job_eligible[c] = (head[c] == demod_ptr[c]) && (demod_ptr[c] != win_ptr[c])
          && (state[c][demod_ptr[c][SLOT_W-1:0]] == ENTRY_DETECTED) && !writeback_pending[c];
    end
  end

  logic               rate_found;
  logic    [CH_W-1:0] rate_pick;
  logic               conv_found;
  logic    [CH_W-1:0] conv_pick;
  logic               decide_found;
  logic    [CH_W-1:0] decide_pick;
  access_e            access;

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
    if (enq_valid) begin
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
    enq_entry.grant = enq_grant;
  end

  always_comb begin
    ram_en    = (access != ACCESS_NONE);
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    case (access)
      ACCESS_ENQUEUE: begin
        ram_we    = 1'b1;
        ram_addr  = {WORD_ENTRY, enq_channel, enq_slot};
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
      .calibration    (calibration),
      .now            (now_q.tick),
      .horizon        (cfg.burst.horizon),
      .advance_valid  (rate_advance),
      .advance_channel(rate_advance_channel),
      .advance_early  (rate_advance_early),
      .advance_late   (rate_advance_late),
      .req_valid      (rate.req_valid),
      .req_channel    (rate_req_channel),
      .req_boundary   (rate.req_boundary),
      .req_k          (rate.req_k),
      .req_coef_set   (rate.req_coef_set)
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
    end else if (rate_advance) begin
      marked_early[rate_advance_channel][rate_slot] <= rate_advance_early;
      marked_late[rate_advance_channel][rate_slot]  <= rate_advance_late;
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
  // Conversion of the window-pointer entry
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv.req_valid <= 1'b0;
    end else begin
      conv.req_valid <= (read_access == ACCESS_CONVERT);
    end
  end

  always_ff @(posedge clk) begin
    conv.req_channel <= CHANNEL_W'(read_channel);
    conv.req_tick    <= read_grant.t_start;
  end

  // ===========================================================================
  // Deadline time
  // ===========================================================================

  // Deadlines past the window pointer are held as timestamp ticks less every jump since reset.
  // A jump then leaves them on the same samples, with no rewrite of the entry RAM.
  ts_t               jump_total;
  logic              frac_borrow;
  logic [TICK_W-1:0] deadline_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_total <= '0;
    end else if (jump_q) begin
      jump_total <= ts_t'(jump_total + jump_amount_q);
    end
  end

  assign frac_borrow = now_q.frac < jump_total.frac;

  // The timestamp carries a jump from the cycle of jump_q and the total from the next, so the
  // deadline time holds for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_now <= '0;
    end else if (!jump_q) begin
      deadline_now <= now_q.tick - jump_total.tick - TICK_W'(frac_borrow);
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic                     writeback_ready_unused;
  logic                     decided;
  logic   [       CH_W-1:0] decided_channel;
  logic   [     SLOT_W-1:0] decided_slot;
  entry_t                   decided_entry;
  logic   [      IDX_W-1:0] decided_start;
  logic   [      IDX_W-1:0] decided_stop;
  logic   [2*PDET_SYMS-1:0] decided_reference;
  logic                     decided_due;
  logic   [     TICK_W-1:0] decided_open_tick;
  logic                     decided_abort;
  logic                     defer;
  logic                     commit;
  logic                     commit_open;
  logic   [       CH_W-1:0] change_channel;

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
      .horizon        (cfg.burst.horizon),
      .deadline_margin(cfg.burst.deadline_margin),
      .now            (now_q.tick),
      .out_valid      (decided),
      .out_channel    (decided_channel),
      .out_slot       (decided_slot),
      .out_entry      (decided_entry),
      .out_start      (decided_start),
      .out_stop       (decided_stop),
      .out_reference  (decided_reference),
      .out_due        (decided_due),
      .out_open_tick  (decided_open_tick)
  );

  assign change_channel = CH_W'(anchor.change_channel);

  // A decision made on an expected index that an anchor change or a jump has
  // since moved is dropped, and the entry is converted again. A jump moves
  // every anchor, so it counts as a change on every channel.
  assign decided_abort = stale[decided_channel] || ts.jump
      || (anchor.change && change_channel == decided_channel);
  // A window that is not yet due is deferred, and the entry keeps its conversion until the scan
  // below finds its opening time reached.
  assign defer = decided && !decided_abort && !decided_entry.skip && !decided_due;
  assign commit = decided && !decided_abort && !defer;
  assign commit_open = commit && !decided_entry.skip;

  // A committed decision saw no jump since its read, so the total matches its time scale.
  entry_t committed_entry;

  always_comb begin
    committed_entry          = decided_entry;
    committed_entry.deadline = decided_entry.deadline - jump_total.tick;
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

  // per-channel conversion state
  logic [CHANNELS-1:0] changed;
  logic [CHANNELS-1:0] answered;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      changed[c]  = ts.jump || (anchor.change && (change_channel == CH_W'(c)));
      answered[c] = conv.resp_valid && (CH_W'(conv.resp_channel) == CH_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        conv_state[c] <= CONV_IDLE;
      end
      stale <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        case (conv_state[c])
          CONV_IDLE: begin
            stale[c] <= 1'b0;
            if (access == ACCESS_CONVERT && conv_pick == CH_W'(c)) begin
              conv_state[c] <= CONV_WAIT;
            end
          end
          CONV_WAIT: begin
            if (answered[c]) begin
              conv_state[c] <= (stale[c] || changed[c]) ? CONV_IDLE : CONV_READY;
              stale[c]      <= 1'b0;
            end else if (changed[c]) begin
              stale[c] <= 1'b1;
            end
          end
          // A change in the cycle the decision read is granted still lets
          // the read go ahead, so the decision is marked stale instead.
          CONV_READY: begin
            if (access == ACCESS_DECIDE && decide_pick == CH_W'(c)) begin
              conv_state[c] <= CONV_DECIDE;
              stale[c]      <= changed[c];
            end else if (changed[c]) begin
              conv_state[c] <= CONV_IDLE;
            end
          end
          default: begin
            if (decided && decided_channel == CH_W'(c)) begin
              conv_state[c] <= defer ? CONV_READY : CONV_IDLE;
              stale[c]      <= 1'b0;
            end else if (changed[c]) begin
              stale[c] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Deferred windows
  // ===========================================================================

  // One channel is checked per cycle, so a window opens at most CHANNELS cycles after its time.
  logic [CHANNELS-1:0][TICK_W-1:0] open_tick;
  logic [    CH_W-1:0]             defer_scan;
  logic [  TICK_W-1:0]             defer_wait;

  assign defer_wait = now_q.tick - open_tick[defer_scan];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deferred   <= '0;
      defer_scan <= '0;
    end else begin
      defer_scan <= defer_scan + 1'b1;
      if (deferred[defer_scan] && !defer_wait[TICK_W-1]) begin
        deferred[defer_scan] <= 1'b0;
      end
      if (defer) begin
        deferred[decided_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (defer) begin
      open_tick[decided_channel] <= decided_open_tick;
    end
  end

  always_ff @(posedge clk) begin
    if (conv.resp_valid) begin
      expected[CH_W'(conv.resp_channel)] <= conv.resp_index;
      anchored[CH_W'(conv.resp_channel)] <= conv.resp_anchored;
    end
  end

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

  logic            release_entry;
  logic [CH_W-1:0] done_channel;

  assign done_channel  = CH_W'(done.channel);
  assign release_entry = done.valid && (head[done_channel] != demod_ptr[done_channel]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail      <= '0;
      rate_ptr  <= '0;
      win_ptr   <= '0;
      demod_ptr <= '0;
      head      <= '0;
    end else begin
      if (accept) begin
        tail[in_channel] <= tail[in_channel] + 1'b1;
      end
      if (rate_advance) begin
        rate_ptr[rate_advance_channel] <= rate_ptr[rate_advance_channel] + 1'b1;
      end
      if (commit) begin
        win_ptr[decided_channel] <= win_ptr[decided_channel] + 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_issued[lane]) begin
          demod_ptr[lane_issued_channel[lane]] <= demod_ptr[lane_issued_channel[lane]] + 1'b1;
        end
      end
      if (release_entry) begin
        head[done_channel] <= head[done_channel] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int e = 0; e < GRANT_DEPTH; e++) begin
          state[c][e] <= ENTRY_FREE;
        end
      end
    end else begin
      if (access == ACCESS_ENQUEUE) begin
        state[enq_channel][enq_slot] <= ENTRY_QUEUED;
      end
      if (commit) begin
        state[decided_channel][decided_slot] <= decided_entry.skip ? ENTRY_DETECTED : ENTRY_OPEN;
      end
      if (access == ACCESS_DET) begin
        state[det_stage_channel][det_stage_slot] <= ENTRY_DETECTED;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_issued[lane]) begin
          state[lane_issued_channel[lane]][lane_issued_slot[lane]] <= ENTRY_DEMOD;
        end
      end
      if (release_entry) begin
        state[done_channel][head[done_channel][SLOT_W-1:0]] <= ENTRY_REPORTED;
      end
    end
  end

endmodule
