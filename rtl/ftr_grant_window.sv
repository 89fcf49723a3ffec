// =============================================================================
// ftr_grant_window.sv
// Window open, deadline close and detection hold
// =============================================================================

module ftr_grant_window
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic            [     TICK_W-1:0]            now,
    input  logic            [   CHANNELS-1:0][IDX_W-1:0] write_index,
    input  logic                                         open,
    input  logic            [       CH_W-1:0]            open_channel,
    input  logic            [     SLOT_W-1:0]            open_slot,
    input  logic            [      IDX_W-1:0]            open_start,
    input  logic            [      IDX_W-1:0]            open_stop,
    input  logic            [2*PDET_SYMS-1:0]            open_reference,
    input  logic            [           15:0]            open_energy_thr,
    input  logic            [            7:0]            open_peak_thr,
    input  logic            [            7:0]            open_collision_thr,
    input  logic            [     TICK_W-1:0]            open_deadline,
    input  logic                                         det_written,
    output logic            [   CHANNELS-1:0]            window_busy,
    output logic            [   CHANNELS-1:0]            last_valid,
    output logic            [   CHANNELS-1:0][IDX_W-1:0] last_stop,
    output logic                                         det_stage_valid,
    output logic            [       CH_W-1:0]            det_stage_channel,
    output logic            [     SLOT_W-1:0]            det_stage_slot,
    output det_t                                         det_stage_data,
           ftr_win_if.grant                              win
);

  localparam int HOLD_DEPTH = CHANNELS;
  localparam int HOLD_ADDR_W = $clog2(HOLD_DEPTH);

  logic [CHANNELS-1:0]             window_open;
  logic [CHANNELS-1:0]             det_wait;
  logic [CHANNELS-1:0]             close_sent;
  logic [CHANNELS-1:0][SLOT_W-1:0] slot;
  logic [CHANNELS-1:0][TICK_W-1:0] deadline;

  assign window_busy = window_open | det_wait;

  // ===========================================================================
  // Window open
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.open_valid <= 1'b0;
    end else begin
      win.open_valid <= open;
    end
  end

  always_ff @(posedge clk) begin
    win.open_channel       <= CHANNEL_W'(open_channel);
    win.open_start         <= open_start;
    win.open_stop          <= open_stop;
    win.open_reference     <= open_reference;
    win.open_energy_thr    <= open_energy_thr;
    win.open_peak_thr      <= open_peak_thr;
    win.open_collision_thr <= open_collision_thr;
  end

  always_ff @(posedge clk) begin
    if (open) begin
      slot[open_channel]      <= open_slot;
      deadline[open_channel]  <= open_deadline;
      last_stop[open_channel] <= open_stop;
    end
  end

  // ===========================================================================
  // Deadline scan
  // ===========================================================================

  logic [  CH_W-1:0] scan;
  logic [TICK_W-1:0] past_deadline;
  logic              close_now;

  // deadline reached when the modular difference is not negative
  assign past_deadline = now - deadline[scan];
  assign close_now = window_open[scan] && !close_sent[scan] && !past_deadline[TICK_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan <= '0;
    end else begin
      scan <= (int'(scan) == CHANNELS - 1) ? '0 : scan + 1'b1;
    end
  end

  // Forget a channel's last window 2^30 samples after its stop. From 2^31 on, the decision's
  // modular compare would take the old stop for one ahead of a new window.
  logic [IDX_W-1:0] last_age;

  assign last_age = write_index[scan] - last_stop[scan];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      if (last_valid[scan] && !last_age[IDX_W-1] && last_age[IDX_W-2]) begin
        last_valid[scan] <= 1'b0;
      end
      if (open) begin
        last_valid[open_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.close_valid <= 1'b0;
    end else begin
      win.close_valid <= close_now;
    end
  end

  always_ff @(posedge clk) begin
    win.close_channel <= CHANNEL_W'(scan);
  end

  // ===========================================================================
  // Detection records
  // ===========================================================================

  logic                          det_order_ready_unused;
  logic [$clog2(CHANNELS+1)-1:0] det_order_count_unused;
  logic                          det_arrive;
  logic [              CH_W-1:0] det_channel;
  logic                          det_pending;
  logic [              CH_W-1:0] det_pending_channel;
  logic                          det_take;

  assign det_channel = CH_W'(win.det_channel);
  assign det_arrive  = win.det_valid && window_open[det_channel];
  assign det_take    = det_pending && (!det_stage_valid || det_written);

  // At most one record per channel is held here, because the next window of
  // a channel opens only after its record has reached the entry.
  ftr_ram_2p #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(DET_W)
  ) u_det_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (det_arrive),
      .waddr(HOLD_ADDR_W'(det_channel)),
      .wdata(win.det),
      .re   (det_take),
      .raddr(HOLD_ADDR_W'(det_pending_channel)),
      .rdata(det_stage_data)
  );

  ftr_fifo #(
      .WIDTH(CH_W),
      .DEPTH(CHANNELS)
  ) u_det_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_arrive),
      .in_ready (det_order_ready_unused),
      .in_data  (det_channel),
      .out_valid(det_pending),
      .out_ready(det_take),
      .out_data (det_pending_channel),
      .count    (det_order_count_unused)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_stage_valid <= 1'b0;
    end else if (det_take) begin
      det_stage_valid <= 1'b1;
    end else if (det_written) begin
      det_stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (det_take) begin
      det_stage_channel <= det_pending_channel;
    end
  end

  assign det_stage_slot = slot[det_stage_channel];

  // ===========================================================================
  // Window state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= '0;
      det_wait    <= '0;
      close_sent  <= '0;
    end else begin
      if (open) begin
        window_open[open_channel] <= 1'b1;
        close_sent[open_channel]  <= 1'b0;
      end
      if (close_now) begin
        close_sent[scan] <= 1'b1;
      end
      if (det_arrive) begin
        window_open[det_channel] <= 1'b0;
        det_wait[det_channel]    <= 1'b1;
      end
      if (det_written) begin
        det_wait[det_stage_channel] <= 1'b0;
      end
    end
  end

endmodule
