// =============================================================================
// ftr_pdet_track.sv
// Per-channel peak and second-peak tracking
// =============================================================================

module ftr_pdet_track
  import ftr_pkg::*;
#(
    parameter  int CHANNELS     = 32,
    parameter  int POS_W        = 11,
    localparam int CH_W         = $clog2(CHANNELS),
    localparam int CORR_LOG2    = PDET_SAMPLE_W + $clog2(PDET_SYMS),
    localparam int HALF_W       = CORR_LOG2 + 1,
    localparam int SUM_W        = CORR_LOG2 + 2,
    localparam int MAG_W        = 2 * CORR_LOG2 + 2,
    localparam int ENERGY_SUM_W = 2 * PDET_SAMPLE_W + $clog2(PDET_SYMS)
) (
    input logic clk,
    input logic rst_n,

    // context read, one stage ahead of the update
    input logic            read_valid,
    input logic [CH_W-1:0] read_channel,

    // event and position results
    input logic                           event_valid,
    input logic                           event_update,
    input logic                           event_close,
    input logic                           event_fresh,
    input logic        [        CH_W-1:0] event_channel,
    input logic        [       POS_W-1:0] event_pos,
    input logic                           above,
    input logic        [       MAG_W-1:0] magnitude,
    input logic        [ENERGY_SUM_W-1:0] energy,
    input logic signed [       SUM_W-1:0] corr_i,
    input logic signed [       SUM_W-1:0] corr_q,
    input logic signed [      HALF_W-1:0] first_i,
    input logic signed [      HALF_W-1:0] first_q,
    input logic signed [      HALF_W-1:0] second_i,
    input logic signed [      HALF_W-1:0] second_q,

    // final context of a closing window
    output logic                           final_valid,
    output logic        [        CH_W-1:0] final_channel,
    output logic                           final_any,
    output logic                           final_best_valid,
    output logic                           final_edge,
    output logic        [       POS_W-1:0] final_pos,
    output logic        [       MAG_W-1:0] final_magnitude,
    output logic        [       MAG_W-1:0] final_left,
    output logic        [       MAG_W-1:0] final_right,
    output logic        [       MAG_W-1:0] final_second,
    output logic        [ENERGY_SUM_W-1:0] final_energy,
    output logic        [ENERGY_SUM_W-1:0] final_energy_max,
    output logic signed [       SUM_W-1:0] final_corr_i,
    output logic signed [       SUM_W-1:0] final_corr_q,
    output logic signed [      HALF_W-1:0] final_first_i,
    output logic signed [      HALF_W-1:0] final_first_q,
    output logic signed [      HALF_W-1:0] final_second_i,
    output logic signed [      HALF_W-1:0] final_second_q
);

  localparam int COLLISION_GAP = 4;

  // ===========================================================================
  // Peak context
  // ===========================================================================

  // recent[k] is the magnitude k + 1 positions back and early the largest magnitude five or more
  // positions back, so a new best at q takes max(early, recent[3]) as its second peak.
  typedef struct packed {
    logic                                any;
    logic                                best_valid;
    logic                                left_valid;
    logic                                right_pending;
    logic [POS_W-1:0]                    best_pos;
    logic [MAG_W-1:0]                    best;
    logic [MAG_W-1:0]                    left;
    logic [MAG_W-1:0]                    right;
    logic [MAG_W-1:0]                    second;
    logic [COLLISION_GAP-1:0][MAG_W-1:0] recent;
    logic [MAG_W-1:0]                    early;
    logic [ENERGY_SUM_W-1:0]             energy_max;
    logic [ENERGY_SUM_W-1:0]             energy;
    logic signed [SUM_W-1:0]             corr_i;
    logic signed [SUM_W-1:0]             corr_q;
    logic signed [HALF_W-1:0]            first_i;
    logic signed [HALF_W-1:0]            first_q;
    logic signed [HALF_W-1:0]            second_i;
    logic signed [HALF_W-1:0]            second_q;
  } peak_t;

  function automatic logic [MAG_W-1:0] larger(input logic [MAG_W-1:0] a, input logic [MAG_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  peak_t            ram_rdata;
  peak_t            current;
  peak_t            updated;
  peak_t            forward_ctx;
  logic             forward_valid;
  logic  [CH_W-1:0] forward_channel;

  logic             write;

  assign write = event_valid && event_update;

  ftr_ram_2p #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(peak_t))
  ) u_context (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write),
      .waddr(event_channel),
      .wdata(updated),
      .re   (read_valid),
      .raddr(read_channel),
      .rdata(ram_rdata)
  );

  // A new window starts from an empty context, whatever the memory holds. The context written
  // in the previous cycle is not yet readable, so it is forwarded.
  always_comb begin
    if (event_fresh) begin
      current = '0;
    end else if (forward_valid && (forward_channel == event_channel)) begin
      current = forward_ctx;
    end else begin
      current = ram_rdata;
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  logic [POS_W-1:0] distance;
  logic             far;
  logic             new_best;

  assign distance = event_pos - current.best_pos;
  assign far      = current.best_valid && (distance >= POS_W'(COLLISION_GAP));
  assign new_best = above && (!current.best_valid || (magnitude > current.best));

  always_comb begin
    updated            = current;
    updated.any        = 1'b1;
    updated.recent     = {current.recent[COLLISION_GAP-2:0], magnitude};
    updated.early      = larger(current.early, current.recent[COLLISION_GAP-1]);
    updated.energy_max = (energy > current.energy_max) ? energy : current.energy_max;

    if (new_best) begin
      updated.best_valid    = 1'b1;
      updated.best_pos      = event_pos;
      updated.best          = magnitude;
      updated.left          = current.recent[0];
      updated.left_valid    = current.any;
      updated.right         = '0;
      updated.right_pending = 1'b1;
      updated.second        = larger(current.early, current.recent[COLLISION_GAP-1]);
      updated.energy        = energy;
      updated.corr_i        = corr_i;
      updated.corr_q        = corr_q;
      updated.first_i       = first_i;
      updated.first_q       = first_q;
      updated.second_i      = second_i;
      updated.second_q      = second_q;
    end else begin
      if (current.right_pending) begin
        updated.right         = magnitude;
        updated.right_pending = 1'b0;
      end
      if (far && (magnitude > current.second)) begin
        updated.second = magnitude;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= write;
    end
  end

  always_ff @(posedge clk) begin
    forward_channel <= event_channel;
    forward_ctx     <= updated;
  end

  // ===========================================================================
  // Final context
  // ===========================================================================

  // A close without an update (deadline or a window passed by) takes the context as read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= event_valid && event_close;
    end
  end

  always_ff @(posedge clk) begin
    final_channel <= event_channel;
    if (event_update) begin
      final_any        <= updated.any;
      final_best_valid <= updated.best_valid;
      final_edge       <= !updated.left_valid || updated.right_pending;
      final_pos        <= updated.best_pos;
      final_magnitude  <= updated.best;
      final_left       <= updated.left;
      final_right      <= updated.right;
      final_second     <= updated.second;
      final_energy     <= updated.energy;
      final_energy_max <= updated.energy_max;
      final_corr_i     <= updated.corr_i;
      final_corr_q     <= updated.corr_q;
      final_first_i    <= updated.first_i;
      final_first_q    <= updated.first_q;
      final_second_i   <= updated.second_i;
      final_second_q   <= updated.second_q;
    end else begin
      final_any        <= current.any;
      final_best_valid <= current.best_valid;
      final_edge       <= !current.left_valid || current.right_pending;
      final_pos        <= current.best_pos;
      final_magnitude  <= current.best;
      final_left       <= current.left;
      final_right      <= current.right;
      final_second     <= current.second;
      final_energy     <= current.energy;
      final_energy_max <= current.energy_max;
      final_corr_i     <= current.corr_i;
      final_corr_q     <= current.corr_q;
      final_first_i    <= current.first_i;
      final_first_q    <= current.first_q;
      final_second_i   <= current.second_i;
      final_second_q   <= current.second_q;
    end
  end

endmodule
