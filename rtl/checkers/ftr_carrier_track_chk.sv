// =============================================================================
// ftr_carrier_track_chk.sv
// Assertions on the held preamble block sums
// =============================================================================

module ftr_carrier_track_chk #(
    parameter int LANE_CHANNELS = 16,
    parameter int LC_W          = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            pick_valid,
    input logic [LC_W-1:0] pick_lc,
    input logic            pick_parity,
    input logic            sum_valid,
    input logic [LC_W-1:0] sum_lc,
    input logic            sum_parity,
    input logic            apply_valid,
    input logic [LC_W-1:0] apply_lc,
    input logic            apply_parity,
    input logic            line_pick,
    input logic            line_sum,
    input logic [LC_W-1:0] line_sum_lc,
    input logic            line_read
);

  // Held picks whose error is not yet summed, per channel and block parity
  logic [LANE_CHANNELS-1:0][1:0][3:0] block_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_pending <= '0;
    end else begin
      if (pick_valid && !(sum_valid && (sum_lc == pick_lc) && (sum_parity == pick_parity))) begin
        block_pending[pick_lc][pick_parity] <= block_pending[pick_lc][pick_parity] + 4'd1;
      end
      if (sum_valid && !(pick_valid && (sum_lc == pick_lc) && (sum_parity == pick_parity))) begin
        block_pending[sum_lc][sum_parity] <= block_pending[sum_lc][sum_parity] - 4'd1;
      end
    end
  end

  // Every error of a block is summed before the block is read, and no error
  // lands in the block in the cycle of its read.
  a_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid |-> (block_pending[apply_lc][apply_parity] == '0)
      && !(sum_valid && (sum_lc == apply_lc) && (sum_parity == apply_parity)));

  // Held picks of the line symbols whose term is not yet summed, per channel
  logic [LANE_CHANNELS-1:0][3:0] line_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_pending <= '0;
    end else begin
      if (line_pick && !(line_sum && (line_sum_lc == pick_lc))) begin
        line_pending[pick_lc] <= line_pending[pick_lc] + 4'd1;
      end
      if (line_sum && !(line_pick && (line_sum_lc == pick_lc))) begin
        line_pending[line_sum_lc] <= line_pending[line_sum_lc] - 4'd1;
      end
    end
  end

  // Every term of the line is summed before the line is read, and no term
  // lands in the cycle of the read.
  a_line_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_read |-> (line_pending[apply_lc] == '0) && !(line_sum && (line_sum_lc == apply_lc)));

  // The line and a block are never read by one pick.
  a_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_read && apply_valid));

endmodule

bind ftr_carrier_track ftr_carrier_track_chk #(
    .LANE_CHANNELS(LANE_CHANNELS),
    .LC_W         (LC_W)
) u_track_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pick_valid  (pick_valid),
    .pick_lc     (pick_lc),
    .pick_parity (pick_count[pick_lc].parity),
    .sum_valid   (update_valid && update_held),
    .sum_lc      (update_lc),
    .sum_parity  (u1_parity),
    .apply_valid (apply_valid),
    .apply_lc    (apply_lc),
    .apply_parity(apply_parity),
    .line_pick   (pick_valid && (pick_index[pick_lc] < PICK_INDEX_W'(2 * LINE_HALF))),
    .line_sum    (line_valid),
    .line_sum_lc (line_lc),
    .line_read   (apply_line)
);
