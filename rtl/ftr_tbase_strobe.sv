// =============================================================================
// ftr_tbase_strobe.sv
// Per-channel symbol and minislot strobes
// =============================================================================

module ftr_tbase_strobe
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [  TICK_W-1:0]                       tick_b,
    input  logic                                      jump_b,
    input  logic [  TICK_W-1:0]                       tick_c,
    input  logic [CHANNELS-1:0][             K_W-1:0] k_now,
    input  logic [CHANNELS-1:0][             K_W-1:0] pend_k,
    input  logic [CHANNELS-1:0]                       switch_reached,
    input  logic [CHANNELS-1:0][MINISLOT_SHIFT_W-1:0] minislot_shift,
    output logic [CHANNELS-1:0]                       sym_strobe,
    output logic [CHANNELS-1:0]                       minislot_strobe
);

  localparam int STROBE_BITS = 6 + (2 ** MINISLOT_SHIFT_W) - 1;
  localparam int STROBE_SEL_W = $clog2(STROBE_BITS + 1);

  logic                         tick_advance;
  logic [(2**STROBE_SEL_W)-1:0] crossed;

  // The timestamp advances by less than one tick per cycle, so a crossing of 2^j is a tick
  // change onto a tick whose low j bits are zero.
  assign tick_advance = !jump_b && (tick_b != tick_c);

  always_comb begin
    crossed = '0;
    for (int j = 1; j <= STROBE_BITS; j++) begin
      crossed[j] = tick_advance && (tick_b & ((TICK_W'(1) << j) - 1'b1)) == '0;
    end
  end

  // The strobes take the new rate at the boundary itself, while k_now follows only at the later
  // install.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_strobe      <= '0;
      minislot_strobe <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [K_W-1:0] k_strobe;
        k_strobe = switch_reached[c] ? pend_k[c] : k_now[c];
        sym_strobe[c] <= (k_strobe >= K_W'(K_MIN)) && (k_strobe <= K_W'(K_MAX)) &&
            crossed[STROBE_SEL_W'(k_strobe)];
        minislot_strobe[c] <= crossed[STROBE_SEL_W'(6)+STROBE_SEL_W'(minislot_shift[c])];
      end
    end
  end

endmodule
