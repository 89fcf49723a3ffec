// =============================================================================
// ftr_ram_sp.sv
// Single-port RAM wrapper with macro mapping
// =============================================================================

module ftr_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 8;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        (2**ROW_W)-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [   COLS*TILE_WIDTH-1:0]                      wide_wdata;
    logic [             ROW_W-1:0]                      row_sel;
    logic [             ROW_W-1:0]                      row_sel_q;
    logic [       TILE_ADDR_W-1:0]                      tile_addr;
    logic [ADDR_W+TILE_ADDR_W-1:0]                      addr_wide;

    assign wide_wdata = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};
    assign addr_wide  = (ADDR_W + TILE_ADDR_W)'(addr);
    assign tile_addr  = addr_wide[TILE_ADDR_W-1:0];

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr_wide >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // row select of the last read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram_256x64 u_tile (
            .clk    (clk),
            .ce_in  (en && (row_sel == ROW_W'(row))),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Rows past the last tile read as zero, so an address past DEPTH does too.
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_empty_row
      assign row_rdata[row] = '0;
    end

    assign rdata = row_rdata[row_sel_q][WIDTH-1:0];

  end

endmodule
