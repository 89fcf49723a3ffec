// =============================================================================
// tb_servo_nco.sv
// Behavioural timestamp NCO of the servo testbench
// =============================================================================

module tb_servo_nco
  import ftr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ftr_nco_if.nco   nco,
          ftr_ts_if.source ts
);

  // whole ticks, residue in 1/75 tick stepping 2 per cycle, fine phase in 2^-40 tick
  longint               tick;
  int                   residue;
  longint               fine;
  logic   [EPOCH_W-1:0] epoch;
  logic                 jump;
  ts_t                  jump_amount;

  function automatic ts_t now_of(longint t, int r, longint f);
    longint fraction;
    longint whole;
    fraction = (longint'(r) * 65536) / 75 + (f >> 24);
    whole    = t + (fraction >> 16);
    return {whole[TICK_W-1:0], fraction[FRAC_W-1:0]};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tick    <= 0;
      residue <= 0;
      fine    <= 0;
      epoch   <= '0;
      jump    <= 1'b0;
    end else begin
      longint next_tick;
      int     next_residue;
      longint next_fine;

      next_residue = residue + TS_RESIDUE_STEP;
      next_tick    = tick;
      if (next_residue >= TS_RESIDUE_MOD) begin
        next_residue -= TS_RESIDUE_MOD;
        next_tick++;
      end
      next_fine = fine + longint'(nco.correction);
      next_tick += next_fine >>> FINE_W;
      next_fine &= (64'd1 << FINE_W) - 1;

      jump <= nco.step;
      if (nco.step) begin
        next_fine += longint'(nco.step_amount.frac) << 24;
        next_tick += (next_fine >>> FINE_W) + longint'(nco.step_amount.tick);
        next_fine &= (64'd1 << FINE_W) - 1;
        epoch       <= epoch + 1'b1;
        jump_amount <= nco.step_amount;
      end
      tick    <= next_tick & 64'hFFFF_FFFF;
      residue <= next_residue;
      fine    <= next_fine;
    end
  end

  assign ts.now         = now_of(tick, residue, fine);
  assign ts.jump        = jump;
  assign ts.jump_amount = jump_amount;
  assign ts.epoch       = epoch;

endmodule
