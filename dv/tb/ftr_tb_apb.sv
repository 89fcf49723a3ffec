// =============================================================================
// ftr_tb_apb.sv
// APB4 master with checked register access tasks
// =============================================================================

module ftr_tb_apb
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
(
    input  logic                  pclk,
    input  logic                  presetn,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  int errors = 0;
  int transfers = 0;
  int wait_limit = APB_WAIT_LIMIT;

  // pclk edges of the last transfer: setup phase, its end and completion
  realtime setup_time;
  realtime access_time;
  realtime done_time;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ===========================================================================
  // One transfer
  // ===========================================================================

  // With at_once set the setup phase starts in the current pclk cycle, so the
  // caller must be just past a pclk edge.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                          input bit at_once, output logic [APB_DATA_W-1:0] read_data,
                          output logic error);
    int waits;

    if (!at_once) @(posedge pclk);
    setup_time = $realtime;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? strobe : 4'h0;
    pprot   <= 3'b000;

    @(posedge pclk);
    access_time = $realtime;
    penable <= 1'b1;

    waits = 0;
    do begin
      @(posedge pclk);
      waits++;
    end while (!pready && waits < wait_limit);
    done_time = $realtime;

    read_data = prdata;
    error = pslverr;
    if (!pready) begin
      $error("apb: no pready within %0d pclk cycles at 0x%04h", wait_limit, address);
      errors++;
      error = 1'b1;
    end
    transfers++;

    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // A transfer that a pclk reset may cut. The requester is reset with the
  // bridge, so it drops psel at the first edge with presetn low.
  task automatic abortable(input logic write, input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data,
                           output logic error, output bit aborted);
    int waits;
    @(posedge pclk);
    setup_time = $realtime;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? 4'hF : 4'h0;
    pprot   <= 3'b000;

    aborted = 1'b0;
    @(posedge pclk);
    if (!presetn) aborted = 1'b1;
    else penable <= 1'b1;

    waits = 0;
    while (!aborted) begin
      @(posedge pclk);
      waits++;
      if (!presetn) aborted = 1'b1;
      else if (pready || waits >= APB_WAIT_LIMIT) break;
    end
    done_time = $realtime;
    read_data = prdata;
    error     = pslverr;
    if (!aborted && !pready) begin
      $error("apb: no pready within %0d pclk cycles at 0x%04h", APB_WAIT_LIMIT, address);
      errors++;
      error = 1'b1;
    end
    transfers++;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // ===========================================================================
  // Checked access
  // ===========================================================================

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    transfer(1'b1, address, data, 4'hF, 1'b0, unused, error);
    if (error) begin
      $error("apb: write 0x%08h to 0x%04h answered with pslverr", data, address);
      errors++;
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                      input bit at_once = 1'b0);
    logic error;
    transfer(1'b0, address, '0, 4'h0, at_once, data, error);
    if (error) begin
      $error("apb: read of 0x%04h answered with pslverr", address);
      errors++;
    end
    if ($isunknown(data)) begin
      $error("apb: read of 0x%04h returned unknown bits 0x%08h", address, data);
      errors++;
    end
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] address,
                             input logic [APB_DATA_W-1:0] expected,
                             input logic [APB_DATA_W-1:0] mask);
    logic [APB_DATA_W-1:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: 0x%04h read 0x%08h, expected 0x%08h under mask 0x%08h", address, data, expected,
             mask);
      errors++;
    end
  endtask

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

  logic presetn_q = 1'b0;

  // The edge that first samples presetn low may still complete a transfer
  always @(posedge pclk) begin
    presetn_q <= presetn;
    if (!presetn && !presetn_q && psel && pready === 1'b1) begin
      $error("apb: pready high at 0x%04h while presetn is low", paddr);
      errors++;
    end
    if (presetn && psel && penable && pready && $isunknown({prdata, pslverr}) && !pwrite) begin
      $error("apb: unknown read data or pslverr at 0x%04h", paddr);
      errors++;
    end
    if (presetn && psel && penable && $isunknown(pready)) begin
      $error("apb: pready unknown in access phase");
      errors++;
    end
  end

endmodule
