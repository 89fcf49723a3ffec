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
  // One-read one-write wrappers: flops, 2 x 2, 1 x 2, 1 x 1 and 2 x 1 tilings
  // ===========================================================================

  // Reset at the start and once in mid-traffic. Accesses stop while it is low, and the model
  // forgets what was written, because the wrapper keeps no data across a reset.
  localparam int MID_RESET_AT = 9000;
  localparam int RESET_CYCLES = 3;

  // Traffic patterns, each for PHASE_CYCLES: random, every cycle on few addresses, every cycle
  // reading the address being written, and sparse reads that check the read data holds.
  localparam int PHASE_CYCLES = 700;
  localparam int HOT_ADDRESSES = 4;

  int   cycle = 0;
  logic rst_n = 1'b0;

  function automatic logic in_reset(int at);
    return (at < RESET_CYCLES) || (at >= MID_RESET_AT && at < MID_RESET_AT + RESET_CYCLES);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !in_reset(cycle + 1);
  end

  for (genvar variant = 0; variant < 5; variant++) begin : g_2p
    localparam int DEPTH = (variant == 0) ? 32 : (variant == 1) ? 300 : (variant == 2) ? 64
        : (variant == 3) ? 256 : 512;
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
    logic              check_due = 1'b0;
    logic [ WIDTH-1:0] expected_due;
    int                data_checks = 0;
    int                collisions = 0;

    ftr_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    // behavioural 1R1W model
    // The read samples the model before this edge's write, so a read of the address written in
    // the same cycle expects the old data. Without a read the data of the last read must hold.
    always @(posedge clk) begin
      if (!rst_n) begin
        written   <= '0;
        check_due <= 1'b0;
      end else begin
        if (re) begin
          check_due    <= written[raddr];
          expected_due <= model[raddr];
          if (we && raddr == waddr && written[raddr]) begin
            collisions++;
          end
        end
        if (we) begin
          model[waddr]   <= wdata;
          written[waddr] <= 1'b1;
        end
      end
    end

    always @(negedge clk) begin
      if (check_due) begin
        data_checks++;
        if (rdata !== expected_due) begin
          $error("ram_2p %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_due);
          errors++;
        end
      end
    end

    initial begin
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      forever begin
        int                phase;
        logic              we_next;
        logic              re_next;
        logic [ADDR_W-1:0] waddr_next;
        logic [ADDR_W-1:0] raddr_next;

        @(posedge clk);
        phase = (cycle / PHASE_CYCLES) % 4;
        case (phase)
          0: begin
            we_next    = ($urandom_range(1) != 0);
            re_next    = ($urandom_range(3) != 0);
            waddr_next = ADDR_W'($urandom_range(DEPTH - 1));
            raddr_next = ($urandom_range(3) == 0) ? waddr_next : ADDR_W'($urandom_range(DEPTH - 1));
          end
          1: begin
            we_next    = 1'b1;
            re_next    = 1'b1;
            waddr_next = ADDR_W'($urandom_range(HOT_ADDRESSES - 1));
            raddr_next = ADDR_W'($urandom_range(HOT_ADDRESSES - 1));
          end
          2: begin
            we_next    = 1'b1;
            re_next    = 1'b1;
            waddr_next = ADDR_W'($urandom_range(DEPTH - 1));
            raddr_next = ($urandom_range(1) == 0) ? waddr_next : waddr;
          end
          default: begin
            we_next    = ($urandom_range(3) != 0);
            re_next    = ($urandom_range(7) == 0);
            waddr_next = ADDR_W'($urandom_range(DEPTH - 1));
            raddr_next = ADDR_W'($urandom_range(DEPTH - 1));
          end
        endcase

        if (in_reset(cycle + 1)) begin
          we_next = 1'b0;
          re_next = 1'b0;
        end
        we    <= we_next;
        re    <= re_next;
        waddr <= waddr_next;
        raddr <= raddr_next;
        wdata <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
      end
    end
  end

  function automatic void check_counts(int variant, int checks, int hits);
    $display("ram_2p variant %0d: %0d read data checks, %0d same-address reads and writes", variant,
             checks, hits);
    if (checks < 1000 || hits < 100) begin
      $error("ram_2p variant %0d: too few reads or collisions checked", variant);
      errors++;
    end
  endfunction

  initial begin
    repeat (CYCLES) @(posedge clk);

    // A mapping that saw few checked reads or collisions has not been tested.
    check_counts(0, g_2p[0].data_checks, g_2p[0].collisions);
    check_counts(1, g_2p[1].data_checks, g_2p[1].collisions);
    check_counts(2, g_2p[2].data_checks, g_2p[2].collisions);
    check_counts(3, g_2p[3].data_checks, g_2p[3].collisions);
    check_counts(4, g_2p[4].data_checks, g_2p[4].collisions);

    if (errors == 0) begin
      $display("PASS ram");
    end else begin
      $display("FAIL ram errors=%0d", errors);
    end
    $finish;
  end

endmodule
