// =============================================================================
// ftr_link_status_if.sv
// Link state and error counters
// =============================================================================

interface ftr_link_status_if;
  import ftr_pkg::*;

  logic                  up;
  logic [          15:0] frames;
  logic [          15:0] crc_errors;
  logic [          15:0] framing_errors;
  logic [          15:0] missing;
  logic [LINK_TOD_W-1:0] tod;

  modport link(
      output up,
      output frames,
      output crc_errors,
      output framing_errors,
      output missing,
      output tod
  );
  modport regs(
      input up,
      input frames,
      input crc_errors,
      input framing_errors,
      input missing,
      input tod
  );
endinterface
