// =============================================================================
// tb_servo_server.sv
// Timing server and line model for one link
// =============================================================================

module tb_servo_server
  import tb_servo_pkg::*;
(
    input  logic         clk,
    input  longint       cycle,
    output logic         rx_strobe,
    output logic         rx_bit,
    output logic   [5:0] rx_phase,
    output logic         tx_strobe,
    output logic   [5:0] tx_phase,
    input  logic         tx_bit
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  real forward_ns = 50000.0;
  real reverse_ns = 50000.0;
  real noise_ns = 2.0;
  real error_rate = 0.0;
  bit  line_up = 1'b0;

  // queueing spikes on a share of the frames of each chosen path
  real spike_ns = 0.0;
  real spike_max_ns = 0.0;
  real spike_rate = 0.0;
  bit  spike_forward = 1'b0;
  bit  spike_reverse = 1'b0;

  int  frames_sent = 0;
  int  frames_corrupted = 0;
  int  echoes_sent = 0;
  int  client_frames = 0;
  int  client_errors = 0;
  int  spikes = 0;

  localparam int SERVER_BITS = 240;
  localparam int CLIENT_BITS = 96;
  localparam longint FRAME_NUM = 32768;
  localparam longint FRAME_DEN = 100;

  typedef struct {
    logic [15:0] seq;
    real         t4_units;
    real         ready_ns;
    real         extra_ns;
  } client_record_t;

  client_record_t        records           [          $];
  logic           [15:0] last_echo_seq;
  bit                    echoed_any = 1'b0;

  // ===========================================================================
  // Server frames
  // ===========================================================================

  longint                bit_slot = 0;
  real                   slot_position;
  longint                frame_index = 0;
  longint                frame_start = 0;
  bit                    frame_bits        [SERVER_BITS];
  bit                    in_frame = 1'b0;
  longint                idle_count = 0;

  // The random stream is drawn from only while spikes are on, so other tests see the same noise.
  function automatic real spike(bit path);
    if (!path || spike_rate <= 0.0 || uniform() >= spike_rate) return 0.0;
    spikes++;
    return spike_ns + (spike_max_ns - spike_ns) * uniform();
  endfunction

  // extra delay of the server frame on the line, and of each exchange by echoed sequence number
  real forward_spike_ns = 0.0;
  real echo_spike_ns[int];

  function automatic longint start_slot(longint index);
    return (index * FRAME_NUM + FRAME_DEN - 1) / FRAME_DEN;
  endfunction

  task automatic build_frame(longint start);
    logic [239:0] frame;
    logic [ 31:0] crc;
    logic [  7:0] status;
    logic [ 15:0] seq;
    logic [ 47:0] t1;
    logic [ 47:0] t4;
    logic [ 47:0] tod;
    real          send_ns;
    int           pick;

    send_ns = real'(start) * BIT_NS;
    t1 = stamp_bits(server_units(real'(start + 31) * BIT_NS) + noise_ns / UNIT_NS * gaussian());
    status = 8'h02;
    seq = '0;
    t4 = '0;
    pick = -1;
    foreach (records[i]) begin
      if (records[i].ready_ns <= send_ns) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      if (!echoed_any || records[pick].seq != last_echo_seq) begin
        status        = 8'h03;
        seq           = records[pick].seq;
        t4            = stamp_bits(records[pick].t4_units + noise_ns / UNIT_NS * gaussian());
        echoed_any    = 1'b1;
        last_echo_seq = records[pick].seq;
        echoes_sent++;
        echo_spike_ns[int'(seq)] = forward_spike_ns + records[pick].extra_ns;
      end
      for (int i = 0; i < pick; i++) begin
        void'(records.pop_front());
      end
    end
    tod   = 48'(frame_index / 62500);
    frame = {DELIMITER, 8'h01, status, seq, t1, t4, tod, 32'h0};
    crc   = 32'hFFFF_FFFF;
    for (int i = 32; i < SERVER_BITS - 32; i++) begin
      crc = crc_bits(crc, frame[SERVER_BITS-1-i]);
    end
    frame[31:0] = crc;
    if (uniform() < error_rate) begin
      int flip;
      flip = 32 + int'($urandom % (SERVER_BITS - 32));
      frame[SERVER_BITS-1-flip] = !frame[SERVER_BITS-1-flip];
      frames_corrupted++;
    end
    for (int i = 0; i < SERVER_BITS; i++) begin
      frame_bits[i] = frame[SERVER_BITS-1-i];
    end
    frames_sent++;
  endtask

  function automatic bit slot_value(longint slot);
    if (slot - frame_start < SERVER_BITS) begin
      return frame_bits[slot-frame_start];
    end
    return bit'((slot - frame_start - SERVER_BITS) & 1);
  endfunction

  initial begin
    slot_position = local_position(forward_ns);
    frame_start   = -SERVER_BITS;
  end

  // Outputs set at this edge are seen in the next cycle, so they carry the bits of cycle + 1.
  always @(posedge clk) begin
    rx_strobe <= 1'b0;
    while (slot_position < real'(cycle + 2)) begin
      if (bit_slot == start_slot(frame_index)) begin
        frame_start = bit_slot;
        build_frame(bit_slot);
        frame_index++;
      end
      if (line_up && slot_position >= real'(cycle + 1)) begin
        rx_strobe <= 1'b1;
        rx_bit    <= slot_value(bit_slot);
        rx_phase  <= 6'(int'($floor((slot_position - real'(cycle + 1)) * 64.0)));
      end
      bit_slot++;

      // A spike holds back a whole server frame and ends in the idle fill after it. Idle bits that
      // would arrive before the frame's last bit are lost.
      if (bit_slot == start_slot(frame_index)) forward_spike_ns = spike(spike_forward);
      else if (bit_slot == frame_start + SERVER_BITS) forward_spike_ns = 0.0;
      slot_position = local_position(real'(bit_slot) * BIT_NS + forward_ns + forward_spike_ns);
    end
  end

  // ===========================================================================
  // Client frames
  // ===========================================================================

  longint        tx_index = 1;
  logic   [31:0] hunt = '0;
  int            client_count = -1;
  logic   [63:0] client_bits;
  real           delimiter_position;

  // transmit strobes on the local bit clock, bit m at 18.75 m cycles, and the server's deframer
  always @(posedge clk) begin
    tx_strobe <= 1'b0;
    if ((tx_index * 75) / 4 == cycle + 1) begin
      tx_strobe <= 1'b1;
      tx_phase  <= 6'(((tx_index * 75) % 4) * 16);
      tx_index++;
    end

    if (tx_strobe) begin
      real  position;
      logic received;
      position = real'(cycle) + real'(tx_phase) / 64.0;
      received = tx_bit;
      if (client_count < 0) begin
        hunt = {hunt[30:0], received};
        if (hunt == DELIMITER) begin
          client_count       = 0;
          delimiter_position = position;
        end
      end else begin
        client_bits  = {client_bits[62:0], received};
        client_count = client_count + 1;
        if (client_count == CLIENT_BITS - 32) begin
          logic [31:0] crc;
          client_record_t record;
          crc = 32'hFFFF_FFFF;
          for (int i = 63; i >= 0; i--) begin
            crc = crc_bits(crc, client_bits[i]);
          end
          client_count = -1;
          hunt         = '0;
          if (line_up) begin
            if (crc == 32'h0 && client_bits[63:56] == 8'h02 && uniform() >= error_rate) begin
              record.seq = client_bits[47:32];
              record.extra_ns = spike(spike_reverse);
              record.t4_units =
                  server_units(true_time(delimiter_position) + reverse_ns + record.extra_ns);
              record.ready_ns = true_time(position) + reverse_ns + record.extra_ns;
              records.push_back(record);
              client_frames++;
            end else begin
              client_errors++;
            end
          end
        end
      end
    end
  end

endmodule
