// =============================================================================
// ftr_tbase_nco.sv
// Timestamp NCO, jump total and timestamp output
// =============================================================================

module ftr_tbase_nco
  import ftr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic signed [NCO_CORR_W-1:0] correction,
    input  logic                         step,
    input  logic        [      TS_W-1:0] step_amount,
    output logic        [      TS_W-1:0] nco_time,
    output logic        [    TICK_W-1:0] tick_b,
    output logic                         jump_b,
    output logic        [      TS_W-1:0] now_c,
    output logic                         jump_c,
    output logic        [      TS_W-1:0] jump_amount_c,
    output logic        [    TICK_W-1:0] jump_tick_c,
    output logic        [    FRAC_W-1:0] jump_frac_neg_c,
    output logic        [   EPOCH_W-1:0] epoch_c
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  typedef logic [TS_W-1:0] time_t;

  localparam int RESIDUES = 2 ** TS_RESIDUE_W;

  // floor(r x 65536 / 75), padded to the full residue range
  function automatic logic [RESIDUES-1:0][FRAC_W-1:0] frac_table();
    for (int r = 0; r < RESIDUES; r++) begin
      frac_table[r] = (r < TS_RESIDUE_MOD) ? FRAC_W'((r * (2 ** FRAC_W)) / TS_RESIDUE_MOD) : '0;
    end
  endfunction

  localparam logic [RESIDUES-1:0][FRAC_W-1:0] FRAC_TABLE = frac_table();

  // ===========================================================================
  // Timestamp NCO
  // ===========================================================================

  // The NCO itself never jumps. Jumps accumulate in jump_total and are added at the output, so
  // anchors kept in NCO time move with every jump without being rewritten.
  logic        [      TICK_W-1:0] nco_tick;
  logic        [TS_RESIDUE_W-1:0] nco_residue;
  logic        [      FINE_W-1:0] nco_fine;
  logic signed [      FINE_W+1:0] fine_sum;
  logic        [TS_RESIDUE_W-1:0] residue_next;
  logic                           residue_carry;
  logic signed [             2:0] tick_delta;
  logic        [      TICK_W-1:0] tick_less;
  logic        [      TICK_W-1:0] tick_more;
  logic        [      TICK_W-1:0] tick_more_two;
  logic        [      TICK_W-1:0] tick_next;
  logic        [        FRAC_W:0] frac_sum;
  time_t                          jump_total;
  logic        [      TICK_W-1:0] nco_tick_more;
  logic        [        FRAC_W:0] out_frac_sum;
  logic                           jump_a;
  time_t                          jump_amount_a;

  assign fine_sum = $signed({2'b00, nco_fine}) + (FINE_W + 2)'(correction);

  always_comb begin
    residue_carry = (nco_residue >= TS_RESIDUE_W'(TS_RESIDUE_MOD - TS_RESIDUE_STEP));
    if (residue_carry) begin
      residue_next = nco_residue + TS_RESIDUE_W'(TS_RESIDUE_STEP) - TS_RESIDUE_W'(TS_RESIDUE_MOD);
    end else begin
      residue_next = nco_residue + TS_RESIDUE_W'(TS_RESIDUE_STEP);
    end

    tick_delta = {2'b00, residue_carry};
    if (fine_sum[FINE_W+1]) begin
      tick_delta = tick_delta - 3'sd1;
    end else if (fine_sum[FINE_W]) begin
      tick_delta = tick_delta + 3'sd1;
    end
  end

  // The tick candidates are formed beside the fine-phase add and chosen by its carry, so the
  // tick update is not a second carry chain behind the first.
  assign tick_less     = nco_tick - 1'b1;
  assign tick_more     = nco_tick + 1'b1;
  assign tick_more_two = nco_tick + TICK_W'(2);

  always_comb begin
    case (tick_delta)
      -3'sd1:  tick_next = tick_less;
      3'sd1:   tick_next = tick_more;
      3'sd2:   tick_next = tick_more_two;
      default: tick_next = nco_tick;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_tick      <= '0;
      nco_residue   <= '0;
      nco_fine      <= '0;
      jump_total    <= '0;
      jump_a        <= 1'b0;
      jump_amount_a <= '0;
    end else begin
      nco_tick    <= tick_next;
      nco_residue <= residue_next;
      nco_fine    <= fine_sum[FINE_W-1:0];
      jump_a      <= step;
      if (step) begin
        jump_total    <= jump_total + step_amount;
        jump_amount_a <= step_amount;
      end

    end
  end

  // NCO time in 32.16
  assign frac_sum = {1'b0, FRAC_TABLE[nco_residue]} + {1'b0, nco_fine[FINE_W-1-:FRAC_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_time <= '0;
    end else begin
      nco_time <= {frac_sum[FRAC_W] ? tick_more : nco_tick, frac_sum[FRAC_W-1:0]};
    end
  end

  // NCO tick plus one, for the carry-select sum below
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_tick_more <= TICK_W'(1);
    end else begin
      nco_tick_more <= frac_sum[FRAC_W] ? tick_more_two : tick_more;
    end
  end

  // The 48-bit output sum is split at the fraction, with both tick sums formed in parallel and
  // chosen by the fraction carry.
  logic [TICK_W-1:0] out_tick;
  logic [TICK_W-1:0] out_tick_more;

  assign out_frac_sum  = {1'b0, nco_time[FRAC_W-1:0]} + {1'b0, jump_total[FRAC_W-1:0]};
  assign out_tick      = nco_time[FRAC_W+:TICK_W] + jump_total[FRAC_W+:TICK_W];
  assign out_tick_more = nco_tick_more + jump_total[FRAC_W+:TICK_W];

  // ===========================================================================
  // Timestamp output and jumps
  // ===========================================================================

  time_t now_b;
  time_t jump_total_b;
  time_t jump_amount_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_b           <= '0;
      jump_total_b    <= '0;
      jump_b          <= 1'b0;
      jump_amount_b   <= '0;
      now_c           <= '0;
      jump_tick_c     <= '0;
      jump_frac_neg_c <= '0;
      jump_c          <= 1'b0;
      jump_amount_c   <= '0;
      epoch_c         <= '0;
    end else begin
      now_b <= {out_frac_sum[FRAC_W] ? out_tick_more : out_tick, out_frac_sum[FRAC_W-1:0]};
      jump_total_b <= jump_total;
      jump_b <= jump_a;
      jump_amount_b <= jump_amount_a;
      now_c <= now_b;
      jump_tick_c <= jump_total_b[FRAC_W+:TICK_W] + TICK_W'(|jump_total_b[FRAC_W-1:0]);
      jump_frac_neg_c <= FRAC_W'(0) - jump_total_b[FRAC_W-1:0];
      jump_c <= jump_b;
      jump_amount_c <= jump_amount_b;
      if (jump_b) begin
        epoch_c <= epoch_c + 1'b1;
      end
    end
  end

  assign tick_b = now_b[FRAC_W+:TICK_W];

endmodule
