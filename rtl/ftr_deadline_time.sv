// =============================================================================
// ftr_deadline_time.sv
// Registered timestamp and deadline time
// =============================================================================

module ftr_deadline_time
  import ftr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           ftr_ts_if.sink              ts,
    output logic          [TICK_W-1:0] now_tick,
    output logic                       jump_now,
    output ts_t                        jump_amount,
    output logic          [TICK_W-1:0] jump_tick,
    output logic          [TICK_W-1:0] deadline_now
);

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  // Every user takes the timestamp a cycle late from here, to keep the unit's input port, which
  // carries 30% of the period as input delay, off the jump and deadline arithmetic.
  ts_t  now_q;
  logic jump_q;
  ts_t  jump_amount_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_q <= 1'b0;
    end else begin
      jump_q <= ts.jump;
    end
  end

  always_ff @(posedge clk) begin
    now_q         <= ts.now;
    jump_amount_q <= ts.jump_amount;
  end

  // ===========================================================================
  // Deadline time
  // ===========================================================================

  // Deadlines are held as timestamp ticks less every jump since reset. A jump then leaves them on
  // the same samples, with no rewrite of the places that hold them.
  ts_t  jump_total;
  ts_t  jump_sum;
  logic frac_borrow;

  // The jump total is summed in sections of JUMP_SECTION_W bits. Every section above the first is
  // summed for both carries in at once, and the carry out of the section below chooses between
  // them, so the stage holds one section's add and a chain of selects whichever adder synthesis
  // builds.
  localparam int JUMP_SECTION_W = 16;
  localparam int JUMP_SECTIONS = TS_W / JUMP_SECTION_W;

  if (JUMP_SECTIONS * JUMP_SECTION_W != TS_W) begin : g_jump_sections_fit
    $error("the timestamp width is not a whole number of jump total sections");
  end

  logic [JUMP_SECTIONS-1:0][JUMP_SECTION_W:0] section_plain;
  logic [JUMP_SECTIONS-1:0][JUMP_SECTION_W:0] section_carried;
  logic [JUMP_SECTIONS-1:0]                   section_carry_in;

  for (genvar section = 0; section < JUMP_SECTIONS; section++) begin : g_jump_section
    localparam int LOW = section * JUMP_SECTION_W;

    assign section_plain[section] = {1'b0, jump_total[LOW+:JUMP_SECTION_W]}
                                  + {1'b0, jump_amount_q[LOW+:JUMP_SECTION_W]};
    assign section_carried[section] = {1'b0, jump_total[LOW+:JUMP_SECTION_W]}
                                    + {1'b0, jump_amount_q[LOW+:JUMP_SECTION_W]}
                                    + (JUMP_SECTION_W + 1)'(1);

    if (section == 0) begin : g_first
      assign section_carry_in[section] = 1'b0;
    end else begin : g_next
      assign section_carry_in[section] = section_carry_in[section-1]
                                       ? section_carried[section-1][JUMP_SECTION_W]
                                       : section_plain[section-1][JUMP_SECTION_W];
    end

    assign jump_sum[LOW+:JUMP_SECTION_W] = section_carry_in[section]
                                         ? section_carried[section][JUMP_SECTION_W-1:0]
                                         : section_plain[section][JUMP_SECTION_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_total <= '0;
    end else if (jump_q) begin
      jump_total <= jump_sum;
    end
  end

  assign now_tick    = now_q.tick;
  assign jump_now    = jump_q;
  assign jump_amount = jump_amount_q;
  assign jump_tick   = jump_total.tick;
  assign frac_borrow = now_q.frac < jump_total.frac;

  // The timestamp carries a jump from the cycle of jump_q and the total from the next, so the
  // deadline time holds for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_now <= '0;
    end else if (!jump_q) begin
      deadline_now <= now_q.tick - jump_total.tick - TICK_W'(frac_borrow);
    end
  end

endmodule
