// =============================================================================
// ftr_pdet_refine_tb.sv
// Decision and refinement corner cases of the correlator
// =============================================================================

`timescale 1ns / 1ps

module ftr_pdet_refine_tb;
  import ftr_pkg::*;

  localparam int CHANNELS = 32;
  localparam int POS_W = 11;
  localparam int CH_W = $clog2(CHANNELS);
  localparam int CORR_LOG2 = PDET_SAMPLE_W + $clog2(PDET_SYMS);
  localparam int HALF_W = CORR_LOG2 + 1;
  localparam int SUM_W = CORR_LOG2 + 2;
  localparam int MAG_W = 2 * CORR_LOG2 + 2;
  localparam int ENERGY_SUM_W = 2 * PDET_SAMPLE_W + $clog2(PDET_SYMS);
  localparam int OPERATIONS = 40000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FRACTION_ONE = 1 << IDX_FRAC_W;
  localparam int REFINE_HALF = FRACTION_ONE / 2;
  localparam longint MAG_MAX = (64'd1 << (2 * CORR_LOG2 + 1));
  localparam longint ENERGY_MAX = (64'd1 << (ENERGY_SUM_W - 1));

  typedef struct {
    int     channel;
    bit     any;
    bit     best_valid;
    bit     at_edge;
    int     pos;
    longint best;
    longint left;
    longint right;
    longint second;
    longint energy;
    longint energy_max;
    int     corr_i;
    int     corr_q;
    int     first_i;
    int     first_q;
    int     second_i;
    int     second_q;
    int     start;
    int     energy_thr;
    int     collision_thr;
  } case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;

  logic                           final_valid;
  logic        [        CH_W-1:0] final_channel;
  logic                           final_any;
  logic                           final_best_valid;
  logic                           final_edge;
  logic        [       POS_W-1:0] final_pos;
  logic        [       MAG_W-1:0] final_magnitude;
  logic        [       MAG_W-1:0] final_left;
  logic        [       MAG_W-1:0] final_right;
  logic        [       MAG_W-1:0] final_second;
  logic        [ENERGY_SUM_W-1:0] final_energy;
  logic        [ENERGY_SUM_W-1:0] final_energy_max;
  logic signed [       SUM_W-1:0] final_corr_i;
  logic signed [       SUM_W-1:0] final_corr_q;
  logic signed [      HALF_W-1:0] final_first_i;
  logic signed [      HALF_W-1:0] final_first_q;
  logic signed [      HALF_W-1:0] final_second_i;
  logic signed [      HALF_W-1:0] final_second_q;
  logic        [       IDX_W-1:0] window_start;
  logic        [            15:0] energy_thr;
  logic        [             7:0] collision_thr;
  logic                           det_valid;
  logic        [   CHANNEL_W-1:0] det_channel;
  det_t                           det;

  ftr_pdet_refine #(
      .CHANNELS(CHANNELS),
      .POS_W   (POS_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .final_valid     (final_valid),
      .final_channel   (final_channel),
      .final_any       (final_any),
      .final_best_valid(final_best_valid),
      .final_edge      (final_edge),
      .final_pos       (final_pos),
      .final_magnitude (final_magnitude),
      .final_left      (final_left),
      .final_right     (final_right),
      .final_second    (final_second),
      .final_energy    (final_energy),
      .final_energy_max(final_energy_max),
      .final_corr_i    (final_corr_i),
      .final_corr_q    (final_corr_q),
      .final_first_i   (final_first_i),
      .final_first_q   (final_first_q),
      .final_second_i  (final_second_i),
      .final_second_q  (final_second_q),
      .window_start    (window_start),
      .energy_thr      (energy_thr),
      .collision_thr   (collision_thr),
      .det_valid       (det_valid),
      .det_channel     (det_channel),
      .det             (det)
  );

  // ===========================================================================
  // Behavioural decisions
  // ===========================================================================

  function automatic det_t expected_record(input case_t item);
    det_t record;
    bit   energy_ok;
    record = '0;
    energy_ok = item.energy >= item.energy_thr;
    record.found = item.best_valid && energy_ok;
    record.no_energy = !item.any || (item.energy_max < item.energy_thr);
    record.out_of_window = record.found && item.at_edge;
    record.collision = record.found
        && (item.second * 256 > longint'(item.collision_thr) * item.best);
    record.peak_index = 32'(item.start) + 32'(item.pos);
    record.corr.i = CORR_W'(item.corr_i);
    record.corr.q = CORR_W'(item.corr_q);
    record.corr_first.i = CORR_W'(item.first_i);
    record.corr_first.q = CORR_W'(item.first_q);
    record.corr_second.i = CORR_W'(item.second_i);
    record.corr_second.q = CORR_W'(item.second_q);
    record.energy = ENERGY_W'(item.energy);
    if (!item.at_edge) begin
      longint numerator = item.right - item.left;
      longint denominator = 2 * item.best - item.left - item.right;
      longint scaled;

      // no parabola opens downward here, so half a sample toward the larger neighbour
      if (denominator <= 0) begin
        record.refine = (numerator > 0) ? REFINE_W'(REFINE_HALF - 1)
            : (numerator < 0) ? -REFINE_W'(REFINE_HALF) : '0;
        return record;
      end
      scaled = ((numerator < 0 ? -numerator : numerator) * FRACTION_ONE + denominator)
          / (2 * denominator);
      if (numerator < 0) begin
        record.refine = (scaled > REFINE_HALF) ? -REFINE_W'(REFINE_HALF) : -REFINE_W'(scaled);
      end else begin
        record.refine = (scaled >= REFINE_HALF) ? REFINE_W'(REFINE_HALF - 1) : REFINE_W'(scaled);
      end
    end
    return record;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  function automatic longint below(input longint limit);
    return (limit <= 0) ? 0 : longint'({$urandom, $urandom} % limit);
  endfunction

  function automatic case_t random_case(input int kind);
    case_t  item;
    longint scale;
    item.channel = $urandom_range(CHANNELS - 1);
    item.any = ($urandom_range(15) != 0);
    item.best_valid = item.any && ($urandom_range(7) != 0);
    item.at_edge = ($urandom_range(7) == 0);
    item.pos = $urandom_range((1 << POS_W) - 1);
    item.start = $urandom;
    scale = (kind == 0) ? 64 : (kind == 1) ? 1 << 14 : MAG_MAX;
    item.best = 1 + below(scale - 1);
    item.left = below(item.best);
    item.right = ($urandom_range(7) == 0) ? item.best : below(item.best + 1);
    item.second = below(item.best + 1);
    item.energy = below((kind == 0) ? 64 : ENERGY_MAX);
    item.corr_i = $urandom_range(2 ** (SUM_W - 1) - 1) - 2 ** (SUM_W - 2);
    item.corr_q = $urandom_range(2 ** (SUM_W - 1) - 1) - 2 ** (SUM_W - 2);
    item.first_i = $urandom_range(2 ** (HALF_W - 1) - 1) - 2 ** (HALF_W - 2);
    item.first_q = $urandom_range(2 ** (HALF_W - 1) - 1) - 2 ** (HALF_W - 2);
    item.second_i = $urandom_range(2 ** (HALF_W - 1) - 1) - 2 ** (HALF_W - 2);
    item.second_q = $urandom_range(2 ** (HALF_W - 1) - 1) - 2 ** (HALF_W - 2);
    item.energy_thr = (kind == 0) ? $urandom_range(64) : $urandom_range(16'hFFFF);
    item.collision_thr = $urandom_range(255);

    // a fraction of exactly 1/16384 sample, half way between two refine steps
    if ($urandom_range(7) == 0) begin
      item.left   = below(1 << 10);
      item.right  = item.left + 2;
      item.best   = item.left + FRACTION_ONE + 1;
      item.second = below(item.best + 1);
    end

    // a neighbour under the peak threshold larger than the best position, at times with a
    // denominator of exactly zero or with both neighbours equal
    if ($urandom_range(5) == 0) begin
      longint step = 1 + below(item.best);
      case ($urandom_range(3))
        0: item.right = item.best + step;
        1: item.left = item.best + step;
        2: begin
          item.right = item.best + step - 1;
          item.left  = item.best - step + 1;
        end
        default: begin
          item.left  = item.best + step;
          item.right = item.left;
        end
      endcase
    end

    item.energy_max = item.energy + below(((kind == 0) ? 64 : ENERGY_MAX) - item.energy + 1);

    // exact ties on every comparison now and then
    if ($urandom_range(7) == 0) begin
      item.energy_thr = int'(item.energy) & 16'hFFFF;
    end
    if ($urandom_range(7) == 0) begin
      item.energy_thr = int'(item.energy_max) & 16'hFFFF;
    end
    if ($urandom_range(7) == 0) begin
      item.second = (longint'(item.collision_thr) * item.best) / 256;
    end
    return item;
  endfunction

  // right larger, left larger, zero denominator, equal larger neighbours, one-step denominator
  localparam int DIRECTED = 5;
  localparam longint DIRECTED_LEFT[DIRECTED] = '{200, 1500, 500, 1200, 0};
  localparam longint DIRECTED_RIGHT[DIRECTED] = '{1500, 200, 1500, 1200, 1999};

  case_t expected[$];
  int    errors = 0;
  int    checked = 0;

  always @(posedge clk) begin
    if (rst_n && det_valid) begin
      case_t item;
      det_t  record;
      if (expected.size() == 0) begin
        $error("record without a case");
        errors++;
      end else begin
        item   = expected.pop_front();
        record = expected_record(item);
        if (det !== record || det_channel !== CHANNEL_W'(item.channel)) begin
          $error("best %0d left %0d right %0d second %0d energy %0d: got %p expected %p",
                 item.best, item.left, item.right, item.second, item.energy, det, record);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    final_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      case_t item;
      @(posedge clk);
      if ($urandom_range(3) == 0) begin
        final_valid <= 1'b0;
        continue;
      end
      item = random_case(operation % 3);

      // first the larger neighbours of the specification's rule, each expected at a clamp
      if (operation < DIRECTED) begin
        item.at_edge = 1'b0;
        item.best    = 1000;
        item.left    = DIRECTED_LEFT[operation];
        item.right   = DIRECTED_RIGHT[operation];
      end
      expected.push_back(item);
      final_valid      <= 1'b1;
      final_channel    <= CH_W'(item.channel);
      final_any        <= item.any;
      final_best_valid <= item.best_valid;
      final_edge       <= item.at_edge;
      final_pos        <= POS_W'(item.pos);
      final_magnitude  <= MAG_W'(item.best);
      final_left       <= MAG_W'(item.left);
      final_right      <= MAG_W'(item.right);
      final_second     <= MAG_W'(item.second);
      final_energy     <= ENERGY_SUM_W'(item.energy);
      final_energy_max <= ENERGY_SUM_W'(item.energy_max);
      final_corr_i     <= SUM_W'(item.corr_i);
      final_corr_q     <= SUM_W'(item.corr_q);
      final_first_i    <= HALF_W'(item.first_i);
      final_first_q    <= HALF_W'(item.first_q);
      final_second_i   <= HALF_W'(item.second_i);
      final_second_q   <= HALF_W'(item.second_q);
      window_start     <= IDX_W'(item.start);
      energy_thr       <= 16'(item.energy_thr);
      collision_thr    <= 8'(item.collision_thr);
    end
    @(posedge clk);
    final_valid <= 1'b0;
    repeat (64) @(posedge clk);
    if (errors == 0 && expected.size() == 0 && checked > 0) begin
      $display("pdet_refine: %0d records checked", checked);
      $display("PASS pdet_refine");
    end else begin
      $display("FAIL pdet_refine errors=%0d checked=%0d left=%0d", errors, checked,
               expected.size());
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL pdet_refine watchdog");
    $finish;
  end

endmodule
