ftr_rpt turns each burst summary from the two demodulator lanes into one report beat, keeps the
per-channel statistics, holds every register and drives the interrupt. It is split into the modules
below. Only the pclk half of ftr_rpt_apb runs on pclk.

.. list-table:: ftr_rpt modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ftr_rpt_apb
     - APB4 completer on pclk and the clock-crossing handshake into clk
   * - ftr_rpt_regs
     - Operation sequence, status reads, snapshot register, interrupt register writes
   * - ftr_rpt_cfg
     - Configuration registers with their reset values, the configuration interface, jump and
       clear commands
   * - ftr_rpt_irq
     - Event edges, IRQ_STATUS, IRQ_ENABLE and the irq level
   * - ftr_rpt_range
     - Lane arbitration, ranging arithmetic, report record, report FIFO
   * - ftr_rpt_stats
     - Eight counter banks, event registers and the counter read port
   * - ftr_rpt_stats_bank
     - One 64-bit counter per channel with read-modify-write and forwarding

APB bridge
----------

The bridge moves one transfer at a time. The pclk side registers the address, data, strobes and
direction, then raises req. The clk side sees req through ftr_sync, copies the transfer registers (they
are stable while req is high), raises busy and passes the operation to the register file. When the
register file answers it raises ack with the read data and error bit held in clk registers. The pclk
side completes the transfer when it sees ack, drops req, and raises req for the next transfer only after
it has seen both busy and ack low. The clk side drops busy and ack after it sees req low.

The signals that cross are listed below. Every control signal goes through its own two-flop
synchronizer. The multi-bit registers are never synchronized because the handshake holds them stable
while the other side reads them, and none of them is reset, so a reset of their own domain cannot
change them under the other side.

.. list-table:: Bridge crossing signals
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Direction
     - Meaning
   * - req
     - pclk to clk
     - Transfer registers hold a transfer. Synchronizer resets high in clk
   * - seen
     - pclk to clk
     - The pclk side sees reset_flag
   * - reset_flag
     - clk to pclk
     - clk reset handshake in progress
   * - busy
     - clk to pclk
     - The clk side has taken a transfer, or its reset handshake is not over. Synchronizer resets
       high in pclk
   * - ack
     - clk to pclk
     - The answer is ready. Synchronizer resets high in pclk
   * - quiet_flag
     - pclk to clk
     - pclk reset handshake in progress
   * - quiet_seen
     - clk to pclk
     - The clk side has seen quiet_flag and has been idle with req low since. Synchronizer resets low
       in pclk
   * - xfer_addr, xfer_wdata, xfer_strb, xfer_write
     - pclk to clk
     - Transfer registers
   * - resp_rdata, resp_error
     - clk to pclk
     - Answer registers

A clk reset sets reset_flag and busy. After the reset the clk side raises the flag, drops it and raises
it again, each time waiting until seen follows, because the first answer can still belong to an earlier
reset. busy stays high until the second answer, which keeps pclk from starting a transfer in between.
Whenever the pclk side sees the flag it completes a transfer in flight with PSLVERR and drops req. After
the handshake the clk side takes no request until it has seen req low (the armed state), and the
request synchronizer resets high, so a request raised before pclk saw the reset is never executed. A
transfer that starts while the flag is visible waits for it to clear, for up to 16 pclk cycles of flag,
and is refused with PSLVERR only if the reset outlasts that. An access in the first pclk cycle after a
clk reset therefore waits a few cycles and is served normally.

A clk reset that comes after the clk side has executed a transfer but less than three pclk cycles before
PREADY is sampled cannot reach pclk in time, because the flag needs two synchronizer stages and PREADY is
registered. No bridge can answer such a transfer with PSLVERR, so the pclk side reports the reset on the
next transfer instead. After every answer that came through ack it watches the flag for four pclk cycles
(watch), which also covers a synchronizer that resolves a cycle late. A flag seen then sets owed, and
the next transfer is answered with PSLVERR from the hold state without raising req, so it is never
executed. An answer that the flag itself turns into PSLVERR clears watch and owed, and a pclk reset
clears both, so one reset is never reported twice. A reset seen in the pclk cycle after PREADY can also
be reported this way, which costs software one repeated access. The outcomes are listed in the interface
specification (section Resets of one domain).

A pclk reset drops req and the pclk state. The clk side may still hold the cut request in its
synchronizer, for as long as the clock ratio makes it take, and then completes it from the unchanged
transfer registers. A pclk reset therefore also sets quiet_flag, and the pclk side raises no request
until a handshake on that flag is over. The clk side raises quiet_seen once it has seen the flag high
and has then been idle with req low for three clk cycles in a row, and drops it when it sees the flag
low. The last of the three cycles looks at req sampled after the flag rose, even with one synchronizer
resolving a cycle late, so from then on the clk side can no longer start the cut transfer. As after a
clk reset, the pclk side drops the flag at the first answer, raises it again once quiet_seen has
fallen and counts only the answer to the second rise, because the first may still belong to an
earlier reset. The flag is low again after the handshake. Every step waits for a level, never for a
count to change, so the time does not depend on the clock ratio. Between transfers the pclk side also
waits for busy and ack low.

During the clk reset handshake the clk side counts as idle although busy is high, because no transfer
is in flight then. The two handshakes therefore overlap after a reset of both domains. Counted with a
late synchronizer on every crossing, the pclk side can raise req 10 pclk plus 16 clk cycles after a pclk
reset ends and 15 pclk plus 9 clk cycles after a clk reset ends, plus the rest of a cut transfer that
the clk side is still executing. Both fit the 24 pclk plus 24 clk cycles that the interface
specification (Register access time) allows for the recovery.

None of these rules depends on the ratio of the two clocks. A bounded formal check in
dv/unit/rpt/formal drives both clocks and both resets freely and shows that no transfer is executed
twice, that every OKAY answer comes from executing its own transfer, and that PREADY only rises in an
access phase. It runs as `sby -f -d <build folder> ftr_rpt_apb.sby bmc` in that folder, and its depth
and result are given in the verification section below. The unit tests also run the reset sweeps with
pclk faster than clk, and the first transfer after a reset with pclk at exactly 8, 16, 24 and 32 clk
periods and just off them.

Register file
-------------

The register file takes one operation at a time from the bridge. Decode is a compare on the registered
address, with bits 1:0 ignored in every block. A write lands in the cycle after op_valid and completes
one cycle later. A read registers the configuration word, the status word and the link status word at
the address, selects one of them in the next cycle and completes two cycles after op_valid. A low-word
read of a statistics counter goes to ftr_rpt_stats and completes when the bank answers. Configuration is held as
32-bit words with a writable mask per word, and the configuration interface is wired straight from the
words. The coefficient sets and the preamble store reset to the values given in the register map, so a
test needs few writes before it starts.

Each profile has nine words in a slot of sixteen. The ranging constants of PROF_GAINS, PROF_RANGING and
PROF_START travel with the rest of the profile in the snapshot that the grant unit takes. ftr_ted uses
them to scale the detector error and the preamble's derivative errors, to form the load (C - E) / S and
the start offset (C0 - E0) / S0, which takes PROF_START from a 34-symbol preamble on. Each division is
made once per burst by a pipelined divider of the lane. ftr_ted_summary receives the load already
scaled, so it needs none of the six fields.

Reads of TS_LO, TOD_LO, OFFSET_LO and DELAY_LO load the high half into the shared snapshot in the same
cycle as the low half is taken, and a statistics low-word read loads it from the bank's answer.

Statistics
----------

Each of the eight counters has its own bank (ftr_ram_2p, CHANNELS x 64 bits). The sources are the grant
unit's accepted grants, the reports accepted at the port, the ring overflow event and the anchor slip
event. A report adds to the REPORTS bank and, by its flags, to the FOUND, NO_ENERGY, COLLISION and
TRUNCATED banks. No source can give two events in one cycle, so every bank sees at most one event per
cycle and events that meet in a cycle never queue.

A bank is a three-stage pipeline, shown below. The newest value of a channel is taken from the stage
ahead, then from the word written in the last cycle, then from the RAM. That covers back-to-back events
on one channel and the RAM's old-data read during a write.

.. list-table:: Counter bank stages
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Issue
     - The event or a waiting counter read reads the RAM, and the add (0 to 2) is formed
   * - Low
     - Forwarding select, then the low 32 bits plus the add, carry registered
   * - High
     - High 32 bits plus the carry, RAM write and, for a read, the answer

RAM words are never reset. A written bit per channel and bank, in reset flops, makes a channel read as
zero until its counter is first written. Clearing these bits takes one cycle after a clk reset or a
STATS_CLEAR, and nothing has to wait for a sweep of the RAM. Events still in the pipeline at a clear are
dropped with the counts, and a counter read in the pipeline answers with the count before the clear.

A waiting counter read takes the bank's slot, even in a cycle with an event. An event of another
channel in that cycle is held back in a held bit of its channel (CHANNELS flops per bank, reset and
cleared with the counts). The next slot of that channel, an event or a read, adds the held event with
its own, so an add is 0, 1 or 2. An event whose channel already holds one takes the slot instead, and
the read waits a cycle. Held bits are set only when a read takes the slot, and each cycle that a read
waits clears one held bit of another channel. A read is therefore issued within CHANNELS - 1 cycles and
answered 4 to CHANNELS + 3 cycles after stats_read_valid, which a_stats_read_bound in ftr_rpt_chk
checks. A read of a channel with a held bit returns the count with the held event, so every read sees
every event up to its slot.

The APB bound of the interface specification (Register access time) adds up as follows, counted from
the pclk edge that ends the setup phase. A late synchronizer is counted on every crossing.

.. list-table:: Register access time
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - pclk
     - clk
   * - Access phase, then req raised from the hold state
     - 2
     -
   * - Previous transfer's req low to busy and ack low, then back in pclk (back-to-back only)
     -
     - 4
   * - req to op_valid
     -
     - 4
   * - op_valid to stats_read_valid, slot, bank stages, op_done and ack
     -
     - 7
   * - Wait for the slot
     -
     - 31
   * - ack to PREADY sampled
     - 5
     -
   * - Total
     - 7
     - 46

Report assembly
---------------

The two lanes are served round robin, one summary per cycle, while the report FIFO has room. An
occupancy count of summaries in the pipeline and in the FIFO gates the lanes' ready, so the FIFO never
refuses a push. Each lane serves its own channels, so per-channel order is kept. The ranging pipeline is
listed below.

.. list-table:: Ranging stages
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - 1
     - Peak index less MF_DELAY in whole samples, refine plus correction in 1/8192 sample (18 bits)
   * - 2
     - Whole samples less the expected index's whole part, fraction less its fraction part
   * - 3
     - Whole difference plus the fraction's carry, giving the difference modulo 2^32 samples in
       1/8192 sample, read as signed
   * - 4
     - Difference << (k - 1), then >>> 5, giving 1/256 tick
   * - 5
     - Saturation to 24 bits with out of window, report record

Every stage holds at most one add of 32 bits. The fraction adds of stages 1 and 2 are 18 bits wide
and run beside the whole-sample adds, and saturation checks that the bits above the offset repeat its
sign instead of comparing. The pipeline keeps five stages, so the report latency is unchanged.
``make synth-unit-ftr_rpt`` on commit 64b1017 gives ftr_rpt a worst slack of +218 ps at the slow
corner, in a statistics bank, and the ranging pipeline's worst path (stage 3 into the difference)
+270 ps.

MF_DELAY is 8 samples, the matched filter's group delay, because the filtered stream keeps the raw
sample index. It is the pipeline constant of the demodulator's summary and is subtracted here and
nowhere else. The calibration is already in x, so an on-time burst reads zero for any latency and
calibration. When found is clear the offset, cfo, power and mer fields are zero.

The report FIFO holds 8 beats in flops. done.valid pulses with the channel one cycle after each beat is
taken at the port, and the same event feeds the statistics.

Interrupts
----------

Level inputs (ts_locked, ts_holdover, the failover indication and each link's up) are turned into events
by edge detection, and the jump, overflow and slip pulses are taken as they come. The events are
registered, then set IRQ_STATUS in the next cycle. irq is registered from IRQ_STATUS and IRQ_ENABLE.

Verification
------------

The unit testbench is dv/unit/rpt/ftr_rpt_tb.sv. It drives the interfaces around ftr_rpt, has an APB
requester on its own clock and computes every expected value from the register map and the interface
specification. Its tests are listed below. Each runs with `make sim TEST=<name>`, from random initial
state of ftr_rpt.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - rpt_regs
     - Every word of the map read after reset (decode, PSLVERR, reset values), write masks and byte
       strobes of every writable register, the profile stride, reads and writes of the reserved
       profile words, the configuration interface against the written words, read-only writes,
       status and snapshot reads, the software jump pulse, interrupts, STRAY_SAMPLES
   * - rpt_range
     - Zero offset for on-time bursts with calibration at k = 1 and k = 6, saturation edges at both
       rates, 800 random summaries on both lanes against an independent offset model, report
       backpressure with long stalls, one done per report
   * - rpt_stats
     - Every source at once, often on one channel, reads in flight, every counter against a count
       model, STATS_CLEAR, carry into the high word
   * - rpt_stats_busy
     - An overflow event in every cycle, on the channel read, round robin over every channel and at
       random, with 120 reads of the OVERFLOW and GRANTS counters, each read's time checked against
       the specification's bound and its value against the count model, every counter checked
       exactly once the events stop, then a read in the first cycle after a reset of each domain
   * - rpt_stats_busy_fast
     - rpt_stats_busy with pclk at 555 MHz, faster than clk
   * - rpt_clk_reset
     - Short clk resets (1, 2 and 4 cycles) at every clk cycle of a write, then a write in the first pclk
       cycle after the reset, which must be refused after a late reset and only then, a refused
       transfer in a long reset, reset values after a reset
   * - rpt_clk_reset_late
     - A register write with a 4-cycle clk reset at each of 64 clk cycles from its start. Each answer
       is checked against the register value read after it: kept after OKAY, reset value after
       PSLVERR, and after a late reset OKAY, a refused next access and the reset value. The late reset
       must fall within three pclk cycles of PREADY
   * - rpt_pclk_reset
     - pclk resets at every pclk cycle of a command write and of a data write, then an access in the
       first cycle after, no write executed twice and none half written
   * - rpt_clk_reset_fast, rpt_clk_reset_late_fast, rpt_pclk_reset_fast
     - The reset tests with pclk at 555 MHz, faster than clk
   * - rpt_apb_first
     - 32 resets, of both domains (clk released before or after pclk) and of pclk alone, with presetn
       low for 1 to 4 pclk cycles. Two pclk cycles after presetn rises a read of ID or a write of a
       random channel's CHAN_CALIBRATION is set up, and its answer must come within 7 + 24 pclk plus
       15 + 24 clk cycles of the end of the setup phase, without PSLVERR and with the value in effect
   * - rpt_apb_first_fast
     - rpt_apb_first with pclk at 555 MHz
   * - rpt_apb_first_8, _16, _24, _32
     - rpt_apb_first with pclk at exactly 8, 16, 24 and 32 clk periods (20,832 to 83,328 ps)
   * - rpt_apb_first_8_near, _16_near, _24_near, _32_near
     - rpt_apb_first with the pclk period 8 ps longer than those
   * - rpt_regs_unaligned
     - ID, TS_LO and IRQ_ENABLE read at their addresses plus 1 to 3, and IRQ_ENABLE, CTRL, JUMP_LO,
       JUMP_HI and JUMP_CMD written there, each checked at the aligned address, at the configuration
       interface or by the jump pulse
   * - rpt_regs_reduced, rpt_range_reduced, rpt_stats_reduced
     - The same tests at CHANNELS = 4 and LINKS = 1 (testbench top ftr_rpt_tb_reduced)

Every test above passes in the simulator from random initial state. The testbench has not been run
under Verilator on this revision of the bridge. The bounded formal check of the bridge in
dv/unit/rpt/formal gives the results below. The unbounded proofs of the bridge, including the
late-reset outcome, and the bounded progress proofs at pclk = clk / 4 and clk / 8 are run by
``make formal`` (ftr_rpt_apb safety, progress, progress_8 and reset_error).

.. list-table:: Formal check of the APB bridge
   :header-rows: 1
   :widths: 24 76

   * - Task
     - Result
   * - bmc, 52 steps
     - No counterexample (about 14 minutes on one core)
   * - cover, 48 steps
     - A refused transfer is reached at step 33 and an OKAY transfer at step 45 (about 40 seconds)
