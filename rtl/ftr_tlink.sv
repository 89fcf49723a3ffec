// =============================================================================
// ftr_tlink.sv
// Timing link framer and deframer
// =============================================================================

module ftr_tlink
  import ftr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      rx_strobe,
    input  logic                                      rx_bit,
    input  logic                   [LINK_PHASE_W-1:0] rx_phase,
    input  logic                                      tx_strobe,
    output logic                                      tx_bit,
    input  logic                   [LINK_PHASE_W-1:0] tx_phase,
    input  link_cfg_t                                 cfg,
           ftr_frame_if.link                          frame,
           ftr_link_status_if.link                    status
);

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  localparam int DELIM_W = 32;
  localparam int TYPE_W = 8;
  localparam int CRC_W = 32;
  localparam int COUNT_W = 16;
  localparam int SERVER_PAYLOAD = LINK_SERVER_BITS - DELIM_W - TYPE_W;
  localparam int CLIENT_PAYLOAD = LINK_CLIENT_BITS - DELIM_W - TYPE_W;
  localparam int PAYLOAD_W = SERVER_PAYLOAD;
  localparam int BIT_COUNT_W = $clog2(LINK_SERVER_BITS + 1);
  localparam int UP_FRAMES = 2;
  localparam int RUN_W = $clog2(UP_FRAMES);
  localparam int SLACK_CYCLES = CYCLES_PER_EXCHANGE / 8;
  localparam int PERIOD_W = $clog2(CYCLES_PER_EXCHANGE + SLACK_CYCLES);
  localparam int CLIENT_HEADER_W = DELIM_W + TYPE_W + 8 + LINK_SEQ_W;
  localparam logic [BIT_COUNT_W-1:0] SERVER_LAST = BIT_COUNT_W'(TYPE_W + SERVER_PAYLOAD - 1);
  localparam logic [BIT_COUNT_W-1:0] CLIENT_LAST = BIT_COUNT_W'(TYPE_W + CLIENT_PAYLOAD - 1);
  localparam logic [BIT_COUNT_W-1:0] TX_CRC_START = BIT_COUNT_W'(CLIENT_HEADER_W);
  localparam logic [BIT_COUNT_W-1:0] TX_LAST_BIT = BIT_COUNT_W'(LINK_CLIENT_BITS - 1);
  localparam logic [BIT_COUNT_W-1:0] TX_DELIM_LAST = BIT_COUNT_W'(DELIM_W - 1);

  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] crc, input logic data);
    logic feedback;
    feedback = crc[CRC_W-1] ^ data;
    return {crc[CRC_W-2:0], 1'b0} ^ (feedback ? LINK_CRC_POLY : '0);
  endfunction

  logic enable;
  assign enable = cfg.enable;

  // ===========================================================================
  // Receive deframer
  // ===========================================================================

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_TYPE,
    RX_BODY
  } rx_state_e;

  rx_state_e                   rx_state_q;
  logic      [    DELIM_W-2:0] rx_shift_q;
  logic      [    DELIM_W-1:0] rx_window;
  logic                        delimiter_hit;
  logic      [BIT_COUNT_W-1:0] rx_count_q;
  logic      [BIT_COUNT_W-1:0] rx_length_q;
  logic      [      CRC_W-1:0] rx_crc_q;
  logic      [      CRC_W-1:0] rx_crc_next;
  logic      [  PAYLOAD_W-2:0] rx_payload_q;
  logic      [     TYPE_W-1:0] rx_type_next;
  logic                        rx_server_q;
  logic                        rx_last_bit;
  logic                        good_frame;
  logic                        good_server;
  logic                        crc_error;
  logic                        framing_error;

  assign rx_window = {rx_shift_q[DELIM_W-2:0], rx_bit};
  assign delimiter_hit = enable && rx_strobe && (rx_window == LINK_DELIMITER);
  assign rx_crc_next = crc_step(rx_crc_q, rx_bit);
  assign rx_type_next = rx_window[TYPE_W-1:0];
  assign rx_last_bit = (rx_state_q == RX_BODY) && rx_strobe && (rx_count_q == rx_length_q);

  // A delimiter inside a frame ends that frame as a framing error and starts the next one.
  assign framing_error = (delimiter_hit && rx_state_q != RX_HUNT) ||
      (rx_state_q == RX_TYPE && rx_strobe && rx_count_q == BIT_COUNT_W'(TYPE_W - 1) &&
       rx_type_next != FRAME_SERVER && rx_type_next != FRAME_CLIENT);
  assign crc_error = rx_last_bit && !delimiter_hit && (rx_crc_next != '0);
  assign good_frame = rx_last_bit && !delimiter_hit && (rx_crc_next == '0);
  assign good_server = good_frame && rx_server_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_shift_q <= '0;
    end else if (rx_strobe) begin
      rx_shift_q <= rx_window[DELIM_W-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      rx_state_q  <= RX_HUNT;
      rx_count_q  <= '0;
      rx_length_q <= '0;
      rx_crc_q    <= LINK_CRC_INIT;
      rx_server_q <= 1'b0;
    end else if (delimiter_hit) begin
      rx_state_q <= RX_TYPE;
      rx_count_q <= '0;
      rx_crc_q   <= LINK_CRC_INIT;
    end else if (rx_strobe) begin
      unique case (rx_state_q)
        RX_HUNT: ;
        RX_TYPE: begin
          rx_crc_q   <= rx_crc_next;
          rx_count_q <= rx_count_q + 1'b1;
          if (rx_count_q == BIT_COUNT_W'(TYPE_W - 1)) begin
            rx_server_q <= (rx_type_next == FRAME_SERVER);
            rx_length_q <= (rx_type_next == FRAME_SERVER) ? SERVER_LAST : CLIENT_LAST;
            rx_state_q  <= framing_error ? RX_HUNT : RX_BODY;
          end
        end
        RX_BODY: begin
          rx_crc_q   <= rx_crc_next;
          rx_count_q <= rx_count_q + 1'b1;
          if (rx_last_bit) begin
            rx_state_q <= RX_HUNT;
          end
        end
        default: rx_state_q <= RX_HUNT;
      endcase
    end
  end

  // payload bits after the type, with the CRC at the bottom
  always_ff @(posedge clk) begin
    if (rx_strobe && rx_state_q == RX_BODY) begin
      rx_payload_q <= {rx_payload_q[PAYLOAD_W-3:0], rx_bit};
    end
  end

  // ===========================================================================
  // Receive outputs
  // ===========================================================================

  localparam int FIELDS_W = PAYLOAD_W - CRC_W;

  server_frame_t                fields_q;
  logic                         rx_frame_q;
  logic                         rx_drop_q;
  logic          [FIELDS_W-1:0] payload_fields;

  // the CRC at the bottom of the payload is checked by the residue and not kept
  assign payload_fields = rx_payload_q[PAYLOAD_W-2:CRC_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_frame_q <= 1'b0;
      rx_drop_q  <= 1'b0;
      fields_q   <= '0;
    end else begin
      rx_frame_q <= good_server;
      rx_drop_q  <= crc_error || framing_error;
      if (good_server) begin
        fields_q.status <= payload_fields[FIELDS_W-1-:8];
        fields_q.seq    <= payload_fields[FIELDS_W-9-:LINK_SEQ_W];
        fields_q.t1     <= payload_fields[FIELDS_W-25-:TS_W];
        fields_q.t4     <= payload_fields[FIELDS_W-73-:TS_W];
        fields_q.tod    <= payload_fields[FIELDS_W-121-:LINK_TOD_W];
      end
    end
  end

  assign frame.rx_delimiter = delimiter_hit;
  assign frame.rx_phase     = rx_phase;
  assign frame.rx_frame     = rx_frame_q;
  assign frame.rx_drop      = rx_drop_q;
  assign frame.rx_echo      = fields_q.status[0];
  assign frame.rx_seq       = fields_q.seq;
  assign frame.rx_t1        = fields_q.t1;
  assign frame.rx_t4        = fields_q.t4;

  // ===========================================================================
  // Link state and counters
  // ===========================================================================

  logic [  PERIOD_W-1:0] silence_q;
  logic                  period_end;
  logic [           7:0] missed_q;
  logic [           7:0] down_limit;
  logic [     RUN_W-1:0] good_run_q;
  logic                  up_q;
  logic [   COUNT_W-1:0] frames_q;
  logic [   COUNT_W-1:0] crc_errors_q;
  logic [   COUNT_W-1:0] framing_errors_q;
  logic [   COUNT_W-1:0] missing_q;
  logic [LINK_TOD_W-1:0] tod_q;

  // Server frames start on bit slots, so their spacing jitters by a bit. The first period without
  // a frame is counted SLACK_CYCLES late to avoid a false miss.
  assign period_end = (silence_q == PERIOD_W'(CYCLES_PER_EXCHANGE + SLACK_CYCLES - 1));
  assign down_limit = (cfg.down_frames == '0) ? 8'd1 : cfg.down_frames;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      silence_q  <= '0;
      missed_q   <= '0;
      good_run_q <= '0;
      up_q       <= 1'b0;
    end else if (good_server) begin
      silence_q <= '0;
      missed_q  <= '0;
      if (good_run_q == RUN_W'(UP_FRAMES - 1)) begin
        up_q <= 1'b1;
      end else begin
        good_run_q <= good_run_q + 1'b1;
      end
    end else begin
      silence_q <= period_end ? PERIOD_W'(SLACK_CYCLES) : silence_q + 1'b1;
      if (crc_error || framing_error) begin
        good_run_q <= '0;
      end
      if (period_end) begin
        good_run_q <= '0;
        if (up_q) begin
          missed_q <= missed_q + 1'b1;
          if (missed_q + 1'b1 >= down_limit) begin
            up_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_q         <= '0;
      crc_errors_q     <= '0;
      framing_errors_q <= '0;
      missing_q        <= '0;
      tod_q            <= '0;
    end else begin
      if (good_frame) begin
        frames_q <= frames_q + 1'b1;
      end
      if (crc_error) begin
        crc_errors_q <= crc_errors_q + 1'b1;
      end
      if (framing_error) begin
        framing_errors_q <= framing_errors_q + 1'b1;
      end
      if (enable && up_q && period_end && !good_server) begin
        missing_q <= missing_q + 1'b1;
      end
      if (rx_frame_q) begin
        tod_q <= fields_q.tod;
      end
    end
  end

  assign frame.link_up         = up_q;
  assign status.up             = up_q;
  assign status.frames         = frames_q;
  assign status.crc_errors     = crc_errors_q;
  assign status.framing_errors = framing_errors_q;
  assign status.missing        = missing_q;
  assign status.tod            = tod_q;

  // ===========================================================================
  // Transmit framer
  // ===========================================================================

  logic [       PERIOD_W-1:0] tx_timer_q;
  logic                       tx_pending_q;
  logic                       tx_busy_q;
  logic [    BIT_COUNT_W-1:0] tx_count_q;
  logic [CLIENT_HEADER_W-1:0] tx_shift_q;
  logic [          CRC_W-1:0] tx_crc_q;
  logic [     LINK_SEQ_W-1:0] tx_seq_q;
  logic [     LINK_SEQ_W-1:0] tx_frame_seq_q;
  logic                       tx_bit_q;
  logic                       idle_bit_q;
  logic                       tx_in_crc;
  logic                       tx_last;
  logic                       tx_start;
  logic [CLIENT_HEADER_W-1:0] tx_header;
  logic [          CRC_W-1:0] tx_crc_step;

  assign tx_in_crc = (tx_count_q >= TX_CRC_START);
  assign tx_last = tx_busy_q && (tx_count_q == TX_LAST_BIT);
  assign tx_start = tx_strobe && tx_pending_q && (!tx_busy_q || tx_last);
  assign tx_crc_step = crc_step(tx_crc_q, tx_bit_q);
  assign tx_header = {LINK_DELIMITER, FRAME_CLIENT, 7'd0, frame.tx_locked, tx_seq_q};

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      tx_timer_q   <= '0;
      tx_pending_q <= 1'b0;
    end else begin
      tx_timer_q <= (tx_timer_q == PERIOD_W'(CYCLES_PER_EXCHANGE - 1)) ? '0 : tx_timer_q + 1'b1;
      if (tx_timer_q == PERIOD_W'(CYCLES_PER_EXCHANGE - 1)) begin
        tx_pending_q <= 1'b1;
      end else if (tx_start) begin
        tx_pending_q <= 1'b0;
      end
    end
  end

  // idle_bit_q holds the next idle bit, so the fill after reset and each frame is 0, 1, 0, ...
  // tx_bit_q is the bit on the line, taken by the transceiver at the next strobe
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      tx_busy_q      <= 1'b0;
      tx_count_q     <= '0;
      tx_shift_q     <= '0;
      tx_crc_q       <= LINK_CRC_INIT;
      tx_seq_q       <= '0;
      tx_frame_seq_q <= '0;
      tx_bit_q       <= 1'b0;
      idle_bit_q     <= 1'b1;
    end else if (tx_strobe) begin
      if (tx_start) begin
        tx_busy_q      <= 1'b1;
        tx_count_q     <= '0;
        tx_shift_q     <= {tx_header[CLIENT_HEADER_W-2:0], 1'b0};
        tx_crc_q       <= LINK_CRC_INIT;
        tx_frame_seq_q <= tx_seq_q;
        tx_seq_q       <= tx_seq_q + 1'b1;
        tx_bit_q       <= tx_header[CLIENT_HEADER_W-1];
        idle_bit_q     <= 1'b0;
      end else if (tx_busy_q && !tx_last) begin
        tx_count_q <= tx_count_q + 1'b1;
        if (tx_in_crc) begin
          tx_crc_q <= {tx_crc_q[CRC_W-2:0], 1'b0};
          tx_bit_q <= tx_crc_q[CRC_W-2];
        end else if (tx_count_q == TX_CRC_START - 1'b1) begin
          tx_crc_q <= tx_crc_step;
          tx_bit_q <= tx_crc_step[CRC_W-1];
        end else begin
          if (tx_count_q > TX_DELIM_LAST) begin
            tx_crc_q <= tx_crc_step;
          end
          tx_bit_q   <= tx_shift_q[CLIENT_HEADER_W-1];
          tx_shift_q <= {tx_shift_q[CLIENT_HEADER_W-2:0], 1'b0};
        end
      end else begin
        tx_busy_q  <= 1'b0;
        tx_bit_q   <= idle_bit_q;
        idle_bit_q <= !idle_bit_q;
      end
    end
  end

  assign tx_bit             = tx_bit_q;
  assign frame.tx_delimiter = tx_strobe && tx_busy_q && (tx_count_q == TX_DELIM_LAST);
  assign frame.tx_phase     = tx_phase;
  assign frame.tx_seq       = tx_frame_seq_q;

endmodule
