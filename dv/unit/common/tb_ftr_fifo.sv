// =============================================================================
// tb_ftr_fifo.sv
// FIFO test against a queue model
// =============================================================================

module tb_ftr_fifo;

  localparam int WIDTH = 16;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // One FIFO under random traffic
  // ===========================================================================

  for (genvar variant = 0; variant < 2; variant++) begin : g_fifo
    localparam int DEPTH = (variant == 0) ? 3 : 4;
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic               in_valid;
    logic               in_ready;
    logic [  WIDTH-1:0] in_data;
    logic               out_valid;
    logic               out_ready;
    logic [  WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [  WIDTH-1:0] model[$];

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

    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (count !== COUNT_W'(model.size()) || in_ready !== (model.size() < DEPTH) ||
            out_valid !== (model.size() > 0) || (out_valid && out_data !== model[0])) begin
          $error("fifo depth %0d: count=%0d model=%0d", DEPTH, count, model.size());
          errors++;
        end
        if (out_valid && out_ready) begin
          void'(model.pop_front());
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
      in_valid  <= ($urandom_range(2) != 0);
      out_ready <= ($urandom_range(2) != 0);
      in_data   <= WIDTH'($urandom);
    end
  end

  // ===========================================================================
  // Reset in mid-traffic, then run
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    if (errors == 0) begin
      $display("PASS fifo");
    end else begin
      $display("FAIL fifo errors=%0d", errors);
    end
    $finish;
  end

endmodule
