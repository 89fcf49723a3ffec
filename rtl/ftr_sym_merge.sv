// =============================================================================
// ftr_sym_merge.sv
// Merge of the two lanes' symbol streams
// =============================================================================

module ftr_sym_merge
  import ftr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           ftr_sym_if.rx                           lane0,
           ftr_sym_if.rx                           lane1,
    output logic                                   m_tvalid,
    input  logic                                   m_tready,
    output logic         [         2*SAMPLE_W-1:0] m_tdata,
    output logic         [TAG_W+CHANNEL_FIELD_W:0] m_tuser,
    output logic                                   m_tlast
);

  localparam int LANE_FIFO_DEPTH = 4;

  // ===========================================================================
  // Lane FIFOs
  // ===========================================================================

  logic    [LANES-1:0] fifo_valid;
  logic    [LANES-1:0] fifo_pop;
  symbol_t [LANES-1:0] fifo_data;

  // The merge needs only valid and data, so the FIFO counts are not needed.
  // verilator lint_off PINCONNECTEMPTY
  ftr_fifo #(
      .WIDTH($bits(symbol_t)),
      .DEPTH(LANE_FIFO_DEPTH)
  ) u_lane0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane0.valid),
      .in_ready (lane0.ready),
      .in_data  (lane0.symbol),
      .out_valid(fifo_valid[0]),
      .out_ready(fifo_pop[0]),
      .out_data (fifo_data[0]),
      .count    ()
  );

  ftr_fifo #(
      .WIDTH($bits(symbol_t)),
      .DEPTH(LANE_FIFO_DEPTH)
  ) u_lane1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane1.valid),
      .in_ready (lane1.ready),
      .in_data  (lane1.symbol),
      .out_valid(fifo_valid[1]),
      .out_ready(fifo_pop[1]),
      .out_data (fifo_data[1]),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Round robin to the output register
  // ===========================================================================

  logic load;
  logic choice;
  logic last_choice;

  assign load = !m_tvalid || m_tready;

  always_comb begin
    if (fifo_valid[0] && fifo_valid[1]) begin
      choice = !last_choice;
    end else begin
      choice = fifo_valid[1];
    end
  end

  assign fifo_pop[0] = load && fifo_valid[0] && (choice == 1'b0);
  assign fifo_pop[1] = load && fifo_valid[1] && (choice == 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_tvalid    <= 1'b0;
      last_choice <= 1'b0;
    end else if (load) begin
      m_tvalid <= |fifo_valid;
      if (|fifo_valid) begin
        last_choice <= choice;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && (|fifo_valid)) begin
      m_tdata <= fifo_data[choice].iq;
      m_tuser <= {
        fifo_data[choice].first, CHANNEL_FIELD_W'(fifo_data[choice].channel), fifo_data[choice].tag
      };
      m_tlast <= fifo_data[choice].last;
    end
  end

endmodule
