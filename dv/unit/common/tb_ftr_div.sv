// =============================================================================
// tb_ftr_div.sv
// Divider test against integer division
// =============================================================================

module tb_ftr_div;

  localparam int NUM_W = 30;
  localparam int DEN_W = 20;
  localparam int QUO_W = 14;
  localparam int USER_W = 16;
  localparam int OPERATIONS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              in_valid;
  logic [ NUM_W-1:0] numerator;
  logic [ DEN_W-1:0] denominator;
  logic [USER_W-1:0] in_user;
  logic              out_valid;
  logic [ QUO_W-1:0] quotient;
  logic [ DEN_W-1:0] remainder;
  logic              saturated;
  logic [USER_W-1:0] out_user;

  always #1 clk = ~clk;

  ftr_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUO_W (QUO_W),
      .USER_W(USER_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .numerator  (numerator),
      .denominator(denominator),
      .in_user    (in_user),
      .out_valid  (out_valid),
      .quotient   (quotient),
      .remainder  (remainder),
      .saturated  (saturated),
      .out_user   (out_user)
  );

  // ===========================================================================
  // Expected results in issue order
  // ===========================================================================

  longint unsigned expected_num[$];
  longint unsigned expected_den[$];
  int              checked = 0;
  int              errors = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      longint unsigned num;
      longint unsigned den;
      longint unsigned quo;
      logic            over;

      num  = expected_num.pop_front();
      den  = expected_den.pop_front();
      over = (den == 0) || ((num / den) >= (64'd1 << QUO_W));
      quo  = over ? ((64'd1 << QUO_W) - 1) : num / den;
      if (saturated !== over || quotient !== QUO_W'(quo) ||
          (!over && remainder !== DEN_W'(num % den)) || out_user !== USER_W'(checked)) begin
        $error("div %0d / %0d: got q=%0d r=%0d sat=%0b user=%0d", num, den, quotient, remainder,
               saturated, out_user);
        errors++;
      end
      checked++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    int issued;

    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    issued = 0;
    while (issued < OPERATIONS) begin
      logic              valid_next;
      logic [ NUM_W-1:0] num_next;
      logic [ DEN_W-1:0] den_next;

      @(posedge clk);
      valid_next = ($urandom_range(3) != 0);
      if ($urandom_range(3) != 0) begin
        num_next = NUM_W'({$urandom, $urandom});
        den_next = DEN_W'($urandom) >> $urandom_range(DEN_W - 1);
      end else begin
        num_next = NUM_W'($urandom) >> $urandom_range(NUM_W - 1);
        den_next = ($urandom_range(7) == 0) ? '0 : DEN_W'($urandom);
      end
      in_valid    <= valid_next;
      numerator   <= num_next;
      denominator <= den_next;
      in_user     <= USER_W'(issued);
      if (valid_next) begin
        expected_num.push_back(longint'(num_next));
        expected_den.push_back(longint'(den_next));
        issued++;
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (QUO_W + 4) @(posedge clk);
    if (errors == 0 && checked == OPERATIONS && expected_num.size() == 0) begin
      $display("PASS div");
    end else begin
      $display("FAIL div errors=%0d checked=%0d", errors, checked);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL div watchdog");
    $finish;
  end

endmodule
