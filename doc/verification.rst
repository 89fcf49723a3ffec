======================
Fafe-TR Verification
======================

.. sectnum::

Fafe-TR is verified at the top level by one module-based SystemVerilog testbench, ftr_tb_top, which
drives ftr_top through its flat ports only. Bus-functional models stand in for the timing server and
its line transceiver, the channelizer, the MAC, the APB host and the consumers of the symbol and report
streams. Stimulus and expected results are read from a case folder, so the same testbench runs every
top-level test. Expected values come from the Python reference model or from the hand-made case
generator, both written from doc/interface.rst, and never from the RTL.

Testbench structure
===================

The testbench consists of the modules listed below, all in dv/tb/.

.. list-table:: Testbench modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ftr_tb_top
     - Clocks, resets, plusargs, case loading, register programming, timestamp set-up, watchdog and the
       final PASS or FAIL line
   * - ftr_tb_tserver
     - Timing server and line transceiver of one link, one instance per link
   * - ftr_tb_chan
     - Channelizer, plays samples.txt
   * - ftr_tb_grant
     - MAC grant source, plays grants.txt
   * - ftr_tb_apb
     - APB4 requester on pclk with checked read and write tasks
   * - ftr_tb_apb_regs
     - Top of the profile register tests, with ftr_top and ftr_tb_apb only (section `Profile
       registers`_)
   * - ftr_tb_sink
     - AXI4-Stream consumer with random backpressure, one for symbols and one for reports
   * - ftr_tb_scoreboard
     - Report and symbol checks against expect.txt and symbols.txt
   * - ftr_tb_timing
     - Timestamp continuity and strobe checks against strobes.txt
   * - ftr_tb_counts
     - Per-channel grant and report counts for the statistics check
   * - ftr_tb_pkg
     - Clock ratios, register offsets, CRC-32 and number helpers
   * - ftr_tb_file_pkg
     - Reads the data lines of a case file, used by every module that loads one

The clocks and resets are listed below. The clocks are free-running and asynchronous to each other.
No file sets a timescale, so only the ratio of the two periods is fixed.

.. list-table:: Clocks and resets
   :header-rows: 1
   :widths: 16 24 60

   * - Signal
     - Value
     - Use
   * - clk
     - 2,604 time units
     - 384 MHz core clock. All cycle counts in this document are clk cycles
   * - pclk
     - 10,010 time units
     - About 99.9 MHz, with a start phase drawn from the seed. +pclk_half sets another period
   * - rst_n, presetn
     - 16 cycles low at start
     - Released about one pclk cycle apart. rst_n can be pulsed again in mid-case (section
       `Case files`_)

A test runs in these steps:

1. Both resets are applied. The DUT starts from a random state, which the simulator draws from the
   seed for every register and memory of ftr_top.
2. Without a case folder the smoke test runs (section `Test plan`_). Otherwise the case files are read
   and regs.txt is written over APB in file order.
3. The cycle after the last register write is case cycle 0. The channelizer and the grant source start
   playing, and the timestamp is set, either by a software jump or by locking link 0 to the timing
   server.
4. The test waits until the scoreboard has every expected report and burst, then for 4,000 more cycles
   in which nothing else may arrive, and prints its summary.

The plusargs are listed below.

.. list-table:: Plusargs
   :header-rows: 1
   :widths: 26 74

   * - Plusarg
     - Meaning
   * - +case=DIR
     - Case folder. A relative path is tried from the run folder and up to four parent folders
   * - +test=NAME
     - Name in the final line. The default is the last part of +build
   * - +seed=N
     - Seed of the testbench's random numbers (backpressure, pclk phase, jitter)
   * - +timeout_cycles=N
     - Watchdog limit in clk cycles from the start, 2,000,000 by default
   * - +sym_ready=P, +rpt_ready=P
     - Percentage of cycles in which the symbol or report sink is ready, 100 by default
   * - +check_regs
     - Smoke test also checks the reset values of the identification and control registers
   * - +pclk_half=N
     - pclk half period in the units of the clk half period (1,302), 5,005 by default
   * - +reset_access
     - Runs the register access test after resets in place of the smoke test
   * - +unaligned
     - Runs the unaligned address test in place of the smoke test
   * - +verbose
     - Prints every report, with its latency after the burst's last sample and the latency that its
       report-by cycle allows where expect.txt gives both

The last line of every run is ``PASS <test>`` or ``FAIL <test> <n> errors``. Each mismatch is reported
with $error as it is found. The watchdog fails the test and lists what is still missing.

Bus-functional models
=====================

Timing server
-------------

The timing server keeps its own time as a real number of ticks, server_time(c) = base + (c - c0) x
2/75 x (1 + ppm x 10^-6), where c is a local clk cycle. It plays the server and the line transceiver
of one link, so it produces both the bit strobes and their phases.

- Receive side. Bits leave the server every 18.75 / (1 + ppm x 10^-6) cycles and arrive after the
  forward cable delay. Each arrival instant is placed on the 1/64 cycle grid. The strobe is raised in
  the cycle that contains it, with the phase as link_rx_phase. A server frame is started at the first
  bit after each 163.84 ticks (16 us) of server time, and idle fill (0, 1, 0, ...) is sent between
  frames. t1 is the server time of the send instant of the delimiter's last bit.
- Transmit side. Strobes are raised every 18.75 cycles with their phase on link_tx_phase, and
  link_tx_bit is taken at the end of each strobe cycle. The client frame is deframed and checked for
  CRC, type 0x02, a sequence number one above the previous one, and a spacing of 6,144 plus or minus 20
  cycles from the previous frame. t4 is the server time of the delimiter edge plus the reverse cable
  delay. The first frame after start or after a clk reset is not checked for spacing or sequence.
- Echo. Each server frame answers the oldest client frame that reached the server before the frame's
  delimiter was sent, with echo valid set. Without one, echo valid is clear.

The model settings are listed below. They are set from case.txt keys or directly by a test.

.. list-table:: Timing server settings
   :header-rows: 1
   :widths: 24 76

   * - Setting
     - Effect
   * - forward_cycles, reverse_cycles
     - Cable delay in each direction. Their difference in ticks is the value for LINK_ASYMMETRY
   * - ppm
     - Frequency offset of the server against clk
   * - jitter_ticks
     - RMS Gaussian noise added to every t1 and t4
   * - error_percent
     - Chance that a server frame has one bit flipped after the delimiter, which breaks its CRC
   * - line_down
     - While set, no receive strobes are raised (link drop)

A frequency change in mid-case rebases the server clock at that cycle, so server time and the bit
timing stay continuous. Link 1, where a case uses it, serves the same server time as link 0 over its own
cable.

Channelizer
-----------

The channelizer plays samples.txt. Each beat is presented in its own case cycle and held for exactly
that cycle. It never waits for s_sample_tready, and it keeps playing through a clk reset as a real
channelizer would. In every cycle s_sample_tready must equal rst_n. A low tready out of reset or a
high tready during reset is an error.

Grant source
------------

The grant source offers the grants of grants.txt in file order, each at or after its cycle, and holds
tvalid and the descriptor until the grant is taken in a cycle with tready and rst_n high. s_grant_tready
high while rst_n is low is an error. A grant whose cycle is the first cycle after a mid-case clk reset
must be taken in that cycle.

APB requester
-------------

The APB requester runs the setup and access phases on pclk with pprot zero and all strobes set on
writes. The write and read tasks fail the test on PSLVERR, on unknown read data, and on a transfer
without PREADY within 2,000 pclk cycles. read_expect compares under a mask.

Sinks
-----

Each sink drives tready high in a programmable percentage of cycles, drawn at random. It checks the AXI4-Stream rules: tvalid and the payload (tdata, tuser, tlast) must be stable
until the transfer, tvalid must not be unknown out of reset, and tvalid must be low in every cycle that
follows a clock edge with rst_n low.

Case files
==========

A case is a folder. Cases are committed under dv/tests/cases/, and the first line of each file names
the script that wrote it, the reference model's make_case.py, dv/tb/hand_cases.py, dv/tb/stress_cases.py,
dv/tb/probe_cases.py, dv/tb/fault_cases.py, dv/tb/demod_cases.py or dv/tb/jump_cases.py. The model can
also write cases under build/. Numbers are decimal unless the
column says hex, and lines that start with # are comments.

.. list-table:: Case files
   :header-rows: 1
   :widths: 16 84

   * - File
     - Lines
   * - case.txt
     - ``key value``, keys as in the table below
   * - regs.txt
     - ``<address hex> <data hex>``, APB writes in order
   * - samples.txt
     - ``<cycle> <channel> <i> <q> <sync>``, one beat per line in strictly increasing cycle order, I and Q
       signed 16-bit
   * - grants.txt
     - ``<cycle> <channel> <tag> <minislot> <length> <class> <profile> <window>``, offered at or after
       the cycle, in file order
   * - expect.txt
     - ``<channel> <tag> <flags hex> <mask hex> <offset> <tolerance> <symbols> [<report by>
       [<last sample>]]``, in grant order per channel. The optional columns are the case cycle by
       which the report must have been taken and the case cycle in which the burst's last sample was
       presented
   * - symbols.txt
     - ``<channel> <tag> <n> <i> <q> <tolerance>``, optional expected soft symbols (n from 0), the
       tolerance a distance. A tolerance of -1 leaves the symbol to its burst's RMS bound at any Es/N0
   * - model_symbols.txt
     - ``<channel> <tag> <n> <i> <q> <tolerance> <held>``, optional soft symbols of the reference
       model's float receiver on the same samples, for the symbols that symbols.txt lists. held is 1
       for the first min(PRE_LENGTH, length) symbols of the burst
   * - fields.txt
     - ``<channel> <tag> <cfo> <tolerance> <power> <tolerance> <mer> <tolerance>``, optional expected
       report values of found bursts. cfo is in 2^-20 cycle per symbol, the power and MER tolerances
       are in 1/256 dB, and a tolerance of -1 leaves the value unchecked
   * - strobes.txt
     - ``sym|minislot <channel> <first> <last> <k|M>``, optional case cycles in which a strobe is
       checked, with the rate k or the minislot shift M in effect
   * - events.txt
     - ``<cycle> <event> [<value> ...]``, optional timing and reset events in case cycle order (section
       `Timing and reset events`_)
   * - flagged.txt
     - ``<channel> <tag> <flags hex>``, optional grants whose report may carry one of these flags in
       place of the report of expect.txt, where the specification leaves the outcome free. Every line
       must name a grant of expect.txt

The keys of case.txt are listed below. Keys that the testbench does not use (channels, seed, rolloff,
k_<ch>) describe the case for the reader and the model. The model's ranging case adds
rms_limit_symbol, model_rms_symbol and symbol_ticks (ticks per symbol of its one rate).

.. list-table:: case.txt keys
   :header-rows: 1
   :widths: 22 14 64

   * - Key
     - Default
     - Meaning
   * - ts_start
     - 0
     - Timestamp tick at case cycle 0
   * - time_source
     - jump
     - ``jump`` sets the timestamp by software, ``link`` locks it over link 0, ``free`` makes no
       jump and starts the case when the free-running timestamp reaches ts_start
   * - link1_late
     - 0
     - 1 holds link 1's receive strobes off from the start until a link_up event (link only)
   * - lock_cycle
     - 600000
     - Case cycle by which ts_locked must be high (link only). ts_locked's first rise is printed
   * - cable_ns
     - 1000
     - Cable delay in each direction (link only)
   * - jitter_ps
     - 0
     - RMS noise on t1 and t4 (link only)
   * - cable_reverse_ns
     - cable_ns
     - Cable delay from the block to the server (link only)
   * - links
     - 1
     - 2 starts link 1 as well (link only)
   * - cable1_ns, cable1_reverse_ns
     - 1000, cable1_ns
     - Cable delays of link 1
   * - ppm_milli
     - 0
     - Server frequency offset in 0.001 ppm (link only)
   * - frame_error_percent
     - 0
     - Chance of a CRC error in each server frame (link only)
   * - lock_tolerance_ps
     - 2000
     - Largest timestamp error at lock_cycle (link only)
   * - measure_exchanges
     - none
     - Exchange periods after lock_cycle over which the RMS timestamp error is measured
   * - rms_limit_ps
     - 500
     - Largest RMS timestamp error over measure_exchanges
   * - link_down_cycle, link_down_cycles
     - none
     - Link drop: no receive strobes from this case cycle for this many cycles
   * - down_frames
     - 4
     - DOWN_FRAMES as programmed. ts_holdover must be high DOWN_FRAMES + 2 frame periods into a drop
   * - reset_cycle
     - none
     - First case cycle of a mid-case clk reset
   * - reset_length
     - 16
     - Cycles that rst_n stays low
   * - esn0_db
     - noise-free
     - Es/N0 of the case in dB, or inf. Below 60 dB the soft symbols are checked per burst, and from
       60 dB on those with the tolerance -1
   * - soft_e0
     - none
     - e0 of the burst RMS bound, the largest of the bursts that the bound holds, written by the
       case builders. A case that holds a burst to the bound must give it
   * - apb_wait_limit
     - 2000
     - pclk cycles after which the APB requester gives up on PREADY, raised where a read is
       expected to stall so that its wait is measured
   * - sync_slips_<ch>
     - 0
     - SYNC_SLIP count of the channel at the end, for a case whose channelizer slips

Every case places its timestamps on one timeline. The timestamp in case cycle c is

   ts(c) = ts_start + 2c/75 ticks

and a beat or grant with cycle c is presented in case cycle c. With ``time_source jump`` the testbench
reads ts_tick and ts_frac in the cycle before case cycle 0 and writes JUMP_LO, JUMP_HI and JUMP_CMD with
the difference. By case cycle 1,500 the timestamp must lie within 4/65536 tick of the timeline. No beat
or grant may be placed before case cycle 1,500. With ``time_source link`` the server time follows the
timeline, and the servo must pull the timestamp onto it. Beats and grants are placed after lock_cycle.

A mid-case clk reset follows the outcome of the specification: queued grants are dropped without a
report, registers return to their reset values and the timestamp restarts at zero. After rst_n rises the
testbench writes regs.txt again and jumps the timestamp back onto the timeline, which is checked 1,500
cycles later. expect.txt lists only the reports that must leave, so a case must not have a burst in
flight when the reset starts.

Timing and reset events
=======================

The events of events.txt run in their case cycle, one after another. The events are listed below.

.. list-table:: Events
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Action
   * - link_down l, link_up l
     - Stops or restarts the receive strobes of link l
   * - server_ppm f
     - Sets the frequency offset of both servers to f/1,000 ppm
   * - jump a
     - Software jump by a/65536 tick. The case timeline moves by the same amount, and the timestamp
       must be on it 1,500 cycles later
   * - expect s v
     - ts_locked (s = 0), ts_holdover (1), ts_active_link (2), ACTIVE_LINK of STATUS read over APB
       (3) or UP of LINK_STATUS of link 0 or 1 read over APB (4, 5) must equal v
   * - reference p
     - Phase error in ps that later watches expect, for a link whose asymmetry is left out of its
       register
   * - watch n m r
     - Prints the phase error against the server once per exchange period for n periods. The largest
       deviation from the reference must not exceed m ps and its RMS must not exceed r ps (0 leaves a
       limit unchecked)
   * - irq m v
     - Reads IRQ_STATUS and compares it with v under the mask m, checks irq against IRQ_STATUS and
       IRQ_ENABLE, clears the masked bits, and checks that they read zero and irq follows
   * - link_check l
     - LINK_STATUS of link l must read up, and LINK_CRC_ERRORS and LINK_FRAMING_ERRORS zero
   * - clk_reset n a
     - clk reset of n cycles with an ID read, started two cycles into the reset (a = 1) or in the first
       pclk cycle after it (a = 0), then regs.txt and the jump onto the timeline again
   * - pclk_sweep n
     - n writes of a scratch register, each cut by a two-cycle pclk reset at one of the first eight
       pclk edges of the transfer, each followed by a read in the first pclk cycle after presetn rises
   * - pclk_jump_sweep n a
     - As pclk_sweep, on JUMP_CMD with a jump amount of a/65536 tick
   * - clk_apb_sweep n
     - n writes of the scratch register, write i meeting a 4-cycle clk reset i clk cycles after its
       setup phase, then regs.txt and the jump onto the timeline again
   * - write a d
     - APB write of d to address a, both in hex, which must be answered without PSLVERR. Writes of
       one cycle run in file order
   * - watch_change n c
     - The phase error against the server must not change by more than c ps from one exchange period
       to the next over n periods
   * - watch_locked n m
     - In every cycle of the next n exchange periods in which ts_locked is high, the phase error less
       the reference must not exceed m ps. ts_locked must be high in at least one of them
   * - pclk_reset n
     - presetn low for n pclk cycles between transfers, then an ID read in the first pclk cycle
       after it rises, which must be served
   * - stall s n
     - Holds tready of the symbol sink (s = 0) or the report sink (s = 1) low for n cycles from the
       next clock edge. The event does not wait for the stall to end
   * - apb_poll e f n
     - Reads registers back to back until case cycle e, beside the other events (section
       `Statistics and interrupts`_)

The scratch register is CHAN_CALIBRATION of the last channel, which the hand-made cases do not use.
The reset events check the outcomes of doc/interface.rst and doc/registers.rst as follows.

- An ID read started two cycles into a clk reset ends with PSLVERR if the reset lasts 18 pclk cycles or
  more beyond its start, and is served with the right data if it lasts 12 or fewer. An ID read in the
  first pclk cycle after a clk reset is served.
- In a case locked over a link, a clk reset is released with a receive strobe of link 0 in its first
  cycle. The link must come up again and the servo lock again.
- During a clk reset link_tx_bit is 0 from the second clock edge of the reset on. The sinks, the
  channelizer and the grant source check the stream handshakes in every cycle.
- A write cut by a pclk reset leaves the old or the new value, and a completed one the new value. A cut
  JUMP_CMD moves the timestamp by the jump amount or not at all. Every read in the first pclk cycle
  after presetn rises is served. pready must be low while presetn has been low for two pclk edges.
- Each write of clk_apb_sweep is followed by a read of the scratch register, repeated once if it is
  refused with PSLVERR, and a read of ID. A write answered PSLVERR must leave the reset value and
  must not be followed by a refusal. A write answered OKAY must read back, unless the clk reset was
  seen after its answer or the next read is refused. A write whose reset was seen three pclk cycles
  or more before its answer must end with PSLVERR or read back. The clk side sees the reset at the
  first clk edge with rst_n low. The outcome of every write is printed.

Statistics and interrupts
=========================

After the drain of every case, every statistics counter of every channel is read over APB, low word
first. ftr_tb_counts counts at the ports what each counter counts: grants taken, reports taken, and
reports with found, no energy, collision and truncated set, all cleared by a clk reset. The counters
must equal these counts. OVERFLOW must read zero and is compared only when no report was truncated.
SYNC_SLIP must equal the channel's sync_slips_<ch> key, zero unless the case's channelizer slips.

IRQ_STATUS is then read. SYNC_SLIP must be set exactly when a sync_slips_<ch> key is nonzero, and
OVERFLOW must be clear when no report was truncated. In a
case without a link and without events, JUMP must be set by the software jump and LOCK, UNLOCK,
HOLDOVER, FAILOVER and LINK_DOWN must be clear. The link events are checked by irq events during the
case.

The apb_poll event reads registers under traffic. It takes the channels f to f + n - 1 in turn, and
for each reads the low and high word of OVERFLOW followed by one of ID, STATUS, TS_LO with TS_HI, or
GRANTS. Every read must be answered within the register access time of doc/interface.rst (section
Register access time), measured as it states, with the longer bound for statistics low words and the
shorter one for every other register. An OVERFLOW count must never fall, ID must read its value, and
GRANTS must equal the grants taken at the port when none was taken during the read. After a case
with this event, every channel with a truncated report and no deadline report must have a nonzero
OVERFLOW, and the OVERFLOW bit of IRQ_STATUS must be set. The run prints the number of reads, those
over the bound and the longest wait.

Timestamp checks
================

ftr_tb_timing samples ts_tick and ts_frac in every cycle out of reset. Once the time source is set
(case cycle 1,500, or lock_cycle over the link), the advance per cycle must lie between 1,618 and
1,877/65536 tick, which is 2/75 tick plus or minus the full correction range and one unit of
truncation. A larger or negative step is a jump and fails the test outside a commanded jump, a reset
and the sweeps. This is the check that the timestamp is monotonic and its fraction continuous.

In each cycle of a strobes.txt window, sym_strobe[c] must be high exactly when the timestamp crossed a
multiple of 2^k ticks since the previous cycle, and minislot_strobe[c] exactly when it crossed a
multiple of 2^(6+M) ticks. Both are computed from the timestamp outputs of the same two cycles. Cycles
with a jump and the 1,500 cycles after a commanded jump are not checked. The hand-made cases open a
channel's symbol window 1,000 cycles after its first grant, and leave out 3 cycles either side of a
rate boundary.

Scoreboard rules
================

Every report and every symbol taken by a sink is checked at once.

- Reports. The report is matched to the oldest outstanding expected report of its channel. The tag must
  be equal, the flags must be equal under the mask, and bits 127:112 must be zero. When the expected
  flags have found set under the mask, the offset must be within the tolerance, and cfo, power and
  MER must lie within the tolerances of fields.txt where it lists the report. Power is compared as
  10 log10 of the ratio. A report of a channel with nothing outstanding is an error.
- Symbols. A symbol with first set opens a burst, which is matched to the oldest outstanding expected
  burst of its channel (expected reports with a nonzero symbol count, in the same order). Every symbol
  must carry the burst's tag, first must be set on the first symbol only, and tlast must be set on
  exactly the symbol whose count equals the expected number. A symbol without an open burst is an
  error.
- Soft symbols. From 60 dB on, and in a case without esn0_db, a symbol listed in symbols.txt must lie
  within its tolerance of the listed point, as a distance in the I/Q plane. Below 60 dB the tolerance
  is not applied. The RMS distance of a burst's listed symbols from their points must instead be at
  most the bound B(N) of doc/interface.rst (Verification bounds), computed from esn0_db, soft_e0 and
  the number N of listed symbols. The case builders list the symbols of a burst whose data ELD or
  MELD track with the tolerance -1 from 60 dB on, and B(N) then holds those symbols alone. The run
  prints the largest distance from a point and the burst with the largest ratio of RMS to bound.
- Model soft symbols. A symbol listed in model_symbols.txt must also lie within its tolerance there
  of the float receiver's soft value. The run prints the largest distance over the held preamble
  symbols and over the later ones.
- Report time. Where expect.txt gives a report-by cycle, a later report is an error. The check is
  off when the report sink is throttled, and the run prints the smallest margin seen. Where it also
  gives the last-sample cycle, the run prints the worst report latency (the report cycle less the
  last-sample cycle) and the latency of the report with the smallest margin, each with the latency
  that its report-by cycle allows.
- Flagged grants. A report of a grant in flagged.txt that carries one of its listed flags is taken
  in place of the expected report, and its flags, offset and values are not compared. A report with
  late, early, unanchored or invalid set then also removes the grant's expected burst. Soft-symbol
  misses of such a grant's burst are held until its report, and count as errors only when the
  report carries none of the listed flags. The run prints how many reports were taken this way.
- End. Reports, bursts and open bursts still outstanding at the end are errors.

Order between channels is not checked, because the specification leaves it free. The offset errors of
all found reports are summed, and the run prints their mean and RMS in 1/256 tick. Where case.txt gives
rms_limit_symbol, the run also prints the RMS in symbols beside model_rms_symbol and the limit, and an
RMS above the limit is an error.

The hand-made cases give a report-by cycle and the last-sample cycle for found data bursts at k = 1 only. It is 512 cycles after the
presentation of the burst's last sample, the first sample at or after 8 samples past the centre of
its last symbol. At lower rates those 8 samples alone last longer than 512 cycles, so no bound is
given there.

The hand-made cases use the bounds of the specification for a burst at Es/N0 of 20 dB or more. The
offset tolerance is 0.05 symbol (12.8 x 2^k in 1/256 tick) and the symbol tolerance is 819, which is 0.1
of the unit point. A burst whose data ELD or MELD track lists its symbols with the tolerance -1 and is
held to B(N) with e0 = 0.05 instead (four_channels, profile_snapshot and store_snapshot).

Test plan
=========

Hand-made cases
---------------

Every case expects a symbol whose read span crosses a rate boundary of its channel to be zero, with
truncated and boundary set, as doc/interface.rst (Symbols at a rate boundary) requires. A symbol in
the one-sample band around a limit is not listed, and a flag that only such symbols decide is masked.
Besides rate_reach and rate_reach_early this changes the expectations of rate_guard, rate_cap,
strobes, profile_snapshot, store_snapshot, stress_jump, jump_rate_drop, reset_coef_boundary and
stress_reset_full, whose bursts next to a boundary read across it.

The hand-made cases are written by dv/tb/hand_cases.py (``python3 dv/tb/hand_cases.py``). Each burst is
a QPSK burst without noise: the 32-symbol reset preamble, then random QPSK data, shaped with the
root-raised-cosine pulse of the profile's coefficient set at 2 samples per symbol. A unit symbol leaves
the matched filter at 8192, so the input RMS is 4096 per component. The preamble store and the
coefficient sets keep their reset values. Every profile that a case uses is written with the ranging
constants of its preamble and coefficient set, PROF_START included. In profile_snapshot coefficient set
1 is written at half its reset values, the preambles of two bursts start at store symbols 32 and 64,
and one burst carries BPSK data. SYNC_SHIFT is 5 in every case.

.. list-table:: Hand-made cases
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Content
   * - one_k1_jump
     - Channel 0 at k = 1, latency 3.5 ticks, calibration 100/256 tick. One data grant, burst 1.3 symbols
       late. Software jump
   * - one_k6_link
     - Channel 0 at k = 6, latency 40 ticks, calibration -300/256 tick. Timestamp locked over link 0 with
       1 us of cable. One data grant, burst 0.8 symbol early
   * - four_channels
     - Channels 0 to 3 at k = 1, 2, 4 and 6, profiles 0, 1, 3 and 5 with coefficient sets 0, 1, 2 and 0
       and detectors ZCD, ELD, MMD and MZCD. Two grants on channels 0 and 1, one on the others
   * - ir_empty
     - Initial-ranging window of 48 symbols at k = 2 with no burst. Expected no energy, found clear, 40
       symbols. Out of window is not compared
   * - ir_double
     - Initial-ranging window of 48 symbols at k = 2 with two bursts, +21.25 symbols at full level and
       -23.5 symbols at 0.85. Expected found and collision, the offset of the stronger burst
   * - reset_mid
     - Channel 0 at k = 1 with two grants queued. A 24-cycle clk reset drops them. A grant offered in the
       first cycle after the reset is reported unanchored with no symbols. A later grant is found. The
       channelizer raises no sync from the reset until the registers have been written again and the
       jump back onto the case timeline has been answered, with a margin, so the channel is anchored
       again in the case's time scale and SYNC_SLIP stays 0
   * - rate_switch
     - Channel 0 with three grants: k = 1 (set 0), k = 2 (set 1) 8 symbols after the first burst's last
       granted symbol, and k = 1 again 16 symbols after the second. The channelizer changes rate at the
       boundary of the rate change rule and flags the first sample of each new rate with sync
   * - wrap
     - Channel 0 at k = 2 with a grant whose expected start is tick 0, so its window straddles the 2^32
       tick wrap, and a second grant after the wrap
   * - link_stress
     - No bursts. Link 0 with 50 us of cable, 200 ns of asymmetry (programmed in LINK_ASYMMETRY), 2 ns RMS
       stamp noise, a 20 ppm server and 2% corrupted server frames. Lock by 512 exchange periods, RMS
       error over the next 1,024 within 500 ps, then a drop of 10 frame periods into holdover
   * - failover
     - Links 0 and 1 locked by case cycle 1,000,000. Link 1 has 4 ns of asymmetry left out of its
       register, so its view of the server is 2 ns off. Link 0 drops with periodic-ranging grants at
       k = 2 every 12,000 cycles across the failover, and link 1 drops 100 exchange periods later with
       the same grants across the holdover entry. In the holdover the server frequency moves by 3 ppm.
       Link 1 returns after 100 exchange periods, and from 200 periods later the RMS phase error against
       link 1's view must be within 500 ps (R2-4). The interrupts LOCK, FAILOVER, LINK_DOWN and HOLDOVER
       are read and cleared
   * - jump_queued
     - Channel 0 at k = 1. A software jump of +2,048 ticks at case cycle 20,000 with two grants queued
       before it whose minislots are in the new time scale, and one grant accepted after it
   * - jump_open, jump_open_back
     - Channels 0 and 1 at k = 1. A software jump of +4,096 ticks (jump_open) or -4,096 ticks
       (jump_open_back) at case cycle 30,000, 96 ticks before the expected start of channel 0's burst,
       while its window is open, and 160 ticks into channel 1's 128-symbol burst, which is being
       demodulated. Both bursts keep their sample positions and are reported found with every symbol
   * - strobes
     - Channels 0 to 5 at k = 1 to 6 with M = 0 to 3, channel 6 changing from k = 5 to 6 and channel 7
       from k = 2 to 1 at the minimum guard. Grants of 40 symbols without bursts, reported with no
       energy
   * - clk_reset
     - Channel 0 at k = 1. A 24-cycle clk reset while burst 0x92 is in its window and 0x93 is queued,
       with a grant and a sample beat in the first cycle after the reset. Then a 24-cycle and a 200-cycle reset with an ID
       read started inside each
   * - pclk_reset
     - Channel 0 at k = 1 with three bursts, 16 scratch register writes cut by pclk resets during the
       first burst, and 16 cut JUMP_CMD writes of 64 ticks after the last one
   * - link_reset
     - No bursts. Locked over link 0 by case cycle 1,000,000, then a 24-cycle clk reset released with a
       receive strobe in its first cycle. Link 0 must be up without errors 10 exchange periods later,
       and the servo locked again 1,000,000 cycles after the reset, with LOCK set in IRQ_STATUS
   * - apb_clk_reset
     - No traffic. 48 scratch register writes, write i meeting a 4-cycle clk reset i clk cycles after its
       setup phase (DR-8)
   * - rate_guard
     - Channel 0 changes from k = 5 (set 0) to k = 6 (set 1) and back at the minimum guard of 8
       symbols. Channel 1 has an initial-ranging grant at k = 2 (window of 32 symbols, modem 10 symbols
       late), then a data grant at k = 1 whose window starts 8 symbols after the latest end of the first
       burst (R2-2). The boundary back to k = 5 lies on the latest end of 0xB2, 2 samples past the
       expected start of 0xB3, so the window of 0xB3 is cut. Its burst is 1.7 symbols late, after
       the cut, and is expected found with out of window and its offset, fields and symbols
   * - rate_cap
     - Channel 0 at k = 6 (set 0), then a grant at k = 1 whose window of -20 to +4 symbols starts 24
       ticks after the first burst's latest end, which lies on the 32-tick grid. The midpoint rounds
       to 8 ticks past that window start, so the boundary is capped on the latest end and the window
       is not cut. The burst lies 6 samples into the window. Symbol strobes are checked across the
       boundary
   * - rate_reach
     - Four channels, each with A at k = 3 (64 symbols, window of plus or minus 8 samples) and B one
       guard of 8 symbols of k = 3 later, at k = 2 with set 1 or at the same rate with another set. A
       arrives 5 samples late, at its last window position or on time. The symbols of A whose read
       span reaches the boundary are expected zero, with truncated and boundary set, and every B is
       found
   * - rate_reach_early
     - k = 1 to 6 and k = 3 to 2 with the boundary on the cap, and B at its first window position or
       on time. B's first symbols, whose filter and interpolator spans reach back over the boundary,
       are expected zero with truncated, boundary and out of window set, and A's last symbols at the
       upper limit
   * - sync_shift_max
     - Channel 0 at k = 1 with SYNC_SHIFT written as 31, which is taken as 30. The channel's one sync
       beat lies at tick 0x4000_0000, halfway between two multiples of 2^31, and two grants follow it
   * - rate_idle
     - Channel 0 at k = 1 (set 0), then about 1 ms later a grant at k = 2 (set 1) accepted 800 ticks
       before its window, when the midpoint between the two grants lies in the past. The channelizer
       switches NOTICE after the grant's acceptance cycle
   * - profile_snapshot
     - Channel 0 at k = 1 with grant 0xD1 (coefficient set 0) followed at the minimum guard of 8
       symbols by 0xD2 (set 1 at half gain, so a symbol filtered with the wrong set misses the symbol
       bound by far). Profile 2 is rewritten 50 samples after the expected start of initial-ranging
       grant 0xD3 (window of 32 symbols, modem 10 symbols late at -9 dB), while its window is open and
       40 samples before its peak position is complete. Channel 1 has a BPSK burst 0xE1 of 96
       symbols, and profile 3 is rewritten at its window close (preamble, window, loop and ranging
       constants) and 1,200 cycles later (mode). Grant 0xE4 of profile 3 is accepted before the writes and queued
       behind 0xE3 (profile 4), so it reaches the head after them. Its burst is 3 symbols late,
       inside the window of 4 symbols that it keeps and outside the new window of 2. Grants 0xD4 and
       0xE2 are offered 600 cycles after the writes (DR-7)
   * - store_snapshot
     - As profile_snapshot, with preamble store words 0 and 1 rewritten together with profile 2 while
       the window of 0xD3 is open. The reference of 0xD3 (store symbols 0 to 31) becomes store
       symbols 96 to 127, which no later grant uses
   * - mu_wrap
     - Channel 0 at k = 1 and channel 1 at k = 3, Es/N0 40 dB, grants 400 samples apart, which leaves
       a guard of at least 32 symbols at k = 1. For a data window [s, e) of preamble
       start positions, bursts start at s - 1 + 0.97, s + 0.97, e - 3 + 0.97 and e - 2 + 0.97 samples,
       so mu is just below 1 at both window edges. The peaks at s and e - 1 are flagged out of window
   * - contention
     - Channel 0 at k = 2, Es/N0 30 dB, PDET_SHIFT 7, initial-ranging slots of 32 symbols: empty, two
       bursts 20 symbols apart (R2-5), two bursts 3 symbols apart, and a second burst 6 dB down.
       Channel 1 has two bursts 3 symbols apart in a data window of plus or minus 4 symbols
   * - carrier_pre64
     - PRE_LENGTH 64 (ranging preamble, then store symbols 32 to 63), grants of 96 symbols, three per
       channel. PROF_START differs from PROF_RANGING
   * - carrier_pre256
     - PRE_LENGTH 256, the longest, grants of 288 symbols, two per channel, carrier offsets drawn from
       plus or minus 0.0025 cycle per symbol
   * - carrier_pre34
     - PRE_LENGTH 34, grants of 64 symbols, three per channel. The shortest preamble whose PROF_START
       differs from PROF_RANGING
   * - carrier_data1
     - PRE_LENGTH 32, grants of 33 symbols (one data symbol after the preamble), four per channel
   * - carrier_pre_only
     - PRE_LENGTH 32, grants of 32 symbols (preamble only), four per channel
   * - carrier_short
     - PRE_LENGTH 32, grants of 24 and 21 symbols, shorter than the preamble, three per channel
   * - short_ranging
     - The reset values of profile 0 with PEAK_THR 96, Es/N0 = 40 dB, grants of 16 to 31 symbols on
       16 channels, each length 16 times with the peak at every 1/16 sample and carrier offsets drawn
       from plus or minus 0.008 cycle per symbol. Flags and offsets only
   * - carrier_miss
     - PRE_LENGTH 32, ENERGY_THR 32. Grants without a burst, each followed by a found burst on the same
       channel: channel 0 has 64 (empty), 64, 40 (empty) and 48 symbols, channel 1 has 64, 64 (empty)
       and 64. Noise alone is reported with found and no energy clear
   * - carrier_deadline
     - Channel 0 (PRE_LENGTH 32, 64-symbol grants) stops delivering samples at symbol 44 of its second
       burst, in the data, and channel 1 (PRE_LENGTH 64, 96-symbol grants) at symbol 48 of its second
       burst, in the held preamble, both after the window close. Each has a third grant that gets no
       sample. Channels 2 and 3, in the same lanes, keep receiving bursts until after both deadlines.
       The cut bursts are expected found, truncated and deadline with their offsets, and the third
       grants truncated and deadline without found, with no energy and out of window not compared
   * - carrier_lanes
     - All 32 channels, two grants each with aligned windows. Grant lengths cycle through 33, 40, 48
       and 64 symbols with the channel number, so the held preambles of the 16 channels of a lane end
       at different times while other channels are still in their start pass. Es/N0 is 40 dB
   * - carrier_start_unused
     - Channel 0 with PRE_LENGTH 32 and 64-symbol grants, channel 1 with PRE_LENGTH 33 and 33-symbol
       grants, three each. PROF_START of both profiles holds 0x7FFF0001 (START_SLOPE 1/64, START_OFFSET
       nearly 32 samples), which the block must ignore at these lengths
   * - carrier_store_wrap
     - Preambles past the end of the store. Channel 0 takes PRE_OFFSET 1000 with PRE_LENGTH 64 and
       96-symbol grants, so the correlator's reference and the held preamble both continue at store
       symbol 0, and channel 1 takes PRE_OFFSET 1016 with PRE_LENGTH 32 and 64-symbol grants
   * - pre_over256
     - PRE_LENGTH 300, past the specification's 256, with grants of 320 and 40 symbols. Only the flags of
       grants reported at once are compared (all clear), because no bound applies to such a grant's
       values, and no soft symbol or report field is listed

Every hand-made case writes fields.txt for its found bursts of one arrival. A hand-made burst has no
carrier offset, so cfo must be 0 within 2^-10 cycle per symbol (1,024). The expected power is that
of the reference model's float receiver over the case's own files, checked within 0.5 dB. The
model's MER is written but not checked. Without noise it measures only the residual error of each
receiver, where the two implementations differ by design, and the MER bound is checked by the model
cases, which carry noise.

In profile_snapshot each burst is sent with the profile values that its grant must take by the
snapshot rule of doc/interface.rst (Registers). Grants 0xD3 and 0xE1 take the values of regs.txt,
0xD4 and 0xE2 those of the timed writes, and 0xE4 the window of regs.txt with every other field of
the writes. The writes move the preamble offset from 0 to 32 on profile 2 and to 64 on profile 3,
and change the detector, the loop gains and the ranging constants that go with the new preamble and
detector. They also change profile 3 from BPSK to QPSK and its window from 4 to 2 symbols, and raise
ENERGY_THR of profile 2 from 256 to 40,000. A grant that correlates with the wrong preamble is not
found, a BPSK burst demodulated as QPSK leaves the symbol bound within a few data symbols, 0xD3 with
the new ENERGY_THR is flagged no energy, and 0xE4 with the new window is not found.

The new ENERGY_THR lies between the window energies of 0xD3 (15,567) and 0xD4 (129,606), as printed
by ``python3 dv/tb/hand_cases.py profile_snapshot``. The script computes them from doc/interface.rst in the same way as the collision ratio of the
contention case, as the sum of I^2 + Q^2 over the 32 correlator samples of the best position, and
refuses a threshold within a factor of 1.5 of either. The power of 0xD4 and 0xE2 is computed by the
reference model with their new values under a spare profile number, so fields.txt does not depend on
how the model treats a write during a case. The power of a burst filtered with set 1 is scaled by
1/4.

The cases failover, jump_queued, clk_reset and pclk_reset write no symbols.txt, because they check the
timing and reset outcomes and leave the soft symbols to the burst cases. carrier_deadline lists no soft
symbols and no report fields for the same reason. Their symbol counts, tags, flags and offsets are
checked.

The cases mu_wrap, contention and carrier_* are built by hand_cases.py through the reference model's
case builder, so their noise, expected flags and fields.txt come from the model and ``make model-test``
checks them with the float receiver. The offset bound holds for a single burst, so a slot with two
bursts is only checked to have taken the stronger one, with a tolerance of half the distance between
them. The collision flag of such a slot is not taken from the model, which ignores the correlator's
8-bit samples and the overlap of the bursts. hand_cases.py computes it from doc/interface.rst instead:
the samples pass the matched filter by its formula, are narrowed by PDET_SHIFT with saturation and are
correlated with the reference at every window position, and the flag is set when the best position
at least 4 samples from the main peak exceeds COLLISION_THR. The generator refuses a slot whose ratio
lies within 0.1 of the threshold.

The carrier_* cases cover the grant and preamble shapes at which the demodulator's carrier start and
held preamble change their behaviour. Except where the table says otherwise, each has channels 0 and 1
(one per demodulator lane) at k = 1 and Es/N0 = 30 dB with profile 0 (ZCD, coefficient set 0, the
model's ranging preamble from store symbol 0). Every burst has its own carrier phase and a carrier
offset drawn from plus or minus 0.002 cycle per symbol, and its peak lies 0.25 to 0.75 sample off the
sample grid, where the correlator's refinement error is largest. Offsets lie within plus or minus 3
symbols of the expected start. Every soft symbol is checked, preamble included.

Tests
-----

The top-level tests are listed below. Their lines in dv/tests.list have the form
``name status ftr_tb_top dv/tb/ftr_tb.f ftr_top seed plusargs``, except that the top of top_prof_start
and top_prof_start_reduced is ftr_tb_apb_regs.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 20 30 50

   * - Test
     - Plusargs
     - Checks
   * - smoke
     - none
     - Reset, a read of ID, 2,000 idle cycles without tvalid, irq or ts_locked
   * - smoke_regs
     - +check_regs
     - As smoke, and the reset values of ID, VERSION, BUILD, CTRL, STATUS, BURST_CTRL and LINK_CTRL
   * - top_k1
     - +case=dv/tests/cases/one_k1_jump
     - One channel end to end at k = 1, DR-3 with latency and calibration set
   * - top_k6_link
     - +case=dv/tests/cases/one_k6_link
     - One channel end to end at k = 6 with the timebase locked over link 0
   * - top_four
     - +case=dv/tests/cases/four_channels
     - Interleaved channels at different rates, profiles and coefficient sets
   * - top_ir_empty
     - +case=dv/tests/cases/ir_empty
     - Empty contention slot
   * - top_ir_double
     - +case=dv/tests/cases/ir_double
     - Doubly occupied contention slot
   * - top_backpressure
     - +case=dv/tests/cases/four_channels +sym_ready=30 +rpt_ready=20
     - Symbol and report sinks stall during the bursts
   * - top_reset
     - +case=dv/tests/cases/reset_mid
     - clk reset in mid-traffic, a grant in the first cycle after it (DR-6)
   * - top_rate_switch
     - +case=dv/tests/cases/rate_switch
     - Rate and coefficient set change at the minimum guard, both directions (DR-2)
   * - top_wrap
     - +case=dv/tests/cases/wrap
     - Window straddling the timestamp wrap
   * - top_link_stress
     - +case=dv/tests/cases/link_stress
     - Lock, phase error, frame errors and holdover at the top level. The first step is made with
       about six requests in flight, as in DR-4
   * - top_failover
     - +case=dv/tests/cases/failover
     - Failover and holdover entry during ranging bursts without a step in the timestamp, return of a
       link after holdover without a kept bias, timing interrupts
   * - top_jump_queued
     - +case=dv/tests/cases/jump_queued
     - Commanded jump at the top level with grants queued across it, strobes across the jump
   * - top_jump_open
     - +case=dv/tests/cases/jump_open
     - Forward jump with one window open and one burst in demodulation. Neither deadline is reached
   * - top_jump_open_back
     - +case=dv/tests/cases/jump_open_back
     - Backward jump with one window open and one burst in demodulation
   * - top_strobes
     - +case=dv/tests/cases/strobes
     - Symbol strobes at every k, minislot strobes, rate changes at the minimum guard
   * - top_clk_reset
     - +case=dv/tests/cases/clk_reset
     - clk reset alone in mid-traffic, accesses on the grant and APB ports in the first cycle after it,
       APB reads inside short and long clk resets
   * - top_pclk_reset
     - +case=dv/tests/cases/pclk_reset
     - pclk reset alone in mid-traffic, cut writes and jump commands, reads in the first pclk cycle
       after each reset
   * - top_link_reset
     - +case=dv/tests/cases/link_reset
     - clk reset of a locked block, a link bit in the first cycle after it, link and lock regained
   * - top_apb_clk_reset
     - +case=dv/tests/cases/apb_clk_reset
     - Writes that meet a clk reset at every clk cycle of the transfer
   * - top_rate_guard
     - +case=dv/tests/cases/rate_guard
     - Rate and coefficient set change at the minimum guard between k = 5 and 6, initial ranging
       followed by another rate, strobes across both
   * - top_rate_idle
     - +case=dv/tests/cases/rate_idle
     - Rate and coefficient set change after an idle channel, boundary placed from the acceptance
   * - top_rate_cap
     - +case=dv/tests/cases/rate_cap
     - Boundary capped at the grid point at or before the later window's start, strobes across it
   * - top_rate_reach
     - +case=dv/tests/cases/rate_reach
     - Symbols of a late, edge or on-time burst that read across the next boundary are zeroed
   * - top_rate_reach_early
     - +case=dv/tests/cases/rate_reach_early
     - Symbols of an early burst that read back across its own boundary are zeroed
   * - top_sync_shift_max
     - +case=dv/tests/cases/sync_shift_max
     - SYNC_SHIFT of 31 taken as 30
   * - top_profile_snapshot
     - +case=dv/tests/cases/profile_snapshot
     - Coefficient set change at the same rate, profiles rewritten while a grant is open or
       demodulated, checked against the old snapshot, and grants accepted after the writes
   * - top_store_snapshot
     - +case=dv/tests/cases/store_snapshot
     - Preamble store rewritten while a grant that uses it is open, checked against the old reference
   * - top_mu_wrap
     - +case=dv/tests/cases/mu_wrap
     - mu wrap at the first and last window position, k = 1 and 3
   * - top_contention
     - +case=dv/tests/cases/contention
     - Empty and doubly occupied contention slots, flags exactly as the model
   * - top_prof_start
     - none
     - PROF_START of every profile: reset value, write and read back, stride, byte strobes, unmapped
       words 0x24 to 0x3C, reset values again after a clk reset alone
   * - top_prof_start_reduced
     - -GCHANNELS=4 -GLINKS=1
     - As top_prof_start on the reduced build
   * - top_carrier_pre64
     - +case=dv/tests/cases/carrier_pre64
     - 64-symbol preamble, start offset from PROF_START and the ranging load from PROF_RANGING
   * - top_carrier_pre64_60db, top_carrier_pre256_60db, top_carrier_data1_60db,
       top_carrier_short_60db
     - +case=dv/tests/cases/<case>_60db
     - The cases carrier_pre64, carrier_pre256, carrier_data1 and carrier_short at Es/N0 = 60 dB, with
       the same seed, grants, offsets and carrier offsets, every soft symbol within 0.1 of its point
   * - top_carrier_pre256
     - +case=dv/tests/cases/carrier_pre256
     - 256-symbol preamble, held preamble symbols 32 to 255 read from the live store
   * - top_carrier_pre34
     - +case=dv/tests/cases/carrier_pre34
     - 34-symbol preamble, start-pass sums one symbol shorter than the ranging sums
   * - top_carrier_data1
     - +case=dv/tests/cases/carrier_data1
     - One data symbol after the preamble, the only symbol derotated by the second carrier estimate
   * - top_carrier_pre_only
     - +case=dv/tests/cases/carrier_pre_only
     - Grants of the preamble alone, no second carrier estimate
   * - top_carrier_short
     - +case=dv/tests/cases/carrier_short
     - Grants shorter than the preamble, with half sums of 12 and 10 symbols
   * - top_short_ranging
     - +case=dv/tests/cases/short_ranging
     - Every grant shorter than the preamble ranged within 0.05 symbol of the offset sent
   * - top_carrier_miss
     - +case=dv/tests/cases/carrier_miss
     - Bursts without a detection followed by found bursts on the same channel, so that no carrier
       estimate of one job reaches the next
   * - top_carrier_deadline
     - +case=dv/tests/cases/carrier_deadline
     - Deadline reached in the data and in the held preamble of a burst, and on a grant without
       samples, with the lane's other channel still running. Exactly the granted symbols and one
       report each, no hang
   * - top_carrier_lanes
     - +case=dv/tests/cases/carrier_lanes
     - Start passes and second carrier estimates of different channels of one lane at the same time,
       every soft symbol and report of 64 bursts
   * - top_carrier_start_unused
     - +case=dv/tests/cases/carrier_start_unused
     - PROF_START ignored for preambles of 32 and 33 symbols, start offset from PROF_RANGING
   * - top_carrier_store_wrap
     - +case=dv/tests/cases/carrier_store_wrap
     - Preamble store read modulo 1,024 by the correlator and the held preamble
   * - top_pre_over256
     - +case=dv/tests/cases/pre_over256
     - A PRE_LENGTH over 256 is not invalid, and each grant is reported once with its symbols

Random traffic and stall cases
------------------------------

dv/tb/stress_cases.py writes the cases below with the reference model's case builder, on fixed
seeds, at Es/N0 = 40 dB, so the streams, expected reports, report fields and soft symbols are the
model's. A grant is drawn from these shapes: data and periodic ranging of 33 to 130 symbols, grants
of 20 to 31 symbols (found) and of 4 to 11 symbols (not found, since fewer than 16 of the 32
correlator symbols are sent), initial ranging with windows of 40 to 300 symbols, grants of 256 to 299
symbols on a 256-symbol preamble, and empty windows. Profiles differ in detector, coefficient set,
preamble length (32, 48, 64 and 256) and window, and each channel keeps one rate. Grants of one
channel are spaced by 8 to 40 symbols after the latest end of the previous burst, counted from its
expected start.

The flags of an empty window and the collision flag of a slot with two bursts are computed from
doc/interface.rst over the case's own samples, as in the contention case: every window position is
correlated after the matched filter and the PDET_SHIFT narrowing. The generator refuses a window
whose energy lies within a factor of 2 of ENERGY_THR, whose noise correlates within a factor of 2
of PEAK_THR, or whose second peak lies within 0.1 of COLLISION_THR. Out of window is not compared
on empty windows, because the specification does not say where the peak of a window without a
detection lies.

Grants reported at once are placed as follows. Invalid grants have class 3, length 0, an
initial-ranging window of 0, 1,025 or 2,047 symbols, or a profile with K = 0, K = 7 or PRE_LENGTH 0
(profiles 13 to 15). A late grant is offered 400 samples after its window start. An early grant's
window starts HORIZON plus 4,000 samples after its offer, so waiting behind the channel's other
grants cannot bring it inside. Unanchored grants go to a channel that gets no samples.

.. list-table:: Random traffic and stall cases
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - stress_mix
     - 164 grants on channels 0 to 9 at k = 1, 1, 2, 2, 3, 1, 4, 5, 1 and 6, every shape and class
       above, 23 grants reported at once (16 invalid, 2 late, 2 early, and 3 unanchored on channel
       12). pclk resets cut 12 scratch writes at case cycle 120,000 and 8 JUMP_CMD writes of a zero
       jump at 240,000
   * - stress_channel_range
     - Channels 8 (k = 1) and 9 (k = 2) with random traffic, and grants of channels 40 and 255,
       which are invalid and must be reported with channel 40 and 255 in the report
   * - stress_overrun
     - Channels 0 to 3 at k = 1 and channel 4 at k = 3, grants of 64 to 100 symbols offered up to
       4,500 samples ahead, so every grant queue fills and s_grant_tready is low for about 86,000
       cycles. The symbol port stalls for 130,000 cycles (3,467 samples) from case cycle 60,000,
       long enough to overrun the rings, and the report port for 60,000 cycles inside it. Grants
       whose window or burst meets the stall or the 120,000 cycles after it are compared only in
       tag, order, symbol count, the flags of grants reported at once and deadline, which must be
       clear because every channel keeps delivering samples. The 50 later grants are compared in
       full
   * - stress_reset
     - Channels 0 to 3 at k = 1, 1, 2 and 3. Both output ports stall at case cycle 120,000 with
       three grants of each channel queued or in their windows, and a 24-cycle clk reset comes
       15,000 cycles later (moved past any sync beat of channel 0). A grant in the first cycle after
       the reset is reported unanchored, the queued grants are dropped, and the grants offered
       80,000 cycles after the reset are compared in full. Sync is held after the reset as in
       reset_mid
   * - stress_reset_full
     - Channels 0 (k = 1) and 1 (k = 2) with random traffic. Channel 0 is offered 19 grants at once
       6,000 cycles before a 24-cycle clk reset, so 16 are queued and the 17th holds s_grant_tready
       low, and channel 1's four grants wait behind it. The reset drops the 16 queued grants. The
       seven waiting grants are taken as the reset ends, before either channel's next sync beat, and
       are reported unanchored. They use profile k - 1, which runs at the channel's own rate with
       the registers at their reset values, and the first of each channel gives it coefficient
       set 0. Grants offered 130,000 cycles after the reset are compared in full. They are offered
       250 samples ahead, which leaves the notice of a coefficient set change before their windows.
       The first of them with another set has a boundary at or before its window start, which its
       first symbols can read across. Sync is held after the reset as in reset_mid
   * - reset_coef_boundary
     - Channel 0 at k = 1 with an unanchored grant in the first cycle after a clk reset, then two
       grants of coefficient set 1 once the registers are written again. The unanchored grant gives
       the channel set 0, so the first set-1 grant has a boundary at or before its window start and
       is expected with its first symbols zero and with truncated, boundary and out of window set.
       Channel 1 keeps set 0. Sync is held after the reset as in reset_mid
   * - unanchored_coef_overlap
     - Channels 0 and 1 at k = 1 with SYNC_SHIFT 10. Channel 0 is offered a grant at case cycle
       5,000, before its first sync beat, which is reported unanchored. Its minislot lies after the
       channel's next two grants, of coefficient set 2, so it ends after their windows start. It was
       planned like any grant, and the boundary to set 2 never lies before its latest end, so both
       later grants are reported late. A third grant of set 2 after that end is found, demodulated
       with set 2. Channel 1 has the same three grants with set 0, found
   * - stress_jump
     - Random traffic on channels 0 to 3 at k = 1, 1, 2 and 3 across the 2^32 tick wrap (case
       cycle 225,000), with commanded jumps of +4,096 ticks at case cycle 140,000 and -512 ticks
       at 300,000. A grant whose window opens after a jump gives its minislot in the new time scale.
       Grants whose window starts within 256 plus 150 ticks before a jump to 150 ticks after it are
       left out, and so are those that start within 512 plus 150 ticks before the backward jump,
       whose minislots the new scale would name again. Grants after the backward jump are offered
       after it
   * - stall_short
     - Channels 0 and 1 at k = 1 with five 64-symbol grants each, 400 samples apart. The symbol
       port stalls for 20,000 cycles from the first window and the report port for 20,000 cycles
       from the third. No sample is lost, so every grant is compared in full
   * - stall_report
     - As stall_short with the report port alone stalled for 40,000 cycles (1,067 samples) from the
       third window, still far fewer samples than a ring holds
   * - ir_max_window
     - Channels 0 to 3 at k = 1, two initial-ranging grants each with W = 1,024, the widest, whose
       windows are open at the same time. Bursts lie 2.2 samples after the first and 3.3 samples before the last window
       position or in the middle, and one window is empty with ENERGY_THR 20,000
   * - stats_overrun
     - All 32 channels at k = 1, one 512-symbol grant each. The symbol port stalls for 142,000
       cycles from case cycle 4,000, before any window opens, and the rings are written over past
       the end of every burst before it ends. Each burst must be reported truncated without
       deadline, with its 512 symbols. An invalid grant per channel near the end of the stall keeps
       the samples coming. Registers are polled from case cycle 140,000 to 200,000, while the lanes
       demodulate nothing but lost ring words
   * - jump_in_burst
     - Reduced from stress_jump. A jump of +4,096 ticks in the middle of a 400-symbol burst on
       channel 0 whose window has closed. Every grant is expected found without truncation
   * - jump_coef_boundary
     - Reduced from stress_jump. Grants of coefficient sets 0 and then 1 on channel 0, both
       accepted before a jump of +4,096 ticks that comes between the first burst and the second
       window, then a third grant of set 1. Channel 1 has the same grants with set 0 throughout
   * - jump_coef_forward
     - Channel 0 with a 200-symbol burst of set 0, 3 symbols early, and a grant of set 1 whose
       window starts 100 ticks after the first grant's latest end, both accepted before a jump of
       +4,096 ticks in the middle of the burst. The second grant is named in the new scale, so the
       boundary planned before the jump stops on its floor, the first grant's latest end. A third
       grant of set 1 follows. Channel 1 has the same grants with set 0 throughout
   * - jump_coef_back
     - As jump_coef_forward with a jump of -512 ticks, which moves the boundary 412 samples past the
       second grant's window start. On channel 0 that grant has an initial-ranging window of 300
       symbols and a burst 200 samples late, found with out of window. On channel 1 its data window
       lies wholly before the boundary and it is reported late
   * - jump_rate_behind
     - Channel 0 with a 64-symbol grant of set 0, then an initial-ranging grant of set 1 (W = 120
       samples, burst 60 samples late) named in the new scale, both accepted before a jump of +4,096
       ticks that lands after the first burst's latest end. The boundary falls back on that end,
       behind the timestamp, and moves on to NOTICE past the jump, which cuts the second window. It
       is expected found with out of window. A third grant of set 1 follows. Channel 1 has the same
       grants with set 0, not cut
   * - jump_rate_drop
     - Channel 0 with a grant of set 0 and a grant of set 1 whose boundary is pending at a jump of
       -12,032 ticks. The boundary keeps its tick value, more than HORIZON samples ahead, so the
       switch is dropped and the grant is reported early. 18 grants of set 1, offered after the jump
       and named in the new scale, are found on set 1 from a boundary against set 0. Channel 1 has
       18 grants of set 0 beside them

The tests of these cases are listed below.

.. list-table:: Random traffic and stall tests
   :header-rows: 1
   :widths: 22 30 48

   * - Test
     - Plusargs
     - Checks
   * - stress_mix
     - +case=dv/tests/cases/stress_mix
     - Every grant class, length, profile and rate at once, grants reported at once in order with
       the others, pclk resets in mid-traffic
   * - stress_mix_bp
     - As stress_mix, +sym_ready=30 +rpt_ready=20
     - The same with random backpressure on both output ports
   * - stress_channel_range
     - +case=dv/tests/cases/stress_channel_range
     - Grants of a channel number of CHANNELS or more
   * - stress_overrun
     - +case=dv/tests/cases/stress_overrun
     - Full grant queues, long stalls of both output ports, ring overrun and the recovery after it
   * - stats_overrun
     - +case=dv/tests/cases/stats_overrun
     - Register access time while every channel reads lost ring words, statistics counts after a
       ring overrun on every channel
   * - stress_reset
     - +case=dv/tests/cases/stress_reset
     - clk reset with both output ports stalled and grants in flight, grant and APB read in the
       first cycle after it
   * - stress_reset_full, reset_coef_boundary, unanchored_coef_overlap
     - +case=dv/tests/cases/<name>
     - clk reset with a full grant queue and the grant port blocked, grants taken as the reset ends,
       and a coefficient set change after a grant reported unanchored, also one placed later than
       the grants after it
   * - stress_jump
     - +case=dv/tests/cases/stress_jump
     - Forward and backward commanded jumps under traffic, grants queued across a jump, windows
       across the wrap
   * - jump_in_burst, jump_coef_boundary
     - +case=dv/tests/cases/<name>
     - The two faults found by stress_jump, one each
   * - jump_coef_forward, jump_coef_back
     - +case=dv/tests/cases/<name>
     - A jump larger than the gap between two grants of different coefficient sets while the
       earlier burst is in progress, the boundary on its floor, a window cut by the boundary and a
       window cut to nothing
   * - jump_rate_behind, jump_rate_drop
     - +case=dv/tests/cases/<name>
     - A boundary that a forward jump leaves behind the timestamp moves to NOTICE past the jump and
       cuts the window, and one that a backward jump pushes past the horizon is dropped, its grant
       early, and the channel and the grant port keep planning and accepting
   * - stall_short, stall_report
     - +case=dv/tests/cases/<name>
     - Stalls of the output ports that lose no sample only delay the reports and symbols
   * - ir_max_window
     - +case=dv/tests/cases/ir_max_window
     - Bursts at both ends of the widest initial-ranging window, read from the ring after the whole
       window has been searched

Because the cases sit in dv/tests/cases/, ``make model-test`` also runs the float receiver over them
(check_case.py), and it agrees with every found flag and offset of their expect.txt. check_case.py
reads a grant in the new scale when it was accepted after a jump, or when its window could not have
opened before the jump because its predecessor's window had not closed or its rate switch was still
to come. It plans the rate boundaries of a case with jumps by the model's rule (ftr_model/rate.py) to
find the windows that a boundary cuts. On a channel whose rate changes it takes each run of one rate
from the sample stream, places a grant with the anchor of the run in effect at its expected start, and
cuts its window at the first sample of that run.

The cases that the reference model writes (dv/tests/cases/model_*) run on the same testbench with the
same line format, one test per case folder. model_rolloffs runs 30 bursts at
Es/N0 = 30 dB and k = 1 over coefficient sets 0, 1 and 2 (roll-offs 0.25, 0.5 and 1.0), with profile
5s + d using set s and detector d (ZCD, MZCD, ELD, MELD, MMD), two bursts per profile at offsets within
plus or minus 3 symbols and a cfo of 0.001 cycle per symbol. Its offsets, cfo, power, MER and soft symbols
are checked. model_ir_wide and model_ir_edges_k6 run the widest initial-ranging window (W = 1,024).
In model_ir_wide the burst lies 147.7 samples after the first position at k = 1, so its preamble is
read from the ring after the whole window has been searched. model_ir_edges_k6 has two windows at
k = 6 with a burst on the first position of one and on the last position of the other. Their offsets,
-2^23 and 2^23 - 8,192 in 1/256 tick, lie at the ends of the 24-bit field, and both are flagged out of
window. model_rolloffs_60db and model_backpressure_60db run the cases of model_rolloffs and
model_backpressure at Es/N0 = 60 dB, with the same seed and otherwise the same stimulus, under the
per-symbol bound, which B(N) replaces for the bursts whose data ELD or MELD track. model_rolloff_bias
runs 48 noise-free bursts at k = 4 over the same profiles with the loop held, 16 per roll-off at n/16
sample past the grid, and ``make ranging-bias`` prints the RTL's noise-free ranging bias from its
reports. model_ranging_reset, model_ranging_random and
model_ranging run the model's ranging cases, which ``make model-cases`` writes into build/model/cases
before ``make test`` (9 MB of samples each, so they are not committed). Each has 2,000 bursts at Es/N0
= 10 dB, roll-off 0.25 and k = 1 on all 32 channels, with 32-symbol preambles and offsets uniform over
plus or minus 3 symbols. model_ranging_reset leaves profile 0, coefficient set 0 and the preamble store
at their reset values, so it measures what the block gives without any profile write.
model_ranging_random gives each of 16 profiles its own random preamble and the constants computed for
it. model_ranging runs the test preamble, picked for its timing weight, and grant n uses profile n mod
5, whose tracking detector is ZCD, MZCD, ELD, MELD or MMD. Each offset must lie within 0.25 symbol,
and the RMS offset error within the smaller of 0.025 symbol and 1.25 times the float model's RMS on
the same samples. The run prints both RMS figures. ``make ranging-sweep`` runs seeds 1 to 10 of one
of these cases and pools the figures (dv/model/README.rst, Results).

``make model-test`` also runs the float receiver, with both carrier estimates and the tracking of the
held preamble, over every model case and checks its soft symbols against symbols.txt under the same
bounds as the scoreboard, so that a soft-symbol miss of the RTL can be told from one that the specified
receiver makes on the same samples.

Probes of the weaknesses
------------------------

dv/tb/probe_cases.py writes cases of the weaknesses of doc/known_issues.rst and of rate switch
corners found while probing them, with the hand-made case writer (slip_switch and slip_pending) or
the reference model's case builder at Es/N0 = 40 dB (the others). Where the specification leaves a
flag free, the grant is listed in flagged.txt and must be either right or flagged. The cases are
listed below.

.. list-table:: Probes of the weaknesses
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - slip_switch
     - Five channels switch from k = 1 to k = 2, with the boundary 4 ticks before the later window's
       start, which lies on the sync grid of 256 ticks. The channelizer drops the second new-rate
       sample, so the sync beat of the sample at the window start carries the slip. It is presented
       when the timestamp reaches the installation instant, and the latencies step by about one
       cycle across it. The slip must be counted once per channel and the later burst ranged within
       0.05 symbol. tbase_sync_install covers the same meeting cycle by cycle in the timebase
   * - jump_late_open
     - A forward jump of 64 ticks between grant A's opening tick and its window opening, which waits
       for an initial-ranging predecessor. The jump comes 80 samples after A's opening tick, which
       is read from A's minislot in the new scale, so A's latest end and B's boundary lie 64
       samples past A's real end. B (coefficient set 1) starts 40 samples after A's real end.
       A and C must be found, B found or flagged out of window or late
   * - horizon_hold
     - HORIZON 1,024 samples, latency 30 ticks and calibration 127 ticks. B changes the coefficient
       set and is planned 90 ticks inside the horizon, when its first window position lies 74
       samples beyond the write index plus HORIZON. Its window opens after its switch is installed,
       539 samples ahead of the write index, so B is searched. It has no burst and must be reported
       not found with its 64 symbols. C and D wait for B's switch. Every report must be right, in
       order and within the report latency of the specification
   * - stall_between
     - Report port stalled for 40,000 cycles at A's window close, with an invalid grant between A and
       B. B must be found or late, and every later grant found
   * - open_band
     - Eight back-to-back one-minislot grants of 32 symbols per channel, at k = 1 and at k = 2 with
       MINISLOT_SHIFT 1, windows of 14 symbols each side, so each first position lies one sample
       from the late limit at its predecessor's close. Each must be found or late
   * - slip_pending
     - Two channels plan a switch from k = 1 to k = 2 at once. After the earlier burst the
       channelizer drops one old-rate sample (channel 0) or repeats one (channel 1), 40 ticks before
       a sync beat on the 512-tick grid and 68 ticks before the boundary. The first new-rate sample
       carries sync at its slipped index. One slip must be counted per channel and the later burst,
       which ends before the next sync beat, ranged within 0.05 symbol

Anchor, horizon, link, access and short reset cases
---------------------------------------------------

dv/tb/fault_cases.py writes the cases below with the hand-made case writer (anchor_free,
anchor_free_servo, preferred_start, preferred_return and the holdover_other cases) or the reference model's case builder at
Es/N0 = 40 dB (early_head and reset_one_cycle). Two tests need no case. The tests are listed below.

.. list-table:: Anchor, horizon, link, access and short reset tests
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - top_anchor_free
     - CTRL = 0 and no jump at all, the case starting when the free-running timestamp reaches 1,024
       ticks. SYNC_SHIFT 9, one channel at k = 1. Both grants follow the first sync beat and must be
       found within 0.05 symbol. The last two beats carry sync off the grid, so SYNC_SLIP must count
       2 and IRQ_STATUS must show SYNC_SLIP and no JUMP
   * - top_anchor_free_servo
     - As top_anchor_free with SERVO_ENABLE set and no link up, so the servo makes no step
   * - top_reset_access_8, _16, _24, _32
     - pclk period of exactly 8, 16, 24 or 32 clk periods. Both resets, then presetn alone for 1 to
       4 pclk cycles. Two pclk cycles after presetn rises an ID read or a write of the last channel's
       CHAN_CALIBRATION is set up, and must be answered within 7 pclk plus 15 clk cycles plus the
       recovery allowance of 24 pclk plus 24 clk cycles, without PSLVERR and with the right data
   * - top_early_head
     - HORIZON 1,000, three channels at k = 1 with latencies of 150, 220 and 290 ticks. Each first
       grant is offered 100, 130 or 160 ticks inside HORIZON, when its first window position lies 58
       to 138 samples beyond the write index plus HORIZON, and well inside it when the window opens.
       Every grant must be found within 0.05 symbol
   * - top_preferred_start
     - CTRL = 0x11 (PREFERRED_LINK 1) written before either link is up. Link 0 comes up first and
       link 1 five frame periods later, both serving the same time. By lock_cycle, 158 exchange
       periods after link 1 is up, ts_active_link and STATUS must show link 1, and over the next 60
       periods the phase error must stay within 2,000 ps (RMS 500 ps) and change by at most 500 ps
       per period
   * - top_preferred_return
     - PREFERRED_LINK 0, lock on link 0. Link 0 stops for 40 exchange periods, so the servo fails
       over to link 1, and then resumes. 60 periods later ts_active_link and STATUS must show link 0
       and ts_locked must be high. Across both changes the phase error must stay within 2,000 ps and
       change by at most 500 ps per period
   * - top_holdover_other, top_holdover_other_1
     - Both links from one server at 1.1 or 0.7 ppm, SERVO_COUNTS 0x0404, PREFERRED_LINK 0 or 1 and
       lock on it. The other link's frames stop until LINK_STATUS shows it down, then the preferred
       link's, so the servo enters holdover with HOLDOVER raised. Nine exchange periods later the
       other link resumes alone. The servo must leave holdover on it with FAILOVER and no JUMP. While
       ts_locked is high over the next 59 periods the phase error must stay within 1,500 ps
       (LOCK_THRESHOLD plus 500 ps for the lag of the average), from 12 periods after the return it
       must stay within 2,000 ps, and ts_locked must be high at the end
   * - top_holdover_other_view
     - As top_holdover_other with 5 ns of path asymmetry on link 1 left out of its register, so that
       link's view lies 2.5 ns from the preferred link's and the exit meets that offset. The phase
       error is taken against link 1's view
   * - top_unaligned
     - Reads of ID, VERSION, TS_LO and IRQ_ENABLE at their addresses plus 1 to 3, and writes of
       IRQ_ENABLE, CTRL and JUMP_LO at their addresses plus 1 to 3. Each must be answered OKAY and
       act on the register at the aligned address
   * - top_reset_one_cycle
     - The stimulus of stress_reset with a clk reset of exactly one cycle, symbol sink ready in 40%
       and report sink in 30% of cycles, and a one-cycle pclk reset in the later traffic followed by
       an ID read. Every grant offered after the clk reset must be reported once with its symbols,
       and no bound checker may fire

The link cases assume no more of the return rule than that the servo is on the preferred link within
60 exchange periods of both links being up and current, and that the change is hitless.

Short grant and held preamble cases
-----------------------------------

dv/tb/demod_cases.py writes the cases below with the reference model's case builder. The preamble store
keeps its reset contents, every channel runs at k = 1 with coefficient set 0, and no burst has a carrier
offset. The expected soft symbols are the transmitted points. These cases write no model_symbols.txt
and leave the preamble MER unchecked in fields.txt, because the float receiver takes the same start
estimates as the block for such bursts, so they are held to the points and bounds of doc/interface.rst
alone. cfo and power are checked as in the other model-built cases.

The generator computes PROF_RANGING and PROF_START of the 64-symbol preamble from the formulas of
doc/registers.rst (Ranging constants), with the combined pulse and its derivatives integrated from the
root-raised-cosine spectrum and the reset taps of set 0. For the reset preamble the same code gives the
reset RANGE_GAIN, RANGE_SLOPE and RANGE_OFFSET. PROF_GAINS keeps its reset value, which holds for ZCD at
roll-off 0.25. The tests are listed below.

.. list-table:: Short grant and held preamble tests
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - top_short_grant_offsets
     - Six channels carry eight grants each of 16, 18, 21, 24, 28 and 31 symbols, each burst the
       grant's first symbols of the reset preamble, at Es/N0 = 40 dB. Burst n of channel c lies
       (2n + 1)/16 + 3c/256 sample past a whole offset of -4 to 3 samples, so every true offset is a
       multiple of 1/256 tick. Grants of 21 symbols or more use profile 0 at its reset values. At the
       reset PEAK_THR a grant of 16 or 18 symbols correlates at 0.92 to 1.13 times the threshold and
       the noise would decide found, so these grants use profile 1 at k = 1, which differs from profile
       0 at reset only in PEAK_THR 0x60. The generator checks from the narrowed samples that every
       burst clears its threshold by 4 percent or more. Every report must be found within 0.05 symbol
       of the true offset, and the soft RMS of each burst must lie within B(N) with e0 = 0.05
   * - top_held_pre64
     - Profile 0 with PRE_OFFSET 401, PRE_LENGTH 64, ZCD and the reset loop and carrier gains.
       PROF_RANGING is 0x01140FB5 and PROF_START 0xFDAE08B5 (S = 62.83, C = 0.269 sample, S0 =
       34.82, C0 = -0.580 sample). Two channels carry four grants each of 64 to 72 symbols, noise-free,
       with the first symbol of every burst centred 0.61 sample after a sample instant. Every report
       must be found within 0.05 symbol, and every soft symbol must lie within 0.1 of its point
   * - top_held_pre64_58db
     - The stimulus of top_held_pre64 at Es/N0 = 58 dB with its own noise and carrier phases. The soft
       RMS of each burst must lie within B(N) with e0 = 0.03 (0.0316 for N = 64 to 72)

Jump total cases
----------------

The block keeps the sum of every jump since reset as a 32.16 total of 48 bits, built in sections of 16
bits, and times every deadline against the timestamp less that total. dv/tb/jump_cases.py writes the
cases below with the reference model's case builder at Es/N0 = 40 dB. Each case commands software jumps
whose running total carries or borrows across bit 16 (the fraction into the ticks) and bit 32 (65,536
ticks), or wraps.

Channel 0 runs at k = 1 and channel 1 at a slower rate, each with back-to-back data grants of one
profile, 100 to 300 symbols long at k = 1. SYNC_SHIFT is 10, so each channel presents a sync beat every
1,024 ticks (38,400 cycles). The jumps come in groups of two or three, 11,500 to 17,500 cycles apart,
each group between two sync beats and summing to a multiple of 1,024 ticks. The total holds a fraction
inside a group, but no sync beat sees the anchors off the grid, so SYNC_SLIP must read zero at the end.
No jump lands from 1,000 cycles before a grant's offer to 1,000 cycles after the 64-tick band of its
window opening, so every grant is offered in the time scale in which its window opens, and it is named
in that scale. Where the total holds a fraction, the grant takes the minislot nearest to its instant,
and its expected offset is corrected by the difference of at most 1.25 ticks, so the block must apply
the fraction of the total to t_start. A burst that would end just before the next jump is lengthened
across it. On channels 0 and 1 every jump therefore lands inside at least one burst, most of them
inside an open window.

Every grant of channels 0 and 1 must be found within 0.05 symbol, with its soft symbols and report
fields as in the other model-built cases, and its report must leave within the report latency table's
bound for any load (n = 16). A deadline that falls due 65,536 ticks early after a jump truncates these
bursts or closes their windows. Each case also gives one or two more channels at k = 1 a single long
grant whose window opens 4,000 to 6,500 cycles before the first jump of one group. Its channel stops
delivering samples in the burst's data, 3,000 cycles after the last jump of the group is commanded, and
the burst must be reported found, truncated and deadline with its offset. A deadline that falls due
65,536 ticks late holds this report for 2.5 million cycles, past the test's limit of 350,000. The cases
are listed below.

.. list-table:: Jump total cases
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Jumps in ticks by group, and the total after each group
   * - jump_total_fraction
     - Channel 1 at k = 3. +0.75, +0.5 and +1,022.75 (total 1,024), -0.25 and -1,023.75 (0), -0.5,
       +0.25 and +0.25 (0), -1,023.5 and -0.5 (-1,024). Fraction carries and borrows at bit 16, and a
       total that goes below zero and back, which borrows and carries through every section. The cut
       burst spans the third group
   * - jump_total_carry
     - Channel 1 at k = 2. +65,535.75 and +0.25 (65,536), the second a fraction carry that ripples
       through bits 16 to 31 into bit 32, +32,768.5 and +32,767.5 (131,072), the second carrying at bit
       16 and from the ticks at bit 32, +49,152 and +16,384 (196,608), a carry at bit 32 from the ticks
       alone, and +(65,536 - 1/65,536) and +1/65,536 (262,144). The cut burst spans the first group
   * - jump_total_walk
     - Channel 1 at k = 3. +65,536.5 and +65,535.5 (131,072), -0.75 and -65,535.25 (65,536), the first
       borrowing at bit 16 and bit 32, -65,536.25 and +0.25 (0), which take the total below zero and
       back, and -1 and -65,535 (-65,536), the first borrowing at bit 32 but not at bit 16. The cut
       bursts span the second and third groups
   * - jump_total_wrap
     - Channel 1 at k = 4. +(2^31 - 1/65,536) and +1/65,536 (-2^31), the second carrying into the sign
       bit, +(2^31 - 1,024), +1,024.5 and -0.5 (0), whose second jump carries out of bit 47, and -2^31
       twice (0). The timestamp passes its 2^32 wrap in the first and the last jump. The cut bursts
       span the first and second groups

The tests are listed in dv/tests.list as jump_total_fraction, jump_total_carry, jump_total_walk and
jump_total_wrap, each with +case=dv/tests/cases/<name> and +timeout_cycles=350000. Each passes on its
list seed and on seeds 1 to 5, in 13 to 24 s of one core. The seed sets only the random start state,
and every seed gave the same reports. The results are listed below.

.. list-table:: Jump total results (seeds 1 to 5)
   :header-rows: 1
   :widths: 22 14 20 20 24

   * - Test
     - Cycles
     - Offset RMS error (1/256 tick)
     - Smallest report margin (cycles)
     - Worst report latency (cycles, allowed)
   * - jump_total_fraction
     - 279,126
     - 3.43
     - 250
     - 520 of 770, k = 3
   * - jump_total_carry
     - 283,868
     - 3.17
     - 217
     - 295 of 512, k = 2
   * - jump_total_walk
     - 277,037
     - 5.37
     - 250
     - 520 of 770, k = 3
   * - jump_total_wrap
     - 256,020
     - 10.30
     - 329
     - 1,185 of 2,168, k = 4

Two control runs, made on copies of the cases, show what the checks resolve. With the expected offsets
of the five grants of jump_total_fraction that are named in a fractional scale at k = 1 moved by a
quarter tick, all five fail their offset check, because the bound of 0.05 symbol is 0.1 tick at k = 1
(0.4 tick at k = 3). With DEADLINE_MARGIN raised to 65,535 ticks in jump_total_walk, both cut bursts
are still unreported at 350,000 cycles and every other grant is right.

Soft symbols against the model
------------------------------

The model-built cases (model_*, mu_wrap, contention, carrier_* and pre_over256) carry
model_symbols.txt, written with the case by make_case.py or hand_cases.py, so every soft symbol that
symbols.txt lists is also compared with the float receiver's soft value on the same samples. This tells
a fault of the block from the noise. The tolerance is 246 (0.03 of the unit point) for every symbol.
The largest distances measured by make test are listed below, in Q2.13, over the held preamble symbols
and over the later symbols of each test. The cases contention, carrier_deadline, pre_over256 and
model_ir_empty_double list no soft symbols.

.. list-table:: Largest distance from the model's soft symbols (make test)
   :header-rows: 1

   * - Test
     - Held, largest
     - Held, symbols
     - Later, largest
     - Later, symbols
   * - top_mu_wrap
     - 9
     - 128
     - 10
     - 128
   * - top_carrier_pre64
     - 9
     - 384
     - 8
     - 192
   * - top_carrier_pre64_60db
     - 10
     - 384
     - 8
     - 192
   * - top_carrier_pre256
     - 9
     - 1,024
     - 7
     - 128
   * - top_carrier_pre256_60db
     - 9
     - 1,024
     - 8
     - 128
   * - top_carrier_pre34
     - 8
     - 204
     - 9
     - 180
   * - top_carrier_data1
     - 8
     - 256
     - 5
     - 8
   * - top_carrier_data1_60db
     - 9
     - 256
     - 7
     - 8
   * - top_carrier_pre_only
     - 7
     - 256
     - none
     - 0
   * - top_carrier_short
     - 8
     - 135
     - none
     - 0
   * - top_carrier_short_60db
     - 7
     - 135
     - none
     - 0
   * - top_carrier_miss
     - 7
     - 128
     - 8
     - 112
   * - top_carrier_lanes
     - 9
     - 2,048
     - 9
     - 912
   * - top_carrier_start_unused
     - 8
     - 195
     - 8
     - 96
   * - top_carrier_store_wrap
     - 10
     - 288
     - 9
     - 192
   * - model_one_k1
     - 8
     - 64
     - 11
     - 64
   * - model_one_k6
     - 6
     - 32
     - 8
     - 32
   * - model_zero_offset
     - 10
     - 64
     - 8
     - 64
   * - model_four_channels
     - 8
     - 256
     - 9
     - 256
   * - model_backpressure
     - 9
     - 384
     - 11
     - 1,152
   * - model_backpressure_60db
     - 9
     - 384
     - 9
     - 1,152
   * - model_immediate
     - 5
     - 64
     - 10
     - 64
   * - model_wrap
     - 8
     - 32
     - 5
     - 32
   * - model_rolloffs
     - 10
     - 960
     - 10
     - 960
   * - model_rolloffs_60db
     - 9
     - 960
     - 11
     - 960
   * - model_rolloff_bias
     - 13
     - 1,536
     - 12
     - 1,536

No test exceeds the tolerance.

The detector-loop testbench (dv/unit/ted/ftr_ted_tb.sv) applies the same soft-symbol rules, with one
exception given below. Its case folder may hold case.txt with esn0_db and soft_e0, and below 60 dB it
reads the float model's soft symbols from model_symbols_<KC_PHASE>_<KC_FREQ>.txt, written by
gen_ted_case.py with the carrier gains that the test programs, and requires one for every symbol. The
burst RMS is taken over all symbols of a burst. The 60 dB copies of its cases are in
dv/tests/cases/ted/.

From 60 dB on, and in a noise-free case, a burst whose job has KP_DATA or KI_DATA below its reset
field is held against the float model's soft symbols as below 60 dB, and the 0.1 bound applies only
to the other bursts. Every job of gen_ted_case.py runs at KP_DATA 4 unless --kp-data says otherwise,
so the 60 dB and noise-free cases of ted_soft_60db, ted_pre256_60db, ted_pre256_wide_60db, ted_long
and ted_start_r25, _r50 and _r100 carry model_symbols files. The noise-free case folders do not
record the generator's command line, so gen_ted_case.py --from-case computes theirs from the folder's
own jobs, samples and preamble. ted_soft_60db_reset runs the burst of ted_soft_60db at the reset
gains (--kp-data 5) under the 0.1 bound. Unlike the scoreboard, the detector-loop testbench holds
ELD and MELD bursts at the reset gains to the 0.1 bound from 60 dB on, not to B(N), and its 60 dB
cases carry no soft_e0.

The soft-symbol results of the tests that were written for the per-symbol bound at 30 dB, and of their
60 dB copies, are listed below (make test). The RMS column gives the burst with the largest ratio of
RMS error to its bound.

.. list-table:: Soft-symbol results (make test)
   :header-rows: 1
   :widths: 24 10 26 20 20

   * - Test
     - Es/N0
     - Burst RMS, largest ratio to B(N)
     - Farthest from a point
     - Farthest from the model (Q2.13)
   * - ted_soft
     - 30 dB
     - 0.0476 of 0.0895
     - 0.153
     - 11
   * - ted_soft_60db
     - 60 dB
     - not applied
     - 0.111, not applied
     - 11
   * - ted_soft_60db_reset
     - 60 dB
     - not applied
     - 0.097
     - not applied
   * - ted_pre256
     - 30 dB
     - 0.0383 of 0.0859
     - 0.106
     - 12
   * - ted_pre256_60db
     - 60 dB
     - not applied
     - 0.077, not applied
     - 12
   * - ted_pre256_wide
     - 30 dB
     - 0.0395 of 0.0859
     - 0.106
     - 12
   * - ted_pre256_wide_60db
     - 60 dB
     - not applied
     - 0.081, not applied
     - 12
   * - top_carrier_pre64, _60db
     - 30, 60 dB
     - 0.0404 of 0.0695
     - 0.103, 0.052
     - 66, 74
   * - top_carrier_pre256, _60db
     - 30, 60 dB
     - 0.0410 of 0.0661
     - 0.117, 0.050
     - 55, 53
   * - top_carrier_data1, _60db
     - 30, 60 dB
     - 0.0403 of 0.0754
     - 0.111, 0.043
     - 60, 60
   * - top_carrier_short, _60db
     - 30, 60 dB
     - 0.0485 of 0.0979
     - 0.112, 0.067
     - 146, 130
   * - model_rolloffs, _60db
     - 30, 60 dB
     - 0.0393 of 0.0914
     - 0.113, 0.050
     - 66, 70
   * - model_backpressure, _60db
     - 30, 60 dB
     - 0.0384 of 0.0684
     - 0.099, 0.048
     - 57, 61

No test of the table fails. A distance past 0.1 at 30 dB, or at 60 dB with a raised data-loop gain,
is not an error.

Profile registers
-----------------

ftr_tb_apb_regs drives ftr_top through its APB port alone, with the sample, grant and link inputs
idle and both output streams ready. The symbol and report streams must stay idle throughout. The test
runs the steps below, and every access that is not meant to fail must complete without PSLVERR.

1. After both resets every word of the 16 profiles, at 0x0800 + 0x40 x p, must read its reset value
   from doc/registers.rst. PROF_START must read 0xFDDE067A, the reset value of PROF_RANGING.
2. PROF_START of profiles 0 to 15 is written in turn, each with a value whose four bytes differ from
   those of every other profile. After each write all nine words of the profile and of both
   neighbours are read back. This is done twice with different values, and then all profiles are
   read once more.
3. PROF_START of profiles 1, 6 and 11 is written with the byte strobes 0001, 0110 and 1011. Only the
   strobed bytes may change.
4. Each of the words 0x24 to 0x3C of every profile is read and then written with 0xFFFFFFFF. Both
   transfers must complete with PSLVERR, and all words of the profile and of both neighbours must keep
   their values. Coefficient 0 of set 0 at 0x0C00, just past the area, must keep its reset value.
5. After a clk reset alone, started 8 pclk cycles after the last answer so that the next transfer is
   not refused, every profile word must read its reset value again.

Full-load and report latency tests
----------------------------------

The full-load and report latency cases are too large to commit. ``make load-cases`` writes them into
build/cases/ with dv/tb/load_cases.py, and ``make test`` and ``make sim`` run it first. The script
builds each case with the reference model's case builder, so the streams, grants, register writes and
expected reports are the model's. Every burst is a QPSK burst at k = 1 and Es/N0 = 30 dB with the
model's ranging preamble and profile 0 (ZCD, coefficient set 0). Each grant is offered 1,024 samples
ahead of its expected start. Soft-symbol values are not compared, because other top-level tests check
them, but symbol counts, tags, first and tlast are. The cfo, power and MER of every found report are
compared with the model's fields.txt.

Every found burst carries a report-by cycle and a last-sample cycle. The last sample is the raw sample
8 after the true instant of the burst's last symbol, rounded up to the sample grid, as the
specification defines it. In the full-load cases the report-by cycle is 512 cycles after the cycle in
which that sample is presented, the figure of the requirements.

In the report latency cases it is the later of the window's close plus T_close and 512 cycles after
the last sample, the bound of the specification's report latency table for a data grant of at least
PRE_LENGTH symbols at k = 1. The window's close is the cycle in which raw sample ceil(x + post) + 69 is
presented. n is 1 on one channel and 16 on the lane, the table's bound for any load, because n at a
grant's close depends on when the lane's other reports leave.

At k = 1 a minislot is 32 symbols, so grants of one channel can't start 72 symbols apart. The full-load
cases space a channel's grants by 64, 64, 64 and 96 symbols in turn (guards of 0, 0, 0 and 32
symbols), which keeps the specified grant rate of one per 72 symbols and the specified symbol load.
Each channel has one arrival offset for the whole case, drawn within plus or minus 2 symbols, so bursts
behind a zero guard never overlap. The full-load tests are listed below.

.. list-table:: Full-load tests
   :header-rows: 1
   :widths: 20 30 50

   * - Test
     - Case and plusargs
     - Content
   * - load_aligned
     - load_aligned
     - 32 channels at k = 1 with samples on every channel throughout, 15 back-to-back 64-symbol grants
       per channel (about 200 us) on the same minislots, windows of plus or minus 4 symbols
   * - load_staggered
     - load_staggered
     - As load_aligned, with channel c calibrated by 4.5c - 64 ticks, so the windows of the 32 channels
       are spread evenly over one grant spacing
   * - load_backpressure
     - load_aligned, +sym_ready=50 +rpt_ready=50
     - Random backpressure on both output ports. No report may be lost, reordered or truncated. The
       report time is not checked

The sample stream of these cases holds 0.853 beats per cycle during the bursts, and the channelizer
model checks s_sample_tready in every cycle.

The report latency tests cover one grant shape each at k = 1. A shape is a grant length of 33, 40, 48,
64 or 256 symbols and a window of plus or minus 4 or 8 symbols (WINDOW_PRE and WINDOW_POST). Each
test has three grants per channel, spaced by their length plus 64 symbols and both windows, with
arrival offsets drawn uniformly over the window less 1.5 symbols at each edge. It is run on channel 0
alone (latency_one_<length>_w<window>) and on the 16 even channels of lane 0 with the same minislots
(latency_lane_<length>_w<window>), 20 tests in all.

latency_one_33_w4_empty and latency_lane_33_w4_empty repeat the tightest shape with no burst in every
other grant (grant n of channel c when n + c/2 is odd). These grants are reported without a detection
and still emit their symbols, so their report time is checked as well. Their last sample is counted
from the expected position, and their T_close has F = L' and no wait for a second carrier estimate.

``make latency-sweep`` sweeps the arrival of each shape across its window, outside the test command.
dv/tb/latency_sweep.py writes one case per shape into build/sweep/ with the builders of
dv/tb/load_cases.py, dv/run_tests.py runs the cases with +verbose, and the script then prints one
row per shape from the printed latencies. A case holds one grant per arrival position on each of its
channels, and its first grant arrives at the window's centre. Every sample of the window is tried on
its instant, because an arrival there is counted from the sample 8 after it, one sample earlier than
an arrival just past it. Between instants, phases of 1/8, 3/8, 5/8 and 7/8 sample are tried on the
first and last two samples of the window, where the window's close sets the longest latencies, and
3/8 sample on the others. The four phases gave the same latency on every edge sample except the one
that holds the limit at which out of window is set late in the window, so one phase stands for them
in the middle. Half-sample phases are left out, because the refined arrival can then lie exactly on
one of the two limits, where out of window is a tie.

The sweep covers the 20 shapes of the latency tests at k = 1 and 11 shapes on channel 0 at k >= 3,
with windows of plus or minus 4 symbols. At k = 3 these are grants of 36 and 60 symbols with
PRE_LENGTH 64, of 40 symbols with PRE_LENGTH 48, and of 40 and 64 symbols with PRE_LENGTH 32. At k =
4, 5 and 6 they are 36-symbol grants with PRE_LENGTH 64 and 40-symbol grants with PRE_LENGTH 32,
whose middle samples are tried on their instants only. Grants at k >= 3 are spaced by their length
plus 16 symbols and both windows. Each report is held against the row of the specification's report
latency table for its k, length and PRE_LENGTH, with n = 1 on one channel and 16 on the lane. A row
of the printout gives the worst latency after the burst's last sample, the arrival that took it, the
worst latency of the arrivals between instants, whether the worst is within 512 cycles, and the
reports that missed the table with the least margin. The target fails on a shape that misses the
table, and on a run with any other error, a missing report or no end line. ``make -j2
latency-sweep`` takes about five minutes and about 900 CPU seconds. The latency of every report
stays in its run's log under build/sweep/runs/, and the results are given in doc/known_issues.rst
(Missed targets).

Cover points
------------

The cover points of the top-level plan are listed below with the test that reaches each.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - Rates k = 1, 2, 4 and 6
     - top_k1, top_four, top_k6_link
   * - Rate change k = 1 to 2 and 2 to 1 with a coefficient set change
     - top_rate_switch
   * - Rate change k = 5 to 6 and 6 to 5 with a coefficient set change, initial ranging then k = 1
     - top_rate_guard
   * - Coefficient set change at the same rate, profile rewrite during an open window and during
       demodulation, BPSK data
     - top_profile_snapshot
   * - Preamble store rewrite during an open window
     - top_store_snapshot
   * - Window across the 2^32 tick wrap
     - top_wrap
   * - Coefficient sets 0, 1 and 2, detectors ZCD, MZCD, ELD and MMD
     - top_four
   * - Grant classes data and initial ranging
     - top_four, top_ir_empty, top_ir_double
   * - Flags found, no energy, collision and unanchored
     - top_k1, top_ir_empty, top_ir_double, top_reset
   * - Report and symbol stalls during a burst
     - top_backpressure
   * - Software jump and lock over link 0
     - every case test, top_k6_link
   * - Commanded jump with grants queued across it
     - top_jump_queued
   * - Commanded jump with a window open and a burst in demodulation
     - top_jump_open, top_jump_open_back
   * - Jump across a pending coefficient set change, boundary on its floor, window cut by the boundary
     - jump_coef_forward, jump_coef_back
   * - Rate change after an idle channel, boundary placed NOTICE after the acceptance
     - top_rate_idle
   * - Boundary capped below a rounded midpoint, SYNC_SHIFT of 31
     - top_rate_cap, top_sync_shift_max
   * - Boundary left behind by a forward jump, boundary dropped past the horizon by a backward jump
     - jump_rate_behind, jump_rate_drop
   * - Server frames with CRC errors, cable asymmetry, 20 ppm, stamp noise, link drop and holdover
     - top_link_stress
   * - Link 1, failover with a bias, holdover with both links down, return of a link after holdover
     - top_failover
   * - Symbol strobes at k = 1 to 6, minislot strobes at M = 0 to 3
     - top_strobes, top_failover, top_pclk_reset
   * - clk reset with a window open, APB reads inside and after a clk reset, a grant and a sample beat
       in the first cycle after it
     - top_clk_reset
   * - Receive strobe in the first cycle after a clk reset, relock after it
     - top_link_reset
   * - pclk reset during writes and jump commands, APB read in the first pclk cycle after it
     - top_pclk_reset
   * - mu just below 1 at the first and last window position
     - top_mu_wrap
   * - Two bursts in one slot 20 and 3 symbols apart, a second burst under the collision threshold
     - top_contention
   * - clk reset with a burst queued, grant in the first cycle after reset
     - top_reset
   * - Nonzero latency and calibration, positive and negative
     - top_k1, top_k6_link, top_four
   * - APB access in the first pclk cycle after presetn, with rst_n released one cycle earlier
     - smoke
   * - 32 channels at 5.12 Msym/s, aligned and staggered windows, report time at full load
     - load_aligned, load_staggered
   * - Report and symbol stalls at full load
     - load_backpressure
   * - Report time of 33- and 40-symbol grants, one channel and one lane
     - latency_one_33_w8, latency_lane_40_w4
   * - Report time of 48-, 64- and 256-symbol grants, windows of plus or minus 4 and 8 symbols
     - latency_one_48_w4, latency_lane_64_w8, latency_lane_256_w4
   * - Ring overrun on all 32 channels, register reads while both lanes read lost ring words
     - stats_overrun

Top-level timing results
========================

The figures below were measured by ``make test`` (test top_failover, seed 22) with the servo's reset
settings, 1 us of cable on link 0 and 1.2 us on link 1, and no stamp noise. The phase error is taken
once per exchange period against the server.

.. list-table:: Timing figures of top_failover
   :header-rows: 1
   :widths: 62 38

   * - Figure
     - Measured
   * - Exchange periods to lock over link 0
     - 131
   * - Timestamp advance per cycle over the whole case, 1/65536 tick
     - 1,746 to 1,749, no jump after lock
   * - Largest change of the phase error between exchange periods across the failover
     - 32.8 ps
   * - Phase error before the holdover (mean of 16 periods), and after 100 periods of holdover with
       the server 3 ppm off
     - -1.8 ns, then -4.9 ns
   * - RMS phase error against link 1's view, 200 to 296 periods after link 1 returns
     - 13.3 ps

The timebase targets of the requirements were also measured at the top level by ``make test`` (tests
top_link_stress, seed 21, and top_link_stress_18, seed 18) under their stated conditions: 50 us of
cable, a 20 ppm server, 2 ns RMS noise on the server's stamps, and 2% corrupted server frames besides.

.. list-table:: Timebase figures of top_link_stress
   :header-rows: 1
   :widths: 44 18 19 19

   * - Figure
     - Target
     - Seed 21
     - Seed 18
   * - Exchange periods to lock
     - 512
     - 264
     - 270
   * - RMS phase error over the 1,024 exchange periods after case cycle 512 x 6,144
     - 500 ps
     - 121.3 ps
     - 123.5 ps

Full-load and report latency results
====================================

The figures below were measured by ``make test`` with the second carrier estimate in the demodulator.
The latency of a report is the case cycle in which it was taken less the cycle of its burst's last
sample. The bound is the report-by cycle of the worst report, counted from the same last sample, and
the margin is the smallest gap between a report-by cycle and its report over the whole test. Every
test passes. load_backpressure is left out, because its report time is not checked.

.. list-table:: Report latency of the load tests
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Worst latency (cycles)
     - Bound of that report (cycles)
     - Smallest margin (cycles)
   * - load_aligned
     - 378
     - 512
     - 134
   * - load_staggered
     - 184
     - 512
     - 328
   * - latency_one_33_w4
     - 729
     - 741
     - 12
   * - latency_one_33_w8
     - 1,114
     - 1,228
     - 12
   * - latency_one_40_w4
     - 508
     - 520
     - 12
   * - latency_one_40_w8
     - 1,033
     - 1,045
     - 12
   * - latency_one_48_w4
     - 183
     - 512
     - 329
   * - latency_one_48_w8
     - 394
     - 512
     - 118
   * - latency_one_64_w4
     - 183
     - 512
     - 329
   * - latency_one_64_w8
     - 183
     - 512
     - 329
   * - latency_one_256_w4
     - 145
     - 512
     - 367
   * - latency_one_256_w8
     - 183
     - 512
     - 329
   * - latency_lane_33_w4
     - 1,768
     - 1,862
     - 85
   * - latency_lane_33_w8
     - 2,310
     - 2,424
     - 87
   * - latency_lane_40_w4
     - 1,413
     - 1,491
     - 72
   * - latency_lane_40_w8
     - 1,951
     - 2,053
     - 93
   * - latency_lane_48_w4
     - 992
     - 1,067
     - 75
   * - latency_lane_48_w8
     - 1,575
     - 1,667
     - 77
   * - latency_lane_64_w4
     - 214
     - 512
     - 298
   * - latency_lane_64_w8
     - 706
     - 819
     - 100
   * - latency_lane_256_w4
     - 222
     - 512
     - 290
   * - latency_lane_256_w8
     - 183
     - 512
     - 329
   * - latency_one_33_w4_empty
     - 602
     - 711
     - 109
   * - latency_lane_33_w4_empty
     - 1,755
     - 1,862
     - 95

At full load every report leaves 134 cycles or more inside the 512 cycles of the requirements. The
second carrier estimate added 26 cycles to the worst report of load_aligned, and 25 cycles to the
one-channel reports of 33- and 40-symbol grants whose bound comes from the window's close.

Mutants
=======

A mutant is a one-line fault in the RTL that a test must catch. dv/mutants/mutants.tsv holds one row
per mutant with the file and line, the kind (control or data), the old and the new text, and the tests
that run against it. dv/mutants/mutate.py draws new rows with shuf from the lines of one unit, half of
them in control logic, and takes each fault from a fixed list of operators (comparisons, logic and
arithmetic operators, one-bit constants and shifts). Later draws only add rows. A row leaves the table
only when its line is gone from the RTL or the mutant does not build.

The first draw gave 30 rows over 1,517 candidate lines, about one row per 50 lines. A unit that gains
RTL in a release gets one more row per 50 candidate lines added since the previous release, rounded
up, drawn from the added lines only (``mutate.py gain BASE`` and ``mutate.py draw UNIT COUNT TESTS
BASE``).

``make mutants`` applies every row to a copy of the tree under build/mutants/<id>/ and runs its tests
there in the simulator, one mutant per core (``MUTANT_JOBS``) or in make's job slots under
``make -j``. The line is found by its number, or by its text when edits above it have moved it, as
long as the text occurs once in the file. The stimulus of make ted-ndv-gen is copied into each tree.
The verdicts are listed below. Only KILLED, EQUIV and a waived SURVIVED pass.

.. list-table:: Mutant verdicts
   :header-rows: 1
   :widths: 16 84

   * - Verdict
     - Meaning
   * - KILLED
     - A test failed while it ran: its FAIL line, the FAIL line of the cycle watchdog, or an error
       report of the simulator with a simulation time
   * - EQUIV
     - Every test passed, and the mutant was proved equal to the original RTL (section `Equivalence
       proofs`_)
   * - SURVIVED
     - Every test passed. It passes only when the row is waived in dv/mutants/survivors.txt, which
       may list at most two rows, each with its reason
   * - ERROR, TIMEOUT
     - A test did not build, crashed or gave no result within 1,800 s of wall-clock time. This is a
       failure, not a kill
   * - GONE, NOBUILD, NOTEST, UNPROVED
     - The line is gone, the copy does not build, the row names no test of dv/tests.list, or the
       equivalence proof failed or gave no answer

Equivalence proofs
------------------

A surviving row listed in dv/mutants/equivalent.tsv is proved equal to the original RTL with eqy. Both
the original and the mutated copy are read with read_slang, with the mutated module as the top and
each parameter set of the shipped builds that the row lists. Out-of-range selects and indices, which
some faults create, are read as undefined bits, as the simulator reads them. eqy cuts both designs
at every matched signal and first tries temporal induction with SAT on each part, up to 5 steps, and
then a SymbiYosys k-induction proof of depth 8. The parameter sets of a row run side by side. Every
set must pass within 2,400 s (``MUTANT_PROOF_TIMEOUT``), or the row fails. ``make mutants-prove`` runs
the proofs alone, and in ``make mutants`` the rows with a proof start first.

A row may name submodules to be kept. They are read as the same black box in both designs, so their
bodies are not compared, while their inputs are still matched and proved equal. A module can be kept
only when the mutant line lies outside it, which the runner checks. M35 keeps the Farrow
(ftr_interp_farrow) and the tag FIFO (ftr_fifo) of ftr_interp. Without them, 8 parts of the unchanged
Farrow weight code failed at CHANNELS=4. M47 keeps the carrier start (ftr_carrier_start) and the CORDICs
(ftr_cordic) of ftr_carrier.

M35 and M47 are proved at the reduced build only (CHANNELS=4, LANE=0 and LANE=1). At CHANNELS=32 the
partitioning of eqy alone did not finish within 15 minutes for M35, and M47 gave no answer within 900 s
with 1,280 of its 1,562 parts proved, so the full build is not proved. Neither fault depends on the
size. The extra loop pass of M35 addresses hold_off entry LANE_CHANNELS at every size, one past the
array, and that write is dropped. M47 changes the lower clamp of the held phase gain from "below 3" to
"at most 3", which sets a gain of 3 to 3.

The proof times below were measured by ``make mutants-prove IDS=<row>`` on the shared machine at a load
average between 10 and 40, with the parameter sets of a row side by side. In ``make mutants`` the M35
proof is the longest job, so it sets the length of the target.

.. list-table:: Equivalence proof times
   :header-rows: 1
   :widths: 12 28 36 24

   * - Row
     - Top
     - Parameter sets
     - Time
   * - M02
     - ftr_tlink
     - 1
     - same netlist
   * - M17
     - ftr_pdet_corr
     - 1
     - 20 s
   * - M27
     - ftr_ted_summary
     - 1
     - 202 s
   * - M35
     - ftr_interp
     - 2
     - 555 s
   * - M47
     - ftr_carrier
     - 2
     - 234 s
   * - M52
     - ftr_tbase_sync
     - 1
     - same netlist
   * - M54
     - ftr_ted_summary
     - 1
     - same netlist

Tests written for mutants
-------------------------

The survivors of the first run showed gaps in the unit tests. The tests below were added to close
them, and each names the rows it kills.

.. list-table:: Tests added for mutants
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Check
     - Rows
   * - servo_holdover_fast, servo_holdover_slow
     - Lock at +20 or -20 ppm, drop the only link, and require the phase to move at most 5 ns over 80
       exchange periods of holdover. A correction off by the slew limit drifts about 74 ns in 64
     - M07
   * - servo_restart
     - The DR-4 jump with bound assertions that a receive stamp follows its delimiter by two cycles
       and that xchg.restart follows every jump by one cycle
     - M04, M05
   * - ted_meld
     - Delay variance of the MELD loop at every roll-off and Es/N0 point of the detector target,
       within 10% of the float model. The lock tests cannot see the coincidence gate, which changes
       only the self-noise
     - M26
   * - ted_long
     - Detector loop on 16 noise-free QPSK bursts with a 64-symbol preamble, so that symbols 32 to 63
       are read from the preamble store. The ranging estimate must be within 0.01 sample of the model,
       every soft symbol within 0.03 of the float model's (the data loop runs at KP_DATA 4), and both
       carrier estimates within 0.05 rad and 5 percent of the true phase and gain
     - M34
   * - top_carrier_start_unused
     - PROF_START holds 0x7FFF0001 on profiles with 32- and 33-symbol preambles, which the block must
       ignore, so the start offset comes from PROF_RANGING. Added as a top-level case
     - M42
   * - ted_short_grant
     - Detector loop on four one-symbol and four two-symbol grants with the 32-symbol reset preamble
       at Es/N0 = 60 dB, each burst its grant's first preamble symbols. The ranging estimate must be
       within 0.01 sample of the model's and the power within 2 percent. The testbench's 15 dB MER
       floor assumes a whole preamble and is not applied to a grant shorter than its preamble, whose
       one-symbol bursts report 2.3 to 7.5 dB, as the float model's MER rule gives on the same samples
     - M53
   * - servo_outliers
     - Servo locked as in servo_acquire, then 256 exchanges with 200 to 500 ns of extra delay on 5%
       of the frames of each path. Every delayed exchange must be rejected by the minimum filter, the
       RMS phase error must stay within 0.5 ns and its change within 0.3 ns per exchange, with no
       step and no loss of lock
     - M56

Results
-------

The table below gives the last verdict of every row. The last full ``make mutants`` run took 5 min 26 s
with ``MUTANT_JOBS=2`` on a table of 37 rows. M22 and M24 had left the table because their lines are
gone from the rebuilt interpolator and carrier start, and M31 to M39 were drawn from the RTL that the
release added. The release since then added the second carrier step, the split adds of the delay unit
and the servo, and the ninth profile word. Every line of the table was still found (``mutate.py
check``), and M40 to M46 were drawn from the lines that those changes added. M47 was drawn after the
held preamble tracking was added to the carrier.

All rows except the four proved in the full run (M01, M02, M17 and M27, whose files did not change)
were then run again on this revision with ``mutate.py run`` and ``MUTANT_JOBS=2``, in four batches. The
batches without a proof took from 28 s to about 3 min, and the batch with the M35 proof took
7 min 40 s. ted_long now passes on the unmodified RTL and kills M34. M42 survives every detector test,
because every detector case writes PROF_START equal to PROF_RANGING up to a 33-symbol preamble. It is
killed by top_carrier_start_unused, run alone against it afterwards. The carrier rows M25, M31, M32 and
M40 were run again on the carrier with the held preamble tracking and are still killed. M47 survives
the detector tests and is proved equivalent (section `Equivalence proofs`_). M48 to M54 were drawn
from the lines that the fixes of this revision added to carrier, grant, rpt, servo, tbase and ted
(``mutate.py gain fd4dc6b``), and run with ``mutate.py run``. M53 survived its first test, and
ted_short_grant was written for it. M01 has since left the table, because the range check of the
link index that it changed went with the LINK and LINKS parameters of ftr_tlink, which now takes its
link's settings as a port. ftr_tlink no longer has parameters, so M02 is proved once, and its mutant
synthesizes to the same netlist as the original. M55 to M57 were drawn from the lines that the
holdover exit and the per-link register ports added to servo, tdelay and tlink (``mutate.py gain
8eeb127``). M56 survived its first tests, and servo_outliers was written for it. Of the 54 rows, 45
are killed, 7 are proved equivalent and 2 are waived, and no row is open.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 8 12 10 12 58

   * - Row
     - Unit
     - Kind
     - Verdict
     - Caught by
   * - M02
     - tlink
     - data
     - EQUIV
     - equivalence proof
   * - M03
     - tdelay
     - control
     - KILLED
     - servo_dr4
   * - M04
     - tdelay
     - data
     - KILLED
     - servo_restart
   * - M05
     - servo
     - control
     - KILLED
     - servo_restart
   * - M06
     - servo
     - control
     - KILLED
     - servo_acquire
   * - M07
     - servo
     - data
     - KILLED
     - servo_holdover_fast
   * - M08
     - tbase
     - control
     - KILLED
     - tbase_conv
   * - M09
     - tbase
     - control
     - KILLED
     - tbase_nco
   * - M10
     - tbase
     - data
     - KILLED
     - tbase_nco
   * - M11
     - ingest
     - control
     - KILLED
     - ingest_ring
   * - M12
     - ingest
     - data
     - KILLED
     - ingest_ring
   * - M13
     - mf
     - control
     - KILLED
     - mf_random
   * - M14
     - mf
     - data
     - KILLED
     - mf_random
   * - M15
     - pdet
     - control
     - KILLED
     - pdet_single
   * - M16
     - pdet
     - control
     - KILLED
     - pdet_single
   * - M17
     - pdet
     - data
     - EQUIV
     - equivalence proof
   * - M18
     - grant
     - control
     - KILLED
     - grant_fill
   * - M19
     - grant
     - control
     - KILLED
     - grant_fill
   * - M20
     - grant
     - data
     - KILLED
     - grant_fill
   * - M21
     - interp
     - control
     - KILLED
     - ted_lock
   * - M23
     - interp
     - data
     - SURVIVED
     - not caught, waived in dv/mutants/survivors.txt
   * - M25
     - carrier
     - data
     - KILLED
     - ted_lock
   * - M26
     - ted
     - control
     - KILLED
     - ted_meld
   * - M27
     - ted
     - control
     - EQUIV
     - equivalence proof
   * - M28
     - ted
     - data
     - KILLED
     - ted_lock
   * - M29
     - rpt
     - control
     - KILLED
     - rpt_regs
   * - M30
     - rpt
     - data
     - SURVIVED
     - not caught, waived in dv/mutants/survivors.txt
   * - M31
     - carrier
     - control
     - KILLED
     - ted_lock
   * - M32
     - carrier
     - data
     - KILLED
     - ted_start_r100
   * - M33
     - grant
     - control
     - KILLED
     - grant_fill
   * - M34
     - interp
     - control
     - KILLED
     - ted_long
   * - M35
     - interp
     - data
     - EQUIV
     - equivalence proof for LANE=0,CHANNELS=4 LANE=1,CHANNELS=4
   * - M36
     - rpt
     - control
     - KILLED
     - rpt_regs
   * - M37
     - tbase
     - control
     - KILLED
     - tbase_jump
   * - M38
     - ted
     - control
     - KILLED
     - ted_lock
   * - M39
     - ted
     - data
     - KILLED
     - ted_lock
   * - M40
     - carrier
     - control
     - KILLED
     - ted_lock
   * - M41
     - interp
     - control
     - KILLED
     - ted_lock
   * - M42
     - ted
     - data
     - KILLED
     - top_carrier_start_unused
   * - M43
     - servo
     - control
     - KILLED
     - servo_acquire
   * - M44
     - servo
     - data
     - KILLED
     - servo_acquire
   * - M45
     - tdelay
     - control
     - KILLED
     - servo_acquire
   * - M46
     - rpt
     - control
     - KILLED
     - rpt_regs
   * - M47
     - carrier
     - control
     - EQUIV
     - equivalence proof for LANE=0,CHANNELS=4 LANE=1,CHANNELS=4
   * - M48
     - carrier
     - control
     - KILLED
     - ted_pre64_held
   * - M49
     - grant
     - control
     - KILLED
     - grant_rate_floor
   * - M50
     - rpt
     - control
     - KILLED
     - rpt_regs
   * - M51
     - servo
     - control
     - KILLED
     - servo_preferred_return
   * - M52
     - tbase
     - data
     - EQUIV
     - same netlist as the original (the widened select is cut back to the register's width)
   * - M53
     - ted
     - control
     - KILLED
     - ted_short_grant
   * - M54
     - ted
     - data
     - EQUIV
     - same netlist as the original (the narrower cast keeps the rounding constant's value)
   * - M55
     - servo
     - data
     - KILLED
     - servo_holdover_exit_short
   * - M56
     - tdelay
     - data
     - KILLED
     - servo_outliers
   * - M57
     - tlink
     - data
     - KILLED
     - tlink_loopback

Running
=======

One test runs with ``make sim TEST=<name>`` and any testbench with ``make sim-one``, both described in
the README. A test of the full-load and report latency cases run through dv/run_tests.py directly needs
``make load-cases`` first. The testbench also builds with Verilator, which is used for line and branch coverage:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -F dv/tb/ftr_tb.f rtl/common/sim/fakeram_256x64.sv \
     --top-module ftr_tb_top -Mdir build/<name>/verilator -o ftr_tb_top
   build/<name>/verilator/ftr_tb_top +case=... +verilator+rand+reset+2 +verilator+seed+<seed> \
     +verilator+error+limit+1000

The error limit keeps a run going after the first $error, so that it reaches its FAIL line.

ftr_tb_top has the parameters CHANNELS and LINKS of ftr_top and passes them down. A reduced build is
simulated by adding ``-GCHANNELS=4 -GLINKS=1`` to a test's arguments. The hand-made cases use
channels 0 to 3 and link 0 only, so they run on the reduced build as well, except strobes (channels 0
to 7) and failover (two links).
