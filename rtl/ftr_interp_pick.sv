// =============================================================================
// ftr_interp_pick.sv
// Round-robin pick among lane channels
// =============================================================================

module ftr_interp_pick #(
    parameter  int LANE_CHANNELS = 16,
    localparam int LC_W          = $clog2(LANE_CHANNELS)
) (
    input  logic [LANE_CHANNELS-1:0] request,
    input  logic [         LC_W-1:0] previous,
    output logic [           LC_W:0] pick
);

  // first request after the previous grant, valid bit on top
  function automatic logic [LC_W:0] first_after(input logic [LANE_CHANNELS-1:0] wanted,
                                                input logic [LC_W-1:0] last);
    logic [LC_W-1:0] index;
    for (int k = 1; k <= LANE_CHANNELS; k++) begin
      index = last + LC_W'(k);
      if (wanted[index]) begin
        return {1'b1, index};
      end
    end
    return '0;
  endfunction

  assign pick = first_after(request, previous);

endmodule
