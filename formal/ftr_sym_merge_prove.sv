// =============================================================================
// ftr_sym_merge_prove.sv
// Proof harness for the symbol lane merge
// =============================================================================

module ftr_sym_merge_prove
  import ftr_pkg::*;
#(
    parameter int SEQ_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [LANES-1:0]      in_valid,
    input logic [LANES-1:0]      in_first,
    input logic [LANES-1:0]      in_last,
    input logic [LANES-1:0][3:0] in_channel_high,
    input logic                  m_tready
);

  localparam int USER_W = TAG_W + CHANNEL_FIELD_W + 1;
  localparam int STALL_LIMIT = 12;
  localparam int STALL_W = $clog2(STALL_LIMIT + 1);

  ftr_sym_if lane0 ();
  ftr_sym_if lane1 ();

  logic                  m_tvalid;
  logic [2*SAMPLE_W-1:0] m_tdata;
  logic [    USER_W-1:0] m_tuser;
  logic                  m_tlast;

  ftr_sym_merge dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane0   (lane0),
      .lane1   (lane1),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata (m_tdata),
      .m_tuser (m_tuser),
      .m_tlast (m_tlast)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Lane streams
  // ===========================================================================

  // Each lane numbers its symbols in the tag and again in I, with first and last repeated in Q, so
  // the output shows lane, order and the pairing of all fields. Lane 0 carries even channels.
  logic    [LANES-1:0][SEQ_W-1:0] sent;
  logic    [LANES-1:0][SEQ_W-1:0] received;
  logic    [LANES-1:0]            lane_ready;
  symbol_t [LANES-1:0]            symbol;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      symbol[lane]         = '0;
      symbol[lane].channel = CHANNEL_W'({in_channel_high[lane], 1'(lane)});
      symbol[lane].tag     = TAG_W'(sent[lane]);
      symbol[lane].first   = in_first[lane];
      symbol[lane].last    = in_last[lane];
      symbol[lane].iq.i    = SAMPLE_W'(sent[lane]);
      symbol[lane].iq.q    = SAMPLE_W'({in_first[lane], in_last[lane]});
    end
  end

  assign lane0.valid  = in_valid[0];
  assign lane0.symbol = symbol[0];
  assign lane1.valid  = in_valid[1];
  assign lane1.symbol = symbol[1];
  assign lane_ready   = {lane1.ready, lane0.ready};

  logic                out_taken;
  logic                out_lane;
  logic [   TAG_W-1:0] out_tag;
  logic                out_first;
  logic [SAMPLE_W-1:0] out_i;
  logic [SAMPLE_W-1:0] out_q;

  assign out_taken = m_tvalid && m_tready;
  assign out_tag   = m_tuser[TAG_W-1:0];
  assign out_lane  = m_tuser[TAG_W];
  assign out_first = m_tuser[USER_W-1];
  assign out_i     = m_tdata[SAMPLE_W-1:0];
  assign out_q     = m_tdata[2*SAMPLE_W-1:SAMPLE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent     <= '0;
      received <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_valid[lane] && lane_ready[lane]) begin
          sent[lane] <= sent[lane] + 1'b1;
        end
      end
      if (out_taken) begin
        received[out_lane] <= received[out_lane] + 1'b1;
      end
    end
  end

  // output held under backpressure
  logic                  held_valid;
  logic [2*SAMPLE_W-1:0] held_data;
  logic [    USER_W-1:0] held_user;
  logic                  held_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= m_tvalid && !m_tready;
    end
  end

  always_ff @(posedge clk) begin
    held_data <= m_tdata;
    held_user <= m_tuser;
    held_last <= m_tlast;
  end

  // A waiting symbol leaves within a bounded number of accepting cycles.
  logic [LANES-1:0][STALL_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sent[lane] == received[lane] || (out_taken && out_lane == 1'(lane))) begin
          waited[lane] <= '0;
        end else if (m_tready && waited[lane] != STALL_W'(STALL_LIMIT)) begin
          waited[lane] <= waited[lane] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_lane_order :
  assert property (@(posedge clk) !rst_n || !out_taken || SEQ_W'(out_tag) == received[out_lane]);

  a_fields_together :
  assert property (@(posedge clk) !rst_n || !m_tvalid
                   || (out_i == SAMPLE_W'(out_tag) && out_q == SAMPLE_W'({out_first, m_tlast})));

  a_sent_before :
  assert property (@(posedge clk) !rst_n || !out_taken || sent[out_lane] != received[out_lane]);

  a_stable_under_backpressure :
  assert property (@(posedge clk) !rst_n || !held_valid
                   || (m_tvalid && m_tdata == held_data && m_tuser == held_user
                       && m_tlast == held_last));

  a_no_starvation :
  assert property (@(posedge clk) !rst_n || (waited[0] != STALL_W'(STALL_LIMIT)
                   && waited[1] != STALL_W'(STALL_LIMIT)));

`ifndef FORMAL
  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  logic stalled;
  logic out_next;
  logic out_owed;
  logic same_beat;

  assign stalled   = rst_n && m_tvalid && !m_tready;
  assign out_next  = (SEQ_W'(out_tag) == received[out_lane]);
  assign out_owed  = (sent[out_lane] != received[out_lane]);
  assign same_beat = (m_tdata == held_data) && (m_tuser == held_user) && (m_tlast == held_last);

  a_held_under_backpressure :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> m_tvalid && same_beat);

  a_in_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_taken |-> out_next && out_owed);
`endif

endmodule
