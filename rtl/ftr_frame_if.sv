// =============================================================================
// ftr_frame_if.sv
// Deframed link events to the delay unit
// =============================================================================

interface ftr_frame_if;
  import ftr_pkg::*;

  // receive side
  logic                    rx_delimiter;
  logic [LINK_PHASE_W-1:0] rx_phase;
  logic                    rx_frame;
  logic                    rx_drop;
  logic                    rx_echo;
  logic [  LINK_SEQ_W-1:0] rx_seq;
  ts_t                     rx_t1;
  ts_t                     rx_t4;

  // transmit side
  logic                    tx_delimiter;
  logic [LINK_PHASE_W-1:0] tx_phase;
  logic [  LINK_SEQ_W-1:0] tx_seq;
  logic                    tx_locked;

  logic                    link_up;

  modport link(
      output rx_delimiter,
      output rx_phase,
      output rx_frame,
      output rx_drop,
      output rx_echo,
      output rx_seq,
      output rx_t1,
      output rx_t4,
      output tx_delimiter,
      output tx_phase,
      output tx_seq,
      input tx_locked,
      output link_up
  );
  modport delay(
      input rx_delimiter,
      input rx_phase,
      input rx_frame,
      input rx_drop,
      input rx_echo,
      input rx_seq,
      input rx_t1,
      input rx_t4,
      input tx_delimiter,
      input tx_phase,
      input tx_seq,
      output tx_locked,
      input link_up
  );
endinterface
