// =============================================================================
// ftr_grant_pick.sv
// Round-robin pick of one requesting channel
// =============================================================================

module ftr_grant_pick #(
    parameter int N       = 32,
    parameter int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  logic [INDEX_W-1:0] last;
  logic [      N-1:0] above;
  logic               found_above;
  logic [INDEX_W-1:0] index_above;
  logic [INDEX_W-1:0] index_any;

  // requests after the last winner
  always_comb begin
    for (int i = 0; i < N; i++) begin
      above[i] = request[i] && (i > int'(last));
    end
  end

  always_comb begin
    found_above = 1'b0;
    index_above = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (above[i]) begin
        found_above = 1'b1;
        index_above = INDEX_W'(i);
      end
    end
  end

  always_comb begin
    index_any = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (request[i]) begin
        index_any = INDEX_W'(i);
      end
    end
  end

  assign found = |request;
  assign index = found_above ? index_above : index_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= INDEX_W'(N - 1);
    end else if (advance && found) begin
      last <= index;
    end
  end

endmodule
