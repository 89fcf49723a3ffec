// =============================================================================
// ftr_interp_fetch.sv
// Ring prefetch and sample buffer of a lane
// =============================================================================

module ftr_interp_fetch
  import ftr_pkg::*;
#(
    parameter  int LANE          = 0,
    parameter  int CHANNELS      = 32,
    localparam int LANE_CHANNELS = CHANNELS / LANES,
    localparam int LC_W          = $clog2(LANE_CHANNELS),
    localparam int WORD_W        = IDX_W - 1,
    localparam int SLOTS         = 8
) (
    input logic               clk,
    input logic               rst_n,
          ftr_level_if.reader level,
          ftr_ring_if.reader  ring,

    // channel context
    input logic [LANE_CHANNELS-1:0]            active,
    input logic [LANE_CHANNELS-1:0]            zero_mode,
    input logic [LANE_CHANNELS-1:0]            generation,
    input logic [LANE_CHANNELS-1:0][IDX_W-1:0] base,

    // first word of a job
    input logic              start_write,
    input logic [  LC_W-1:0] start_lc,
    input logic [WORD_W-1:0] start_word,

    // first word again at the end of the start pass
    input logic              restart_write,
    input logic [  LC_W-1:0] restart_lc,
    input logic [WORD_W-1:0] restart_word,

    output logic [LANE_CHANNELS-1:0][WORD_W-1:0]                       rcv_word,
    output logic [LANE_CHANNELS-1:0][ SLOTS-1:0][1:0][$bits(iq_t)-1:0] buffer,
    output logic [LANE_CHANNELS-1:0][ SLOTS-1:0]                       bad
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SLOT_W = 3;
  localparam int FETCH_FIFO_DEPTH = RING_READ_LATENCY + 4;
  localparam int FETCH_AHEAD = 8;

  // ===========================================================================
  // Fetch want
  // ===========================================================================

  logic [LANE_CHANNELS-1:0]             fetch_want_q;
  logic [LANE_CHANNELS-1:0][WORD_W-1:0] req_word;

  for (genvar lc = 0; lc < LANE_CHANNELS; lc++) begin : g_want
    logic [IDX_W-1:0] write_index;
    logic [IDX_W-1:0] fetch_room;
    logic [IDX_W-1:0] written_room;

    assign write_index  = level.write_index[2*lc+LANE];

    // next word within reach of the next symbol, and both its samples written
    assign fetch_room   = base[lc] + IDX_W'(FETCH_AHEAD) - {req_word[lc], 1'b0};
    assign written_room = write_index - {req_word[lc], 1'b0} - IDX_W'(2);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fetch_want_q[lc] <= 1'b0;
      end else begin
        fetch_want_q[lc] <= active[lc] && !zero_mode[lc] && !fetch_room[IDX_W-1]
            && !written_room[IDX_W-1];
      end
    end
  end

  // ===========================================================================
  // Ring requests
  // ===========================================================================

  typedef struct packed {
    logic [LC_W-1:0]   lc;
    logic [SLOT_W-1:0] slot;
    logic              generation;
  } fetch_tag_t;

  logic                           fetch_valid_q;
  logic       [         LC_W-1:0] fetch_lc_q;
  logic       [       WORD_W-1:0] fetch_word_q;
  logic                           fetch_generation_q;
  logic                           fetch_fifo_ready;
  logic                           fetch_accept;
  logic                           fetch_request;
  logic       [LANE_CHANNELS-1:0] fetch_mask;
  logic       [           LC_W:0] fetch_pick;
  logic                           fetch_advance;
  logic                           fetch_fifo_valid;
  fetch_tag_t                     fetch_fifo_tag;
  logic                           tag_ready;

  assign fetch_accept  = fetch_valid_q && ring.req_ready;

  // The read word advances when the request is made, so a channel can ask for
  // its next word two cycles later. Its want is one cycle stale meanwhile, and
  // its pending request masks it. A request left over from an ended job still
  // goes out, but its response is dropped by the generation bit.
  assign fetch_advance = !fetch_valid_q || fetch_accept;

  always_comb begin
    fetch_mask = '1;
    if (fetch_valid_q) begin
      fetch_mask[fetch_lc_q] = 1'b0;
    end
  end

  ftr_interp_pick #(
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_fetch_pick (
      .request (fetch_want_q & fetch_mask & active),
      .previous(fetch_lc_q),
      .pick    (fetch_pick)
  );

  assign fetch_request = fetch_advance && fetch_pick[LC_W] && tag_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q      <= 1'b0;
      fetch_lc_q         <= '0;
      fetch_word_q       <= '0;
      fetch_generation_q <= 1'b0;
    end else begin
      if (fetch_advance) begin
        fetch_valid_q <= fetch_pick[LC_W] && tag_ready;
        if (fetch_pick[LC_W]) begin
          fetch_lc_q <= fetch_pick[LC_W-1:0];
          fetch_word_q <= req_word[fetch_pick[LC_W-1:0]];
          fetch_generation_q <= generation[fetch_pick[LC_W-1:0]];
        end
      end
    end
  end

  assign ring.req_valid   = fetch_valid_q;
  assign ring.req_channel = CHANNEL_W'({fetch_lc_q, LANE[0]});
  assign ring.req_index   = {fetch_word_q, 1'b0};

  // ===========================================================================
  // Responses
  // ===========================================================================

  // Responses come back in request order, so the tags queue beside them.
  logic [$clog2(FETCH_FIFO_DEPTH+1)-1:0] tag_count;

  assign tag_ready = fetch_fifo_ready && (tag_count < ($clog2(
      FETCH_FIFO_DEPTH + 1
  ))'(FETCH_FIFO_DEPTH - 1));

  ftr_fifo #(
      .WIDTH($bits(fetch_tag_t)),
      .DEPTH(FETCH_FIFO_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_accept),
      .in_ready (fetch_fifo_ready),
      .in_data  ({fetch_lc_q, fetch_word_q[SLOT_W-1:0], fetch_generation_q}),
      .out_valid(fetch_fifo_valid),
      .out_ready(ring.resp_valid),
      .out_data (fetch_fifo_tag),
      .count    (tag_count)
  );

  logic            response_take;
  logic [LC_W-1:0] tag_lc;

  assign tag_lc = fetch_fifo_tag.lc;
  assign response_take = ring.resp_valid && fetch_fifo_valid
      && (fetch_fifo_tag.generation == generation[tag_lc]) && active[tag_lc];

  // ===========================================================================
  // Word pointers and buffer
  // ===========================================================================

  // Buffer and pointers in flops without reset; active qualifies every use.
  always_ff @(posedge clk) begin
    if (start_write) begin
      req_word[start_lc] <= start_word;
      rcv_word[start_lc] <= start_word;
    end

    if (fetch_request) begin
      req_word[fetch_pick[LC_W-1:0]] <= req_word[fetch_pick[LC_W-1:0]] + WORD_W'(1);
    end

    if (response_take) begin
      rcv_word[tag_lc] <= rcv_word[tag_lc] + WORD_W'(1);
      buffer[tag_lc][fetch_fifo_tag.slot] <= ring.resp_data;
      bad[tag_lc][fetch_fifo_tag.slot] <= !ring.resp_ok;
    end

    // The restart comes last and wins over the requests and responses above.
    if (restart_write) begin
      req_word[restart_lc] <= restart_word;
      rcv_word[restart_lc] <= restart_word;
    end
  end

endmodule
