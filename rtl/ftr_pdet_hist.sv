// =============================================================================
// ftr_pdet_hist.sv
// Correlator sample history and window energy
// =============================================================================

module ftr_pdet_hist
  import ftr_pkg::*;
#(
    parameter  int CHANNELS     = 32,
    localparam int ROW_ADDR_W   = $clog2(2 * CHANNELS),
    localparam int PAIR_W       = 2 * PDET_SAMPLE_W,
    localparam int ROW_W        = PDET_SYMS * PAIR_W,
    localparam int ENERGY_SUM_W = PAIR_W + $clog2(PDET_SYMS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [  ROW_ADDR_W-1:0] in_row,
    input  logic [      PAIR_W-1:0] in_sample,
    output logic [       ROW_W-1:0] row,
    output logic [ENERGY_SUM_W-1:0] energy
);

  localparam int ROWS = 2 * CHANNELS;
  localparam int SQUARE_W = 2 * PDET_SAMPLE_W - 1;
  localparam int SAMPLE_POWER_W = 2 * PDET_SAMPLE_W;
  localparam int DELTA_W = SAMPLE_POWER_W + 1;

  function automatic logic [SQUARE_W-1:0] square(input logic signed [PDET_SAMPLE_W-1:0] value);
    logic signed [SQUARE_W-1:0] wide;
    wide = SQUARE_W'(value);
    return wide * wide;
  endfunction

  // ===========================================================================
  // Sample rows
  // ===========================================================================

  // One row per channel and index parity holds that parity's last 32 samples, the newest in the
  // top slot. A beat shifts its sample in and drops the oldest. Beats of one channel alternate
  // parity, so a row is never read back in the cycle after its write and needs no bypass.

  logic [      ROWS-1:0] row_written;
  logic [     ROW_W-1:0] row_rdata;
  logic [     ROW_W-1:0] row_old;
  logic [     ROW_W-1:0] row_new;

  logic                  s2_valid;
  logic [ROW_ADDR_W-1:0] s2_row;
  logic [    PAIR_W-1:0] s2_sample;
  logic                  s2_written;

  logic [ROW_ADDR_W-1:0] s3_row;
  logic [     ROW_W-1:0] s3_data;
  logic [    PAIR_W-1:0] s3_dropped;
  logic                  s3_valid;

  ftr_ram_2p #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (s2_valid),
      .waddr(s2_row),
      .wdata(row_new),
      .re   (in_valid),
      .raddr(in_row),
      .rdata(row_rdata)
  );

  always_ff @(posedge clk) begin
    s2_row     <= in_row;
    s2_sample  <= in_sample;
    s2_written <= row_written[in_row];
  end

  assign row_old = s2_written ? row_rdata : '0;
  assign row_new = {s2_sample, row_old[ROW_W-1:PAIR_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written <= '0;
    end else if (s2_valid) begin
      row_written[s2_row] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    s3_row     <= s2_row;
    s3_data    <= row_new;
    s3_dropped <= row_old[PAIR_W-1:0];
  end

  assign row = s3_data;

  // ===========================================================================
  // Sample powers
  // ===========================================================================

  logic [    ROW_ADDR_W-1:0] s4_row;
  logic [      SQUARE_W-1:0] s4_new_i;
  logic [      SQUARE_W-1:0] s4_new_q;
  logic [      SQUARE_W-1:0] s4_old_i;
  logic [      SQUARE_W-1:0] s4_old_q;
  logic                      s4_valid;

  logic [    ROW_ADDR_W-1:0] s5_row;
  logic [SAMPLE_POWER_W-1:0] s5_power_new;
  logic [SAMPLE_POWER_W-1:0] s5_power_old;
  logic                      s5_valid;

  logic [        PAIR_W-1:0] newest;

  assign newest = s3_data[ROW_W-1-:PAIR_W];

  always_ff @(posedge clk) begin
    s4_row   <= s3_row;
    s4_new_i <= square(newest[PDET_SAMPLE_W-1:0]);
    s4_new_q <= square(newest[PAIR_W-1:PDET_SAMPLE_W]);
    s4_old_i <= square(s3_dropped[PDET_SAMPLE_W-1:0]);
    s4_old_q <= square(s3_dropped[PAIR_W-1:PDET_SAMPLE_W]);
  end

  always_ff @(posedge clk) begin
    s5_row       <= s4_row;
    s5_power_new <= SAMPLE_POWER_W'(s4_new_i) + SAMPLE_POWER_W'(s4_new_q);
    s5_power_old <= SAMPLE_POWER_W'(s4_old_i) + SAMPLE_POWER_W'(s4_old_q);
  end

  // ===========================================================================
  // Running energy per row
  // ===========================================================================

  // The energy is the sum of the row's sample powers, kept as a running sum. A row that was never
  // written reads as zero in both memories, so the sum stays exact from any initial state.

  logic        [        ROWS-1:0] energy_written;
  logic        [ENERGY_SUM_W-1:0] energy_rdata;
  logic        [ENERGY_SUM_W-1:0] energy_old;
  logic        [ENERGY_SUM_W-1:0] energy_new;

  logic                           s6_valid;
  logic        [  ROW_ADDR_W-1:0] s6_row;
  logic signed [     DELTA_W-1:0] s6_delta;
  logic                           s6_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
    end else begin
      s2_valid <= in_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
    end
  end

  ftr_ram_2p #(
      .DEPTH(ROWS),
      .WIDTH(ENERGY_SUM_W)
  ) u_energy (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (s6_valid),
      .waddr(s6_row),
      .wdata(energy_new),
      .re   (s5_valid),
      .raddr(s5_row),
      .rdata(energy_rdata)
  );

  always_ff @(posedge clk) begin
    s6_row     <= s5_row;
    s6_delta   <= signed'({1'b0, s5_power_new}) - signed'({1'b0, s5_power_old});
    s6_written <= energy_written[s5_row];
  end

  assign energy_old = s6_written ? energy_rdata : '0;
  assign energy_new = energy_old + ENERGY_SUM_W'(s6_delta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_written <= '0;
    end else if (s6_valid) begin
      energy_written[s6_row] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    energy <= energy_new;
  end

endmodule
