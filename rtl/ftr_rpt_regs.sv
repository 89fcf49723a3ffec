// =============================================================================
// ftr_rpt_regs.sv
// Register decode, status reads and operation sequence
// =============================================================================

module ftr_rpt_regs
  import ftr_pkg::*;
#(
    parameter int CHANNELS = 32,
    parameter int LINKS    = 2
) (
    input logic clk,
    input logic rst_n,

    // operations from the bridge
    input  logic                  op_valid,
    input  logic                  op_write,
    input  logic [APB_ADDR_W-1:0] op_addr,
    input  logic [APB_DATA_W-1:0] op_wdata,
    input  logic [           3:0] op_strb,
    output logic                  op_done,
    output logic [APB_DATA_W-1:0] op_rdata,
    output logic                  op_error,

    // configuration
    ftr_cfg_if.regs cfg,

    // status sources
    input ts_t                     ts_now,
          ftr_servo_status_if.regs servo_status,
          ftr_link_status_if.regs  link0,
          ftr_link_status_if.regs  link1,
    input logic                    stray,

    // interrupts
    input  logic [IRQ_W-1:0] irq_status,
    input  logic [IRQ_W-1:0] irq_enable,
    output logic             irq_clear_valid,
    output logic [IRQ_W-1:0] irq_clear,
    output logic             irq_enable_valid,
    output logic [IRQ_W-1:0] irq_enable_data,

    // statistics
    output logic                 stats_clear,
    output logic                 stats_read_valid,
    output logic [CHANNEL_W-1:0] stats_read_channel,
    output logic [          2:0] stats_read_counter,
    input  logic                 stats_read_done,
    input  logic [         63:0] stats_read_value
);

  localparam int WORD_W = APB_DATA_W;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4654_5231;
  localparam logic [WORD_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // block and status page, offsets within page 0x00
  localparam logic [7:0] OFS_ID = 8'h00;
  localparam logic [7:0] OFS_VERSION = 8'h04;
  localparam logic [7:0] OFS_BUILD = 8'h08;
  localparam logic [7:0] OFS_STATUS = 8'h40;
  localparam logic [7:0] OFS_TS_LO = 8'h44;
  localparam logic [7:0] OFS_TS_HI = 8'h48;
  localparam logic [7:0] OFS_TOD_LO = 8'h4C;
  localparam logic [7:0] OFS_TOD_HI = 8'h50;
  localparam logic [7:0] OFS_OFFSET_LO = 8'h54;
  localparam logic [7:0] OFS_OFFSET_HI = 8'h58;
  localparam logic [7:0] OFS_DELAY_LO = 8'h5C;
  localparam logic [7:0] OFS_DELAY_HI = 8'h60;
  localparam logic [7:0] OFS_CORRECTION = 8'h64;
  localparam logic [7:0] OFS_STRAY = 8'h68;
  localparam logic [7:0] OFS_IRQ_STATUS = 8'h80;
  localparam logic [7:0] OFS_IRQ_ENABLE = 8'h84;

  // link status words follow the two configuration words of each link
  localparam logic [7:0] PAGE_BLOCK = 8'h00;
  localparam logic [7:0] PAGE_LINK = 8'h02;
  localparam logic [2:0] LINK_FIRST_STATUS = 3'd2;
  localparam logic [2:0] LINK_LAST_STATUS = 3'd6;
  localparam logic [4:0] AREA_STATS = 5'h04;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  logic              cfg_hit;
  logic [WORD_W-1:0] cfg_rdata;

  ftr_rpt_cfg #(
      .CHANNELS(CHANNELS),
      .LINKS   (LINKS)
  ) u_cfg (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(op_valid && op_write),
      .addr       (op_addr),
      .wdata      (op_wdata),
      .strb       (op_strb),
      .hit        (cfg_hit),
      .rdata      (cfg_rdata),
      .stats_clear(stats_clear),
      .cfg        (cfg)
  );

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [          7:0] page;
  logic [          7:0] offset;
  logic                 in_block;
  logic                 in_link;
  logic                 in_stats;
  logic                 link_index;
  logic [          2:0] link_sel;
  logic [CHANNEL_W-1:0] stats_channel;
  logic [          2:0] stats_counter;
  logic                 stats_high;
  logic                 block_mapped;
  logic                 mapped;
  logic                 read_op;

  assign page          = op_addr[15:8];
  assign offset        = {op_addr[7:2], 2'b00};
  assign link_index    = op_addr[5];
  assign link_sel      = op_addr[4:2];
  assign stats_channel = op_addr[10:6];
  assign stats_counter = op_addr[5:3];
  assign stats_high    = op_addr[2];

  always_comb begin
    case (offset)
      OFS_ID, OFS_VERSION, OFS_BUILD, OFS_STATUS, OFS_TS_LO, OFS_TS_HI, OFS_TOD_LO, OFS_TOD_HI,
          OFS_OFFSET_LO, OFS_OFFSET_HI, OFS_DELAY_LO, OFS_DELAY_HI, OFS_CORRECTION, OFS_STRAY,
          OFS_IRQ_STATUS, OFS_IRQ_ENABLE:
      block_mapped = 1'b1;
      default: block_mapped = 1'b0;
    endcase
  end

  assign in_block = (page == PAGE_BLOCK) && block_mapped;
  assign in_link = (page == PAGE_LINK) && (op_addr[7:6] == 2'd0) && ({1'b0, link_index} < 2'(LINKS))
      && (link_sel >= LINK_FIRST_STATUS) && (link_sel <= LINK_LAST_STATUS);
  assign in_stats = (op_addr[15:11] == AREA_STATS) && ({1'b0, stats_channel} < 6'(CHANNELS));
  assign mapped = cfg_hit || in_block || in_link || in_stats;
  assign read_op = op_valid && !op_write;

  // ===========================================================================
  // Interrupt register writes
  // ===========================================================================

  logic block_write;

  assign block_write = op_valid && op_write && in_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_clear_valid  <= 1'b0;
      irq_enable_valid <= 1'b0;
    end else begin
      irq_clear_valid  <= block_write && (offset == OFS_IRQ_STATUS) && op_strb[0];
      irq_enable_valid <= block_write && (offset == OFS_IRQ_ENABLE) && op_strb[0];
    end
  end

  always_ff @(posedge clk) begin
    irq_clear       <= op_wdata[IRQ_W-1:0];
    irq_enable_data <= op_wdata[IRQ_W-1:0];
  end

  // ===========================================================================
  // Stray sample counter
  // ===========================================================================

  logic [WORD_W-1:0] stray_count;

  // A stray beat in the clearing cycle counts after the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_count <= '0;
    end else if (stats_clear) begin
      stray_count <= WORD_W'(stray);
    end else if (stray) begin
      stray_count <= stray_count + 1'b1;
    end
  end

  // ===========================================================================
  // Status read data
  // ===========================================================================

  logic [    WORD_W-1:0] status_word;
  logic [LINK_TOD_W-1:0] active_tod;
  logic [    WORD_W-1:0] block_data;
  logic [    WORD_W-1:0] block_snapshot;
  logic                  block_loads_snapshot;
  logic [    WORD_W-1:0] link_data;
  logic [    WORD_W-1:0] snapshot;

  assign status_word = {
    14'd0,
    link1.up,
    link0.up,
    7'd0,
    servo_status.active_link,
    2'd0,
    servo_status.holdover,
    servo_status.locked,
    1'b0,
    servo_status.state
  };
  assign active_tod = servo_status.active_link ? link1.tod : link0.tod;

  always_comb begin
    block_data = '0;
    block_snapshot = '0;
    block_loads_snapshot = 1'b0;
    case (offset)
      OFS_ID: block_data = ID_VALUE;
      OFS_VERSION: block_data = VERSION_VALUE;
      OFS_BUILD: block_data = {20'd0, 4'(LINKS), 8'(CHANNELS)};
      OFS_STATUS: block_data = status_word;
      OFS_TS_LO: begin
        block_data = ts_now[WORD_W-1:0];
        block_snapshot = WORD_W'(ts_now[TS_W-1:WORD_W]);
        block_loads_snapshot = 1'b1;
      end
      OFS_TOD_LO: begin
        block_data = active_tod[WORD_W-1:0];
        block_snapshot = WORD_W'(active_tod[LINK_TOD_W-1:WORD_W]);
        block_loads_snapshot = 1'b1;
      end
      OFS_OFFSET_LO: begin
        block_data = servo_status.offset[WORD_W-1:0];
        block_snapshot = {
          {(2 * WORD_W - TS_W) {servo_status.offset[TS_W-1]}}, servo_status.offset[TS_W-1:WORD_W]
        };
        block_loads_snapshot = 1'b1;
      end
      OFS_DELAY_LO: begin
        block_data = servo_status.delay[WORD_W-1:0];
        block_snapshot = WORD_W'(servo_status.delay[TS_W-1:WORD_W]);
        block_loads_snapshot = 1'b1;
      end
      OFS_TS_HI, OFS_TOD_HI, OFS_OFFSET_HI, OFS_DELAY_HI: block_data = snapshot;
      OFS_CORRECTION: block_data = servo_status.correction;
      OFS_STRAY: block_data = stray_count;
      OFS_IRQ_STATUS: block_data = WORD_W'(irq_status);
      OFS_IRQ_ENABLE: block_data = WORD_W'(irq_enable);
      default: block_data = '0;
    endcase
  end

  logic link_pick;

  assign link_pick = (LINKS > 1) ? link_index : 1'b0;

  always_comb begin
    case (link_sel)
      3'd2: link_data = WORD_W'(link_pick ? link1.up : link0.up);
      3'd3: link_data = WORD_W'(link_pick ? link1.frames : link0.frames);
      3'd4: link_data = WORD_W'(link_pick ? link1.crc_errors : link0.crc_errors);
      3'd5: link_data = WORD_W'(link_pick ? link1.framing_errors : link0.framing_errors);
      3'd6: link_data = WORD_W'(link_pick ? link1.missing : link0.missing);
      default: link_data = '0;
    endcase
  end

  // ===========================================================================
  // Operation sequence
  // ===========================================================================

  typedef enum logic [1:0] {
    R_IDLE   = 2'd0,
    R_SELECT = 2'd1,
    R_STATS  = 2'd2
  } read_state_e;

  typedef enum logic [1:0] {
    SRC_ZERO   = 2'd0,
    SRC_CONFIG = 2'd1,
    SRC_BLOCK  = 2'd2,
    SRC_LINK   = 2'd3
  } read_source_e;

  read_state_e               read_state;
  read_source_e              read_source;
  logic                      read_mapped;
  logic         [WORD_W-1:0] config_q;
  logic         [WORD_W-1:0] block_q;
  logic         [WORD_W-1:0] link_q;
  logic         [WORD_W-1:0] selected;
  logic                      stats_low_read;

  assign stats_low_read = read_op && in_stats && !stats_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state       <= R_IDLE;
      op_done          <= 1'b0;
      stats_read_valid <= 1'b0;
    end else begin
      op_done          <= 1'b0;
      stats_read_valid <= 1'b0;
      case (read_state)
        R_IDLE: begin
          if (op_valid && op_write) begin
            op_done <= 1'b1;
          end else if (stats_low_read) begin
            stats_read_valid <= 1'b1;
            read_state       <= R_STATS;
          end else if (read_op) begin
            read_state <= R_SELECT;
          end
        end
        R_SELECT: begin
          op_done    <= 1'b1;
          read_state <= R_IDLE;
        end
        R_STATS: begin
          if (stats_read_done) begin
            op_done    <= 1'b1;
            read_state <= R_IDLE;
          end
        end
        default: read_state <= R_IDLE;
      endcase
    end
  end

  // first read stage
  always_ff @(posedge clk) begin
    if (op_valid) begin
      read_mapped        <= mapped;
      config_q           <= cfg_rdata;
      block_q            <= in_stats ? snapshot : block_data;
      link_q             <= link_data;
      stats_read_channel <= stats_channel;
      stats_read_counter <= stats_counter;
      if (cfg_hit) begin
        read_source <= SRC_CONFIG;
      end else if (in_block || in_stats) begin
        read_source <= SRC_BLOCK;
      end else if (in_link) begin
        read_source <= SRC_LINK;
      end else begin
        read_source <= SRC_ZERO;
      end
    end
  end

  always_comb begin
    case (read_source)
      SRC_CONFIG: selected = config_q;
      SRC_BLOCK:  selected = block_q;
      SRC_LINK:   selected = link_q;
      default:    selected = '0;
    endcase
  end

  // response and snapshot
  always_ff @(posedge clk) begin
    if (read_state == R_IDLE && op_valid && op_write) begin
      op_rdata <= '0;
      op_error <= !mapped;
    end else if (read_state == R_SELECT) begin
      op_rdata <= selected;
      op_error <= !read_mapped;
    end else if (read_state == R_STATS && stats_read_done) begin
      op_rdata <= stats_read_value[WORD_W-1:0];
      op_error <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot <= '0;
    end else if (read_state == R_IDLE && read_op && in_block && block_loads_snapshot) begin
      snapshot <= block_snapshot;
    end else if (read_state == R_STATS && stats_read_done) begin
      snapshot <= stats_read_value[2*WORD_W-1:WORD_W];
    end
  end

endmodule
