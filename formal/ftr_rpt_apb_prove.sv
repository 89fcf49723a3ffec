// =============================================================================
// ftr_rpt_apb_prove.sv
// Proof harness for the APB clock-crossing bridge
// =============================================================================

module ftr_rpt_apb_prove
  import ftr_pkg::*;
#(
    parameter int SEQ_W    = 4,
    parameter int DONE_MAX = 4,
    parameter int LIMIT    = 48
) (
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic write,
    input logic respond,
    input logic op_error
);

  localparam int DONE_W = $clog2(DONE_MAX + 1);
  localparam int WAIT_W = $clog2(LIMIT + 1);

  typedef enum logic [1:0] {
    M_IDLE   = 2'd0,
    M_SETUP  = 2'd1,
    M_ACCESS = 2'd2
  } master_state_e;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  op_valid;
  logic                  op_write;
  logic [APB_ADDR_W-1:0] op_addr;
  logic [APB_DATA_W-1:0] op_wdata;
  logic [           3:0] op_strb;
  logic                  op_done;
  logic [APB_DATA_W-1:0] op_rdata;

  assign op_rdata = '0;

  ftr_rpt_apb dut (
      .pclk    (pclk),
      .presetn (presetn),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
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
      .op_rdata(op_rdata),
      .op_error(op_error)
  );

`ifdef FORMAL
  // pclk half period in clk half periods under a fixed ratio
`ifdef FTR_PROGRESS
  localparam int FIXED_RATIO = 1;
`ifdef FTR_RATIO_8
  localparam int SLOW_HALF = 8;
`else
  localparam int SLOW_HALF = 4;
`endif
`else
  localparam int FIXED_RATIO = 0;
  localparam int SLOW_HALF = 4;
`endif

  ftr_formal_clocks u_clocks (
      .fixed_ratio(1'(FIXED_RATIO)),
      .slow_half  (4'(SLOW_HALF)),
      .fast_clk   (clk),
      .slow_clk   (pclk)
  );
`endif

  // ===========================================================================
  // Reset at the start of each domain
  // ===========================================================================

  logic pclk_started = 1'b0;
  logic clk_started = 1'b0;

  always_ff @(posedge pclk) begin
    pclk_started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    clk_started <= 1'b1;
  end

  always_comb begin
    if (!pclk_started) begin
      assume (!presetn);
    end
    if (!clk_started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // APB requester
  // ===========================================================================

  // Every transfer carries its own sequence number in the address and the data, so an executed
  // operation names the transfer it came from. The number survives a pclk reset on purpose.
  master_state_e             master_state;
  logic          [SEQ_W-1:0] seq = '0;
  logic                      seq_write;
  logic                      previous_write;
  logic                      begin_transfer;
  logic                      cut = 1'b0;
  logic                      previous_cut = 1'b0;

  assign begin_transfer = presetn && (master_state == M_IDLE) && start;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      master_state <= M_IDLE;
    end else begin
      case (master_state)
        M_IDLE:   if (start) master_state <= M_SETUP;
        M_SETUP:  master_state <= M_ACCESS;
        M_ACCESS: if (pready) master_state <= M_IDLE;
        default:  master_state <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge pclk) begin
    if (begin_transfer) begin
      seq            <= seq + 1'b1;
      seq_write      <= write;
      previous_write <= seq_write;
    end
  end

  // transfers ended by a pclk reset
  always_ff @(posedge pclk) begin
    if (!presetn && master_state != M_IDLE) begin
      cut <= 1'b1;
    end else if (begin_transfer) begin
      cut          <= 1'b0;
      previous_cut <= cut;
    end
  end

  assign psel    = (master_state != M_IDLE);
  assign penable = (master_state == M_ACCESS);
  assign pwrite  = seq_write;
  assign paddr   = APB_ADDR_W'(seq);
  assign pwdata  = APB_DATA_W'(seq);
  assign pstrb   = '1;

  // ===========================================================================
  // Register file stand-in
  // ===========================================================================

  logic              pending;
  logic [DONE_W-1:0] pending_age;

  assign op_done = pending && (respond || pending_age == DONE_W'(DONE_MAX - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      pending_age <= '0;
    end else if (op_valid) begin
      pending     <= 1'b1;
      pending_age <= '0;
    end else if (op_done) begin
      pending <= 1'b0;
    end else if (pending) begin
      pending_age <= pending_age + 1'b1;
    end
  end

  // ===========================================================================
  // Executions per transfer
  // ===========================================================================

  // The clk side follows the sequence number itself and notes which of the current and the previous
  // transfer it has executed. pclk has no edge between two clk edges, so no transfer is missed.
  logic [SEQ_W-1:0] seq_seen;
  logic             current_done;
  logic             previous_done;
  logic             new_transfer;
  logic             current_before;
  logic             previous_before;
  logic             executes;
  logic [SEQ_W-1:0] op_seq;
  logic             op_is_current;
  logic             op_is_previous;

  assign new_transfer    = (seq != seq_seen);
  assign current_before  = new_transfer ? 1'b0 : current_done;
  assign previous_before = new_transfer ? current_done : previous_done;
  assign executes        = rst_n && op_valid;
  assign op_seq          = SEQ_W'(op_wdata);
  assign op_is_current   = (op_seq == seq);
  assign op_is_previous  = (op_seq == seq - 1'b1);

  always_ff @(posedge clk) begin
    if (!clk_started) begin
      seq_seen      <= seq;
      current_done  <= 1'b0;
      previous_done <= 1'b0;
    end else begin
      seq_seen      <= seq;
      current_done  <= current_before || (executes && op_is_current);
      previous_done <= previous_before || (executes && op_is_previous);
    end
  end

  // ===========================================================================
  // clk resets asserted during a transfer
  // ===========================================================================

  logic rst_n_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  // A clk reset after the current transfer was executed undoes its write. Seen three pclk edges
  // back, the synchronizer and PREADY delay, it must turn the answer into PSLVERR. A later one can
  // reach pclk only after the answer and is owed to the next transfer.
  logic reset_after_execution = 1'b0;
  logic reset_seen_1 = 1'b0;
  logic reset_seen_2 = 1'b0;
  logic reset_seen_3 = 1'b0;
  logic owed = 1'b0;

  always_ff @(posedge clk) begin
    if (executes && op_is_current) begin
      reset_after_execution <= 1'b0;
    end else if (rst_n_q && !rst_n) begin
      reset_after_execution <= 1'b1;
    end
  end

  always_ff @(posedge pclk) begin
    reset_seen_1 <= reset_after_execution;
    reset_seen_2 <= reset_seen_1;
    reset_seen_3 <= reset_seen_2;
  end

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      owed <= 1'b0;
    end else if (pready) begin
      owed <= !pslverr && reset_after_execution;
    end
  end

  // ===========================================================================
  // Completion time
  // ===========================================================================

  logic [WAIT_W-1:0] waited;
  logic              pready_q;

  always_ff @(posedge pclk) begin
    if (!presetn || master_state == M_IDLE) begin
      waited <= '0;
    end else if (waited != WAIT_W'(LIMIT)) begin
      waited <= waited + 1'b1;
    end
  end

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= pready;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The register file ignores an operation in a cycle of clk reset, so only operations seen out of
  // reset count as executed.

`ifdef FTR_RESET_ERROR
  a_okay_executed :
  assert property (@(posedge pclk) !presetn || !pready || pslverr || current_done);

  a_error_after_clk_reset :
  assert property (@(posedge pclk) !presetn || !pready || pslverr || !reset_seen_3);

  a_error_when_owed :
  assert property (@(posedge pclk) !presetn || !pready || !owed || pslverr);

  a_owed_not_executed :
  assert property (@(posedge clk) !executes || !op_is_current || !owed);
`elsif FTR_SAFETY
`else
  a_done_in_time :
  assert property (@(posedge pclk) !presetn || master_state == M_IDLE || waited != WAIT_W'(LIMIT));
`endif

`ifndef FTR_PROGRESS
`ifndef FTR_RESET_ERROR
  a_once :
  assert property (@(posedge clk) !executes || (op_is_current && !current_before)
                   || (op_is_previous && !previous_before));

  a_current_or_cut :
  assert property (@(posedge clk) !executes || op_is_current
                   || (op_is_previous && previous_cut && !current_before));

  a_not_after_completion :
  assert property (@(posedge clk) !executes || !op_is_current || master_state != M_IDLE || cut);

  a_untorn :
  assert property (@(posedge clk) !executes || op_addr == APB_ADDR_W'(op_seq));

  a_direction :
  assert property (@(posedge clk) !executes
                   || op_write == (op_is_current ? seq_write : previous_write));

  a_ready_in_access :
  assert property (@(posedge pclk) !presetn || !pready || (psel && penable));

  a_error_with_ready :
  assert property (@(posedge pclk) !presetn || !pslverr || pready);

  a_ready_one_cycle :
  assert property (@(posedge pclk) !presetn || !pready_q || !pready);
`endif
`endif

`ifndef FORMAL
  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  logic op_from_previous;
  logic op_direction;

  assign op_from_previous = op_is_previous && previous_cut && !previous_before && !current_before;
  assign op_direction     = op_is_current ? seq_write : previous_write;

  a_ready_pulse :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable ##1 !pready);

  a_error_only_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);

  a_executed_once :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (op_is_current
                   && !current_before) || op_from_previous);

  a_executed_untorn :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_addr == APB_ADDR_W'(op_seq)
                   && op_write == op_direction);

  a_completes :
  assert property (@(posedge pclk) disable iff (!presetn) psel |-> waited < WAIT_W'(LIMIT));

  a_okay_was_executed :
  assert property (@(posedge pclk) disable iff (!presetn) pready && !pslverr |-> current_done);

  a_reset_answered :
  assert property (@(posedge pclk) disable iff (!presetn) pready && !pslverr |-> !reset_seen_3);

  a_owed_answered :
  assert property (@(posedge pclk) disable iff (!presetn) pready && owed |-> pslverr);

  a_owed_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_is_current |-> !owed);
`endif

endmodule
