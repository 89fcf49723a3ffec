// =============================================================================
// ftr_tb_scoreboard.sv
// Report and symbol checks against expected records
// =============================================================================

module ftr_tb_scoreboard
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
  import ftr_tb_file_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           m_sym_tvalid,
    input logic                           m_sym_tready,
    input logic [         2*SAMPLE_W-1:0] m_sym_tdata,
    input logic [TAG_W+CHANNEL_FIELD_W:0] m_sym_tuser,
    input logic                           m_sym_tlast,
    input logic                           m_rpt_tvalid,
    input logic                           m_rpt_tready,
    input logic [           REPORT_W-1:0] m_rpt_tdata
);

  typedef struct {
    int                 channel;
    int                 tag;
    logic [FLAGS_W-1:0] flags;
    logic [FLAGS_W-1:0] mask;
    int                 offset;
    int                 tolerance;
    int                 symbols;
    longint             report_by;
    longint             last_sample;
    logic [FLAGS_W-1:0] excuse;
  } expect_rec_t;

  typedef struct {
    int i;
    int q;
    int tolerance;
  } symbol_rec_t;

  // Float receiver's soft symbol on the same samples
  typedef struct {
    int i;
    int q;
    int tolerance;
    int held;
  } model_symbol_rec_t;

  // Report values of the model, a negative tolerance leaves a value unchecked
  typedef struct {
    int cfo;
    int cfo_tolerance;
    int power;
    int power_tolerance;
    int mer;
    int mer_tolerance;
  } field_rec_t;

  expect_rec_t       reports_due                   [       $];
  expect_rec_t       bursts_due                    [       $];
  symbol_rec_t       symbol_values                 [longint];
  model_symbol_rec_t model_values                  [longint];
  field_rec_t        field_values                  [longint];

  int                errors = 0;
  int                reports_seen = 0;
  int                symbols_seen = 0;
  int                bursts_seen = 0;
  int                offsets_checked = 0;
  real               offset_error_sum = 0.0;
  real               offset_error_square_sum = 0.0;
  bit                verbose = 1'b0;

  // Largest distance from the model's soft symbols, later symbols [0] and held preamble [1]
  real               model_largest                 [       2] = '{0.0, 0.0};
  int                model_checked                 [       2] = '{0, 0};

  // Soft-symbol bounds. Below 60 dB each burst's RMS distance from the points is
  // held against soft_e0 + sqrt(q(N) / Es/N0), from 60 dB on each symbol against
  // its tolerance. A negative tolerance, which the case writers give the bursts
  // whose data ELD or MELD track, leaves a symbol to the RMS bound at any Es/N0.
  // A case without esn0_db is noise-free.
  localparam real POINT_ESN0_DB = 60.0;
  localparam real NOISE_FREE_DB = 1.0e9;
  localparam real FALSE_FAIL_Z = 4.753;
  localparam real UNIT_ONE = 8192.0;
  real               esn0_db = NOISE_FREE_DB;
  real               soft_e0 = -1.0;
  real               burst_square                  [CHANNELS];
  int                burst_listed                  [CHANNELS];
  real               point_largest = 0.0;
  int                rms_bursts = 0;
  real               rms_ratio = 0.0;
  real               rms_largest;
  real               rms_bound_largest;
  int                rms_channel;
  int                rms_tag;

  // Offset RMS limit and the model's RMS, in symbols, for the ranging case
  real               rms_limit_symbol = -1.0;
  real               model_rms_symbol = -1.0;
  real               symbol_ticks = 0.0;

  // Report deadlines hold only while the report port is never stalled
  bit                check_latency = 1'b1;
  longint            case_origin = 0;
  longint            cycle_index = 0;
  longint            latency_margin = 1 << 40;
  longint            worst_latency = -1;
  int                worst_channel;
  int                worst_tag;
  longint            worst_allowed;
  longint            tightest_latency;
  longint            tightest_allowed;

  // Per-channel burst in progress
  bit                active                        [CHANNELS];
  int                active_tag                    [CHANNELS];
  int                active_count                  [CHANNELS];
  int                active_length                 [CHANNELS];

  // A grant of flagged.txt may carry one of its flags in place of its expected
  // report. Its symbol misses are held until the report shows which applies.
  localparam logic [FLAGS_W-1:0] AT_ONCE =
      FLAGS_W'((1 << FLAG_LATE) | (1 << FLAG_EARLY) | (1 << FLAG_UNANCHORED) | (1 << FLAG_INVALID));
  logic [FLAGS_W-1:0] active_excuse                [CHANNELS];
  int                active_misses                 [CHANNELS];
  int                held_misses                   [longint];
  int                flagged_reports = 0;

  // Every received soft symbol, written to +symbol_log for measurements beside the checks
  int                symbol_log = 0;

  initial begin
    string path;
    for (int c = 0; c < CHANNELS; c++) active[c] = 1'b0;
    if ($value$plusargs("symbol_log=%s", path)) begin
      symbol_log = $fopen(path, "w");
      if (symbol_log == 0) begin
        $error("scoreboard: cannot write %s", path);
        errors++;
      end else $fdisplay(symbol_log, "# channel tag n i q");
    end
  end

  // Signed fields are widened by hand. Under Verilator a signed member of a
  // struct passed into a task printed with stray upper bits.
  function automatic int signed_24(input logic [23:0] value);
    return int'({{8{value[23]}}, value});
  endfunction

  function automatic int signed_16(input logic [15:0] value);
    return int'({{16{value[15]}}, value});
  endfunction

  function automatic longint symbol_key(input int channel, input int tag, input int index);
    return (longint'(channel) << 48) | (longint'(tag) << 32) | longint'(index);
  endfunction

  function automatic bit burst_rms_checked(input int tolerance);
    return esn0_db < POINT_ESN0_DB || tolerance < 0;
  endfunction

  // Noise quantile in the Wilson-Hilferty form of chi-square, 2N degrees, 1e-6
  function automatic real soft_rms_bound(input int count);
    real quantile;
    quantile = (1.0 - 1.0 / (9.0 * count) + FALSE_FAIL_Z / (3.0 * $sqrt(real'(count)))) ** 3;
    return soft_e0 + $sqrt(quantile * 10.0 ** (-esn0_db / 10.0));
  endfunction

  task automatic check_burst_rms(input int channel, input int tag);
    real rms;
    real bound;
    if (burst_listed[channel] == 0) return;
    if (soft_e0 < 0.0) begin
      $error("scoreboard: case at %0.1f dB lists soft symbols but no soft_e0", esn0_db);
      errors++;
      return;
    end
    rms   = $sqrt(burst_square[channel] / burst_listed[channel]);
    bound = soft_rms_bound(burst_listed[channel]);
    rms_bursts++;
    if (rms / bound > rms_ratio) begin
      rms_ratio         = rms / bound;
      rms_largest       = rms;
      rms_bound_largest = bound;
      rms_channel       = channel;
      rms_tag           = tag;
    end
    if (rms > bound && active_excuse[channel] != '0) begin
      $display("scoreboard: channel %0d tag %0d soft RMS %0.4f over %0d symbols, bound %0.4f, held",
               channel, tag, rms, burst_listed[channel], bound);
      active_misses[channel]++;
    end else if (rms > bound) begin
      $error("scoreboard: channel %0d tag %0d soft RMS %0.4f over %0d symbols, bound %0.4f",
             channel, tag, rms, burst_listed[channel], bound);
      errors++;
    end
  endtask

  // ===========================================================================
  // Expected records
  // ===========================================================================

  task automatic load_expect(input string path, output int count);
    string       lines       [$];
    int          fields;
    int          columns;
    int          timed;
    string       line;
    int          channel;
    int          tag;
    int          flags;
    int          mask;
    int          offset;
    int          tolerance;
    int          symbols;
    longint      report_by;
    longint      last_sample;
    expect_rec_t record;

    count = 0;
    if (!read_lines(path, lines)) begin
      $error("scoreboard: cannot open %s", path);
      errors++;
      return;
    end
    foreach (lines[n]) begin
      line = lines[n];
      // The optional column is read by a second scan. Under Verilator, $sscanf
      // returns -1 when the line has fewer fields than the format.
      fields = $sscanf(line, "%d %d %h %h %d %d %d", channel, tag, flags, mask, offset, tolerance,
                       symbols);
      columns = $sscanf(
          line,
          "%d %d %h %h %d %d %d %d",
          channel,
          tag,
          flags,
          mask,
          offset,
          tolerance,
          symbols,
          report_by
      );
      timed = $sscanf(
          line,
          "%d %d %h %h %d %d %d %d %d",
          channel,
          tag,
          flags,
          mask,
          offset,
          tolerance,
          symbols,
          report_by,
          last_sample
      );
      if (columns != 8 && timed != 9) report_by = -1;
      if (timed != 9) last_sample = -1;
      if (fields != 7) begin
        $error("scoreboard: bad line in %s: %s", path, line);
        errors++;
        continue;
      end
      record.channel     = channel;
      record.tag         = tag;
      record.flags       = FLAGS_W'(flags);
      record.mask        = FLAGS_W'(mask);
      record.offset      = offset;
      record.tolerance   = tolerance;
      record.symbols     = symbols;
      record.report_by   = report_by;
      record.last_sample = last_sample;
      record.excuse      = '0;
      reports_due.push_back(record);
      if (symbols > 0) bursts_due.push_back(record);
      count++;
    end
  endtask

  // Lines: channel tag flags (hex). flagged.txt is optional, and every line must name a due report.
  task automatic load_flagged(input string path, output int count);
    string lines  [$];
    int    fields;
    int    channel;
    int    tag;
    int    flags;
    bit    named;

    count = 0;
    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      fields = $sscanf(lines[n], "%d %d %h", channel, tag, flags);
      named  = 1'b0;
      if (fields == 3 && flags != 0) begin
        foreach (reports_due[r])
          if (reports_due[r].channel == channel && reports_due[r].tag == tag) begin
            reports_due[r].excuse = FLAGS_W'(flags);
            named = 1'b1;
          end
        foreach (bursts_due[b])
          if (bursts_due[b].channel == channel && bursts_due[b].tag == tag)
            bursts_due[b].excuse = FLAGS_W'(flags);
      end
      if (!named) begin
        $error("scoreboard: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      count++;
    end
  endtask

  task automatic load_symbols(input string path, output int count);
    string       lines   [$];
    int          fields;
    int          channel;
    int          tag;
    int          index;
    symbol_rec_t record;

    count = 0;
    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      fields = $sscanf(lines[n], "%d %d %d %d %d %d", channel, tag, index, record.i, record.q,
                       record.tolerance);
      if (fields != 6) begin
        $error("scoreboard: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      symbol_values[symbol_key(channel, tag, index)] = record;
      count++;
    end
    if (path.len() > 11 && path.substr(path.len() - 11, path.len() - 1) == "symbols.txt")
      load_model_symbols({path.substr(0, path.len() - 12), "model_symbols.txt"});
  endtask

  // model_symbols.txt lies beside symbols.txt and is optional
  task automatic load_model_symbols(input string path);
    string             lines   [$];
    int                fields;
    int                channel;
    int                tag;
    int                index;
    model_symbol_rec_t record;

    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      fields = $sscanf(
          lines[n],
          "%d %d %d %d %d %d %d",
          channel,
          tag,
          index,
          record.i,
          record.q,
          record.tolerance,
          record.held
      );
      if (fields != 7 || record.held < 0 || record.held > 1) begin
        $error("scoreboard: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      model_values[symbol_key(channel, tag, index)] = record;
    end
    $display("scoreboard: %0d soft symbols of the model from %s", model_values.size(), path);
  endtask

  task automatic load_fields(input string path, output int count);
    string      lines   [$];
    int         fields;
    int         channel;
    int         tag;
    field_rec_t record;

    count = 0;
    if (!read_lines(path, lines)) return;
    foreach (lines[n]) begin
      fields = $sscanf(
          lines[n],
          "%d %d %d %d %d %d %d %d",
          channel,
          tag,
          record.cfo,
          record.cfo_tolerance,
          record.power,
          record.power_tolerance,
          record.mer,
          record.mer_tolerance
      );
      if (fields != 8) begin
        $error("scoreboard: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      field_values[symbol_key(channel, tag, 0)] = record;
      count++;
    end
  endtask

  // Power is compared in dB, 1/256 dB like the MER
  task automatic check_fields(input report_t report, input int channel);
    field_rec_t value;
    int         cfo;
    real        power_error;

    if (!field_values.exists(symbol_key(channel, int'(report.tag), 0))) return;
    value = field_values[symbol_key(channel, int'(report.tag), 0)];
    cfo   = signed_16(report.cfo);
    if (value.cfo_tolerance >= 0 && (cfo > value.cfo + value.cfo_tolerance ||
                                     cfo < value.cfo - value.cfo_tolerance)) begin
      $error("scoreboard: channel %0d tag %0d cfo %0d, expected %0d within %0d", channel,
             report.tag, cfo, value.cfo, value.cfo_tolerance);
      errors++;
    end
    if (value.power_tolerance >= 0) begin
      power_error = (report.power == 0) ? 1.0e9 :
          256.0 * 10.0 * $log10(real'(report.power) / real'(value.power));
      if (power_error > value.power_tolerance || power_error < -value.power_tolerance) begin
        $error("scoreboard: channel %0d tag %0d power %0d, expected %0d within %0d/256 dB",
               channel, report.tag, report.power, value.power, value.power_tolerance);
        errors++;
      end
    end
    if (value.mer_tolerance >= 0 && (int'(report.mer) > value.mer + value.mer_tolerance ||
                                     int'(report.mer) < value.mer - value.mer_tolerance)) begin
      $error("scoreboard: channel %0d tag %0d mer %0d, expected %0d within %0d", channel,
             report.tag, report.mer, value.mer, value.mer_tolerance);
      errors++;
    end
  endtask

  // Bursts cut by a clk reset are not completed
  task automatic forget_channel_state();
    for (int c = 0; c < CHANNELS; c++) active[c] = 1'b0;
  endtask

  function automatic bit done();
    bit busy;
    busy = 1'b0;
    for (int c = 0; c < CHANNELS; c++) busy |= active[c];
    return reports_due.size() == 0 && bursts_due.size() == 0 && !busy;
  endfunction

  function automatic int first_due(ref expect_rec_t queue[$], input int channel);
    foreach (queue[n]) if (queue[n].channel == channel) return n;
    return -1;
  endfunction

  // ===========================================================================
  // Reports
  // ===========================================================================

  task automatic check_report(input report_t report);
    int          position;
    int          channel;
    int          error;
    int          offset;
    int          cfo;
    longint      report_cycle;
    expect_rec_t due;
    string       latency_text;

    channel = int'(report.channel);
    reports_seen++;
    if (report.reserved !== '0) begin
      $error("scoreboard: report tag %0d has nonzero bits 127:112 (0x%04h)", report.tag,
             report.reserved);
      errors++;
    end

    position = first_due(reports_due, channel);
    if (position < 0) begin
      $error("scoreboard: unexpected report channel %0d tag %0d flags%s", channel, report.tag,
             flag_names(report.flags));
      errors++;
      return;
    end
    due = reports_due[position];
    reports_due.delete(position);

    if (int'(report.tag) != due.tag) begin
      $error("scoreboard: channel %0d report tag %0d, expected %0d", channel, report.tag, due.tag);
      errors++;
    end

    // Flagged in place of the expected report, with no symbols where reported at once
    if ((report.flags & due.excuse) != '0) begin
      flagged_reports++;
      $display("scoreboard: channel %0d tag %0d flags 0x%04h%s, taken in place of its expected report",
               channel, due.tag, report.flags, flag_names(report.flags));
      held_misses.delete(symbol_key(channel, due.tag, 0));
      position = first_due(bursts_due, channel);
      if ((report.flags & AT_ONCE) != '0 && position >= 0 && bursts_due[position].tag == due.tag)
        bursts_due.delete(position);
      return;
    end
    if (held_misses.exists(symbol_key(channel, due.tag, 0))) begin
      if (held_misses[symbol_key(channel, due.tag, 0)] > 0) begin
        $error("scoreboard: channel %0d tag %0d has %0d soft-symbol misses and no flag that excuses them",
               channel, due.tag, held_misses[symbol_key(channel, due.tag, 0)]);
        errors++;
      end
      held_misses.delete(symbol_key(channel, due.tag, 0));
    end
    if ((report.flags & due.mask) !== (due.flags & due.mask)) begin
      $error("scoreboard: channel %0d tag %0d flags 0x%04h%s, expected 0x%04h%s under 0x%04h",
             channel, due.tag, report.flags, flag_names(report.flags), due.flags, flag_names(
             due.flags), due.mask);
      errors++;
    end
    report_cycle = cycle_index - case_origin;
    if (due.report_by >= 0 && check_latency && report_cycle > due.report_by) begin
      $error("scoreboard: channel %0d tag %0d report in case cycle %0d, due by %0d", channel,
             due.tag, report_cycle, due.report_by);
      errors++;
    end
    if (due.report_by >= 0 && due.report_by - report_cycle < latency_margin) begin
      latency_margin   = due.report_by - report_cycle;
      tightest_latency = report_cycle - due.last_sample;
      tightest_allowed = due.report_by - due.last_sample;
    end
    if (due.last_sample >= 0 && report_cycle - due.last_sample > worst_latency) begin
      worst_latency = report_cycle - due.last_sample;
      worst_allowed = due.report_by - due.last_sample;
      worst_channel = channel;
      worst_tag     = due.tag;
    end

    if (due.mask[FLAG_FOUND] && due.flags[FLAG_FOUND]) begin
      error = signed_24(report.offset) - due.offset;
      offsets_checked++;
      offset_error_sum += real'(error);
      offset_error_square_sum += real'(error) * real'(error);
      if (error > due.tolerance || error < -due.tolerance) begin
        $error("scoreboard: channel %0d tag %0d offset %0d, expected %0d within %0d", channel,
               due.tag, signed_24(report.offset), due.offset, due.tolerance);
        errors++;
      end
      check_fields(report, channel);
    end
    if (verbose) begin
      offset = signed_24(report.offset);
      cfo    = signed_16(report.cfo);
      latency_text = "";
      if (due.last_sample >= 0)
        latency_text = $sformatf(" latency %0d allowed %0d", report_cycle - due.last_sample,
                                 due.report_by - due.last_sample);
      $display("report: channel %0d tag %0d flags%s offset %0d cfo %0d power %0d mer %0d%s", channel,
               report.tag, flag_names(report.flags), offset, cfo, report.power, report.mer,
               latency_text);
    end
  endtask

  // ===========================================================================
  // Symbols
  // ===========================================================================

  task automatic check_symbol(input iq_t iq, input logic first, input int channel, input int tag,
                              input logic last);
    int                position;
    symbol_rec_t       value;
    model_symbol_rec_t model_value;
    longint            key;
    int                i_value;
    int                q_value;
    real               distance;

    symbols_seen++;
    if (channel >= CHANNELS) begin
      $error("scoreboard: symbol for channel %0d outside the build", channel);
      errors++;
      return;
    end

    if (first) begin
      if (active[channel]) begin
        $error("scoreboard: channel %0d first symbol of tag %0d inside burst of tag %0d after %0d",
               channel, tag, active_tag[channel], active_count[channel]);
        errors++;
      end
      position = first_due(bursts_due, channel);
      if (position < 0) begin
        $error("scoreboard: unexpected burst channel %0d tag %0d", channel, tag);
        errors++;
        active[channel] = 1'b0;
        return;
      end
      if (bursts_due[position].tag != tag) begin
        $error("scoreboard: channel %0d burst tag %0d, expected %0d", channel, tag,
               bursts_due[position].tag);
        errors++;
      end
      active[channel]        = 1'b1;
      active_tag[channel]    = bursts_due[position].tag;
      active_count[channel]  = 0;
      active_length[channel] = bursts_due[position].symbols;
      active_excuse[channel] = bursts_due[position].excuse;
      active_misses[channel] = 0;
      burst_square[channel]  = 0.0;
      burst_listed[channel]  = 0;
      bursts_due.delete(position);
    end else if (!active[channel]) begin
      $error("scoreboard: channel %0d symbol of tag %0d without a first symbol", channel, tag);
      errors++;
      return;
    end

    if (tag != active_tag[channel]) begin
      $error("scoreboard: channel %0d symbol %0d tag %0d inside burst of tag %0d", channel,
             active_count[channel], tag, active_tag[channel]);
      errors++;
    end

    key = symbol_key(channel, active_tag[channel], active_count[channel]);
    if (symbol_log != 0)
      $fdisplay(symbol_log, "%0d %0d %0d %0d %0d", channel, active_tag[channel],
                active_count[channel], signed_16(iq.i), signed_16(iq.q));
    if (symbol_values.exists(key)) begin
      value    = symbol_values[key];
      i_value  = signed_16(iq.i);
      q_value  = signed_16(iq.q);
      distance = $sqrt(real'((i_value - value.i) ** 2) + real'((q_value - value.q) ** 2));
      if (distance > point_largest) point_largest = distance;
      if (burst_rms_checked(value.tolerance)) begin
        burst_square[channel] += (distance / UNIT_ONE) ** 2;
        burst_listed[channel]++;
      end else if (distance > real'(value.tolerance) && active_excuse[channel] != '0) begin
        active_misses[channel]++;
      end else if (distance > real'(value.tolerance)) begin
        $error("scoreboard: channel %0d tag %0d symbol %0d is (%0d, %0d), %0.0f from (%0d, %0d)",
               channel, active_tag[channel], active_count[channel], i_value, q_value, distance,
               value.i, value.q);
        errors++;
      end
    end

    if (model_values.exists(key)) begin
      model_value = model_values[key];
      i_value = signed_16(iq.i);
      q_value = signed_16(iq.q);
      distance =
          $sqrt(real'((i_value - model_value.i) ** 2) + real'((q_value - model_value.q) ** 2));
      model_checked[model_value.held]++;
      if (distance > model_largest[model_value.held]) model_largest[model_value.held] = distance;
      if (distance > real'(model_value.tolerance) && active_excuse[channel] != '0) begin
        active_misses[channel]++;
      end else if (distance > real'(model_value.tolerance)) begin
        $error(
            "scoreboard: channel %0d tag %0d symbol %0d is (%0d, %0d), %0.0f from the model's (%0d, %0d)",
            channel, active_tag[channel], active_count[channel], i_value, q_value, distance,
            model_value.i, model_value.q);
        errors++;
      end
    end

    active_count[channel]++;
    if (last) begin
      if (active_count[channel] != active_length[channel]) begin
        $error("scoreboard: channel %0d tag %0d burst of %0d symbols, expected %0d", channel,
               active_tag[channel], active_count[channel], active_length[channel]);
        errors++;
      end
      check_burst_rms(channel, active_tag[channel]);
      if (active_excuse[channel] != '0)
        held_misses[symbol_key(channel, active_tag[channel], 0)] = active_misses[channel];
      active[channel] = 1'b0;
      bursts_seen++;
    end else if (active_count[channel] >= active_length[channel]) begin
      $error("scoreboard: channel %0d tag %0d has no tlast on symbol %0d of %0d", channel,
             active_tag[channel], active_count[channel] - 1, active_length[channel]);
      errors++;
      active[channel] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge clk) begin
    cycle_index <= cycle_index + 1;
    if (rst_n && m_rpt_tvalid === 1'b1 && m_rpt_tready) check_report(report_t'(m_rpt_tdata));
    if (rst_n && m_sym_tvalid === 1'b1 && m_sym_tready)
      check_symbol(iq_t'(m_sym_tdata), m_sym_tuser[TAG_W+CHANNEL_FIELD_W],
                   int'(m_sym_tuser[TAG_W+:CHANNEL_FIELD_W]), int'(m_sym_tuser[TAG_W-1:0]),
                   m_sym_tlast);
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  task automatic summary();
    real mean;
    real rms;
    if (symbol_log != 0) begin
      $fclose(symbol_log);
      symbol_log = 0;
    end
    $display("scoreboard: %0d reports, %0d bursts, %0d symbols", reports_seen, bursts_seen,
             symbols_seen);
    if (offsets_checked > 0) begin
      mean = offset_error_sum / offsets_checked;
      rms  = $sqrt(offset_error_square_sum / offsets_checked);
      $display("scoreboard: offset error over %0d reports: mean %0.2f, rms %0.2f (1/256 tick)",
               offsets_checked, mean, rms);
      if (rms_limit_symbol >= 0.0) begin
        $display("scoreboard: offset rms %0.4f symbol, model %0.4f symbol, limit %0.4f symbol",
                 rms / (256.0 * symbol_ticks), model_rms_symbol, rms_limit_symbol);
        if (rms / (256.0 * symbol_ticks) > rms_limit_symbol) begin
          $error("scoreboard: offset rms above the limit");
          errors++;
        end
      end
    end else if (rms_limit_symbol >= 0.0) begin
      $error("scoreboard: offset rms limit given but no offset checked");
      errors++;
    end
    if (model_checked[0] + model_checked[1] > 0)
      $display(
          "scoreboard: model soft symbols, largest distance %0.0f over %0d held and %0.0f over %0d later",
          model_largest[1],
          model_checked[1],
          model_largest[0],
          model_checked[0]
      );
    if (symbol_values.size() > 0)
      $display("scoreboard: soft symbols, largest distance %0.0f from the point (%0.4f)",
               point_largest, point_largest / UNIT_ONE);
    if (rms_bursts > 0)
      $display(
          "scoreboard: soft RMS of %0d bursts at %0.1f dB, largest %0.4f of bound %0.4f (channel %0d tag %0d)",
          rms_bursts, esn0_db, rms_largest, rms_bound_largest, rms_channel, rms_tag);
    if (flagged_reports > 0)
      $display("scoreboard: %0d reports flagged in place of their expected reports", flagged_reports);
    if (latency_margin < (1 << 40))
      $display("scoreboard: smallest report margin %0d cycles", latency_margin);
    if (worst_latency >= 0) begin
      $display("scoreboard: worst report latency %0d cycles of %0d allowed (channel %0d tag %0d)",
               worst_latency, worst_allowed, worst_channel, worst_tag);
      $display("scoreboard: tightest report latency %0d cycles of %0d allowed", tightest_latency,
               tightest_allowed);
    end
    foreach (reports_due[n]) begin
      $error("scoreboard: missing report channel %0d tag %0d", reports_due[n].channel,
             reports_due[n].tag);
    end
    foreach (bursts_due[n]) begin
      $error("scoreboard: missing burst channel %0d tag %0d", bursts_due[n].channel,
             bursts_due[n].tag);
    end
    errors += reports_due.size() + bursts_due.size();
    for (int c = 0; c < CHANNELS; c++)
      if (active[c]) begin
        $error("scoreboard: channel %0d burst of tag %0d open after %0d symbols", c, active_tag[c],
               active_count[c]);
        errors++;
      end
  endtask

endmodule
