// =============================================================================
// ftr_rpt_stats_bank.sv
// One per-channel 64-bit event counter with read-modify-write
// =============================================================================

module ftr_rpt_stats_bank #(
    parameter int CHANNELS = 32,
    parameter int CH_W     = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic            event_valid,
    input logic [CH_W-1:0] event_channel,

    input  logic            read_pending,
    input  logic [CH_W-1:0] read_channel,
    output logic            read_taken,
    output logic            result_valid,
    output logic [    63:0] result_value
);

  localparam int HALF_W = 32;
  localparam int COUNT_W = 2 * HALF_W;

  // ===========================================================================
  // Issue
  // ===========================================================================

  // A waiting read takes the slot, and an event of another channel in that cycle is held back with a
  // bit per channel. The next slot of that channel adds the held event with its own. An event whose
  // channel already holds one takes the slot instead, so no event waits for more than one other, and
  // a read waits only while held events of other channels arrive again.
  localparam int ADD_W = 2;

  logic [CHANNELS-1:0] held;
  logic                same_channel;
  logic                event_held;
  logic                hold_event;
  logic                issue_valid;
  logic                issue_read;
  logic [    CH_W-1:0] issue_channel;
  logic [   ADD_W-1:0] issue_add;

  assign same_channel  = event_valid && (event_channel == read_channel);
  assign event_held    = event_valid && held[event_channel];

  assign read_taken    = read_pending && (same_channel || !event_held);
  assign hold_event    = read_taken && event_valid && !same_channel;
  assign issue_valid   = event_valid || read_pending;
  assign issue_read    = read_taken;
  assign issue_channel = read_taken ? read_channel : event_channel;

  // Held events from before a clear are dropped with the counts.
  always_comb begin
    issue_add = ADD_W'(held[issue_channel] && !clear);
    if (event_valid && !hold_event) begin
      issue_add = issue_add + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (clear) begin
        held <= '0;
      end else if (issue_valid) begin
        held[issue_channel] <= 1'b0;
      end
      if (hold_event) begin
        held[event_channel] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Counter memory
  // ===========================================================================

  logic                write_enable;
  logic [    CH_W-1:0] write_channel;
  logic [ COUNT_W-1:0] write_value;
  logic [ COUNT_W-1:0] ram_value;
  logic [CHANNELS-1:0] written;

  ftr_ram_2p #(
      .DEPTH(CHANNELS),
      .WIDTH(COUNT_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write_enable),
      .waddr(write_channel),
      .wdata(write_value),
      .re   (issue_valid),
      .raddr(issue_channel),
      .rdata(ram_value)
  );

  // RAM words are never reset. A channel reads as zero until its counter is first written.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written <= '0;
    end else if (write_enable) begin
      written[write_channel] <= 1'b1;
    end
  end

  // ===========================================================================
  // Low half
  // ===========================================================================

  logic               low_valid;
  logic               low_read;
  logic [  ADD_W-1:0] low_add;
  logic [   CH_W-1:0] low_channel;
  logic               low_written;

  logic               high_valid;
  logic               high_live;
  logic               high_read;
  logic [   CH_W-1:0] high_channel;
  logic [ HALF_W-1:0] high_low_sum;
  logic               high_carry;
  logic [ HALF_W-1:0] high_base;
  logic               high_from_last;

  logic               last_valid;
  logic [   CH_W-1:0] last_channel;
  logic [COUNT_W-1:0] last_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid <= 1'b0;
    end else begin
      low_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    low_read    <= issue_read;
    low_add     <= issue_add;
    low_channel <= issue_channel;
  end

  assign low_written = written[low_channel];

  // Newest copy first: the entry one stage ahead, then the one written last cycle, then the RAM.
  logic              from_high;
  logic              from_last;
  logic [HALF_W-1:0] low_base;
  logic [HALF_W-1:0] low_high_base;
  logic [  HALF_W:0] low_sum;

  assign from_high = high_valid && high_live && (high_channel == low_channel);
  assign from_last = last_valid && (last_channel == low_channel);

  always_comb begin
    if (from_high) begin
      low_base      = high_low_sum;
      low_high_base = '0;
    end else if (from_last) begin
      low_base      = last_value[HALF_W-1:0];
      low_high_base = last_value[COUNT_W-1:HALF_W];
    end else if (low_written) begin
      low_base      = ram_value[HALF_W-1:0];
      low_high_base = ram_value[COUNT_W-1:HALF_W];
    end else begin
      low_base      = '0;
      low_high_base = '0;
    end
  end

  assign low_sum = {1'b0, low_base} + (HALF_W + 1)'(low_add);

  // ===========================================================================
  // High half and write
  // ===========================================================================

  // A clear drops the events still in flight, because they arrived before it took effect. A read in
  // flight still answers, with the count before the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_valid <= 1'b0;
      high_live  <= 1'b0;
    end else begin
      high_valid <= low_valid && (!clear || low_read);
      high_live  <= low_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    high_read      <= low_read;
    high_channel   <= low_channel;
    high_low_sum   <= low_sum[HALF_W-1:0];
    high_carry     <= low_sum[HALF_W];
    high_base      <= low_high_base;
    high_from_last <= from_high;
  end

  logic [HALF_W-1:0] high_sum;

  assign high_sum      = (high_from_last ? last_value[COUNT_W-1:HALF_W] : high_base)
      + {{(HALF_W - 1) {1'b0}}, high_carry};
  assign write_enable = high_valid && high_live;
  assign write_channel = high_channel;
  assign write_value = {high_sum, high_low_sum};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= write_enable;
    end
  end

  always_ff @(posedge clk) begin
    last_channel <= write_channel;
    last_value   <= write_value;
  end

  // ===========================================================================
  // Read result
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= high_valid && high_read;
    end
  end

  always_ff @(posedge clk) begin
    result_value <= write_value;
  end

endmodule
