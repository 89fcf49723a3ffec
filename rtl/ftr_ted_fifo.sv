// =============================================================================
// ftr_ted_fifo.sv
// Show-ahead FIFO in RAM for the symbol stream
// =============================================================================

module ftr_ted_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 512
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = ADDR_W + 1;
  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  // ===========================================================================
  // Body in RAM
  // ===========================================================================

  logic [      ADDR_W-1:0] write_address;
  logic [      ADDR_W-1:0] read_address;
  logic [     COUNT_W-1:0] body_count;
  logic                    push;
  logic                    fetch;
  logic                    fetch_q;
  logic [       WIDTH-1:0] fetch_data;

  logic [HEAD_COUNT_W-1:0] head_count;
  logic [     COUNT_W-1:0] total_count;

  assign total_count = body_count + COUNT_W'(fetch_q) + COUNT_W'(head_count);
  assign in_ready = (total_count < COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;

  // An entry is read one cycle after its write at the earliest, because the
  // RAM returns the old data for an address written in the same cycle. The
  // head holds four entries so that a read can be in flight for each pop.
  assign fetch = (body_count != '0)
      && ((HEAD_COUNT_W + 1)'(head_count) + (HEAD_COUNT_W + 1)'(fetch_q) < (HEAD_COUNT_W + 1)'(HEAD_DEPTH));

  ftr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_body (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push),
      .waddr(write_address),
      .wdata(in_data),
      .re   (fetch),
      .raddr(read_address),
      .rdata(fetch_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address <= '0;
      read_address  <= '0;
      body_count    <= '0;
      fetch_q       <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (push) begin
        write_address <= write_address + ADDR_W'(1);
      end
      if (fetch) begin
        read_address <= read_address + ADDR_W'(1);
      end
      body_count <= body_count + COUNT_W'(push) - COUNT_W'(fetch);
    end
  end

  // ===========================================================================
  // Head in flops
  // ===========================================================================

  // The fetch rule leaves room for every read in flight, so the head never
  // refuses one.
  // verilator lint_off UNUSEDSIGNAL
  logic head_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  ftr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_q),
      .in_ready (head_in_ready),
      .in_data  (fetch_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (head_count)
  );

endmodule
