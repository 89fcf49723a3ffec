// =============================================================================
// ftr_formal_tb.sv
// Random simulation of the proof harnesses
// =============================================================================

module ftr_formal_tb;
  import ftr_pkg::*;

  localparam int CYCLES = 40000;
  localparam int SEED = 7;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  int   cycle = 0;

  // pclk is 2.6 to 5.2 times slower than clk, with a wandering phase
  always #5 clk = ~clk;

  initial begin
    forever begin
      #($urandom_range(13, 26));
      pclk = ~pclk;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic                    fifo_in_valid;
  logic [        3:0]      fifo_in_data;
  logic                    fifo_out_ready;
  logic                    fifo_mark;
  logic                    div_in_valid;
  logic [        7:0]      div_numerator;
  logic [        4:0]      div_denominator;
  logic [        1:0]      div_user;
  logic [  LANES-1:0]      merge_valid;
  logic [  LANES-1:0]      merge_first;
  logic [  LANES-1:0]      merge_last;
  logic [  LANES-1:0][3:0] merge_channel_high;
  logic                    merge_ready;
  logic                    apb_start;
  logic                    apb_write;
  logic                    apb_respond;
  logic                    apb_error;
  logic                    clk_reset_hold;
  ts_t                     time_now = '0;
  logic                    time_jump;
  ts_t                     time_jump_amount;
  logic [EPOCH_W-1:0]      time_epoch;

  always @(posedge clk) begin
    cycle              <= cycle + 1;
    fifo_in_valid      <= ($urandom % 3) != 0;
    fifo_in_data       <= 4'($urandom);
    fifo_out_ready     <= ($urandom % 4) != 0;
    fifo_mark          <= ($urandom % 8) == 0;
    div_in_valid       <= ($urandom % 2) != 0;
    div_numerator      <= 8'($urandom);
    div_denominator    <= (($urandom % 8) == 0) ? '0 : 5'($urandom);
    div_user           <= 2'($urandom);
    merge_valid        <= 2'($urandom);
    merge_first        <= 2'($urandom);
    merge_last         <= 2'($urandom);
    merge_channel_high <= 8'($urandom);
    merge_ready        <= ($urandom % 4) != 0;
    apb_respond        <= ($urandom % 2) != 0;
    apb_error          <= ($urandom % 16) == 0;
    time_now           <= ts_t'(time_now + 48'($urandom % 4096));
    time_jump          <= ($urandom % 5) == 0;
    time_jump_amount   <= edge_amount();
    time_epoch         <= EPOCH_W'($urandom);
  end

  // Jump amounts whose sections sit at their ends half of the time, so that the jump total carries
  // and borrows across its section edges
  function automatic ts_t edge_amount();
    ts_t amount;
    amount = {$urandom, 16'($urandom)};
    for (int section = 0; section < 3; section++) begin
      case ($urandom % 4)
        0: amount[section*16+:16] = 16'hffff;
        1: amount[section*16+:16] = 16'h0001;
        default: ;
      endcase
    end
    return amount;
  endfunction

  always @(posedge pclk) begin
    apb_start <= ($urandom % 3) == 0;
    apb_write <= 1'($urandom);
  end

  // Resets: both at the start, then each domain alone at random times and lengths.
  always @(posedge clk) begin
    if (cycle < 8) begin
      rst_n <= 1'b0;
    end else if (!rst_n) begin
      rst_n <= ($urandom % 3) == 0;
    end else begin
      rst_n <= ($urandom % 600) != 0;
    end
  end

  always @(posedge pclk) begin
    if (cycle < 8) begin
      presetn <= 1'b0;
    end else if (!presetn) begin
      presetn <= ($urandom % 2) == 0;
    end else begin
      presetn <= ($urandom % 400) != 0;
    end
  end

  // ===========================================================================
  // Harnesses
  // ===========================================================================

  // The FIFO, divider and merge harnesses reset only at the start.
  logic start_rst_n;

  assign start_rst_n = (cycle >= 8);

  ftr_fifo_prove #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo4 (
      .clk      (clk),
      .rst_n    (start_rst_n),
      .in_valid (fifo_in_valid),
      .in_data  (fifo_in_data),
      .out_ready(fifo_out_ready),
      .mark     (fifo_mark)
  );

  ftr_fifo_prove #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo3 (
      .clk      (clk),
      .rst_n    (start_rst_n),
      .in_valid (fifo_in_valid),
      .in_data  (fifo_in_data),
      .out_ready(fifo_out_ready),
      .mark     (fifo_mark)
  );

  ftr_div_prove #(
      .NUM_W (8),
      .DEN_W (4),
      .QUO_W (4),
      .USER_W(2)
  ) u_div_num (
      .clk        (clk),
      .rst_n      (start_rst_n),
      .in_valid   (div_in_valid),
      .numerator  (div_numerator),
      .denominator(div_denominator[3:0]),
      .in_user    (div_user)
  );

  ftr_div_prove #(
      .NUM_W (6),
      .DEN_W (5),
      .QUO_W (8),
      .USER_W(2)
  ) u_div_quo (
      .clk        (clk),
      .rst_n      (start_rst_n),
      .in_valid   (div_in_valid),
      .numerator  (div_numerator[5:0]),
      .denominator(div_denominator),
      .in_user    (div_user)
  );

  ftr_sym_merge_prove u_merge (
      .clk            (clk),
      .rst_n          (start_rst_n),
      .in_valid       (merge_valid),
      .in_first       (merge_first),
      .in_last        (merge_last),
      .in_channel_high(merge_channel_high),
      .m_tready       (merge_ready)
  );

  ftr_rpt_apb_prove u_apb (
      .pclk    (pclk),
      .presetn (presetn),
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (apb_start),
      .write   (apb_write),
      .respond (apb_respond),
      .op_error(apb_error)
  );

  ftr_deadline_time_prove u_deadline (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (time_now),
      .jump       (time_jump),
      .jump_amount(time_jump_amount),
      .epoch      (time_epoch)
  );

  // ===========================================================================
  // End of test
  // ===========================================================================

  int transfers = 0;
  int executed = 0;

  always @(posedge pclk) begin
    if (u_apb.pready) begin
      transfers++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_apb.op_valid) begin
      executed++;
    end
  end

  initial begin
    void'($urandom(SEED));
    wait (cycle == CYCLES);
    if (transfers < 100 || executed < 50) begin
      $error("too little traffic: %0d transfers, %0d executed", transfers, executed);
      $display("FAIL formal_sim");
    end else begin
      $display("%0d transfers completed, %0d executed", transfers, executed);
      $display("PASS formal_sim");
    end
    $finish;
  end

endmodule
