// =============================================================================
// ftr_cordic.sv
// Pipelined CORDIC in vectoring or rotation mode
// =============================================================================

module ftr_cordic #(
    parameter bit VECTORING  = 1'b1,
    parameter int DATA_W     = 24,
    parameter int ANGLE_W    = 24,
    parameter int ITERATIONS = 18,
    parameter int PER_STAGE  = 1,
    parameter int USER_W     = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [ DATA_W-1:0] in_x,
    input  logic signed [ DATA_W-1:0] in_y,
    input  logic        [ANGLE_W-1:0] in_angle,
    input  logic        [ USER_W-1:0] in_user,
    output logic                      out_valid,
    output logic signed [ DATA_W+1:0] out_x,
    output logic signed [ DATA_W+1:0] out_y,
    output logic        [ANGLE_W-1:0] out_angle,
    output logic        [ USER_W-1:0] out_user
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int WORK_W = DATA_W + 2;
  localparam int STAGES = (ITERATIONS + PER_STAGE - 1) / PER_STAGE;
  localparam int TABLE_W = 24;
  localparam int TABLE_SIZE = 20;

  // atan(2^-i) in 2^-24 of a turn
  localparam logic [TABLE_W-1:0] ATAN_TURN[TABLE_SIZE] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5
  };

  localparam logic [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  function automatic logic [ANGLE_W-1:0] atan_step(input logic [4:0] iteration);
    logic [TABLE_W-1:0] value;
    value = ATAN_TURN[iteration];
    return ANGLE_W'(value >> (TABLE_W - ANGLE_W));
  endfunction

  // ===========================================================================
  // Half-turn pre-rotation
  // ===========================================================================

  logic                      pre_valid;
  logic signed [ WORK_W-1:0] pre_x;
  logic signed [ WORK_W-1:0] pre_y;
  logic        [ANGLE_W-1:0] pre_angle;
  logic        [ USER_W-1:0] pre_user;
  logic                      flip;

  if (VECTORING) begin : g_flip_vector
    assign flip = in_x < 0;
  end else begin : g_flip_rotate
    assign flip = in_angle[ANGLE_W-1] ^ in_angle[ANGLE_W-2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else begin
      pre_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    pre_x    <= flip ? -WORK_W'(in_x) : WORK_W'(in_x);
    pre_y    <= flip ? -WORK_W'(in_y) : WORK_W'(in_y);
    pre_user <= in_user;
    if (VECTORING) begin
      pre_angle <= flip ? HALF_TURN : '0;
    end else begin
      pre_angle <= flip ? in_angle - HALF_TURN : in_angle;
    end
  end

  // ===========================================================================
  // Micro-rotations
  // ===========================================================================

  logic        [STAGES:0]              valid_q;
  logic signed [STAGES:0][ WORK_W-1:0] x_q;
  logic signed [STAGES:0][ WORK_W-1:0] y_q;
  logic        [STAGES:0][ANGLE_W-1:0] angle_q;
  logic        [STAGES:0][ USER_W-1:0] user_q;

  assign valid_q[0] = pre_valid;
  assign x_q[0]     = pre_x;
  assign y_q[0]     = pre_y;
  assign angle_q[0] = pre_angle;
  assign user_q[0]  = pre_user;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic signed [ WORK_W-1:0] x_next;
    logic signed [ WORK_W-1:0] y_next;
    logic        [ANGLE_W-1:0] angle_next;

    always_comb begin
      logic signed [WORK_W-1:0] x_shift;
      logic signed [WORK_W-1:0] y_shift;
      logic                     up;
      x_next     = x_q[stage];
      y_next     = y_q[stage];
      angle_next = angle_q[stage];
      for (int step = 0; step < PER_STAGE; step++) begin
        if (stage * PER_STAGE + step < ITERATIONS) begin
          x_shift = x_next >>> (stage * PER_STAGE + step);
          y_shift = y_next >>> (stage * PER_STAGE + step);
          up = VECTORING ? (y_next < 0) : !angle_next[ANGLE_W-1];
          if (up) begin
            x_next = x_next - y_shift;
            y_next = y_next + x_shift;
            angle_next = angle_next - atan_step(5'(stage * PER_STAGE + step));
          end else begin
            x_next     = x_next + y_shift;
            y_next     = y_next - x_shift;
            angle_next = angle_next + atan_step(5'(stage * PER_STAGE + step));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage];
      end
    end

    always_ff @(posedge clk) begin
      x_q[stage+1]     <= x_next;
      y_q[stage+1]     <= y_next;
      angle_q[stage+1] <= angle_next;
      user_q[stage+1]  <= user_q[stage];
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_x     = x_q[STAGES];
  assign out_y     = y_q[STAGES];
  assign out_user  = user_q[STAGES];

  assign out_angle = angle_q[STAGES];

endmodule
