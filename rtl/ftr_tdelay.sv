// =============================================================================
// ftr_tdelay.sv
// Two-way exchange timing and delay filter
// =============================================================================

module ftr_tdelay
  import ftr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input delay_cfg_t        cfg,
          ftr_ts_if.sink     ts,
          ftr_frame_if.delay frame,
          ftr_xchg_if.tdelay xchg
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // phase x 2/(75 x 64) tick in 1/65536 tick is phase x 27.307, taken as phase x 1789570 / 2^16
  localparam int PHASE_SCALE = 1789570;
  localparam int PHASE_SCALE_W = 21;
  localparam int PHASE_SHIFT = 16;
  localparam int PHASE_PROD_W = LINK_PHASE_W + PHASE_SCALE_W;
  localparam int PHASE_FRAC_W = PHASE_PROD_W - PHASE_SHIFT;
  localparam logic [PHASE_PROD_W-1:0] PHASE_ROUND = PHASE_PROD_W'(1) << (PHASE_SHIFT - 1);
  localparam int T3_ENTRIES = 16;
  localparam int T3_INDEX_W = 4;
  localparam int WINDOW = 16;
  localparam int WINDOW_W = 4;
  localparam int DELAY_W = 32;
  localparam int HALF_W = TS_W / 2;
  localparam int ASYM_W = 32;

  typedef struct packed {
    logic [LINK_SEQ_W-1:0] seq;
    logic [EPOCH_W-1:0]    epoch;
    logic [TS_W-1:0]       stamp;
  } t3_entry_t;

  // ===========================================================================
  // Delimiter stamps
  // ===========================================================================

  // stage 1 holds the event's timestamp and epoch, stage 2 the phase term, stage 3 the stamp
  logic                    rx_event_q;
  logic [        TS_W-1:0] rx_now_q;
  logic [     EPOCH_W-1:0] rx_epoch_q;
  logic [PHASE_FRAC_W-1:0] rx_phase_term_q;
  logic                    rx_term_valid_q;
  logic [        TS_W-1:0] rx_now_term_q;
  logic [      TICK_W-1:0] rx_tick_next_q;
  logic [     EPOCH_W-1:0] rx_epoch_term_q;

  logic                    tx_event_q;
  logic [        TS_W-1:0] tx_now_q;
  logic [     EPOCH_W-1:0] tx_epoch_q;
  logic [  LINK_SEQ_W-1:0] tx_seq_q;
  logic [LINK_PHASE_W-1:0] rx_phase_q;
  logic [LINK_PHASE_W-1:0] tx_phase_q;
  logic [PHASE_FRAC_W-1:0] tx_phase_term_q;
  logic                    tx_term_valid_q;
  logic [        TS_W-1:0] tx_now_term_q;
  logic [      TICK_W-1:0] tx_tick_next_q;
  logic [     EPOCH_W-1:0] tx_epoch_term_q;
  logic [  LINK_SEQ_W-1:0] tx_seq_term_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_event_q      <= 1'b0;
      tx_event_q      <= 1'b0;
      rx_term_valid_q <= 1'b0;
      tx_term_valid_q <= 1'b0;
    end else begin
      rx_event_q      <= frame.rx_delimiter;
      tx_event_q      <= frame.tx_delimiter;
      rx_term_valid_q <= rx_event_q;
      tx_term_valid_q <= tx_event_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame.rx_delimiter) begin
      rx_now_q   <= ts.now;
      rx_epoch_q <= ts.epoch;
      rx_phase_q <= frame.rx_phase;
    end
    if (frame.tx_delimiter) begin
      tx_now_q   <= ts.now;
      tx_epoch_q <= ts.epoch;
      tx_phase_q <= frame.tx_phase;
      tx_seq_q   <= frame.tx_seq;
    end
    rx_phase_term_q <= PHASE_FRAC_W'((PHASE_PROD_W'(rx_phase_q) * PHASE_PROD_W'(PHASE_SCALE) +
                                      PHASE_ROUND) >> PHASE_SHIFT);
    tx_phase_term_q <= PHASE_FRAC_W'((PHASE_PROD_W'(tx_phase_q) * PHASE_PROD_W'(PHASE_SCALE) +
                                      PHASE_ROUND) >> PHASE_SHIFT);
    rx_now_term_q <= rx_now_q;
    rx_tick_next_q <= rx_now_q[TS_W-1:FRAC_W] + 1'b1;
    rx_epoch_term_q <= rx_epoch_q;
    tx_now_term_q <= tx_now_q;
    tx_tick_next_q <= tx_now_q[TS_W-1:FRAC_W] + 1'b1;
    tx_epoch_term_q <= tx_epoch_q;
    tx_seq_term_q <= tx_seq_q;
  end

  // The phase term is below one tick, so the tick field takes either the delimiter's tick or the
  // increment prepared a cycle earlier.
  logic [FRAC_W:0] rx_fraction;
  logic [FRAC_W:0] tx_fraction;
  logic [TS_W-1:0] rx_stamp;
  logic [TS_W-1:0] tx_stamp;

  assign rx_fraction = {1'b0, rx_now_term_q[FRAC_W-1:0]} + (FRAC_W + 1)'(rx_phase_term_q);
  assign tx_fraction = {1'b0, tx_now_term_q[FRAC_W-1:0]} + (FRAC_W + 1)'(tx_phase_term_q);
  assign rx_stamp = {
    rx_fraction[FRAC_W] ? rx_tick_next_q : rx_now_term_q[TS_W-1:FRAC_W], rx_fraction[FRAC_W-1:0]
  };
  assign tx_stamp = {
    tx_fraction[FRAC_W] ? tx_tick_next_q : tx_now_term_q[TS_W-1:FRAC_W], tx_fraction[FRAC_W-1:0]
  };

  // ===========================================================================
  // Receive stamp (t2)
  // ===========================================================================

  logic               t2_valid_q;
  logic [   TS_W-1:0] t2_q;
  logic [EPOCH_W-1:0] t2_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else if (frame.rx_delimiter || frame.rx_drop) begin
      t2_valid_q <= 1'b0;
    end else if (rx_term_valid_q) begin
      t2_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_term_valid_q) begin
      t2_q       <= rx_stamp;
      t2_epoch_q <= rx_epoch_term_q;
    end
  end

  // ===========================================================================
  // Transmit stamp table (t3)
  // ===========================================================================

  t3_entry_t [T3_ENTRIES-1:0] t3_table_q;
  logic      [T3_ENTRIES-1:0] t3_valid_q;
  logic      [T3_ENTRIES-1:0] t3_used_q;
  logic      [T3_INDEX_W-1:0] t3_write_index;
  logic      [T3_INDEX_W-1:0] t3_read_index;
  logic                       t3_consume;
  t3_entry_t                  t3_entry;

  assign t3_write_index = tx_seq_term_q[T3_INDEX_W-1:0];
  assign t3_read_index  = frame.rx_seq[T3_INDEX_W-1:0];
  assign t3_entry       = t3_table_q[t3_read_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_q <= '0;
      t3_used_q  <= '0;
    end else begin
      if (t3_consume) begin
        t3_used_q[t3_read_index] <= 1'b1;
      end
      if (tx_term_valid_q) begin
        t3_valid_q[t3_write_index] <= 1'b1;
        t3_used_q[t3_write_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_term_valid_q) begin
      t3_table_q[t3_write_index].seq   <= tx_seq_term_q;
      t3_table_q[t3_write_index].epoch <= tx_epoch_term_q;
      t3_table_q[t3_write_index].stamp <= tx_stamp;
    end
  end

  // ===========================================================================
  // Echo match
  // ===========================================================================

  logic echo_valid;
  logic match;

  assign echo_valid = frame.rx_echo;
  assign match = frame.rx_frame && echo_valid && t2_valid_q && t3_valid_q[t3_read_index] &&
      !t3_used_q[t3_read_index] &&
      (t3_entry.seq == frame.rx_seq) && (t3_entry.epoch == t2_epoch_q) &&
      (t2_epoch_q == ts.epoch);
  assign t3_consume = match;

  // ===========================================================================
  // Offset and delay
  // ===========================================================================

  typedef enum logic [2:0] {
    CALC_IDLE,
    CALC_LEGS,
    CALC_SUMS,
    CALC_ASYM,
    CALC_SCAN,
    CALC_LIMIT,
    CALC_OUT
  } calc_state_e;

  calc_state_e                   calc_q;
  logic                          abort;
  logic        [       TS_W-1:0] t1_q;
  logic        [       TS_W-1:0] t3_q;
  logic        [       TS_W-1:0] t4_q;
  logic        [       TS_W-1:0] t2_calc_q;
  logic        [    EPOCH_W-1:0] calc_epoch_q;
  logic signed [       TS_W-1:0] forward_q;
  logic signed [       TS_W-1:0] reverse_q;
  logic signed [       TS_W-1:0] diff_q;
  logic signed [       TS_W-1:0] sum_q;
  logic signed [       TS_W-1:0] sum;
  logic        [     HALF_W-1:0] sum_high;
  logic                          forward_borrow_q;
  logic                          reverse_borrow_q;
  logic                          sum_carry_q;
  logic                          diff_borrow_q;
  logic                          asym_borrow_q;
  logic        [ASYM_W-1:HALF_W] asym_high_q;
  logic                          offset_high_q;
  logic signed [     ASYM_W-1:0] asymmetry;
  logic        [    DELAY_W-1:0] delay_sat;
  logic        [    DELAY_W-1:0] window_q         [WINDOW];
  logic        [     WINDOW-1:0] window_valid_q;
  logic        [   WINDOW_W-1:0] window_ptr_q;
  logic        [   WINDOW_W-1:0] scan_q;
  logic        [    DELAY_W-1:0] min_q;
  logic        [    DELAY_W-1:0] current_q;
  logic        [      DELAY_W:0] limit_q;
  logic                          out_valid_q;
  logic                          out_clean_q;
  logic signed [       TS_W-1:0] out_offset_q;
  logic        [       TS_W-1:0] out_delay_q;

  assign asymmetry = cfg.asymmetry;
  assign abort     = ts.jump || xchg.restart || (ts.epoch != calc_epoch_q);

  assign sum_high  = forward_q[TS_W-1:HALF_W] + reverse_q[TS_W-1:HALF_W] + HALF_W'(sum_carry_q);
  assign sum       = {sum_high, sum_q[HALF_W-1:0]};

  // delay as unsigned 16.16 ticks, negative reads as zero
  always_comb begin
    if (sum[TS_W-1]) begin
      delay_sat = '0;
    end else if (|sum[TS_W-1:DELAY_W+1]) begin
      delay_sat = '1;
    end else begin
      delay_sat = sum[DELAY_W:1];
    end
  end

  // high half of the asymmetry correction, in the cycle after CALC_ASYM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_high_q <= 1'b0;
    end else begin
      offset_high_q <= (calc_q == CALC_ASYM);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc_q         <= CALC_IDLE;
      window_valid_q <= '0;
      window_ptr_q   <= '0;
      out_valid_q    <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      if (ts.jump || xchg.restart) begin
        window_valid_q <= '0;
      end
      unique case (calc_q)
        CALC_IDLE: begin
          if (match && !ts.jump && !xchg.restart) begin
            calc_q <= CALC_LEGS;
          end
        end
        CALC_LEGS:  calc_q <= abort ? CALC_IDLE : CALC_SUMS;
        CALC_SUMS:  calc_q <= abort ? CALC_IDLE : CALC_ASYM;
        CALC_ASYM: begin
          calc_q <= abort ? CALC_IDLE : CALC_SCAN;
          if (!abort) begin
            window_valid_q[window_ptr_q] <= 1'b1;
            window_ptr_q                 <= window_ptr_q + 1'b1;
          end
        end
        CALC_SCAN: begin
          if (abort) begin
            calc_q <= CALC_IDLE;
          end else if (scan_q == WINDOW_W'(WINDOW - 1)) begin
            calc_q <= CALC_LIMIT;
          end
        end
        CALC_LIMIT: calc_q <= abort ? CALC_IDLE : CALC_OUT;
        CALC_OUT: begin
          calc_q      <= CALC_IDLE;
          out_valid_q <= !abort;
        end
        default:    calc_q <= CALC_IDLE;
      endcase
    end
  end

  // Each 48-bit add is split into halves over two cycles, the carry held between them.
  always_ff @(posedge clk) begin
    if (offset_high_q) begin
      diff_q[TS_W-1:HALF_W] <= diff_q[TS_W-1:HALF_W] - HALF_W'($signed(asym_high_q)) -
          HALF_W'(asym_borrow_q);
    end

    unique case (calc_q)
      CALC_IDLE: begin
        t1_q         <= frame.rx_t1;
        t4_q         <= frame.rx_t4;
        t3_q         <= t3_entry.stamp;
        t2_calc_q    <= t2_q;
        calc_epoch_q <= t2_epoch_q;
      end
      CALC_LEGS: begin
        {forward_borrow_q, forward_q[HALF_W-1:0]} <= {1'b0, t2_calc_q[HALF_W-1:0]} -
            {1'b0, t1_q[HALF_W-1:0]};
        {reverse_borrow_q, reverse_q[HALF_W-1:0]} <= {1'b0, t4_q[HALF_W-1:0]} -
            {1'b0, t3_q[HALF_W-1:0]};
      end
      CALC_SUMS: begin
        forward_q[TS_W-1:HALF_W] <= t2_calc_q[TS_W-1:HALF_W] - t1_q[TS_W-1:HALF_W] -
            HALF_W'(forward_borrow_q);
        reverse_q[TS_W-1:HALF_W] <= t4_q[TS_W-1:HALF_W] - t3_q[TS_W-1:HALF_W] -
            HALF_W'(reverse_borrow_q);
        {sum_carry_q, sum_q[HALF_W-1:0]} <= {1'b0, forward_q[HALF_W-1:0]} +
            {1'b0, reverse_q[HALF_W-1:0]};
        {diff_borrow_q, diff_q[HALF_W-1:0]} <= {1'b0, forward_q[HALF_W-1:0]} -
            {1'b0, reverse_q[HALF_W-1:0]};
      end
      CALC_ASYM: begin
        sum_q[TS_W-1:HALF_W] <= sum_high;
        diff_q[TS_W-1:HALF_W]               <= forward_q[TS_W-1:HALF_W] -
            reverse_q[TS_W-1:HALF_W] - HALF_W'(diff_borrow_q);
        {asym_borrow_q, diff_q[HALF_W-1:0]} <= {1'b0, diff_q[HALF_W-1:0]} -
            {1'b0, asymmetry[HALF_W-1:0]};
        asym_high_q <= asymmetry[ASYM_W-1:HALF_W];
        window_q[window_ptr_q] <= delay_sat;
        current_q <= delay_sat;
        min_q <= delay_sat;
        scan_q <= '0;
      end
      CALC_SCAN: begin
        scan_q <= scan_q + 1'b1;
        if (window_valid_q[scan_q] && window_q[scan_q] < min_q) begin
          min_q <= window_q[scan_q];
        end
      end
      CALC_LIMIT: begin
        limit_q <= {1'b0, min_q} + {1'b0, cfg.delay_margin};
      end
      CALC_OUT: begin
        out_clean_q  <= {1'b0, current_q} <= limit_q;
        out_offset_q <= diff_q >>> 1;
        out_delay_q  <= TS_W'(sum_q >>> 1);
      end
      default: ;
    endcase
  end

  assign xchg.valid = out_valid_q;
  assign xchg.clean = out_clean_q;
  assign xchg.offset = out_offset_q;
  assign xchg.delay = out_delay_q;
  assign xchg.link_up = frame.link_up;

  assign frame.tx_locked = xchg.locked;

endmodule
