// =============================================================================
// ftr_rpt_apb.sv
// APB4 bridge from pclk into the clk domain
// =============================================================================

module ftr_rpt_apb
  import ftr_pkg::*;
(
    // APB4 completer, pclk domain
    input  logic                  pclk,
    input  logic                  presetn,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // register operations, clk domain
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  op_valid,
    output logic                  op_write,
    output logic [APB_ADDR_W-1:0] op_addr,
    output logic [APB_DATA_W-1:0] op_wdata,
    output logic [           3:0] op_strb,
    input  logic                  op_done,
    input  logic [APB_DATA_W-1:0] op_rdata,
    input  logic                  op_error
);

  // A transfer that starts during a clk reset waits this long for the reset to end.
  localparam int RESET_WAIT = 16;
  localparam int WAIT_W = $clog2(RESET_WAIT + 1);

  // A clk reset in the last cycles of a transfer reaches pclk only after PREADY. The flag is watched
  // for two synchronizer stages, the registered PREADY and one cycle for a late synchronizer after
  // each answer through ack, and a reset seen then refuses the next transfer.
  localparam int WATCH_CYCLES = 4;
  localparam int WATCH_W = $clog2(WATCH_CYCLES + 1);

  typedef enum logic [1:0] {
    P_IDLE = 2'd0,
    P_HOLD = 2'd1,
    P_REQ  = 2'd2
  } pclk_state_e;

  typedef enum logic [1:0] {
    H_FIRST = 2'd0,
    H_DROP  = 2'd1,
    H_FRESH = 2'd2,
    H_DONE  = 2'd3
  } handshake_e;

  // After a pclk reset, new requests wait until the clk side has been idle with req low for this many
  // cycles counted after the reset.
  localparam int IDLE_TICKS = 3;
  localparam int IDLE_W = 3;
  localparam int TICKS_W = $clog2(IDLE_TICKS + 1);

  // The first count is taken only after the synchronizer has been refilled since the reset, so its
  // reset value never counts as a step.
  localparam int SETTLE_CYCLES = 3;

  typedef enum logic [1:0] {
    Q_SETTLE = 2'd0,
    Q_COUNT  = 2'd1,
    Q_DONE   = 2'd2
  } quiet_state_e;

  // ===========================================================================
  // Crossing signals
  // ===========================================================================

  // pclk to clk
  logic                  req;
  logic                  seen;
  logic                  xfer_write;
  logic [APB_ADDR_W-1:0] xfer_addr;
  logic [APB_DATA_W-1:0] xfer_wdata;
  logic [           3:0] xfer_strb;

  // clk to pclk
  logic                  reset_flag;
  logic                  busy;
  logic                  ack;
  logic [    IDLE_W-1:0] idle_gray;
  logic [APB_DATA_W-1:0] resp_rdata;
  logic                  resp_error;

  // synchronized copies
  logic                  flag_p;
  logic                  busy_p;
  logic                  ack_p;
  logic [    IDLE_W-1:0] idle_p;
  logic                  req_c;
  logic                  seen_c;

  // ===========================================================================
  // pclk side
  // ===========================================================================

  ftr_sync #(
      .RESET_VALUE(1'b0)
  ) u_flag_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (reset_flag),
      .q    (flag_p)
  );

  ftr_sync #(
      .RESET_VALUE(1'b1)
  ) u_busy_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (busy),
      .q    (busy_p)
  );

  ftr_sync #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (ack),
      .q    (ack_p)
  );

  ftr_sync #(
      .WIDTH      (IDLE_W),
      .RESET_VALUE('0)
  ) u_idle_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (idle_gray),
      .q    (idle_p)
  );

  // A request cut by a pclk reset can still sit in the clk synchronizer and start later, however long
  // that takes at the clock ratio. The clk side counts its idle cycles with req low in Gray code, and
  // after a pclk reset no request is raised until that count has visibly moved three times, because
  // by then the clk side has looked at req samples taken after the reset.
  quiet_state_e               quiet_state;
  logic         [TICKS_W-1:0] quiet_ticks;
  logic         [ IDLE_W-1:0] idle_last;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      quiet_state <= Q_SETTLE;
      quiet_ticks <= '0;
    end else begin
      case (quiet_state)
        Q_SETTLE: begin
          quiet_ticks <= quiet_ticks + 1'b1;
          if (quiet_ticks == TICKS_W'(SETTLE_CYCLES - 1)) begin
            quiet_ticks <= '0;
            quiet_state <= Q_COUNT;
          end
        end
        Q_COUNT: begin
          if (idle_p != idle_last) begin
            quiet_ticks <= quiet_ticks + 1'b1;
            if (quiet_ticks == TICKS_W'(IDLE_TICKS - 1)) begin
              quiet_state <= Q_DONE;
            end
          end
        end
        default: quiet_state <= Q_DONE;
      endcase
    end
  end

  always_ff @(posedge pclk) begin
    idle_last <= idle_p;
  end

  pclk_state_e               pclk_state;
  logic        [ WAIT_W-1:0] wait_count;
  logic                      access;
  logic                      clk_side_free;
  logic        [WATCH_W-1:0] watch;
  logic                      owed;
  logic                      owed_now;

  assign access        = psel && penable && !pready;
  assign clk_side_free = (quiet_state == Q_DONE) && !busy_p && !ack_p && !seen;
  assign owed_now      = owed || (watch != '0 && flag_p);

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      pclk_state <= P_IDLE;
      req        <= 1'b0;
      seen       <= 1'b0;
      pready     <= 1'b0;
      pslverr    <= 1'b0;
      wait_count <= '0;
      watch      <= '0;
      owed       <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      seen    <= flag_p;

      // late clk reset watch
      if (watch != '0) begin
        watch <= watch - 1'b1;
      end
      owed <= owed_now;

      case (pclk_state)
        P_IDLE: begin
          if (access) begin
            pclk_state <= P_HOLD;
            wait_count <= '0;
          end
        end

        // An owed reset refuses this transfer without starting it.
        P_HOLD: begin
          if (owed_now) begin
            pready     <= 1'b1;
            pslverr    <= 1'b1;
            watch      <= '0;
            owed       <= 1'b0;
            pclk_state <= P_IDLE;
          end else if (flag_p) begin
            if (wait_count == WAIT_W'(RESET_WAIT - 1)) begin
              pready     <= 1'b1;
              pslverr    <= 1'b1;
              pclk_state <= P_IDLE;
            end else begin
              wait_count <= wait_count + 1'b1;
            end
          end else if (clk_side_free) begin
            req        <= 1'b1;
            pclk_state <= P_REQ;
          end
        end

        P_REQ: begin
          if (flag_p) begin
            req        <= 1'b0;
            pready     <= 1'b1;
            pslverr    <= 1'b1;
            watch      <= '0;
            owed       <= 1'b0;
            pclk_state <= P_IDLE;
          end else if (ack_p) begin
            req        <= 1'b0;
            pready     <= 1'b1;
            pslverr    <= resp_error;
            watch      <= WATCH_W'(WATCH_CYCLES);
            pclk_state <= P_IDLE;
          end
        end

        default: pclk_state <= P_IDLE;
      endcase
    end
  end

  // Transfer registers are not reset, so a pclk reset never changes what the clk side may be reading.
  always_ff @(posedge pclk) begin
    if (pclk_state == P_HOLD && !flag_p && clk_side_free) begin
      xfer_write <= pwrite;
      xfer_addr  <= paddr;
      xfer_wdata <= pwdata;
      xfer_strb  <= pstrb;
    end
  end

  always_ff @(posedge pclk) begin
    if (pclk_state == P_REQ && !flag_p && ack_p) begin
      prdata <= resp_error ? '0 : resp_rdata;
    end else if (pclk_state == P_REQ && flag_p) begin
      prdata <= '0;
    end
  end

  // ===========================================================================
  // clk side
  // ===========================================================================

  // The request chain resets high, so a request left over from before a clk reset is never taken for
  // a new one. The clk side must first see it low.
  ftr_sync #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req),
      .q    (req_c)
  );

  ftr_sync #(
      .RESET_VALUE(1'b0)
  ) u_seen_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (seen),
      .q    (seen_c)
  );

  // After a clk reset the flag is raised, dropped and raised again, each time until pclk answers. The
  // first answer may still belong to an earlier reset, so only the answer to the second rise counts,
  // and busy stays high until then to keep pclk from starting a transfer in between.
  handshake_e              handshake;
  logic                    armed;
  logic                    start;
  logic       [IDLE_W-1:0] idle_count;
  logic       [IDLE_W-1:0] idle_next;

  assign idle_next = idle_count + 1'b1;

  assign start = armed && !busy && req_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshake  <= H_FIRST;
      reset_flag <= 1'b1;
      armed      <= 1'b0;
      busy       <= 1'b1;
      ack        <= 1'b0;
      idle_count <= '0;
      idle_gray  <= '0;
      op_valid   <= 1'b0;
    end else begin
      op_valid <= start;

      if (!busy && !ack && !req_c) begin
        idle_count <= idle_next;
        idle_gray  <= idle_next ^ (idle_next >> 1);
      end

      case (handshake)
        H_FIRST: begin
          if (seen_c) begin
            reset_flag <= 1'b0;
            handshake  <= H_DROP;
          end
        end
        H_DROP: begin
          if (!seen_c) begin
            reset_flag <= 1'b1;
            handshake  <= H_FRESH;
          end
        end
        H_FRESH: begin
          if (seen_c) begin
            reset_flag <= 1'b0;
            busy       <= 1'b0;
            handshake  <= H_DONE;
          end
        end
        default: ;
      endcase

      if (handshake == H_DONE && !req_c) begin
        armed <= 1'b1;
      end

      if (start) begin
        busy <= 1'b1;
      end

      if (op_done) begin
        ack <= 1'b1;
      end else if (ack && !req_c) begin
        ack  <= 1'b0;
        busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      op_write <= xfer_write;
      op_addr  <= xfer_addr;
      op_wdata <= xfer_wdata;
      op_strb  <= xfer_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (op_done) begin
      resp_rdata <= op_rdata;
      resp_error <= op_error;
    end
  end

endmodule
