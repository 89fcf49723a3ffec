// =============================================================================
// tb_ftr_ram.sv
// RAM wrapper test, flop and macro mappings
// =============================================================================

module tb_ftr_ram;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Single-port wrappers: flops, a 3 x 2 and a 2 x 1 macro tiling
  // ===========================================================================

  for (genvar variant = 0; variant < 3; variant++) begin : g_sp
    localparam int DEPTH = (variant == 0) ? 64 : (variant == 1) ? 600 : 512;
    localparam int WIDTH = (variant == 0) ? 32 : (variant == 1) ? 70 : 64;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model             [DEPTH];
    logic [DEPTH-1:0]  written = '0;
    logic              check = 1'b0;
    logic [ WIDTH-1:0] expected;
    logic              check_due = 1'b0;
    logic [ WIDTH-1:0] expected_due;

    ftr_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Read data settles one cycle after the request, so the check lags by one cycle.
    always @(negedge clk) begin
      if (check_due && rdata !== expected_due) begin
        $error("ram_sp %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_due);
        errors++;
      end
      check_due    <= check;
      expected_due <= expected;
    end

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      forever begin
        logic              en_next;
        logic              we_next;
        logic [ADDR_W-1:0] addr_next;
        logic [ WIDTH-1:0] data_next;

        @(posedge clk);
        en_next   = ($urandom_range(3) != 0);
        we_next   = ($urandom_range(1) != 0);
        addr_next = ADDR_W'($urandom_range(DEPTH - 1));
        data_next = WIDTH'({$urandom, $urandom, $urandom});
        check    <= en_next && !we_next && written[addr_next];
        expected <= model[addr_next];
        if (en_next && we_next) begin
          model[addr_next]   <= data_next;
          written[addr_next] <= 1'b1;
        end
        en    <= en_next;
        we    <= we_next;
        addr  <= addr_next;
        wdata <= data_next;
      end
    end
  end

  // ===========================================================================
  // One-read one-write wrappers: flops, 3 x 2, 1 x 2 and 2 x 1 macro tilings
  // ===========================================================================

  for (genvar variant = 0; variant < 4; variant++) begin : g_2p
    localparam int DEPTH = (variant == 0) ? 32 : (variant == 1) ? 300 : (variant == 2) ? 64 : 256;
    localparam int WIDTH = (variant == 0) ? 32 : (variant == 1) ? 70 : (variant == 2) ? 100 : 64;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model             [DEPTH];
    logic [DEPTH-1:0]  written = '0;
    logic              check = 1'b0;
    logic [ WIDTH-1:0] expected;
    logic              check_due = 1'b0;
    logic [ WIDTH-1:0] expected_due;

    ftr_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    // Read data settles one cycle after the request, so the check lags by one cycle.
    always @(negedge clk) begin
      if (check_due && rdata !== expected_due) begin
        $error("ram_2p %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_due);
        errors++;
      end
      check_due    <= check;
      expected_due <= expected;
    end

    initial begin
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      forever begin
        logic              we_next;
        logic              re_next;
        logic [ADDR_W-1:0] waddr_next;
        logic [ADDR_W-1:0] raddr_next;
        logic [ WIDTH-1:0] data_next;

        @(posedge clk);
        we_next    = ($urandom_range(1) != 0);
        re_next    = ($urandom_range(3) != 0);
        waddr_next = ADDR_W'($urandom_range(DEPTH - 1));

        // same-address collisions on one read in four
        raddr_next = ($urandom_range(3) == 0) ? waddr_next : ADDR_W'($urandom_range(DEPTH - 1));
        data_next  = WIDTH'({$urandom, $urandom, $urandom});
        check    <= re_next && written[raddr_next];
        expected <= model[raddr_next];
        if (we_next) begin
          model[waddr_next]   <= data_next;
          written[waddr_next] <= 1'b1;
        end
        we    <= we_next;
        re    <= re_next;
        waddr <= waddr_next;
        raddr <= raddr_next;
        wdata <= data_next;
      end
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    if (errors == 0) begin
      $display("PASS ram");
    end else begin
      $display("FAIL ram errors=%0d", errors);
    end
    $finish;
  end

endmodule
