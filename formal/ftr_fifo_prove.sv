// =============================================================================
// ftr_fifo_prove.sv
// Proof harness for the flop FIFO
// =============================================================================

module ftr_fifo_prove #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             mark
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WAIT_W = $clog2(DEPTH + 2);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  ftr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================

  logic [COUNT_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  // One pushed word, chosen by the solver through mark, is followed to the output. ahead counts the
  // words in front of it, so the word must leave exactly when ahead is zero and it is popped.
  logic               tracking;
  logic               tracked_out;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;
  logic [ WAIT_W-1:0] pops_waited;
  logic               track_start;
  logic               tracked_pop;

  assign track_start = push && mark && !tracking && !tracked_out;
  assign tracked_pop = tracking && pop && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      tracked_out <= 1'b0;
      ahead       <= '0;
      pops_waited <= '0;
    end else begin
      if (track_start) begin
        tracking    <= 1'b1;
        ahead       <= held - COUNT_W'(pop);
        pops_waited <= '0;
      end else if (tracking && pop) begin
        if (ahead == '0) begin
          tracking    <= 1'b0;
          tracked_out <= 1'b1;
        end else begin
          ahead       <= ahead - 1'b1;
          pops_waited <= pops_waited + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_data <= in_data;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_count_matches :
  assert property (@(posedge clk) !rst_n || count == held);

  a_count_bound :
  assert property (@(posedge clk) !rst_n || count <= COUNT_W'(DEPTH));

  a_ready_when_room :
  assert property (@(posedge clk) !rst_n || in_ready == (count != COUNT_W'(DEPTH)));

  a_valid_when_held :
  assert property (@(posedge clk) !rst_n || out_valid == (count != '0));

  a_tracked_in_fifo :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < held);

  a_tracked_data :
  assert property (@(posedge clk) !rst_n || !tracked_pop || out_data == tracked_data);

  a_tracked_head_valid :
  assert property (@(posedge clk) !rst_n || !tracking || ahead != '0 || out_valid);

  a_tracked_within_depth :
  assert property (@(posedge clk) !rst_n || pops_waited < WAIT_W'(DEPTH));

`ifndef FORMAL
  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  logic push_only;
  logic pop_only;

  assign push_only = rst_n && push && !pop;
  assign pop_only  = rst_n && pop && !push;

  a_push_grows :
  assert property (@(posedge clk) disable iff (!rst_n) push_only |=> count == held);

  a_pop_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n) pop_only |=> count == held);

  a_tracked_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_pop |-> out_data == tracked_data);

  a_tracked_progress :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> pops_waited < WAIT_W'(DEPTH));
`endif

endmodule
