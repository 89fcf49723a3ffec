// =============================================================================
// ftr_tb_grant.sv
// MAC grant source playing a grant file
// =============================================================================

module ftr_tb_grant
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
  import ftr_tb_file_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     s_grant_tvalid,
    input  logic                     s_grant_tready,
    output logic [GRANT_TDATA_W-1:0] s_grant_tdata
);

  typedef struct packed {
    longint cycle;
    grant_t grant;
  } grant_rec_t;

  grant_rec_t records           [$];
  int         errors = 0;
  int         sent = 0;
  longint     stall_cycles = 0;

  // A grant offered in this case cycle must be taken in the same cycle
  longint     prompt_cycle = -1;

  initial begin
    s_grant_tvalid = 1'b0;
    s_grant_tdata  = '0;
  end

  // ===========================================================================
  // File loading
  // ===========================================================================

  task automatic load(input string path, output int count);
    string      lines       [$];
    int         fields;
    longint     cycle;
    int         channel;
    int         tag;
    longint     minislot;
    int         length;
    int         grant_class;
    int         profile;
    int         window;
    grant_rec_t record;

    records.delete();
    count = 0;
    if (!read_lines(path, lines)) begin
      $error("grant source: cannot open %s", path);
      errors++;
      return;
    end

    foreach (lines[n]) begin
      fields = $sscanf(
          lines[n],
          "%d %d %d %d %d %d %d %d",
          cycle,
          channel,
          tag,
          minislot,
          length,
          grant_class,
          profile,
          window
      );
      if (fields != 8) begin
        $error("grant source: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      record.cycle             = cycle;
      record.grant             = '0;
      record.grant.tag         = TAG_W'(tag);
      record.grant.length      = LENGTH_W'(length);
      record.grant.minislot    = MINISLOT_W'(minislot);
      record.grant.channel     = CHANNEL_FIELD_W'(channel);
      record.grant.profile     = PROFILE_W'(profile);
      record.grant.grant_class = grant_class_e'(grant_class[1:0]);
      record.grant.ir_window   = IR_WINDOW_W'(window);
      records.push_back(record);
    end
    count = records.size();
  endtask

  // ===========================================================================
  // Offer one grant
  // ===========================================================================

  // Drives after the caller's edge and returns after the edge that took it
  task automatic send(input grant_t grant, output int cycles);
    s_grant_tvalid <= 1'b1;
    s_grant_tdata  <= grant;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!(s_grant_tready === 1'b1 && rst_n === 1'b1));
    if (s_grant_tvalid !== 1'b1) begin
      $error("grant source: grant tag %0d counted as taken without tvalid", grant.tag);
      errors++;
    end
    stall_cycles += cycles - 1;
    sent++;
  endtask

  // ===========================================================================
  // Playback
  // ===========================================================================

  task automatic play();
    longint now;
    int     index;
    int     cycles;

    now   = 0;
    index = 0;
    while (index < records.size()) begin
      if (records[index].cycle <= now) begin
        send(records[index].grant, cycles);
        if (records[index].cycle == prompt_cycle && (now != prompt_cycle || cycles != 1)) begin
          $error("grant source: grant of cycle %0d offered in %0d and taken %0d cycles later",
                 prompt_cycle, now, cycles - 1);
          errors++;
        end
        now += cycles;
        index++;

        // Drop tvalid here, not in send(), so a grant due in the next cycle keeps it high.
        if (index >= records.size() || records[index].cycle > now) begin
          s_grant_tvalid <= 1'b0;
        end
      end else begin
        @(posedge clk);
        now++;
      end
    end
  endtask

  // ===========================================================================
  // Reset check
  // ===========================================================================

  bit armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
    if (armed && !rst_n && s_grant_tready !== 1'b0) begin
      $error("grant source: s_grant_tready high during reset");
      errors++;
    end
  end

endmodule
