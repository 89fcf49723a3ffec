// =============================================================================
// ftr_tb_chan.sv
// Channelizer model playing a sample file
// =============================================================================

module ftr_tb_chan
  import ftr_pkg::*;
  import ftr_tb_pkg::*;
  import ftr_tb_file_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  s_sample_tvalid,
    input  logic                  s_sample_tready,
    output logic [2*SAMPLE_W-1:0] s_sample_tdata,
    output logic [   CHANNEL_W:0] s_sample_tuser
);

  typedef struct packed {
    longint               cycle;
    logic [CHANNEL_W-1:0] channel;
    logic                 sync;
    iq_t                  iq;
  } sample_rec_t;

  sample_rec_t records              [$];
  int          errors = 0;
  int          played = 0;
  int          dropped_in_reset = 0;
  bit          armed = 1'b0;

  initial begin
    s_sample_tvalid = 1'b0;
    s_sample_tdata  = '0;
    s_sample_tuser  = '0;
  end

  // ===========================================================================
  // File loading
  // ===========================================================================

  task automatic load(input string path, output int count);
    string       lines   [$];
    int          fields;
    longint      cycle;
    int          channel;
    int          i_value;
    int          q_value;
    int          sync;
    sample_rec_t record;

    records.delete();
    count = 0;
    if (!read_lines(path, lines)) begin
      $error("channelizer: cannot open %s", path);
      errors++;
      return;
    end

    foreach (lines[n]) begin
      fields = $sscanf(lines[n], "%d %d %d %d %d", cycle, channel, i_value, q_value, sync);
      if (fields != 5) begin
        $error("channelizer: bad line in %s: %s", path, lines[n]);
        errors++;
        continue;
      end
      if (records.size() > 0 && cycle <= records[$].cycle) begin
        $error("channelizer: cycle %0d not after %0d in %s", cycle, records[$].cycle, path);
        errors++;
        continue;
      end
      record.cycle   = cycle;
      record.channel = CHANNEL_W'(channel);
      record.sync    = sync[0];
      record.iq.i    = SAMPLE_W'(i_value);
      record.iq.q    = SAMPLE_W'(q_value);
      records.push_back(record);
    end
    count = records.size();
  endtask

  // ===========================================================================
  // Playback
  // ===========================================================================

  // Starts in the cycle after the caller's clock edge, which is case cycle 0.
  // Beats keep flowing through a clk reset, as a channelizer's would.
  task automatic play();
    longint now;
    int     index;

    now   = 0;
    index = 0;
    while (index < records.size()) begin
      if (records[index].cycle == now) begin
        s_sample_tvalid <= 1'b1;
        s_sample_tdata  <= records[index].iq;
        s_sample_tuser  <= {records[index].sync, records[index].channel};
        index++;
      end else begin
        s_sample_tvalid <= 1'b0;
      end
      @(posedge clk);
      now++;
    end
    s_sample_tvalid <= 1'b0;
  endtask

  // ===========================================================================
  // Ready check
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;

    if (armed && rst_n && s_sample_tready !== 1'b1) begin
      $error("channelizer: s_sample_tready low out of reset");
      errors++;
    end
    if (armed && !rst_n && s_sample_tready !== 1'b0) begin
      $error("channelizer: s_sample_tready high during reset");
      errors++;
    end

    if (s_sample_tvalid) begin
      if (!rst_n) dropped_in_reset <= dropped_in_reset + 1;
      else played <= played + 1;
    end
  end

endmodule
