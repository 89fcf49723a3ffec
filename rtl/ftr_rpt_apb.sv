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

  // The clk side answers quiet_flag after this many cycles in a row idle with req low. The last of
  // them sees req sampled after the flag, whichever of the two synchronizers resolves late.
  localparam int QUIET_CYCLES = 3;
  localparam int QUIET_W = $clog2(QUIET_CYCLES + 1);

  typedef enum logic [1:0] {
    Q_FIRST = 2'd0,
    Q_DROP  = 2'd1,
    Q_FRESH = 2'd2,
    Q_DONE  = 2'd3
  } quiet_state_e;

  // ===========================================================================
  // Crossing signals
  // ===========================================================================

  // pclk to clk
  logic                  req;
  logic                  seen;
  logic                  quiet_flag;
  logic                  xfer_write;
  logic [APB_ADDR_W-1:0] xfer_addr;
  logic [APB_DATA_W-1:0] xfer_wdata;
  logic [           3:0] xfer_strb;

  // clk to pclk
  logic                  reset_flag;
  logic                  busy;
  logic                  ack;
  logic                  quiet_seen;
  logic [APB_DATA_W-1:0] resp_rdata;
  logic                  resp_error;

  // synchronized copies
  logic                  flag_p;
  logic                  busy_p;
  logic                  ack_p;
  logic                  quiet_seen_p;
  logic                  req_c;
  logic                  seen_c;
  logic                  quiet_flag_c;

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
      .RESET_VALUE(1'b0)
  ) u_quiet_seen_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (quiet_seen),
      .q    (quiet_seen_p)
  );

  // A request cut by a pclk reset can still sit in the clk synchronizer and start later, however long
  // that takes at the clock ratio. After a pclk reset no request is raised until the clk side has
  // answered a second rise of quiet_flag, because the first answer may still belong to an earlier
  // reset. The clk side answers only after it has seen req low behind the flag, so by then it can no
  // longer start the cut transfer.
  quiet_state_e quiet_state;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      quiet_state <= Q_FIRST;
      quiet_flag  <= 1'b1;
    end else begin
      case (quiet_state)
        Q_FIRST: begin
          if (quiet_seen_p) begin
            quiet_flag  <= 1'b0;
            quiet_state <= Q_DROP;
          end
        end
        Q_DROP: begin
          if (!quiet_seen_p) begin
            quiet_flag  <= 1'b1;
            quiet_state <= Q_FRESH;
          end
        end
        Q_FRESH: begin
          if (quiet_seen_p) begin
            quiet_flag  <= 1'b0;
            quiet_state <= Q_DONE;
          end
        end
        default: ;
      endcase
    end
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

  ftr_sync #(
      .RESET_VALUE(1'b0)
  ) u_quiet_flag_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (quiet_flag),
      .q    (quiet_flag_c)
  );

  // After a clk reset the flag is raised, dropped and raised again, each time until pclk answers. The
  // first answer may still belong to an earlier reset, so only the answer to the second rise counts,
  // and busy stays high until then to keep pclk from starting a transfer in between.
  handshake_e               handshake;
  logic                     armed;
  logic                     start;
  logic                     quiet;
  logic       [QUIET_W-1:0] quiet_count;

  assign start = armed && !busy && req_c;

  // No transfer is in flight during the clk reset handshake, although busy is high then.
  assign quiet = !req_c && !ack && (!busy || handshake != H_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshake  <= H_FIRST;
      reset_flag <= 1'b1;
      armed      <= 1'b0;
      busy       <= 1'b1;
      ack        <= 1'b0;
      op_valid   <= 1'b0;
    end else begin
      op_valid <= start;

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

  // pclk reset answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_seen  <= 1'b0;
      quiet_count <= '0;
    end else if (!quiet_flag_c) begin
      quiet_seen  <= 1'b0;
      quiet_count <= '0;
    end else if (!quiet) begin
      quiet_count <= '0;
    end else if (quiet_count == QUIET_W'(QUIET_CYCLES - 1)) begin
      quiet_seen <= 1'b1;
    end else begin
      quiet_count <= quiet_count + 1'b1;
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
