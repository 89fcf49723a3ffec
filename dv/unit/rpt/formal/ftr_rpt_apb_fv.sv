// =============================================================================
// ftr_rpt_apb_fv.sv
// Formal harness for the APB bridge under resets
// =============================================================================

module ftr_rpt_apb_fv
  import ftr_pkg::*;
(
    input logic pclk,
    input logic clk,
    input logic presetn,
    input logic rst_n,
    input logic start,
    input logic write,
    input logic answer_now
);

  localparam int ID_W = 8;

  // ===========================================================================
  // Reset start
  // ===========================================================================

  // Both domains begin in reset and stay there until their clock has ticked once. Checks start after
  // that first tick, because the flops hold any value before it.
  logic pclk_started = 1'b0;
  logic clk_started = 1'b0;

  always_ff @(posedge pclk) pclk_started <= 1'b1;
  always_ff @(posedge clk) clk_started <= 1'b1;

  always_comb begin
    if (!pclk_started) assume (!presetn);
    if (!clk_started) assume (!rst_n);
  end

  // ===========================================================================
  // APB requester
  // ===========================================================================

  // Every transfer writes its own number, so the answer and each execution name the transfer.
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [      ID_W-1:0] transfer_id = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (!psel) begin
      if (start) begin
        psel        <= 1'b1;
        pwrite      <= write;
        transfer_id <= transfer_id + 1'b1;
      end
    end else if (!penable) begin
      penable <= 1'b1;
    end else if (pready) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  // ===========================================================================
  // Register file model
  // ===========================================================================

  logic                  op_valid;
  logic                  op_write;
  logic [APB_ADDR_W-1:0] op_addr;
  logic [APB_DATA_W-1:0] op_wdata;
  logic [           3:0] op_strb;
  logic                  op_done;
  logic                  pending;
  logic [APB_DATA_W-1:0] pending_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (op_valid) begin
      pending <= 1'b1;
    end else if (op_done) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) pending_data <= op_wdata;
  end

  assign op_done = pending && answer_now;

  // ===========================================================================
  // Bridge
  // ===========================================================================

  ftr_rpt_apb u_apb (
      .pclk    (pclk),
      .presetn (presetn),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (16'h0104),
      .pwdata  (APB_DATA_W'(transfer_id)),
      .pstrb   (4'hF),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .clk     (clk),
      .rst_n   (rst_n),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_addr (op_addr),
      .op_wdata(op_wdata),
      .op_strb (op_strb),
      .op_done (op_done),
      .op_rdata(pending_data),
      .op_error(1'b0)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Transfers are numbered in order, so an execution must carry a larger number than the last one.
  logic [ID_W-1:0] last_executed = '0;

  always_ff @(posedge clk) begin
    if (clk_started && op_valid) last_executed <= op_wdata[ID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (clk_started && op_valid) begin
      assert (op_wdata[ID_W-1:0] > last_executed);
      assert (op_wdata[ID_W-1:0] != '0);
    end
  end

  // An OKAY answer belongs to the transfer that gets it, and that transfer was executed.
  always_ff @(posedge pclk) begin
    if (pclk_started && presetn && pready && !pslverr) begin
      assert (prdata[ID_W-1:0] == transfer_id);
      assert (last_executed == transfer_id);
    end
    if (pclk_started && presetn && pready) begin
      assert (psel && penable);
    end
  end

  always_ff @(posedge pclk) begin
    cover (presetn && pready && !pslverr);
    cover (presetn && pready && pslverr);
  end

  logic unused;
  assign unused = ^{op_write, op_addr, op_strb, op_wdata};

endmodule
