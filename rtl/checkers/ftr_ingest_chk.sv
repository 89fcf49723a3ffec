// =============================================================================
// ftr_ingest_chk.sv
// Sample port and ring assertions
// =============================================================================

module ftr_ingest_chk
  import ftr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tvalid,
    input logic                  s_tready,
    input logic                  raw_valid,
    input logic [     LANES-1:0] req_valid,
    input logic [     LANES-1:0] req_ready,
    input logic [     LANES-1:0] resp_valid,
    input logic [RING_BANKS-1:0] bank_write,
    input logic [RING_BANKS-1:0] bank_read,
    input logic                  write_valid,
    input logic [     IDX_W-1:0] write_beat_index,
    input logic [     IDX_W-1:0] write_channel_index
);

  localparam int RAW_DELAY = 2;
  localparam int READ_LATENCY = 4;

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Sample port
  // ===========================================================================

  // Never backpressured out of reset, never ready in reset
  a_ready_out_of_reset :
  assert property (s_tready == rst_n);

  a_raw_from_port :
  assert property (disable iff (!rst_n) raw_valid |-> $past(s_tvalid, RAW_DELAY));

  // ===========================================================================
  // Rings
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_read_latency :
    assert property (disable iff (!rst_n)
        rst_n && req_valid[lane] && req_ready[lane] |-> ##READ_LATENCY resp_valid[lane]);

    a_no_spurious_response :
    assert property (disable iff (!rst_n) resp_valid[lane] |-> $past(
        req_valid[lane] && req_ready[lane], READ_LATENCY
    ));
  end

  // one word per lane and cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_bank
    a_lane_single_read :
    assert property (disable iff (!rst_n) !(bank_read[lane] && bank_read[lane+2]));
  end

  // one access per bank and cycle, the write first
  a_bank_single_access :
  assert property (disable iff (!rst_n) (bank_write & bank_read) == '0);

  // filtered samples arrive in index order per channel
  a_write_in_order :
  assert property (disable iff (!rst_n) write_valid |-> write_beat_index == write_channel_index);

endmodule

bind ftr_ingest ftr_ingest_chk u_ingest_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_tvalid           (s_tvalid),
    .s_tready           (s_tready),
    .raw_valid          (raw.valid),
    .req_valid          (lane_req_valid),
    .req_ready          (lane_req_ready),
    .resp_valid         (lane_resp_valid),
    .bank_write         (bank_write),
    .bank_read          (bank_read),
    .write_valid        (wr_valid[WRITE_DELAY]),
    .write_beat_index   (wr_beat[WRITE_DELAY].index),
    .write_channel_index(write_index[wr_channel])
);
