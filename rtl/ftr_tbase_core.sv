// =============================================================================
// ftr_tbase_core.sv
// Conversion of NCO time to sample index
// =============================================================================

module ftr_tbase_core
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic     [    CH_W-1:0]            in_channel,
    input  logic     [    TS_W-1:0]            in_time,
    input  logic     [CHANNELS-1:0]            cur_valid,
    input  logic     [CHANNELS-1:0][IDX_W-1:0] cur_index,
    input  logic     [CHANNELS-1:0][ TS_W-1:0] cur_bound,
    input  logic     [CHANNELS-1:0][  K_W-1:0] cur_k,
    input  logic     [CHANNELS-1:0]            pend_valid,
    input  logic     [CHANNELS-1:0][IDX_W-1:0] pend_index,
    input  logic     [CHANNELS-1:0][ TS_W-1:0] pend_bound,
    input  logic     [CHANNELS-1:0][  K_W-1:0] pend_k,
    output logic                               out_valid,
    output idx_fix_t                           out_index,
    output logic                               out_anchored,
    output logic                               out_pending
);

  typedef logic [TS_W-1:0] time_t;

  // Rate of a channel that has had no rate request since reset
  localparam logic [K_W-1:0] K_UNSET = '0;

  // A time is converted with the pending anchor at or after its boundary, and the 32.13 index
  // comes out three cycles after the time goes in.
  logic                 valid_1;
  logic                 valid_2;
  time_t                cur_diff_1;
  time_t                pend_diff_1;
  logic     [IDX_W-1:0] cur_index_1;
  logic     [IDX_W-1:0] pend_index_1;
  logic     [  K_W-1:0] cur_k_1;
  logic     [  K_W-1:0] pend_k_1;
  logic                 cur_valid_1;
  logic                 pend_valid_1;
  logic                 use_pending;
  time_t                diff_sel;
  logic     [  K_W-1:0] k_sel;
  logic     [      3:0] shift;
  logic     [IDX_W-1:0] index_2;
  idx_fix_t             step_2;
  logic                 anchored_2;
  logic                 pending_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      valid_2   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_1   <= in_valid;
      valid_2   <= valid_1;
      out_valid <= valid_2;
    end
  end

  // anchor differences
  always_ff @(posedge clk) begin
    cur_diff_1   <= in_time - cur_bound[in_channel];
    pend_diff_1  <= in_time - pend_bound[in_channel];
    cur_index_1  <= cur_index[in_channel];
    pend_index_1 <= pend_index[in_channel];
    cur_k_1      <= cur_k[in_channel];
    pend_k_1     <= pend_k[in_channel];
    cur_valid_1  <= cur_valid[in_channel];
    pend_valid_1 <= pend_valid[in_channel];
  end

  // anchor choice and scaling by 2^-(k-1)
  always_comb begin
    use_pending = pend_valid_1 && !pend_diff_1[TS_W-1];
    diff_sel    = use_pending ? pend_diff_1 : cur_diff_1;
    k_sel       = use_pending ? pend_k_1 : cur_k_1;
    if (k_sel < K_W'(K_MIN)) begin
      shift = 4'(K_MIN + FRAC_W - IDX_FRAC_W - 1);
    end else if (k_sel > K_W'(K_MAX)) begin
      shift = 4'(K_MAX + FRAC_W - IDX_FRAC_W - 1);
    end else begin
      shift = 4'(k_sel) + 4'(FRAC_W - IDX_FRAC_W - 1);
    end
  end

  always_ff @(posedge clk) begin
    index_2    <= use_pending ? pend_index_1 : cur_index_1;
    step_2     <= IDX_FIX_W'($signed(diff_sel) >>> shift);
    anchored_2 <= use_pending || (cur_valid_1 && (cur_k_1 != K_UNSET));
    pending_2  <= use_pending;
  end

  // index sum
  always_ff @(posedge clk) begin
    out_index    <= {index_2, IDX_FRAC_W'(0)} + step_2;
    out_anchored <= anchored_2;
    out_pending  <= pending_2;
  end

endmodule
