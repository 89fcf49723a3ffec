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
    input  logic              rst_n,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 8;
  localparam int BANKS = 2;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    // The flop array holds no control state, so the reset is not used here.
    logic             reset_unused;
    logic [WIDTH-1:0] mem          [DEPTH];

    assign reset_unused = rst_n;

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    // Two banks of single-port tiles, each the full depth. The read takes the bank that holds the
    // newest value of its address, and a write in the same cycle goes to the other bank. The live
    // value table records, per address, the bank of its last write.
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [          DEPTH-1:0]                                      live_bank;
    logic [          BANKS-1:0][(2**ROW_W)-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [          BANKS-1:0]                                      bank_read;
    logic [          BANKS-1:0]                                      bank_write;
    logic [          BANKS-1:0][    ADDR_W-1:0]                      bank_addr;
    logic [COLS*TILE_WIDTH-1:0]                                      wide_wdata;
    logic                                                            read_bank;
    logic                                                            write_bank;
    logic                                                            read_bank_q;
    logic [          ROW_W-1:0]                                      rrow_q;
    logic [          ROW_W-1:0]                                      raddr_row;

    assign wide_wdata = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

    // bank choice
    assign read_bank = ({1'b0, raddr} < (ADDR_W + 1)'(DEPTH)) && live_bank[raddr];
    assign write_bank = re && !read_bank;

    assign bank_read[0] = re && !read_bank;
    assign bank_read[1] = re && read_bank;
    assign bank_write[0] = we && !write_bank;
    assign bank_write[1] = we && write_bank;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_addr
      assign bank_addr[bank] = bank_read[bank] ? raddr : waddr;
    end

    // live value table
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live_bank <= '0;
      end else if (we) begin
        live_bank[waddr] <= write_bank;
      end
    end

    if (ROWS > 1) begin : g_row_sel
      assign raddr_row = ROW_W'(raddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign raddr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_bank_q <= read_bank;
        rrow_q      <= raddr_row;
      end
    end

    // tiles
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [ADDR_W+TILE_ADDR_W-1:0] addr_wide;
      logic [             ROW_W-1:0] row_sel;

      assign addr_wide = (ADDR_W + TILE_ADDR_W)'(bank_addr[bank]);

      if (ROWS > 1) begin : g_row_sel
        assign row_sel = ROW_W'(addr_wide >> TILE_ADDR_W);
      end else begin : g_one_row
        assign row_sel = '0;
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar col = 0; col < COLS; col++) begin : g_col
          fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  ((bank_read[bank] || bank_write[bank]) && (row_sel == ROW_W'(row))),
              .we_in  (!bank_read[bank]),
              .addr_in(addr_wide[TILE_ADDR_W-1:0]),
              .wd_in  (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[bank][row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Rows past the last tile read as zero, so an address past DEPTH does too.
      for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_empty_row
        assign tile_rdata[bank][row] = '0;
      end
    end

    assign rdata = tile_rdata[read_bank_q][rrow_q][WIDTH-1:0];

  end

endmodule
