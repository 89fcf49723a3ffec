// =============================================================================
// ftr_div.sv
// Pipelined unsigned divider, one quotient bit per stage
// =============================================================================

// quotient = floor(numerator / denominator), saturated to all ones when it does not fit in QUO_W
// bits or the denominator is zero. Latency is QUO_W + 1 cycles, one operation per cycle.
module ftr_div #(
    parameter int NUM_W  = 32,
    parameter int DEN_W  = 24,
    parameter int QUO_W  = 16,
    parameter int USER_W = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [ NUM_W-1:0] numerator,
    input  logic [ DEN_W-1:0] denominator,
    input  logic [USER_W-1:0] in_user,
    output logic              out_valid,
    output logic [ QUO_W-1:0] quotient,
    output logic [ DEN_W-1:0] remainder,
    output logic              saturated,
    output logic [USER_W-1:0] out_user
);

  localparam int EXT_W = (NUM_W > QUO_W) ? NUM_W : QUO_W;
  localparam int STAGES = QUO_W + 1;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic [STAGES-1:0]             valid_q;
  logic [STAGES-1:0][ DEN_W-1:0] rem_q;
  logic [STAGES-2:0][ DEN_W-1:0] den_q;
  logic [STAGES-2:0][ QUO_W-1:0] low_q;
  logic [STAGES-1:0][ QUO_W-1:0] quo_q;
  logic [STAGES-1:0]             sat_q;
  logic [STAGES-1:0][USER_W-1:0] user_q;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic [ EXT_W-1:0]             num_ext;
  logic [ EXT_W-1:0]             num_high;

  assign num_ext  = EXT_W'(numerator);
  assign num_high = num_ext >> QUO_W;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    rem_q[0]  <= DEN_W'(num_high);
    den_q[0]  <= denominator;
    low_q[0]  <= num_ext[QUO_W-1:0];
    quo_q[0]  <= '0;
    sat_q[0]  <= (denominator == '0) || (num_high >= EXT_W'(denominator));
    user_q[0] <= in_user;
  end

  // ===========================================================================
  // One quotient bit per stage
  // ===========================================================================

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
    logic [  DEN_W:0] trial;
    logic [DEN_W-1:0] diff;
    logic             take;

    assign trial = {rem_q[stage-1], low_q[stage-1][QUO_W-1]};
    assign diff  = trial[DEN_W-1:0] - den_q[stage-1];
    assign take  = (trial >= {1'b0, den_q[stage-1]});

    if (stage < STAGES - 1) begin : g_den
      always_ff @(posedge clk) begin
        den_q[stage] <= den_q[stage-1];
        low_q[stage] <= low_q[stage-1] << 1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      rem_q[stage]  <= take ? diff : trial[DEN_W-1:0];
      quo_q[stage]  <= {quo_q[stage-1][QUO_W-2:0], take};
      sat_q[stage]  <= sat_q[stage-1];
      user_q[stage] <= user_q[stage-1];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign saturated = sat_q[STAGES-1];
  assign remainder = rem_q[STAGES-1];
  assign quotient  = sat_q[STAGES-1] ? '1 : quo_q[STAGES-1];
  assign out_user  = user_q[STAGES-1];

endmodule
