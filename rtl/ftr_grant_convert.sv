// =============================================================================
// ftr_grant_convert.sv
// Window-pointer conversion, stale tracking and deferral
// =============================================================================

module ftr_grant_convert
  import ftr_pkg::*;
  import ftr_grant_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int CH_W     = $clog2(CHANNELS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             convert_read,
    input  logic              [    CH_W-1:0] convert_channel,
    input  logic                             request,
    input  logic              [    CH_W-1:0] request_channel,
    input  logic              [  TICK_W-1:0] request_tick,
    input  logic                             decide_read,
    input  logic              [    CH_W-1:0] decide_channel,
    input  logic                             decided,
    input  logic              [    CH_W-1:0] decided_channel,
    input  logic                             decided_settled,
    input  logic                             decided_due,
    input  logic              [  TICK_W-1:0] decided_open_tick,
    input  logic                             jump,
    input  logic                             anchor_change,
    input  logic              [    CH_W-1:0] anchor_change_channel,
    input  logic              [  TICK_W-1:0] now,
    output conv_state_e       [CHANNELS-1:0] conv_state,
    output idx_fix_t          [CHANNELS-1:0] expected,
    output logic              [CHANNELS-1:0] anchored,
    output logic              [CHANNELS-1:0] deferred,
    output logic                             commit,
           ftr_conv_if.client                conv
);

  // ===========================================================================
  // Conversion request
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv.req_valid <= 1'b0;
    end else begin
      conv.req_valid <= request;
    end
  end

  always_ff @(posedge clk) begin
    conv.req_channel <= CHANNEL_W'(request_channel);
    conv.req_tick    <= request_tick;
  end

  always_ff @(posedge clk) begin
    if (conv.resp_valid) begin
      expected[CH_W'(conv.resp_channel)] <= conv.resp_index;
      anchored[CH_W'(conv.resp_channel)] <= conv.resp_anchored;
    end
  end

  // ===========================================================================
  // Decision outcome
  // ===========================================================================

  logic [CHANNELS-1:0] stale;
  logic                abort;
  logic                defer;

  // A decision made on an expected index that an anchor change or a jump has
  // since moved is dropped, and the entry is converted again. A jump moves
  // every anchor, so it counts as a change on every channel.
  assign abort = stale[decided_channel] || jump
      || (anchor_change && anchor_change_channel == decided_channel);
  // A decision that is not yet due is deferred, unless its outcome is already settled, and the
  // entry keeps its conversion until the scan below finds its opening time reached.
  assign defer = decided && !abort && !decided_settled && !decided_due;
  assign commit = decided && !abort && !defer;

  // ===========================================================================
  // Conversion state
  // ===========================================================================

  logic [CHANNELS-1:0] changed;
  logic [CHANNELS-1:0] answered;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      changed[c]  = jump || (anchor_change && (anchor_change_channel == CH_W'(c)));
      answered[c] = conv.resp_valid && (CH_W'(conv.resp_channel) == CH_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        conv_state[c] <= CONV_IDLE;
      end
      stale <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        case (conv_state[c])
          CONV_IDLE: begin
            stale[c] <= 1'b0;
            if (convert_read && convert_channel == CH_W'(c)) begin
              conv_state[c] <= CONV_WAIT;
            end
          end
          CONV_WAIT: begin
            if (answered[c]) begin
              conv_state[c] <= (stale[c] || changed[c]) ? CONV_IDLE : CONV_READY;
              stale[c]      <= 1'b0;
            end else if (changed[c]) begin
              stale[c] <= 1'b1;
            end
          end
          // A change in the cycle the decision read is granted still lets
          // the read go ahead, so the decision is marked stale instead.
          CONV_READY: begin
            if (decide_read && decide_channel == CH_W'(c)) begin
              conv_state[c] <= CONV_DECIDE;
              stale[c]      <= changed[c];
            end else if (changed[c]) begin
              conv_state[c] <= CONV_IDLE;
            end
          end
          default: begin
            if (decided && decided_channel == CH_W'(c)) begin
              conv_state[c] <= defer ? CONV_READY : CONV_IDLE;
              stale[c]      <= 1'b0;
            end else if (changed[c]) begin
              stale[c] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Deferred windows
  // ===========================================================================

  // One channel is checked per cycle, so a window opens at most CHANNELS cycles after its time.
  logic [CHANNELS-1:0][TICK_W-1:0] open_tick;
  logic [    CH_W-1:0]             defer_scan;
  logic [  TICK_W-1:0]             defer_wait;

  assign defer_wait = now - open_tick[defer_scan];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deferred   <= '0;
      defer_scan <= '0;
    end else begin
      defer_scan <= defer_scan + 1'b1;
      if (deferred[defer_scan] && !defer_wait[TICK_W-1]) begin
        deferred[defer_scan] <= 1'b0;
      end
      if (defer) begin
        deferred[decided_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (defer) begin
      open_tick[decided_channel] <= decided_open_tick;
    end
  end

endmodule
