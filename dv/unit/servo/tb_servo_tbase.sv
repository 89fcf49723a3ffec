// =============================================================================
// tb_servo_tbase.sv
// Timebase RTL in place of the behavioural NCO
// =============================================================================

module tb_servo_nco
  import ftr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ftr_nco_if.nco   nco,
          ftr_ts_if.source ts
);

  localparam int CHANNELS = 4;

  ftr_cfg_if #(
      .CHANNELS(CHANNELS),
      .LINKS   (2)
  ) cfg ();
  ftr_anchor_if #(.CHANNELS(CHANNELS)) anchor ();
  ftr_conv_if conv ();
  ftr_rate_if #(.CHANNELS(CHANNELS)) rate ();

  logic [CHANNELS-1:0] sym_strobe;
  logic [CHANNELS-1:0] minislot_strobe;

  assign cfg.chan            = '0;
  assign cfg.latency         = '0;
  assign cfg.sync_shift      = '0;
  assign cfg.horizon         = '0;
  assign anchor.sync_valid   = 1'b0;
  assign anchor.sync_channel = '0;
  assign anchor.sync_index   = '0;
  assign conv.req_valid      = 1'b0;
  assign conv.req_channel    = '0;
  assign conv.req_tick       = '0;
  assign rate.req_valid      = 1'b0;
  assign rate.req_channel    = '0;
  assign rate.req_boundary   = '0;
  assign rate.req_k          = '0;
  assign rate.req_coef_set   = '0;

  ftr_tbase #(
      .CHANNELS(CHANNELS)
  ) u_tbase (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .nco            (nco),
      .ts             (ts),
      .anchor         (anchor),
      .conv           (conv),
      .rate           (rate),
      .sym_strobe     (sym_strobe),
      .minislot_strobe(minislot_strobe)
  );

endmodule
