// =============================================================================
// ftr_tb_pkg.sv
// Testbench constants, CRC-32 and number helpers
// =============================================================================

package ftr_tb_pkg;
  import ftr_pkg::*;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // Half periods in the default time unit. No file sets a timescale, so only
  // the ratio of the two clocks is fixed (384 MHz against about 99.9 MHz).
  localparam int CLK_HALF = 1302;
  localparam int PCLK_HALF = 5005;
  localparam real TICKS_PER_CYCLE = 2.0 / 75.0;
  localparam real CYCLES_PER_BIT = 18.75;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int APB_WAIT_LIMIT = 2000;

  // Register access time, from the end of the setup phase to PREADY. A
  // statistics low word may take longer than any other register.
  localparam int ACCESS_PCLK_CYCLES = 7;
  localparam int ACCESS_CLK_CYCLES = 15;
  localparam int ACCESS_STATS_CLK_CYCLES = 46;

  localparam int RESET_CYCLES = 16;
  localparam int SMOKE_CYCLES = 2000;
  localparam int DRAIN_CYCLES = 4000;

  // Case cycle by which the software jump must have landed. Case files place
  // no beat or grant before it.
  localparam longint SETTLE_CYCLE = 1500;

  localparam int LOCK_REPORT_CYCLES = 10 * CYCLES_PER_EXCHANGE;

  // Largest timestamp error after a software jump, 1/65536 tick
  localparam longint JUMP_TOLERANCE = 4;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_JUMP_LO = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_JUMP_HI = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_JUMP_CMD = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_BURST_CTRL = 16'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_BASE = 16'h0200;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4654_5231;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [APB_DATA_W-1:0] CTRL_RESET = 32'h0000_0001;
  localparam logic [APB_DATA_W-1:0] BURST_CTRL_RESET = 32'h0000_060A;
  localparam logic [APB_DATA_W-1:0] LINK_CTRL_RESET = 32'h0000_0401;

  // ===========================================================================
  // CRC-32 over a bit string, MSB first
  // ===========================================================================

  function automatic logic [31:0] crc32_bit(input logic [31:0] crc, input logic data_bit);
    logic feedback;
    feedback  = crc[31] ^ data_bit;
    crc32_bit = {crc[30:0], 1'b0} ^ (feedback ? LINK_CRC_POLY : 32'h0);
  endfunction

  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int b = 7; b >= 0; b--) value = crc32_bit(value, data[b]);
    return value;
  endfunction

  function automatic logic [31:0] crc32_check_value();
    string text;
    logic [31:0] crc;
    text = "123456789";
    crc  = LINK_CRC_INIT;
    for (int n = 0; n < text.len(); n++) crc = crc32_byte(crc, text[n]);
    return crc;
  endfunction

  // ===========================================================================
  // Flags
  // ===========================================================================

  function automatic string flag_names(input logic [FLAGS_W-1:0] flags);
    string text;
    text = "";
    if (flags[FLAG_FOUND]) text = {text, " found"};
    if (flags[FLAG_NO_ENERGY]) text = {text, " no_energy"};
    if (flags[FLAG_OUT_OF_WINDOW]) text = {text, " out_of_window"};
    if (flags[FLAG_COLLISION]) text = {text, " collision"};
    if (flags[FLAG_TRUNCATED]) text = {text, " truncated"};
    if (flags[FLAG_LATE]) text = {text, " late"};
    if (flags[FLAG_EARLY]) text = {text, " early"};
    if (flags[FLAG_UNANCHORED]) text = {text, " unanchored"};
    if (flags[FLAG_INVALID]) text = {text, " invalid"};
    if (flags[FLAG_DEADLINE]) text = {text, " deadline"};
    if (text == "") text = " none";
    return text;
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  // Box-Muller from two uniforms, unit variance
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // ===========================================================================
  // Timestamps
  // ===========================================================================

  // Real ticks to 32.16, modulo 2^32 ticks
  function automatic logic [TS_W-1:0] ticks_to_ts(input real ticks);
    real wrapped;
    longint scaled;
    wrapped = ticks - 4294967296.0 * $floor(ticks / 4294967296.0);
    scaled  = longint'($floor(wrapped * 65536.0));
    return scaled[TS_W-1:0];
  endfunction

  // ===========================================================================
  // Strings
  // ===========================================================================

  // Comment lines start with # and blank lines hold only white space
  function automatic bit skip_line(input string line);
    if (line.len() > 0 && line[0] == "#") return 1'b1;
    for (int n = 0; n < line.len(); n++) if (!(line[n] inside {" ", "\t", "\n", "\r"})) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string base_name(input string path);
    int last;
    last = -1;
    for (int n = 0; n < path.len(); n++) if (path[n] == "/") last = n;
    return path.substr(last + 1, path.len() - 1);
  endfunction

endpackage
