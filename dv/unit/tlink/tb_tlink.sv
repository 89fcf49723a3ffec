// =============================================================================
// tb_tlink.sv
// Link framer and deframer testbench
// =============================================================================

module tb_tlink;
  import ftr_pkg::*;
  import tb_servo_pkg::crc_bits;

  localparam int RESET_CYCLES = 8;
  localparam int LINE_LATENCY = 37;
  localparam int DOWN_FRAMES = 3;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  ftr_frame_if frame ();
  ftr_link_status_if status ();

  link_cfg_t       link_cfg;
  logic            rx_strobe = 1'b0;
  logic            rx_bit = 1'b0;
  logic      [5:0] rx_phase = '0;
  logic            tx_strobe = 1'b0;
  logic            tx_bit;
  logic      [5:0] tx_phase = '0;
  logic            tx_locked = 1'b0;

  assign frame.tx_locked = tx_locked;

  ftr_tlink dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_strobe(rx_strobe),
      .rx_bit   (rx_bit),
      .rx_phase (rx_phase),
      .tx_strobe(tx_strobe),
      .tx_bit   (tx_bit),
      .tx_phase (tx_phase),
      .cfg      (link_cfg),
      .frame    (frame),
      .status   (status)
  );

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // ===========================================================================
  // Transmit strobes and client frame monitor
  // ===========================================================================

  // Strobes come 18 or 19 cycles apart with a random phase, 18.75 cycles on average.
  int            next_tx_gap = 19;
  int            tx_gap = 0;
  logic   [31:0] tx_hunt = '0;
  int            tx_count = -1;
  logic   [63:0] tx_body;
  int            client_frames = 0;
  logic   [15:0] expected_seq = '0;
  logic   [15:0] delimiter_seq;
  logic          gap_bits            [$];
  bit            fill_checked = 1'b0;
  longint        last_delimiter = -1;
  logic          tx_line             [$];
  longint        tx_line_cycle       [$];

  always @(posedge clk) begin
    tx_strobe <= 1'b0;
    if (rst_n) begin
      tx_gap++;
      if (tx_gap == next_tx_gap - 1) begin
        tx_strobe <= 1'b1;
        tx_phase  <= 6'($urandom_range(63));
        tx_gap      = -1;
        next_tx_gap = ($urandom_range(3) == 0) ? 18 : 19;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && tx_strobe) begin
      tx_line.push_back(tx_bit);
      tx_line_cycle.push_back(cycle);
      if (tx_count < 0) begin
        gap_bits.push_back(tx_bit);
        tx_hunt = {tx_hunt[30:0], tx_bit};
        if (tx_hunt == LINK_DELIMITER) begin
          if (!frame.tx_delimiter || frame.tx_phase != tx_phase) begin
            fail("tx_delimiter missing or phase wrong at the delimiter's last bit");
          end
          if (last_delimiter >= 0 && (cycle - last_delimiter < CYCLES_PER_EXCHANGE - 60 ||
                                      cycle - last_delimiter > CYCLES_PER_EXCHANGE + 60)) begin
            fail($sformatf("client frames %0d cycles apart", cycle - last_delimiter));
          end
          last_delimiter = cycle;
          if (fill_checked) begin
            for (int i = 0; i + 32 < gap_bits.size(); i++) begin
              if (gap_bits[i] != i[0]) begin
                fail($sformatf("idle fill bit %0d is %0b", i, gap_bits[i]));
                break;
              end
            end
          end
          gap_bits.delete();
          delimiter_seq = frame.tx_seq;
          tx_count      = 0;
        end else if (frame.tx_delimiter) begin
          fail("tx_delimiter without a delimiter");
        end
      end else begin
        if (frame.tx_delimiter) fail("tx_delimiter inside a frame");
        tx_body  = {tx_body[62:0], tx_bit};
        tx_count = tx_count + 1;
        if (tx_count == LINK_CLIENT_BITS - 32) begin
          logic [31:0] crc;
          crc = 32'hFFFF_FFFF;
          for (int i = 63; i >= 0; i--) crc = crc_bits(crc, tx_body[i]);
          if (crc != 0) fail("client frame CRC wrong");
          if (tx_body[63:56] != FRAME_CLIENT) fail("client frame type wrong");
          if (tx_body[55:48] != {7'd0, tx_locked}) fail("client frame status wrong");
          if (tx_body[47:32] != expected_seq || delimiter_seq != expected_seq) begin
            fail($sformatf(
                 "client seq %0d (tx_seq %0d), expected %0d",
                 tx_body[47:32],
                 delimiter_seq,
                 expected_seq
                 ));
          end
          expected_seq++;
          client_frames++;
          tx_count     = -1;
          tx_hunt      = '0;
          fill_checked = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Receive line
  // ===========================================================================

  // Bits reach the receiver LINE_LATENCY cycles after they are sent. The line can flip, drop or
  // repeat the 50th bit after the next delimiter. Server frames come from a queue, and the line is
  // silent while the queue is empty.
  localparam int FAULT_BIT = 50;
  typedef enum {
    FAULT_NONE,
    FAULT_FLIP,
    FAULT_SLIP,
    FAULT_REPEAT
  } fault_e;
  fault_e        fault = FAULT_NONE;
  logic   [31:0] line_hunt = '0;
  int            line_count = -1;
  logic          server_line          [$];
  bit            server_mode = 1'b0;
  int            server_gap = 0;
  int            server_next_gap = 19;

  always @(posedge clk) begin
    rx_strobe <= 1'b0;
    if (!server_mode) begin
      if (tx_line_cycle.size() > 0 && tx_line_cycle[0] + LINE_LATENCY <= cycle) begin
        logic value;
        void'(tx_line_cycle.pop_front());
        value = tx_line.pop_front();
        line_hunt = {line_hunt[30:0], value};
        if (line_count >= 0) line_count++;
        if (line_hunt == LINK_DELIMITER && fault != FAULT_NONE) line_count = 0;
        if (line_count == FAULT_BIT && fault == FAULT_FLIP) value = !value;
        if (!(line_count == FAULT_BIT && fault == FAULT_SLIP)) begin
          rx_strobe <= 1'b1;
          rx_bit    <= value;
          rx_phase  <= 6'($urandom_range(63));
          if (line_count == FAULT_BIT && fault == FAULT_REPEAT) begin
            tx_line.push_front(value);
            tx_line_cycle.push_front(cycle);
          end
        end
        if (line_count == FAULT_BIT) begin
          fault      = FAULT_NONE;
          line_count = -1;
        end
      end
    end else begin
      server_gap++;
      if (server_gap >= server_next_gap && server_line.size() > 0) begin
        logic value;
        server_gap      = 0;
        server_next_gap = ($urandom_range(3) == 0) ? 18 : 19;
        value           = server_line.pop_front();
        rx_strobe <= 1'b1;
        rx_bit    <= value;
        rx_phase  <= 6'($urandom_range(63));
      end
    end
  end

  // receive delimiter monitor on the bits the deframer sees
  logic [31:0] rx_hunt = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_strobe) begin
        rx_hunt = {rx_hunt[30:0], rx_bit};
        if (rx_hunt == LINK_DELIMITER) begin
          if (!frame.rx_delimiter || frame.rx_phase != rx_phase) begin
            fail("rx_delimiter missing or phase wrong");
          end
        end else if (frame.rx_delimiter) begin
          fail("rx_delimiter without a delimiter");
        end
      end else if (frame.rx_delimiter) begin
        fail("rx_delimiter without a strobe");
      end
    end
  end

  // ===========================================================================
  // Server frames
  // ===========================================================================

  typedef struct packed {
    logic [7:0]  status;
    logic [15:0] seq;
    logic [47:0] t1;
    logic [47:0] t4;
    logic [47:0] tod;
  } server_t;

  server_t        expected_frames[$];
  int             rx_frames = 0;
  logic    [47:0] last_tod;
  int             rx_drops = 0;

  // kind: 0 good, 1 CRC error, 2 unknown type, 3 cut short by the next delimiter
  task automatic queue_server(int kind, output server_t fields);
    logic [239:0] bits;
    logic [ 31:0] crc;
    int           length;
    fields = {
      8'($urandom),
      16'($urandom),
      {16'($urandom), 32'($urandom)},
      {16'($urandom), 32'($urandom)},
      {16'($urandom), 32'($urandom)}
    };
    bits = {LINK_DELIMITER, (kind == 2) ? 8'h05 : FRAME_SERVER, fields, 32'h0};
    crc = 32'hFFFF_FFFF;
    for (int i = 32; i < 208; i++) crc = crc_bits(crc, bits[239-i]);
    bits[31:0] = crc;
    if (kind == 1) bits[239-100] = !bits[239-100];
    length = (kind == 3) ? 120 : 240;
    for (int i = 0; i < length; i++) server_line.push_back(bits[239-i]);
    for (int i = 0; i < 80; i++) server_line.push_back(i[0]);
    if (kind == 0) expected_frames.push_back(fields);
  endtask

  always @(posedge clk) begin
    if (rst_n && frame.rx_frame) begin
      server_t fields;
      rx_frames++;
      if (expected_frames.size() == 0) begin
        fail("rx_frame with no frame expected");
      end else begin
        fields   = expected_frames.pop_front();
        last_tod = fields.tod;
        if (frame.rx_seq != fields.seq || frame.rx_t1 != fields.t1 ||
            frame.rx_t4 != fields.t4 || frame.rx_echo != fields.status[0]) begin
          fail("server frame fields wrong");
        end
      end
    end
    if (rst_n && frame.rx_drop) rx_drops++;
    if (rst_n && frame.rx_frame && frame.rx_drop) fail("rx_frame and rx_drop together");
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic expect_count(string name, int seen, int wanted);
    if (seen != wanted) fail($sformatf("%s %0d, expected %0d", name, seen, wanted));
  endtask

  task automatic send_servers(int count, int kind);
    server_t fields;
    for (int i = 0; i < count; i++) begin
      queue_server(kind, fields);
      wait_cycles(CYCLES_PER_EXCHANGE);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int frames_before;
    int crc_before;
    int framing_before;
    int missing_before;
    int drops_before;

    link_cfg             = '0;
    link_cfg.enable      = 1'b1;
    link_cfg.down_frames = 8'(DOWN_FRAMES);
    wait_cycles(RESET_CYCLES);
    rst_n <= 1'b1;

    // loopback of client frames, then a flipped bit, a dropped bit and a repeated bit
    wait_cycles(10 * CYCLES_PER_EXCHANGE);
    tx_locked <= 1'b1;
    wait_cycles(4 * CYCLES_PER_EXCHANGE);
    expect_count("frames", int'(status.frames), client_frames);
    expect_count("crc errors", int'(status.crc_errors), 0);
    if (status.up) fail("link up on client frames");

    crc_before = int'(status.crc_errors);
    frames_before = int'(status.frames);
    fault = FAULT_FLIP;
    wait_cycles(2 * CYCLES_PER_EXCHANGE);
    fault = FAULT_SLIP;
    wait_cycles(2 * CYCLES_PER_EXCHANGE);
    fault = FAULT_REPEAT;
    wait_cycles(2 * CYCLES_PER_EXCHANGE);
    expect_count("crc errors after line faults",
                 int'(status.crc_errors) - crc_before + int'(status.framing_errors), 3);
    expect_count("frames with line faults", int'(status.frames) - frames_before, 3);

    // reset in mid-frame, then loopback again
    @(posedge clk iff frame.tx_delimiter);
    wait_cycles(500);
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    expected_seq   = '0;
    tx_count       = -1;
    tx_hunt        = '0;
    last_delimiter = -1;
    fill_checked   = 1'b0;
    gap_bits.delete();
    tx_line.delete();
    tx_line_cycle.delete();
    wait_cycles(4 * CYCLES_PER_EXCHANGE);
    if (int'(status.frames) < 2) fail("no frames after reset");

    // server frames on the receive side
    server_mode = 1'b1;
    wait_cycles(2 * CYCLES_PER_EXCHANGE);
    frames_before = int'(status.frames);
    send_servers(1, 0);
    if (status.up) fail("link up after one frame");
    send_servers(1, 0);
    if (!status.up) fail("link not up after two frames");
    if (status.tod != last_tod) fail("time of day not taken from the last frame");
    send_servers(4, 0);
    crc_before     = int'(status.crc_errors);
    framing_before = int'(status.framing_errors);
    drops_before   = rx_drops;
    send_servers(1, 1);
    send_servers(1, 2);
    send_servers(1, 3);
    send_servers(3, 0);
    expect_count("crc errors", int'(status.crc_errors) - crc_before, 1);
    expect_count("framing errors", int'(status.framing_errors) - framing_before, 2);
    expect_count("rx_drop pulses", rx_drops - drops_before, 3);
    expect_count("rx_frame pulses", rx_frames, 9);
    if (!status.up) fail("link down after single errors");

    // silence takes the link down after DOWN_FRAMES periods
    missing_before = int'(status.missing);
    wait_cycles((DOWN_FRAMES + 2) * CYCLES_PER_EXCHANGE);
    if (status.up) fail("link still up after silence");
    expect_count("missing periods", int'(status.missing) - missing_before, DOWN_FRAMES);
    send_servers(3, 0);
    if (!status.up) fail("link not up again");
    if (expected_frames.size() != 0) fail("server frames lost");

    // a disabled link is down and sends only idle fill
    frames_before   = client_frames;
    link_cfg.enable = 1'b0;
    wait_cycles(2);
    if (status.up) fail("link up while disabled");
    wait_cycles(2 * CYCLES_PER_EXCHANGE);
    expect_count("client frames while disabled", client_frames - frames_before, 0);
    if (tx_count >= 0) fail("frame in progress while disabled");

    if (errors == 0) $display("PASS tlink_loopback");
    else $display("FAIL tlink_loopback %0d errors", errors);
    $finish;
  end

  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tlink_loopback watchdog");
    $finish;
  end

endmodule
