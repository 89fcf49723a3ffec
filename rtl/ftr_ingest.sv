// =============================================================================
// ftr_ingest.sv
// Sample port, counters, sync beats and rings
// =============================================================================

module ftr_ingest
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 s_tvalid,
    output logic                                 s_tready,
    input  logic                [2*SAMPLE_W-1:0] s_tdata,
    input  logic                [   CHANNEL_W:0] s_tuser,
           ftr_beat_if.tx                        raw,
           ftr_beat_if.rx                        filtered,
           ftr_anchor_if.ingest                  anchor,
           ftr_level_if.ingest                   level,
           ftr_ring_if.ring                      ring0,
           ftr_ring_if.ring                      ring1
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int BANK_CHANNELS = CHANNELS / RING_BANKS;
  localparam int BANK_SHIFT = (BANK_CHANNELS > 1) ? $clog2(BANK_CHANNELS) : 0;
  localparam int BANK_DEPTH = BANK_CHANNELS * RING_WORDS;
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int POS_W = $clog2(RING_SAMPLES);
  localparam int READ_LIMIT = RING_SAMPLES - RING_GUARD;

  typedef logic [2*SAMPLE_W*2-1:0] word_t;

  // ===========================================================================
  // Sample port and counters
  // ===========================================================================

  // Ready follows reset directly, so a beat in the first cycle after reset is taken.
  assign s_tready = rst_n;

  logic                            in_valid;
  logic                            in_sync;
  logic [CHANNEL_W-1:0]            in_channel;
  iq_t                             in_iq;
  logic                            in_stray;
  logic [ CHANNELS-1:0][IDX_W-1:0] sample_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= s_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    in_sync    <= s_tuser[CHANNEL_W];
    in_channel <= s_tuser[CHANNEL_W-1:0];
    in_iq      <= s_tdata;
  end

  assign in_stray = ({1'b0, in_channel} >= (CHANNEL_W + 1)'(CHANNELS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count      <= '0;
      raw.valid         <= 1'b0;
      anchor.sync_valid <= 1'b0;
      level.stray       <= 1'b0;
    end else begin
      raw.valid         <= in_valid && !in_stray;
      anchor.sync_valid <= in_valid && !in_stray && in_sync;
      level.stray       <= in_valid && in_stray;
      if (in_valid && !in_stray) begin
        sample_count[CH_W'(in_channel)] <= sample_count[CH_W'(in_channel)] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    raw.beat.channel    <= in_channel;
    raw.beat.sync       <= in_sync;
    raw.beat.index      <= sample_count[CH_W'(in_channel)];
    raw.beat.iq         <= in_iq;
    anchor.sync_channel <= in_channel;
    anchor.sync_index   <= sample_count[CH_W'(in_channel)];
  end

  // ===========================================================================
  // Ring write
  // ===========================================================================

  // Filtered beats are written two cycles after they arrive, so a read accepted now can be
  // refused when it would meet that write in its bank two cycles later.
  localparam int WRITE_DELAY = 2;

  logic  [ WRITE_DELAY:1]            wr_valid;
  beat_t [ WRITE_DELAY:1]            wr_beat;
  logic  [      CH_W-1:0]            wr_channel;
  logic                              wr_word;
  logic  [  CHANNELS-1:0][IDX_W-1:0] write_index;
  logic  [  CHANNELS-1:0][POS_W-1:0] write_pos;
  logic  [  CHANNELS-1:0]            filled;
  iq_t   [  CHANNELS-1:0]            stage_iq;
  logic  [RING_BANKS-1:0]            bank_write;
  logic  [    ADDR_W-1:0]            write_addr;
  word_t                             write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= '0;
    end else begin
      wr_valid <= {wr_valid[WRITE_DELAY-1:1], filtered.valid};
    end
  end

  always_ff @(posedge clk) begin
    wr_beat <= {wr_beat[WRITE_DELAY-1:1], filtered.beat};
  end

  assign wr_channel = CH_W'(wr_beat[WRITE_DELAY].channel);
  assign wr_word = wr_valid[WRITE_DELAY] && wr_beat[WRITE_DELAY].index[0];
  assign write_addr = (ADDR_W'(write_pos[wr_channel][POS_W-1:1]) << BANK_SHIFT) |
      ADDR_W'(wr_channel >> 2);
  assign write_data = {wr_beat[WRITE_DELAY].iq, stage_iq[wr_channel]};

  always_comb begin
    bank_write = '0;
    bank_write[wr_channel[1:0]] = wr_word;
  end

  // position and index advance together, one sample per beat
  // Until a ring has been filled once, indices above the write index (negative ones just after
  // reset) were never written, although their modular age looks valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      write_pos   <= '0;
      filled      <= '0;
    end else if (wr_valid[WRITE_DELAY]) begin
      write_index[wr_channel] <= write_index[wr_channel] + 1'b1;
      if (write_index[wr_channel] == IDX_W'(READ_LIMIT)) begin
        filled[wr_channel] <= 1'b1;
      end
      if (write_pos[wr_channel] == POS_W'(RING_SAMPLES - 1)) begin
        write_pos[wr_channel] <= '0;
      end else begin
        write_pos[wr_channel] <= write_pos[wr_channel] + 1'b1;
      end
    end
  end

  // first sample of a pair waits here
  always_ff @(posedge clk) begin
    if (wr_valid[WRITE_DELAY] && !wr_beat[WRITE_DELAY].index[0]) begin
      stage_iq[wr_channel] <= wr_beat[WRITE_DELAY].iq;
    end
  end

  assign level.write_index = write_index;

  // ===========================================================================
  // Ring read lanes
  // ===========================================================================

  // Lane 0 serves even channels (banks 0 and 2), lane 1 odd channels (banks 1 and 3).
  logic  [     LANES-1:0]             lane_req_valid;
  logic  [     LANES-1:0]             lane_req_ready;
  logic  [     LANES-1:0][  CH_W-1:0] lane_req_channel;
  logic  [     LANES-1:0][ IDX_W-1:0] lane_req_index;
  logic  [     LANES-1:0]             lane_resp_valid;
  logic  [     LANES-1:0]             lane_resp_ok;
  iq_t   [     LANES-1:0][       1:0] lane_resp_data;
  logic  [     LANES-1:0]             lane_overflow;
  logic  [     LANES-1:0][  CH_W-1:0] lane_overflow_channel;
  logic  [RING_BANKS-1:0]             bank_read;
  logic  [RING_BANKS-1:0][ADDR_W-1:0] bank_read_addr;
  word_t [RING_BANKS-1:0]             bank_rdata;

  assign lane_req_valid[0]   = ring0.req_valid;
  assign lane_req_channel[0] = CH_W'(ring0.req_channel);
  assign lane_req_index[0]   = ring0.req_index;
  assign ring0.req_ready     = lane_req_ready[0];
  assign ring0.resp_valid    = lane_resp_valid[0];
  assign ring0.resp_ok       = lane_resp_ok[0];
  assign ring0.resp_data     = lane_resp_data[0];
  assign lane_req_valid[1]   = ring1.req_valid;
  assign lane_req_channel[1] = CH_W'(ring1.req_channel);
  assign lane_req_index[1]   = ring1.req_index;
  assign ring1.req_ready     = lane_req_ready[1];
  assign ring1.resp_valid    = lane_resp_valid[1];
  assign ring1.resp_ok       = lane_resp_ok[1];
  assign ring1.resp_data     = lane_resp_data[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                     accept;
    logic                     valid_1;
    logic        [  CH_W-1:0] channel_1;
    logic        [ IDX_W-1:1] index_1;
    logic        [ IDX_W-1:0] age_1;
    logic        [ POS_W-1:0] pos_1;
    logic                     written_1;
    logic                     ok_1;
    logic                     lost_1;
    logic signed [   POS_W:0] pos_back;
    logic        [ POS_W-1:1] word_read;
    logic                     valid_2;
    logic        [  CH_W-1:0] channel_2;
    logic        [ IDX_W-1:1] index_2;
    logic                     ok_2;
    logic        [ADDR_W-1:0] addr_2;
    logic                     valid_3;
    logic                     ok_3;
    logic                     staged_3;
    iq_t                      stage_iq_3;
    logic                     bank_3;

    // a write in the same bank two cycles later has priority
    assign lane_req_ready[lane] = !(filtered.valid && filtered.beat.index[0] &&
                                    (filtered.beat.channel[1:0] == lane_req_channel[lane][1:0]));
    assign accept = lane_req_valid[lane] && lane_req_ready[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_1               <= 1'b0;
        valid_2               <= 1'b0;
        valid_3               <= 1'b0;
        lane_resp_valid[lane] <= 1'b0;
      end else begin
        valid_1               <= accept;
        valid_2               <= valid_1;
        valid_3               <= valid_2;
        lane_resp_valid[lane] <= valid_3;
      end
    end

    // age against the write index of the accept cycle
    always_ff @(posedge clk) begin
      channel_1 <= lane_req_channel[lane];
      index_1 <= lane_req_index[lane][IDX_W-1:1];
      age_1 <= write_index[lane_req_channel[lane]] - lane_req_index[lane];
      pos_1 <= write_pos[lane_req_channel[lane]];
      written_1 <= filled[lane_req_channel[lane]] ||
          (lane_req_index[lane] < write_index[lane_req_channel[lane]]);
    end

    // readable when 0 < write_index - s < RING_SAMPLES - RING_GUARD
    assign ok_1 = written_1 && !age_1[IDX_W-1] && (age_1 != '0) && (age_1 < IDX_W'(READ_LIMIT));
    assign lost_1 = !age_1[IDX_W-1] && (age_1 >= IDX_W'(READ_LIMIT));
    assign pos_back = $signed({1'b0, pos_1}) - $signed({1'b0, age_1[POS_W-1:0]});
    assign word_read = pos_back[POS_W] ?
        (POS_W - 1)'((pos_back + (POS_W + 1)'(RING_SAMPLES)) >>> 1) : (POS_W - 1)'(pos_back >>> 1);

    always_ff @(posedge clk) begin
      channel_2 <= channel_1;
      index_2   <= index_1;
      ok_2      <= ok_1;
      addr_2    <= (ADDR_W'(word_read) << BANK_SHIFT) | ADDR_W'(channel_1 >> 2);
    end

    // A sample whose pair is still being staged is taken from the staging register.
    always_ff @(posedge clk) begin
      ok_3       <= ok_2;
      staged_3   <= (write_index[channel_2] == {index_2, 1'b1});
      stage_iq_3 <= stage_iq[channel_2];
      bank_3     <= channel_2[1];
    end

    assign bank_read[lane]             = valid_2 && ok_2 && !channel_2[1];
    assign bank_read[lane+2]           = valid_2 && ok_2 && channel_2[1];
    assign bank_read_addr[lane]        = addr_2;
    assign bank_read_addr[lane+2]      = addr_2;
    assign lane_overflow[lane]         = valid_1 && lost_1;
    assign lane_overflow_channel[lane] = channel_1;

    always_ff @(posedge clk) begin
      lane_resp_ok[lane] <= ok_3;
      lane_resp_data[lane][1] <= bank_rdata[{bank_3, 1'(lane)}][2*SAMPLE_W+:2*SAMPLE_W];
      lane_resp_data[lane][0] <= staged_3 ? stage_iq_3 :
          bank_rdata[{bank_3, 1'(lane)}][2*SAMPLE_W-1:0];
    end
  end

  // ===========================================================================
  // Ring banks
  // ===========================================================================

  for (genvar bank = 0; bank < RING_BANKS; bank++) begin : g_bank
    ftr_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(2 * 2 * SAMPLE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write[bank] || bank_read[bank]),
        .we   (bank_write[bank]),
        .addr (bank_write[bank] ? write_addr : bank_read_addr[bank]),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Overflow events
  // ===========================================================================

  // Both lanes can lose a read in one cycle, so each lane queues its events and the fuller
  // queue is drained first. A full queue drops the event, which only affects statistics.
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  logic [LANES-1:0]                    event_room;
  logic [LANES-1:0]                    event_valid;
  logic [LANES-1:0]                    event_pop;
  logic [LANES-1:0][         CH_W-1:0] event_channel;
  logic [LANES-1:0][EVENT_COUNT_W-1:0] event_count;
  logic                                event_lane;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_event
    ftr_fifo #(
        .WIDTH(CH_W),
        .DEPTH(EVENT_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lane_overflow[lane] && event_room[lane]),
        .in_ready (event_room[lane]),
        .in_data  (lane_overflow_channel[lane]),
        .out_valid(event_valid[lane]),
        .out_ready(event_pop[lane]),
        .out_data (event_channel[lane]),
        .count    (event_count[lane])
    );
  end

  assign event_lane   = event_valid[1] && (!event_valid[0] || (event_count[1] > event_count[0]));
  assign event_pop[0] = event_valid[0] && !event_lane;
  assign event_pop[1] = event_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level.overflow         <= 1'b0;
      level.overflow_channel <= '0;
    end else begin
      level.overflow         <= |event_valid;
      level.overflow_channel <= CHANNEL_W'(event_channel[event_lane]);
    end
  end

endmodule
