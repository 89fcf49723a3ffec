=============================
Fafe-TR Design Description
=============================

.. sectnum::

Fafe-TR has two halves that meet at the timestamp. The timing half (ftr_tlink, ftr_tdelay, ftr_servo,
ftr_tbase) locks a 32.16 timestamp to a headend timing server over one of two timing links. The burst
half (ftr_grant, ftr_ingest, ftr_mf, ftr_pdet, ftr_interp, ftr_ted, ftr_carrier, ftr_rpt) turns each MAC
grant into exactly one report and exactly the granted number of soft symbols, using the timestamp to
place the burst.

Every stream, link and datapath runs on clk at 384 MHz. The APB port runs on pclk, and only the pclk side
of the APB bridge sits in that domain. The burst half is time-multiplexed: one front end serves every
channel, per-channel state lives in context memories indexed by channel, and a two-lane demodulator
replays each burst from its channel's sample ring once the preamble has been found. Nothing in the burst
half searches a RAM, waits on a single request, or backpressures the sample input.

Units and interfaces
====================

The units, their interfaces and their state are listed below. Every interface is a SystemVerilog
interface with modports, defined with its fields in rtl/. Shared widths, fields, enumerations and
constants are in ftr_pkg.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Function
     - Interfaces
     - State and memories
   * - ftr_tlink (per link)
     - Deframer and framer, CRC-32, delimiter stamps, error counters, link state
     - ftr_frame_if, ftr_link_status_if
     - Frame shift registers
   * - ftr_tdelay (per link)
     - Exchange matching, t1 to t4, offset and delay, asymmetry, minimum filter
     - ftr_frame_if, ftr_xchg_if, ftr_ts_if
     - 16-entry t3 table, 16-entry delay window
   * - ftr_servo
     - PI servo, step, acquisition, lock, holdover, failover
     - ftr_xchg_if, ftr_nco_if, ftr_servo_status_if
     - Integrator, state machine
   * - ftr_tbase
     - Timestamp NCO, strobes, anchors, rate boundaries, minislot to sample index conversion
     - ftr_ts_if, ftr_nco_if, ftr_anchor_if, ftr_conv_if, ftr_rate_if
     - Anchor table
   * - ftr_grant
     - Grant queues, snapshots, windows, deadlines, job and report order
     - ftr_win_if, ftr_job_if, ftr_done_if, ftr_conv_if, ftr_rate_if
     - Grant SRAM, pointers per channel
   * - ftr_ingest
     - Sample port, sample counters, sync beats, rings, overflow rule
     - ftr_beat_if, ftr_ring_if, ftr_level_if, ftr_anchor_if
     - Rings in 4 banks
   * - ftr_mf
     - Symmetric 17-tap RRC matched filter
     - ftr_beat_if, ftr_rate_if
     - History context
   * - ftr_pdet
     - 32-symbol correlator, peak tracking, refinement, flags
     - ftr_beat_if, ftr_win_if
     - Correlator history, peak context
   * - ftr_interp (per lane)
     - Scheduler, ring prefetch, Farrow interpolants and derivative
     - ftr_job_if, ftr_ring_if, ftr_farrow_if, ftr_loop_if
     - Demodulator context
   * - ftr_carrier (per lane)
     - CORDIC, initial phase, frequency and gain, derotation, phase tracking, power and MER
     - ftr_farrow_if, ftr_derot_if
     - Carrier context
   * - ftr_ted (per lane)
     - Timing error detectors, timing loop, ranging estimator
     - ftr_derot_if, ftr_loop_if, ftr_sym_if, ftr_sum_if
     - Loop context
   * - ftr_rpt
     - APB bridge, register file, statistics, ranging arithmetic, reports, interrupts
     - ftr_cfg_if, ftr_sum_if, ftr_done_if, status interfaces
     - Register arrays, statistics RAM

Shared helpers sit in rtl/common: the single-port and one-read one-write RAM wrappers, a show-ahead FIFO,
a synchronizer and a pipelined divider. A RAM wrapper keeps arrays of up to 4,096 bits in flops and maps
larger arrays onto tiles of the ASAP7 single-port macro fakeram_256x64. A one-read one-write array is
held twice, in two banks of full depth, and a live value table of one reset flop per address names the
bank that holds each address's newest value. The read goes to that bank and a write in the same cycle
goes to the other, so one read and one write of any addresses complete every cycle. The project
carries its own simulation model of the macro in rtl/common/sim.
RAM contents are never reset. Each per-channel context has a valid bit in a reset flop, and an invalid
context reads as zero.

.. list-table:: RAM wrapper behaviour
   :header-rows: 1

   * - Wrapper
     - Read latency
     - Read and write of one address in one cycle
   * - ftr_ram_sp
     - 1 cycle after a read (en high, we low)
     - Not possible (one port). Read data is not defined after a write cycle
   * - ftr_ram_2p
     - 1 cycle
     - The read returns the old data

The divider computes floor(numerator / denominator) with one quotient bit per stage, so it accepts one
operation per cycle with a latency of QUO_W + 1 cycles. A quotient that does not fit, or a zero
denominator, saturates to all ones and sets the saturated output.

.. include:: design/timing.rst

.. include:: design/front.rst

.. include:: design/pdet.rst

.. include:: design/grant.rst

.. include:: design/demod.rst

.. include:: design/rpt.rst

Budgets
=======

The budgets below hold at full load: 32 channels at 5.12 Msym/s, one 64-symbol grant per 72 symbols
(guards of 0, 0, 0 and 32 symbols in turn, because a minislot is 32 symbols at k = 1), aligned on all
channels, with windows of plus or minus 4 symbols. They are design figures. Measured
figures are in the README with the make target that measured them.

.. list-table:: Load and latency budgets
   :header-rows: 1

   * - Item
     - Figure
   * - Sample load
     - 327.68 Msample/s, 0.853 per cycle, 37.5 cycles per sample per channel
   * - Symbol load
     - 163.84 Msym/s, 0.427 per cycle
   * - Grant rate
     - One per 168.75 cycles on average, aligned grants close their windows within a few cycles
   * - Catch-up
     - Windows close about 2,925 cycles into the burst with about 39 symbols per channel waiting (1,248 in
       all). The two lanes issue about 1.3 symbols per cycle together, so the backlog drains in about
       1,400 cycles, before the burst's last sample at 4,763 cycles
   * - Report latency
     - The last symbol needs raw samples up to 11 after its instant (8 for the MF, 2 for the Farrow, 1 for
       the word pair), 412 cycles at 5.12 Msym/s, plus ring write, issue, datapath, ranging arithmetic
       and queued reports (under 170 cycles). Counted from the last symbol's instant this exceeds 512
       cycles. Counted from the burst's last sample at the port, which trails the last symbol's instant
       by the 8-sample pulse tail, it is about 280 cycles
   * - Stage depth
     - One 16 x 16 multiply (1.5 ns) or one 32-bit add (1.1 ns) per stage at the slow corner
   * - Memories
     - Rings 2.36 Mbit, grant SRAM 32 x 16 entries, MF context 16 kbit, correlator context 32 kbit,
       demodulator contexts about 16 kbit, statistics about 8 kbit
