// =============================================================================
// ftr_tb_sink.sv
// AXI4-Stream sink with random backpressure
// =============================================================================

module ftr_tb_sink #(
    parameter int    WIDTH = 32,
    parameter string NAME  = "sink"
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tvalid,
    output logic             tready,
    input  logic [WIDTH-1:0] tdata
);

  int               errors = 0;
  int               beats = 0;
  int               ready_percent = 100;
  longint           hold_cycles = 0;

  logic             in_reset_q = 1'b1;
  bit               armed = 1'b0;
  logic             stalled_q = 1'b0;
  logic [WIDTH-1:0] stalled_data_q;

  initial tready = 1'b0;

  // ===========================================================================
  // Control
  // ===========================================================================

  task automatic set_ready_percent(input int percent);
    ready_percent = percent;
  endtask

  // tready stays low for the given number of cycles from the next edge
  task automatic hold(input longint cycles);
    hold_cycles = cycles;
  endtask

  // ===========================================================================
  // Ready generation
  // ===========================================================================

  always @(posedge clk) begin
    if (hold_cycles > 0) begin
      tready <= 1'b0;
      hold_cycles = hold_cycles - 1;
    end else if (ready_percent >= 100) begin
      tready <= 1'b1;
    end else begin
      tready <= ($urandom_range(99) < ready_percent);
    end
  end

  // ===========================================================================
  // Stream rules
  // ===========================================================================

  // A sync reset takes effect at the edge that samples rst_n low, so the
  // output is checked against the reset state of the previous edge.
  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n) armed <= 1'b1;

    if (armed && in_reset_q && tvalid === 1'b1) begin
      $error("%s: tvalid high during reset", NAME);
      errors++;
    end

    if (armed && !in_reset_q && $isunknown(tvalid)) begin
      $error("%s: tvalid unknown out of reset", NAME);
      errors++;
    end

    if (armed && !in_reset_q && stalled_q) begin
      if (tvalid !== 1'b1) begin
        $error("%s: tvalid dropped before the beat was taken", NAME);
        errors++;
      end else if (tdata !== stalled_data_q) begin
        $error("%s: tdata changed while stalled (0x%0h to 0x%0h)", NAME, stalled_data_q, tdata);
        errors++;
      end
    end

    if (armed && !in_reset_q && tvalid === 1'b1 && $isunknown(tdata)) begin
      $error("%s: unknown tdata 0x%0h", NAME, tdata);
      errors++;
    end

    stalled_q      <= armed && rst_n && !in_reset_q && tvalid === 1'b1 && !tready;
    stalled_data_q <= tdata;
    if (armed && !in_reset_q && tvalid === 1'b1 && tready) beats <= beats + 1;
  end

endmodule
