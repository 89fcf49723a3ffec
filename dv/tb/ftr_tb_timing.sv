// =============================================================================
// ftr_tb_timing.sv
// Timestamp continuity and strobe checks
// =============================================================================

module ftr_tb_timing
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
  import ftr_tb_file_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  TICK_W-1:0] ts_tick,
    input logic [  FRAC_W-1:0] ts_frac,
    input logic [CHANNELS-1:0] sym_strobe,
    input logic [CHANNELS-1:0] minislot_strobe
);

  // Advance per cycle in 1/65536 tick: 2/75 tick plus or minus the full
  // correction range (2^31 x 2^-40 tick), and one unit for the truncations
  localparam longint STEP_NOMINAL = 1748;
  localparam longint STEP_RANGE = 129;
  localparam longint STEP_LOW = STEP_NOMINAL - STEP_RANGE - 1;
  localparam longint STEP_HIGH = STEP_NOMINAL + STEP_RANGE;

  typedef struct {
    bit     minislot;
    int     channel;
    longint first;
    longint last;
    int     shift;
  } window_rec_t;

  window_rec_t windows          [$];
  int          errors = 0;
  longint      case_origin = 0;
  longint      cycle_index = 0;

  // Continuity is checked while armed. A jump is allowed while jumps_allowed
  // is set, and the strobes are not checked before quiet_until.
  bit          armed = 1'b0;
  bit          jumps_allowed = 1'b1;
  longint      quiet_until = 0;

  longint      step_min = 1 << 40;
  longint      step_max = 0;
  longint      steps_checked = 0;
  int          jumps_seen = 0;
  longint      strobes_checked = 0;
  longint      strobe_pulses = 0;
  int          strobe_errors = 0;

  logic        [TS_W-1:0] previous;
  bit                     previous_valid = 1'b0;

  // ===========================================================================
  // Strobe windows
  // ===========================================================================

  // Lines: sym|minislot <channel> <first case cycle> <last case cycle> <k|M>
  task automatic load(input string path, output int count);
    string       lines   [$];
    string       kind;
    window_rec_t record;

    count = 0;
    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      if ($sscanf(lines[n], "%s %d %d %d %d", kind, record.channel, record.first, record.last,
                  record.shift) != 5 || !(kind inside {"sym", "minislot"})) begin
        $error("timing: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      if (record.channel >= CHANNELS) continue;
      record.minislot = kind == "minislot";
      record.shift    = record.minislot ? 6 + record.shift : record.shift;
      windows.push_back(record);
      count++;
    end
  endtask

  // Strobes stay unchecked until this many cycles from now
  task automatic quiet(input longint cycles);
    if (cycle_index + cycles > quiet_until) quiet_until = cycle_index + cycles;
  endtask

  // ===========================================================================
  // Per-cycle checks
  // ===========================================================================

  function automatic bit crossed(input logic [TS_W-1:0] earlier, input logic [TS_W-1:0] later,
                                 input int shift);
    return (later >> (FRAC_W + shift)) != (earlier >> (FRAC_W + shift));
  endfunction

  task automatic check_strobes(input logic [TS_W-1:0] now);
    longint case_cycle;
    bit     expected;
    bit     seen;

    case_cycle = cycle_index - case_origin;
    foreach (windows[n]) begin
      if (case_cycle < windows[n].first || case_cycle > windows[n].last) continue;
      expected = crossed(previous, now, windows[n].shift);
      seen = windows[n].minislot ? minislot_strobe[windows[n].channel] :
          sym_strobe[windows[n].channel];
      strobes_checked++;
      if (expected) strobe_pulses++;
      if (seen !== expected) begin
        strobe_errors++;
        if (strobe_errors <= 10)
          $error("timing: %s_strobe[%0d] is %b in case cycle %0d, timestamp 0x%08h.%04h after 0x%08h.%04h, 2^%0d ticks",
                 windows[n].minislot ? "minislot" : "sym", windows[n].channel, seen, case_cycle,
                 now[TS_W-1:FRAC_W], now[FRAC_W-1:0], previous[TS_W-1:FRAC_W],
                 previous[FRAC_W-1:0], windows[n].shift);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    logic   [TS_W-1:0] now;
    longint            step;
    bit                normal;

    cycle_index++;
    now = {ts_tick, ts_frac};
    if (!rst_n || $isunknown(now)) begin
      previous_valid = 1'b0;
    end else begin
      if (previous_valid) begin
        step   = longint'(signed'(TS_W'(now - previous)));
        normal = step >= STEP_LOW && step <= STEP_HIGH;
        if (armed) begin
          if (normal) begin
            steps_checked++;
            if (step < step_min) step_min = step;
            if (step > step_max) step_max = step;
          end else begin
            jumps_seen++;
            if (!jumps_allowed) begin
              $error("timing: timestamp moved by %0d/65536 tick in one cycle at case cycle %0d",
                     step, cycle_index - case_origin);
              errors++;
            end
          end
        end
        if (normal && cycle_index >= quiet_until) check_strobes(now);
      end
      previous       = now;
      previous_valid = 1'b1;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  task automatic summary();
    if (steps_checked > 0)
      $display("timing: %0d cycles checked, advance %0d to %0d/65536 tick per cycle, %0d jumps",
               steps_checked, step_min, step_max, jumps_seen);
    if (windows.size() > 0) begin
      $display("timing: %0d strobe samples checked, %0d pulses, %0d mismatches", strobes_checked,
               strobe_pulses, strobe_errors);
      if (strobe_pulses == 0) begin
        $error("timing: strobe windows given but no pulse was expected in them");
        errors++;
      end
    end
  endtask

endmodule
