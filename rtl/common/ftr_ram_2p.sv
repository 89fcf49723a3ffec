// =============================================================================
// ftr_ram_2p.sv
// One-read one-write RAM wrapper with macro mapping
// =============================================================================

// A read of the address written in the same cycle returns the old data.
module ftr_ram_2p #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        (2**ROW_W)-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [   COLS*TILE_WIDTH-1:0]                      wide_wdata;
    logic [             ROW_W-1:0]                      wrow;
    logic [             ROW_W-1:0]                      rrow;
    logic [             ROW_W-1:0]                      rrow_q;
    logic [ADDR_W+TILE_ADDR_W-1:0]                      waddr_wide;
    logic [ADDR_W+TILE_ADDR_W-1:0]                      raddr_wide;

    assign waddr_wide = (ADDR_W + TILE_ADDR_W)'(waddr);
    assign raddr_wide = (ADDR_W + TILE_ADDR_W)'(raddr);

    assign wide_wdata = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

    if (ROWS > 1) begin : g_row_sel
      assign wrow = ROW_W'(waddr_wide >> TILE_ADDR_W);
      assign rrow = ROW_W'(raddr_wide >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_q <= rrow;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (we && (wrow == ROW_W'(row))),
            .ren_in   (re && (rrow == ROW_W'(row))),
            .waddr_in (waddr_wide[TILE_ADDR_W-1:0]),
            .raddr_in (raddr_wide[TILE_ADDR_W-1:0]),
            .wdata_in (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Rows past the last tile read as zero, so an address past DEPTH does too.
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_empty_row
      assign row_rdata[row] = '0;
    end

    assign rdata = row_rdata[rrow_q][WIDTH-1:0];

  end

endmodule
