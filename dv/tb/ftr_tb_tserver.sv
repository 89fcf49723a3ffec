// =============================================================================
// ftr_tb_tserver.sv
// Timing server and line transceiver of one link
// =============================================================================

module ftr_tb_tserver
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
#(
    parameter string NAME = "link 0"
) (
    input  logic                    clk,
    output logic                    rx_strobe,
    output logic                    rx_bit,
    output logic [LINK_PHASE_W-1:0] rx_phase,
    output logic                    tx_strobe,
    input  logic                    tx_bit,
    output logic [LINK_PHASE_W-1:0] tx_phase,
    output int                      error_count
);

  localparam real SERVER_FRAME_TICKS = 163.84;
  localparam real TICKS_PER_SECOND = 10.24e6;
  localparam int CLIENT_BODY_BITS = LINK_CLIENT_BITS - 32;
  localparam int SERVER_BODY_BITS = LINK_SERVER_BITS - 32;
  localparam int PERIOD_SLACK = 20;

  // ===========================================================================
  // Settings
  // ===========================================================================

  bit     enabled = 1'b0;
  bit     line_down = 1'b0;
  real    base_ticks = 0.0;
  real    base_cycle = 0.0;
  real    ppm = 0.0;
  real    forward_cycles = 0.0;
  real    reverse_cycles = 0.0;
  real    jitter_ticks = 0.0;
  int     error_percent = 0;
  longint tod_base = 0;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  int     errors = 0;
  int     server_frames = 0;
  int     corrupted_frames = 0;
  int     client_frames = 0;
  int     echoes = 0;

  longint edge_count = 0;

  // ===========================================================================
  // Line state
  // ===========================================================================

  typedef struct {
    real                   arrival;
    logic [LINK_SEQ_W-1:0] seq;
    logic [TS_W-1:0]       t4;
  } echo_rec_t;

  echo_rec_t                         echo_queue           [$];
  real                               next_frame;
  real                               server_origin;
  longint                            server_index;
  logic      [SERVER_BODY_BITS+31:0] frame_bits;
  int                                frame_left;
  logic                              idle_bit;
  longint                            rx_cycle;
  logic      [     LINK_PHASE_W-1:0] rx_phase_next;
  logic                              rx_bit_next;
  bit                                rx_lost;

  real                               client_origin;
  longint                            client_index;
  longint                            tx_cycle;
  logic      [     LINK_PHASE_W-1:0] tx_phase_next;
  real                               tx_edge;
  logic      [                 31:0] hunt_bits;
  logic      [ CLIENT_BODY_BITS-1:0] client_bits;
  int                                client_count;
  bit                                hunting;
  real                               delimiter_edge;
  real                               last_delimiter;
  bit                                last_delimiter_valid;
  logic      [       LINK_SEQ_W-1:0] last_seq;
  bit                                last_seq_valid;

  assign error_count = errors;

  initial begin
    rx_strobe = 1'b0;
    rx_bit    = 1'b0;
    rx_phase  = '0;
    tx_strobe = 1'b0;
    tx_phase  = '0;
  end

  // ===========================================================================
  // Server clock
  // ===========================================================================

  // Server time in ticks at a local instant given in clk cycles
  function automatic real server_time(input real local_cycle);
    return base_ticks + (local_cycle - base_cycle) * TICKS_PER_CYCLE * (1.0 + ppm * 1.0e-6);
  endfunction

  function automatic real stamp_noise();
    return jitter_ticks == 0.0 ? 0.0 : jitter_ticks * gaussian();
  endfunction

  // Edge instants lie on the 1/64 cycle grid the transceiver reports
  function automatic real on_phase_grid(input real instant);
    return $floor(instant * 64.0) / 64.0;
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================

  // Server time is ticks at local cycle at_cycle; the link starts at once.
  task automatic start(input real ticks, input real at_cycle);
    base_ticks    = ticks;
    base_cycle    = at_cycle;
    next_frame    = server_time(real'(edge_count) + 1.0);
    server_origin = real'(edge_count) + 1.0 + 3.0 * uniform();
    server_index  = 0;
    client_origin = real'(edge_count) + 1.0 + 3.0 * uniform();
    client_index  = 0;
    frame_left    = 0;
    idle_bit      = 1'b0;
    echo_queue.delete();
    forget_client();
    schedule_rx();
    schedule_tx();
    enabled = 1'b1;
  endtask

  // A clk reset restarts the block's sequence numbers and frame timer
  task automatic forget_client();
    hunting              = 1'b1;
    hunt_bits            = '0;
    last_seq_valid       = 1'b0;
    last_delimiter_valid = 1'b0;
  endtask

  task automatic set_cable(input real forward, input real reverse);
    forward_cycles = forward;
    reverse_cycles = reverse;
  endtask

  // Server frequency change at a local cycle. Server time and the next bit's
  // send instant stay continuous.
  task automatic set_ppm(input real new_ppm, input real at_cycle);
    real next_send;
    next_send     = server_send(server_index);
    base_ticks    = server_time(at_cycle);
    base_cycle    = at_cycle;
    ppm           = new_ppm;
    server_origin = next_send - real'(server_index) * CYCLES_PER_BIT / (1.0 + ppm * 1.0e-6);
  endtask

  // ===========================================================================
  // Server to block
  // ===========================================================================

  function automatic real server_send(input longint index);
    return server_origin + real'(index) * CYCLES_PER_BIT / (1.0 + ppm * 1.0e-6);
  endfunction

  task automatic build_frame(input real delimiter_send);
    logic [SERVER_BODY_BITS-33:0] body;
    logic [                  7:0] status;
    logic [       LINK_SEQ_W-1:0] seq;
    logic [             TS_W-1:0] t1;
    logic [             TS_W-1:0] t4;
    logic [       LINK_TOD_W-1:0] tod;
    logic [                 31:0] crc;
    real                          now_ticks;
    int                           flip;

    status = 8'h02;
    seq    = '0;
    t4     = '0;
    if (echo_queue.size() > 0 && echo_queue[0].arrival <= delimiter_send) begin
      status[0] = 1'b1;
      seq       = echo_queue[0].seq;
      t4        = echo_queue[0].t4;
      void'(echo_queue.pop_front());
      echoes++;
    end
    now_ticks = server_time(delimiter_send);
    t1        = ticks_to_ts(now_ticks + stamp_noise());
    tod       = LINK_TOD_W'(tod_base + longint'($floor(now_ticks / TICKS_PER_SECOND)));
    body      = {FRAME_SERVER, status, seq, t1, t4, tod};

    crc       = LINK_CRC_INIT;
    for (int b = $bits(body) - 1; b >= 0; b--) crc = crc32_bit(crc, body[b]);
    frame_bits = {LINK_DELIMITER, body, crc};

    if (error_percent > 0 && $urandom_range(99) < error_percent) begin
      flip = $urandom_range(SERVER_BODY_BITS - 1);
      frame_bits[flip] = ~frame_bits[flip];
      corrupted_frames++;
    end
    frame_left = LINK_SERVER_BITS;
    server_frames++;
  endtask

  // Next bit on the line and the cycle and phase of its arrival
  task automatic schedule_rx();
    real send;
    real arrival;

    send = server_send(server_index);
    if (frame_left == 0 && server_time(send) >= next_frame) begin
      build_frame(server_send(server_index + 31));
      next_frame += SERVER_FRAME_TICKS;
    end
    if (frame_left > 0) begin
      rx_bit_next = frame_bits[frame_left-1];
      frame_left--;
      if (frame_left == 0) idle_bit = 1'b0;
    end else begin
      rx_bit_next = idle_bit;
      idle_bit    = ~idle_bit;
    end

    arrival       = on_phase_grid(send + forward_cycles);
    rx_cycle      = longint'($floor(arrival));
    rx_phase_next = LINK_PHASE_W'(int'((arrival - real'(rx_cycle)) * 64.0));
    rx_lost       = line_down;
    server_index++;
  endtask

  // ===========================================================================
  // Block to server
  // ===========================================================================

  task automatic schedule_tx();
    real edge_instant;
    edge_instant  = on_phase_grid(client_origin + real'(client_index) * CYCLES_PER_BIT);
    tx_cycle      = longint'($floor(edge_instant));
    tx_phase_next = LINK_PHASE_W'(int'((edge_instant - real'(tx_cycle)) * 64.0));
    client_index++;
  endtask

  task automatic take_client_bit(input logic value, input real edge_instant);
    logic      [31:0] crc;
    echo_rec_t        echo;
    real              period;

    if (hunting) begin
      hunt_bits = {hunt_bits[30:0], value};
      if (hunt_bits == LINK_DELIMITER) begin
        hunting        = 1'b0;
        client_count   = 0;
        delimiter_edge = edge_instant;
      end
      return;
    end

    client_bits = {client_bits[CLIENT_BODY_BITS-2:0], value};
    client_count++;
    if (client_count < CLIENT_BODY_BITS) return;
    hunting = 1'b1;
    hunt_bits = '0;

    crc = LINK_CRC_INIT;
    for (int b = CLIENT_BODY_BITS - 1; b >= 32; b--) crc = crc32_bit(crc, client_bits[b]);
    if (crc != client_bits[31:0]) begin
      $error("%s: client frame CRC 0x%08h, expected 0x%08h", NAME, client_bits[31:0], crc);
      errors++;
      return;
    end
    if (client_bits[CLIENT_BODY_BITS-1-:8] != FRAME_CLIENT) begin
      $error("%s: client frame type 0x%02h", NAME, client_bits[CLIENT_BODY_BITS-1-:8]);
      errors++;
      return;
    end

    echo.seq = client_bits[32+:LINK_SEQ_W];
    if (last_seq_valid && echo.seq != LINK_SEQ_W'(last_seq + 1)) begin
      $error("%s: client seq %0d after %0d", NAME, echo.seq, last_seq);
      errors++;
    end
    // The first frame may have waited for the first strobe, so its spacing is
    // not checked.
    if (last_delimiter_valid) begin
      period = delimiter_edge - last_delimiter;
      if (period < CYCLES_PER_EXCHANGE - PERIOD_SLACK ||
          period > CYCLES_PER_EXCHANGE + PERIOD_SLACK) begin
        $error("%s: client frames %0.2f cycles apart", NAME, period);
        errors++;
      end
    end
    last_seq             = echo.seq;
    last_seq_valid       = 1'b1;
    last_delimiter       = delimiter_edge;
    last_delimiter_valid = 1'b1;

    echo.arrival         = delimiter_edge + reverse_cycles;
    echo.t4              = ticks_to_ts(server_time(echo.arrival) + stamp_noise());
    echo_queue.push_back(echo);
    client_frames++;
  endtask

  // ===========================================================================
  // Line
  // ===========================================================================

  always @(posedge clk) begin
    edge_count++;

    if (tx_strobe) take_client_bit(tx_bit, tx_edge);

    rx_strobe <= 1'b0;
    tx_strobe <= 1'b0;
    if (enabled) begin
      while (rx_cycle < edge_count) schedule_rx();
      if (rx_cycle == edge_count) begin
        rx_strobe <= !rx_lost;
        rx_bit    <= rx_bit_next;
        rx_phase  <= rx_phase_next;
        schedule_rx();
      end

      while (tx_cycle < edge_count) schedule_tx();
      if (tx_cycle == edge_count) begin
        tx_strobe <= 1'b1;
        tx_phase  <= tx_phase_next;
        tx_edge = real'(tx_cycle) + real'(tx_phase_next) / 64.0;
        schedule_tx();
      end
    end
  end

endmodule
