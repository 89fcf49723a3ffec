// =============================================================================
// tb_servo_pkg.sv
// Time model and helpers of the servo testbench
// =============================================================================

package tb_servo_pkg;

  // ===========================================================================
  // Units
  // ===========================================================================

  localparam real CYCLE_NS = 1.0e9 / 384.0e6;
  localparam real TICK_NS = 97.65625;
  localparam real UNIT_NS = TICK_NS / 65536.0;
  localparam real BIT_NS = 48.828125;
  localparam real PI = 3.14159265358979;
  localparam int EXCHANGE_CYCLES = 6144;
  localparam logic [31:0] DELIMITER = 32'h1ACF_FC1D;
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;

  // ===========================================================================
  // True time of the local clock
  // ===========================================================================

  // The local clock runs (1 + ppm) fast against true time. Positions are local clk cycles with a
  // fraction, and server time is kept in 1/65536 tick.
  real true_cycle_ns = CYCLE_NS;
  real base_ns = 0.0;
  longint base_cycle = 0;
  real server_origin = 0.0;

  function automatic real true_time(real position);
    return base_ns + (position - real'(base_cycle)) * true_cycle_ns;
  endfunction

  function automatic real local_position(real time_ns);
    return real'(base_cycle) + (time_ns - base_ns) / true_cycle_ns;
  endfunction

  function automatic real server_units(real time_ns);
    return server_origin + time_ns / UNIT_NS;
  endfunction

  function automatic void set_frequency(longint cycle, real ppm);
    base_ns       = true_time(real'(cycle));
    base_cycle    = cycle;
    true_cycle_ns = CYCLE_NS / (1.0 + ppm * 1.0e-6);
  endfunction

  // 48-bit two's complement of a server time, rounded
  function automatic logic [47:0] stamp_bits(real server_time);
    real    wrapped;
    longint whole;
    wrapped = server_time - 281474976710656.0 * $floor(server_time / 281474976710656.0);
    whole   = longint'(wrapped);
    return whole[47:0];
  endfunction

  // signed difference in ns of a 32.16 timestamp against a server time
  function automatic real error_ns(logic [47:0] stamp, real server_time);
    logic   [47:0] reference;
    logic   [47:0] diff;
    longint        reference_whole;
    real           wrapped;
    wrapped         = server_time - 281474976710656.0 * $floor(server_time / 281474976710656.0);
    reference_whole = longint'($floor(wrapped));
    reference       = reference_whole[47:0];
    diff            = stamp - reference;
    return (real'(longint'({{16{diff[47]}}, diff})) - (wrapped - real'(reference_whole))) * UNIT_NS;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // ===========================================================================
  // CRC-32
  // ===========================================================================

  function automatic logic [31:0] crc_bits(logic [31:0] crc, logic data);
    logic feedback;
    feedback = crc[31] ^ data;
    return {crc[30:0], 1'b0} ^ (feedback ? CRC_POLY : 32'h0);
  endfunction

endpackage
