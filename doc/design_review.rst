===============
Design Review
===============

.. sectnum::

The architecture was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. They worked concrete cases through the plan and reported only faults they
could show. A second reading of the plan and the requirements added the cases R2-1 to R2-6. The
change that added the second carrier estimate and the start-pass ranging constants (DR-20 and DR-21)
was reviewed in the same way, and its findings are S2-1 to S2-11. The change that tracks the held
preamble against its known symbols was reviewed in the same way, and its findings are S3-1 to S3-7. A
reading of the burst half's RTL and the report path before release found RL-1 to RL-3, and
the random and stall tests written for the release found RL-4 to RL-7. The release candidate's
failing and listed cases gave RL-8 to RL-17. The restated rate rules of RL-9 to RL-12 were reviewed
in the same way as the plan, by a reader of the requirements and the changed rules only, and its
findings are RV-1 to RV-13. A floor of the rate boundary at the earlier burst's last read, proposed
for RV-2, was reviewed in the same way, and its findings are RV-14 to RV-24. Top-level probes of the
listed weaknesses and the reading of their failures gave RL-18 to RL-20, and the last layouts RL-21.
The zeroing of symbols at a boundary gave RL-22, and a reading of its RTL RL-23 to RL-25. Tests at
the top-level ports of the release candidate found RC-1 to RC-8 and RC-10, a reading of the servo's
link rule RC-11, and its layouts RC-9 and RC-12. The changed
servo link rule and the anchors before the first jump were reviewed in the same way as the plan, and
the findings are RT-1 to RT-9. The changes of the demodulator, the bridge and the window decision
were reviewed in the same way, and the findings are RB-1 to RB-10.
Each fault,
its fix and the test or run that covers it are listed below. Severity is high where a report, a symbol
count or a target would be wrong in normal operation, medium where it would be wrong after an error or a
reconfiguration, and low where it needs a rare edge case.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - 32 aligned channels at 5.12 Msym/s with windows of plus or minus 4 symbols. With one issue per
       cycle, an iterative divider and CORDIC and a 16 to 20 cycle loop, the last report leaves 560 to 640
       cycles after its last sample, over the 512 allowed
     - high
     - Two demodulator lanes, two samples per ring word with a staging bypass, pipelined divider and
       CORDIC, a loop round trip of at most 24 cycles from a stage list, prefetch outside the loop
     - load_aligned, load_staggered and load_backpressure (32 channels at 5.12 Msym/s for about 200
       us, report time against the 512-cycle limit)
   * - DR-2
     - Grant A at k = 1, grant B at k = 2 with an 8-symbol guard. Switching rate, strobes and filter at the
       window pointer changes them 28 symbols before A ends and converts B with A's anchor
     - high
     - The profile in effect changes only at a rate boundary in the guard. B's anchor is derived from the
       boundary and checked by the sync beat. Profile fields are snapshotted per grant
     - grant_rate (boundary placement, both directions, with the calibration in the midpoint), tbase_rate and front_rate (anchor from the
       boundary, four channels across the wrap), tbase_strobe_rate (symbol strobes switch at the boundary, every pair of rates), mf_switch
       (coefficients switch at the boundary index).
       top_rate_switch (k = 1 to 2 and back) and top_rate_guard (k = 5 to 6 and back with a set
       change, strobes across both) at the top level
   * - DR-3
     - An on-time burst with a nonzero channelizer latency reads an offset equal to that latency, because
       the latency was removed on both sides
     - high
     - One sample-index to time mapping for both sides. The calibration sits only in the expected index
     - rpt_range (zero offset with a nonzero calibration, k = 1 and k = 6), model_zero_offset at the top
       level (known: fails on the soft-symbol bound, its offsets are within tolerance)
   * - DR-4
     - A servo step of -1 us with 7 requests in flight pairs new t2 with old t3, gives a phantom offset,
       starves the minimum filter and steps again. A sync beat in the jump cycle leaves the anchor off by J
     - high
     - Jump epoch per t3 entry, straddling exchanges dropped, filters restarted, no step for 16 clean
       exchanges, J applied inside the anchor write path
     - servo_dr4 (jump with 7 frames in flight), servo_acquire, tbase_jump (jump in the cycle of a
       sync beat), top_jump_queued (software jump with grants queued across it), grant_jump (queued windows converted again after a jump)
   * - DR-5
     - Random context RAMs after power-up or a clk reset keep a random correlator energy and random
       statistics forever
     - medium
     - Valid bits in reset flops for every RAM context, zero on an invalid read, fill counts before
       running sums. Statistics counters carry a written bit per channel in reset flops instead of a
       sweep, so an unwritten counter reads zero
     - Every unit and top-level test starts its unit or ftr_top from random state (pdet_reset, mf_reset,
       ingest_reset, rpt_regs, smoke, top_k1 and the rest)
   * - DR-6
     - A grant accepted in the first cycle after a clk reset is converted with the reset anchor, lies
       minutes ahead, fills its queue and blocks every channel
     - high
     - Anchor valid bit, immediate in-order report for an unanchored, early or late window, conversion
       again on every anchor change
     - grant_reset and grant_skip at unit level. top_clk_reset at the top level (a clk reset with a
       window open and a grant queued, a grant in the first cycle after it). top_reset covers the same
       and is known (fails on the soft-symbol bound)
   * - DR-7
     - Grant A with coefficient set 0 and B with set 1. The filter followed the window pointer and filtered
       A's last symbols with B's coefficients. A profile rewrite during a burst gave neither outcome
     - medium
     - Profile snapshot at the window pointer, coefficient set switched at the rate boundary
     - grant_profile (snapshot kept across a rewrite), mf_switch, top_profile_snapshot (sets 0 and 1
       back to back at k = 1, profiles rewritten during an open window and during demodulation),
       top_store_snapshot (preamble store rewritten during an open window)
   * - DR-8
     - An APB write in flight meets a 4-cycle clk reset, is executed twice, and the next transfer completes
       on a stale acknowledge
     - medium
     - Reset-aware four-phase handshake: the clk side waits for request low after reset, the clk reset is
       stretched into pclk, the request rises only after the acknowledge is low
     - rpt_clk_reset, rpt_clk_reset_late, rpt_pclk_reset and their fast-pclk variants, make formal
       (ftr_rpt_apb:safety, progress and reset_error), top_pclk_reset (writes and JUMP_CMD cut by a pclk
       reset at every pclk edge, executed at most once), top_apb_clk_reset (4-cycle clk resets swept
       over a write)
   * - DR-9
     - Ranging with the tracking detector: data-aided Mueller-Muller has a floor of 0.030 symbol RMS
       over 31 errors, over the 0.025 target
     - high
     - A fixed data-aided maximum-likelihood ranging estimator, independent of the tracking detector,
       with an error budget shown by the float model first
     - make model-budget (0.0204 symbol in the float model), ted_lock with every detector, and
       model_ranging in make test (2,000 bursts through ftr_top, 400 per tracking detector, RTL
       0.0210 symbol against the float model's 0.0209 on the same bursts)
   * - DR-10
     - Initial ranging at k = 6 with a peak at +511.5 symbols overflows the signed 24-bit offset
     - low
     - Half-open window of [x - 1,024, x + 1,024) samples, saturation with the out-of-window flag
     - model_ir_edges_k6 (k = 6, W = 1,024, bursts on the first and last positions, offsets -2^23 and
       2^23 - 8,192 in 1/256 tick, both out of window)
   * - R2-1
     - One channel's samples stop with 16 grants queued. No rule reports its grants, the 17th grant holds
       s_grant_tready low and blocks every channel until a clk reset
     - high
     - A deadline per grant. A window still open at the deadline is closed, missing symbols are emitted as
       zero, and the report has truncated and deadline set
     - grant_deadline, pdet_deadline, ted_edge (samples that stop give zero symbols with truncated and
       deadline set)
   * - R2-2
     - An initial-ranging grant A is followed by B at another rate. The boundary at the middle of the gap
       after A's granted symbols lies inside A's search window, so a late modem is missed, and B's
       profile is read only after A's window closes
     - high
     - The boundary is placed between A's latest possible burst end and B's earliest window start, and
       B's rate and coefficient set are taken when B is accepted
     - grant_rate, top_rate_guard (channel 1, initial ranging at k = 2 with a modem 10 symbols late,
       then k = 1)
   * - R2-3
     - Noise-free pulse at roll-off 0.25 with the peak on a sample. The cubic Lagrange derivative is -0.082
       per sample where it should be 0, a ranging bias of up to 0.048 symbol
     - high
     - The derivative is computed at sample instants by a longer antisymmetric filter and interpolated to
       mu
     - make model-budget prints the bias over mu, ted_lock compares the RTL estimate with the model's
   * - R2-4
     - Failover out of holdover latches the drift accumulated in holdover as a permanent bias, so the servo
       locks 10 ns from the server
     - high
     - A bias is latched only when both links' offsets are current, and ramps to zero. After holdover the
       offset is removed through the loop
     - servo_holdover, servo_failover, top_failover (holdover of 100 exchange periods with a 3 ppm
       server step, then return of the other link, RMS phase error against that link's view)
   * - R2-5
     - Two bursts 20 symbols apart in one initial-ranging slot. The second peak is kept only more than one
       preamble away, so no collision is flagged, and in a window of plus or minus 4 symbols never
     - medium
     - The second peak is the strongest position at least 4 samples from the main peak, judged against a
       relative threshold
     - pdet_collision, top_contention (bursts 20 and 3 symbols apart in an initial-ranging slot, 3
       symbols apart in a data window)
   * - R2-6
     - A grant reaches the window stage 100 samples after its expected start. Its window start is still in
       the ring, but the correlator only sees arriving samples, so no position is searched
     - medium
     - A grant is late when its first position can no longer be completed by the correlator
     - grant_skip
   * - DR-11
     - A QPSK burst at 30 dB whose correlation peak lies half a sample off the grid. The carrier start
       took phase and half-sum frequency from the correlation at the integer peak, where each preamble
       term also carries its neighbours through the pulse at kT + r, so soft symbols landed up to 0.17
       from their points. A 40-symbol grant waited 22 cycles per symbol after its window closed and
       was reported 152 cycles past the 512-cycle limit
     - high
     - A start pass over the preamble interpolated at the refined start gives phase, frequency, gain
       and a start timing offset. Symbols that need no loop write-back issue without the round trip
     - ted_soft (known, 6 data-symbol misses of 1,536), ted_start_r25, ted_start_r50, ted_start_r100,
       top_four, and latency_one_* and latency_lane_* (report time of 33- to 256-symbol grants on one
       channel and on 16 aligned channels of one lane)
   * - DR-12
     - One channel alone issues free preamble symbols every third cycle. As planned, ted read the high
       part of a 40-bit preamble sum in the cycle the previous symbol wrote it, losing a carry, and
       the tracked symbol read the ranging sum in the cycle of the last write
     - high
     - The sums are read in cycle 17, the low parts written in cycle 18 and the high parts in cycle 19,
       which is safe at a spacing of three. The tracked symbol waits six cycles. ftr_ted_chk asserts
       that no read meets a pending write of its channel
     - ted_serial (each burst alone in its lane, free symbols three cycles apart) with the assertions
       bound, and every other ted test
   * - DR-13
     - One channel alone. The tracked symbol read theta and the phasor from the carrier context, where
       the last three free symbols' phase writes had not landed, so every loop symbol started 3f off
     - high
     - Every held symbol, the tracked one included, takes its phasor from the issue phase
     - ftr_carrier_chk a_held_in_step in every ted test, ted_lock and ted_start (data symbols after
       the preamble within the soft bound)
   * - DR-14
     - Start symbol h added to the previous job's S2, or to an unknown value after a clk reset, because
       the sums were to be cleared only by the first start symbol
     - medium
     - The carrier clears every start sum when it takes the job
     - ted_lock, ted_load (every channel starts from cleared sums). No test runs two start passes on one
       channel
   * - DR-15
     - Deadline in the start pass of job A with job B queued on the channel. A's zero symbols would
       issue before A's estimate, so B could start on A's estimate. A zero magnitude sum saturates the
       divider and would overflow the phasor
     - medium
     - Output symbols, zero ones included, wait for the job's own start offset. A saturated quotient
       gives a gain of 0
     - Reviewed. ted_edge stops samples after the start pass, not during it
   * - DR-16
     - The plan's report latency formula assumed F = L' and a fixed n. With kp_pre on, a 16-symbol data
       grant was stated as 365 cycles but takes 650
     - medium
     - The formula counts M start slots, max(F - 1, 0) free slots and 22 cycles per remaining symbol,
       with n the channels demodulating during the job
     - latency_one and latency_lane tests of the load set
   * - DR-17
     - A burst arriving late in its window is counted from the granted last sample, and at k = 3 the
       plan gave only the sample term
     - medium
     - The latency counts from the burst's received last sample, and the k = 3 bound is 770 cycles
     - Statement in doc/interface.rst. No k = 3 latency test
   * - DR-18
     - Overrun removes the first half of the start symbols, S1 = 0, and the frequency comes out as the
       phase of S2 over h, spinning every data symbol
     - low
     - Each half records whether any symbol reached it. An absent half sets the frequency to 0 and the
       other half gives the phase
     - ted_edge (a hole of bad reads in the second half of a start pass)
   * - DR-19
     - Aligned full load with the reset profile (kp_pre on). After every channel's start pass the
       preamble tracked through the loop at 22 cycles per symbol, and load_aligned reported 420
       reports up to 380 cycles late. The plan's budget had left out the symbol port, one symbol per
       cycle for both lanes, which must carry all 2,048 symbols after the windows close and is idle
       during the first start passes, and the refill of the prefetch buffers after every pass
     - high
     - A found burst with a preamble of two symbols or more always holds it, and the symbol FIFO of
       each lane holds 512 symbols in RAM, so the lanes finish their bursts while the port drains
       them. load_aligned reports every burst within 378 cycles of its last sample (make test)
     - load_aligned, top_four (a 40-symbol grant 283 cycles inside the limit)
   * - DR-20
     - A QPSK burst at 30 dB whose refined start lies up to 0.1 sample off the true one. The start pass
       at t0 carries an intersymbol term that follows the preamble pattern and differs between its
       halves, so the frequency is biased and 6 of 1,536 data symbols of ted_soft lie 0.104 to 0.154
       from their points
     - high
     - A second carrier estimate on the last 2h held symbols at t0 + e0 gives the phase of the first
       loop symbol and the frequency of the data. The start pass's estimate still derotates the held
       preamble
     - ted_start_r25, ted_start_r50 and ted_start_r100 (second estimate within 0.0033 rad at the first
       data symbol), ted_long. ted_soft stays known for 4 symbols that the float model also misses
   * - DR-21
     - A 64-symbol preamble. The start offset divides sums over the first 31 symbols by the profile's S
       over 63, so the held preamble sits about half the refinement error from the true start
     - high
     - PROF_START holds START_SLOPE and START_OFFSET, the sums over n < min(L - 1, 32), and ted forms the
       start offset with them through a second divider
     - ted_long
   * - S2-1
     - L = 64, N = 128, or L = 3 at k = 3. A second estimate handed off with held symbol M - 1 is loaded
       while held symbols M to F - 1 still write theta and the phasor, and the tracked symbol's write
       replaces it
     - high
     - The sums come from the last 2h held symbols, and the tracked symbol F - 1, the last of them,
       launches the estimate, so no held symbol follows the load. The checker asserts that the load
       finds no phase update of its channel pending and that no loop symbol reaches the carrier before it
     - ted_long (L = 64), ted_lock and ted_load (L = 32), top_carrier_pre34 (L = 34, F = M + 2)
   * - S2-2
     - A start pass and a second estimate reach ftr_carrier_start in one cycle, and a one-cycle hold
       loses a second estimate when the next cycle is taken too, so the channel waits forever
     - high
     - None needed as built. Both kinds are launched from the same carrier stage, at most one symbol per
       cycle, each lane has its own ftr_carrier_start, and the second estimate leaves it on its own
       output, so there is no hold and no arbitration
     - ted_load (16 channels of a lane with start passes and second estimates interleaved),
       top_carrier_lanes (all 32 channels, aligned grants of 33 to 64 symbols)
   * - S2-3
     - Deadline before or around the hand-off. A skipped step gives no strobe and the channel hangs, or
       a job that does not wait ends before its estimate, and the stale estimate and strobe land on the
       next job of the channel
     - high
     - interp decides once, when it accepts the job, whether it has a second estimate and marks its
       tracked symbol. The carrier launches the estimate for every marked symbol, zero mode included,
       and always returns resume_valid, and interp holds the channel for it in zero mode too, so the job
       cannot end first
     - ted_stop_held (deadline in the held preamble of a 64-symbol preamble), ted_edge,
       top_carrier_deadline (samples stop in the held preamble and in the data, then a grant without
       samples on the same channel)
   * - S2-4
     - L = 256 at 10 dB. thetaF extrapolated from the first 32 held symbols over 248.5 symbols has an RMS
       error of about 1.2 rad
     - high
     - Taken from the last 2h held symbols, the extrapolation to symbol F is 24.5 symbols for every L
     - ted_long (phase error at symbol 64 within 0.0024 rad)
   * - S2-5
     - T_close had no term for the wait for the second estimate. The one-channel tests of 33- and
       40-symbol grants came out over the stated bound
     - medium
     - T_close gains W = 30 cycles for a job with a second estimate. The second estimate skips the
       divider and keeps the start pass's gain, so the first loop symbol waits 25 cycles more than the
       round trip instead of about 43. A burst without a detection takes no second estimate
     - latency_one and latency_lane tests of the load set, load_aligned, top_carrier_miss (grants
       without a detection between found bursts of the same channel)
   * - S2-6
     - L = 32, N = 20. START and RANGE constants are summed over n < 31, but the burst's sums cover
       n < 20, so the start offset and the ranging load carry a pattern bias (C31 - C20) / S31
     - low
     - None in the block, because the constants are per profile, and the same holds for RANGE_SLOPE and
       RANGE_OFFSET before the change. The float model ranges such bursts within 0.040 symbol at
       N = 8, inside the 0.05-symbol bound, and the case is listed in doc/known_issues.rst
     - top_carrier_short (N = 24 and 21 with L = 32, offsets within 0.05 symbol)
   * - S2-7
     - Software rewrites a 64-symbol profile while grants of it are queued, or writes a short profile
       without PROF_START, and a grant snapshots RANGE and START words of two different preambles
     - medium
     - Up to 33 preamble symbols the block takes the start offset from RANGE_SLOPE and RANGE_OFFSET, so
       PROF_START matters only from 34 on. The register document (Profiles) lets the words of a
       profile change together only while no accepted grant of it has reached the head of the window
       queue
     - ted_lock and every other 32-symbol case, which write a START_SLOPE that differs from RANGE_SLOPE,
       and top_carrier_start_unused (PROF_START far off for L = 32 and 33)
   * - S2-8
     - The ring overwrites the first 16 held symbols after a good start pass. The second estimate finds
       a half absent, takes frequency 0 and half the gain, and spins and scales every data symbol
     - medium
     - A second estimate with an absent half is not loaded, and the start pass's estimate carries on
     - ted_late_hole (held symbols 0 to 15 lost after a good start pass, data within 0.042 of their
       points, against 0.107 in a probe run with the load forced)
   * - S2-9
     - L = 256 at 0.16 Msym/s with 400 Hz. f times the walk passes 2^32 and a 32-bit product is wrong by
       half a turn
     - low
     - The walk is -(3h + 1) at most, a signed 7-bit constant, and f times it is formed in 39 bits with
       bits 32 to 1 kept
     - ted_long, ted_start_r25
   * - S2-10
     - The second-estimate strobe on the loop return path meets a ted step in the same cycle and one is
       lost
     - low
     - resume_valid and resume_channel are separate signals on ftr_farrow_if, from the carrier to interp
     - ted_load, with the interp checker asserting that every resume_valid finds its channel waiting
   * - S2-11
     - The present marks are not cleared at the hand-off, so a held half that is all missing reads as
       present with a zero sum and an arbitrary frequency
     - low
     - The start pass's hand-off clears the present marks and the term count with the sums
     - ted_late_hole (a half present in the start pass and absent in the second estimate)
   * - S3-1
     - One channel alone with a 256-symbol preamble and free symbols three cycles apart, with a profile
       whose carrier gains suit the data loop (KC_PHASE 0 and KC_FREQ 8). The held preamble loop sees
       a delay of several symbols and is unstable, and GAIN_OFF on the phase term alone leaves a
       double integrator behind a delay
     - high
     - The held preamble takes KC_PHASE clamped to 3 or 4 and KC_FREQ clamped to 2 KC_PHASE + 1 to
       2 KC_PHASE + 3, the range in which the block loop is stable at twice the nominal detector gain.
       GAIN_OFF on the phase term switches the held tracking off. The reset gains are unchanged
     - ted_pre256_wide (KC_PHASE 0, every tracked held symbol within the bound, against 972 misses in
       a probe build without the clamp), ted_pre256 at the reset gains
   * - S3-2
     - The delay from a held symbol's error to the first symbol it corrects depends on the lane's load
       (one to five symbols), so a model with a fixed delay cannot bound the RTL's held soft symbols
       and MER below 20 dB or at higher gains
     - medium
     - The errors are summed in blocks of five held symbols, and block k is applied after the pick of
       symbol 5k + 9, so its correction reaches symbol 5k + 10 at every load. The checker asserts
       that a block is read only when every error of it is summed
     - ted_serial (one channel alone, picks three cycles apart), ted_load (16 channels), ted_pre256
   * - S3-3
     - 32-symbol preambles at Es/N0 = 10 dB. The start pass already spans every held symbol, so
       tracking adds only the loop's own noise to the derotated derivatives, and the ranging RMS error
       rises by about 5 percent in a float study
     - medium
     - Only held symbols from 2h on give an error. Preambles of 33 symbols or less are derotated as
       before
     - model_ranging (0.0210 symbol, float model 0.0209, as before the change), top_carrier_pre34
   * - S3-4
     - A burst with L = 256 whose second estimate is not loaded. The loop symbols start from the
       tracked symbol's issue phase plus f, and the corrections that land after its pick reach the
       frequency but not the phase
     - low
     - The loop symbols take theta_i and f as they stand when the tracked symbol leaves the carrier,
       and blocks not applied by then are dropped in phase and frequency alike. A held preamble of
       one symbol, which a burst without a detection and L = 1 holds, gives no error
     - ted_late_hole (second estimate not loaded, data within the bound)
   * - S3-5
     - The add on theta_i placed in a stage of its own loses an update or a pick's f, and a pick and an
       update of two channels in one cycle need two write paths
     - low
     - The pick and the block add each read, add and write in one cycle with an adder of their own.
       A pick and an add of one channel never meet. The checker asserts both
     - ted_load and ted_pre256 with the carrier checker bound
   * - S3-6
     - A held symbol whose interpolation span is partly missing feeds a wrong error into the loop
     - low
     - None in the block. interp zeroes a symbol when any ring word of its span is missing, and a zero
       symbol gives no error
     - ted_edge and ted_late_hole (missing ring words in the held preamble)
   * - S3-7
     - The delay and lag figures of the plan do not match the pipeline (three- and seven-cycle pick
       spacing) or the detector gain (0.555, not 1)
     - low
     - The delay is fixed by the blocks, and the detector gain is given in the demodulator document
     - Document change only
   * - RL-1
     - An initial-ranging grant with W = 1,024 and its burst 1,900 samples before x. The window spans
       4W samples and is searched to its end before the burst is demodulated, so the preamble has
       left the 2,240 readable samples of the ring. The report has found and truncated set and every
       symbol is zero
     - high
     - The window is W symbols wide, W samples each side of x, the window the ring is sized for. The
       grant unit places windows, opening times, deadlines and rate boundaries in samples, and the
       correlator bounds a window at 2,048 positions. At k = 6 every offset in the window fits the
       24-bit field
     - model_ir_wide, ir_max_window, model_ir_edges_k6, grant_rate (W = 1,024), pdet_single
   * - RL-2
     - A channel whose last window ended 2^31 samples ago (210 s at k = 1) is granted again. The
       decision compares the new start with the old stop in modular indices, takes the old window
       for an overlapping one, moves the start back to its stop and reports the grant early with no
       symbols, and every later grant of the channel as well for another 2^31 samples
     - high
     - The deadline scan forgets a channel's last window 2^30 samples after its stop
     - grant_idle
   * - RL-3
     - Grant B with another rate 200,000 ticks ahead, beyond the horizon, queued between grants A and
       C of one channel. The rate stage schedules B's switch about 100,000 ticks ahead and holds C
       until it is installed, so C is reported late with no symbols. Further grants of the channel
       fill its queue and block the grant port for every channel. A far-late B instead gets a
       boundary in the past and switches the channel during A's burst
     - high
     - The rate stage marks a grant whose earliest window start lies more than 62 samples at the
       grant's rate behind the timestamp, or more than HORIZON samples ahead of it. A marked grant
       requests no switch and is not kept as the channel's previous grant, and the decision reports
       it late or early wherever its window has moved by then (interface specification, Search
       window and Rate changes)
     - grant_early_rate, grant_late_rate, grant_horizon_edge, model_immediate,
       reset_coef_boundary
   * - RL-4
     - Channels 0 and 1 at k = 1 with the report port held low for 40,000 cycles, well within the
       ring. The summary credits run out, so the next job of each lane starts after its deadline with
       its samples in the ring. Its first symbol waits for the ring prefetch, which was taken for
       missing samples, and the burst is reported found, truncated and deadline with every symbol
       zero. The same wait set deadline on reports truncated by a ring overrun
     - medium
     - A job expires at its deadline only while the ring words of its next symbol have not been
       written. Written words are fetched however late the job runs, and an overrun sets truncated
       alone (interface specification, Deadline). ftr_interp_chk asserts that zero mode starts only
       while the next samples are unwritten
     - stall_report, stress_overrun, top_carrier_deadline
   * - RL-5
     - A software jump of +4,096 ticks while a burst is demodulated. Window and job deadlines were
       held in ticks and compared with the jumped timestamp, so the deadline came 4,096 ticks early
       and symbols 118 to 399 of the 400-symbol burst were emitted as zero with truncated and deadline
     - high
     - Deadlines past the window pointer are held as timestamp ticks less every jump since reset, in
       the grant unit and in each interpolator, so a jump leaves them on the same samples
       (interface specification, Deadline)
     - top_jump_open, top_jump_open_back, jump_in_burst, grant_jump, a_deadline_time_follows and
       a_deadline_time_holds in the deadline time checker
   * - RL-6
     - Grants of coefficient sets 0 and 1 accepted before a +4,096-tick jump that lands between the
       first burst and the second window. The pending switch moved with the anchors to 1,500 ticks
       past the second burst, which was filtered with set 0, and the third grant waited behind the
       switch and was reported late with no symbols
     - high
     - A boundary not yet reached keeps its tick value across a jump, to the nearest sample of the
       earlier rate. The timebase shifts pending switches, and requests converted before the jump,
       by -J (interface specification, Rate changes)
     - jump_coef_boundary, tbase_strobe_rate
   * - RL-7
     - A grant reported unanchored after a clk reset, whose minislot lies after that of the next grant
       B of its channel. The rate stage took its latest end as the previous grant's, so B's switch
       to coefficient set 2 fell 105 ticks into B's window, and B was demodulated at 25.2 dB MER
       against the model's 39.0 dB
     - medium
     - When the previous grant's latest end lies after B's expected start, B's boundary is the first
       sample instant of both rates at or after B's earliest window start. Replaced by the floor of
       RL-9, under which B's window is cut at the boundary instead
     - unanchored_coef_overlap, stress_reset_full, grant_random
   * - RL-8
     - grant_random and grant_horizon_edge under Verilator's random initial state. The edge testbench
       took a job from the lane outputs at the first clock edge of reset, before the unit had reset
       them, and the main testbench placed a window against the previous anchor without the
       channel's pending switch when an anchor move met the window's opening
     - low
     - Both testbenches fixed, and their models start from the state a reset leaves. No RTL fault was
       found. Every unit testbench was run once more from a random initial state on a second seed in
       the simulator and under Verilator, and only the listed ted_soft_60db failed
     - grant_random, grant_horizon_edge (make test and make coverage)
   * - RL-9
     - stress_jump: a jump of +4,096 ticks in the preamble of burst 8205 (coefficient set 2) while the
       boundary to grant 8206 (set 0) was pending. The boundary kept its tick value, fell behind the
       timestamp and switched at once, so symbols 77 to 262 of 8205 were filtered with set 0 and the
       report carried no flag
     - high
     - A boundary is never placed before the earlier grant's latest possible end in that grant's
       samples, by planning or by a jump (its floor). A later window that then starts before the
       boundary is cut at it with out of window set, or reported late when nothing is left
       (interface specification, Search window and Rate changes)
     - stress_jump, jump_coef_forward, jump_coef_back, tbase_floor, grant_rate_floor
   * - RL-10
     - Grants 16395, 4123 and 8218 of stress_jump, named just after a jump of -512 ticks. The float
       receiver read them in the old scale and the case writer in the new one
     - medium
     - A window that opened before a jump keeps its samples, and one that opens after it is read in
       the new scale. The opening instant and its band are stated (interface specification,
       Anchors), and the float receiver follows it
     - test_committed_case_agrees_with_float_receiver[stress_jump], jump_coef_back
   * - RL-11
     - The rate stage kept the previous grant's latest end in ticks across a jump, so a grant
       accepted after a jump placed its midpoint J/2 off, and a negative jump could put the boundary
       inside its window
     - medium
     - The latest end is kept on the channel's samples from the earlier grant's opening tick, and
       keeps its tick value before it (RV-6)
     - grant_rate_jump, grant_rate_jump_open, tbase_floor_open
   * - RL-12
     - A rate change after an idle channel. The midpoint between the old grant's end and the new
       window lies in the past when the grant arrives, so the switch was installed at once from an
       anchor taken at an instant a channelizer told of the grant only then cannot match
     - high
     - The boundary is never before the acceptance tick plus NOTICE (128 ticks), and a grant whose
       boundary is less than PLAN_LEAD ahead when it is planned is late (interface specification,
       Rate changes)
     - top_rate_idle, grant_rate_notice, grant_rate_no_room
   * - RL-13
     - A channel idle for 2^31 ticks or more. The signed gap to the kept latest end wrapped and the
       boundary landed 2^31 ticks from the midpoint
     - low
     - The kept end expires once the acceptance tick lies more than 2^30 ticks after it, and a sweep
       of one channel per cycle retires it before any difference can wrap
     - grant_rate_expiry, grant_rate_expiry_accept
   * - RL-14
     - An APB read of an OVERFLOW counter while lost ring words are counted every cycle. A counter read
       was served only in a cycle without an event for it, so the read and the APB port waited as
       long as the overrun lasted (7,669 clk cycles in stats_overrun)
     - high
     - A waiting read takes the counter's slot, and the event of that cycle is held in a bit per
       channel and added with the channel's next slot. Every register access is answered within 7
       pclk cycles plus 46 clk cycles (interface specification, Register access time)
     - stats_overrun, rpt_stats_busy, rpt_stats_busy_fast, a_stats_read_bound
   * - RL-15
     - A peak whose neighbour, under the peak threshold, is larger than the peak. 2b - l - r turned
       negative and wrapped in the unsigned denominator, so the refinement came out near zero
     - medium
     - The denominator is signed, and when it is not positive the refinement is half a sample toward
       the larger neighbour (interface specification, Bursts and symbols)
     - pdet_refine
   * - RL-16
     - ted_soft_60db: two symbols of a MELD burst 0.102 and 0.111 from their points at 60 dB with the
       data loop at twice its reset gain. The float receiver misses them by the same amount
     - low
     - The 0.1 bound at 60 dB applies at the reset data-loop gains. Above them every soft symbol is held
       within 0.03 of the float receiver (interface specification, Verification bounds)
     - ted_soft_60db, ted_soft_60db_reset
   * - RL-17
     - ftr_grant laid out alone missed setup at WC by 44.5 ps on paths from its timestamp input port,
       and the proof of ftr_tbase's routed netlist gave no answer
     - low
     - The timestamp is registered once at ftr_grant's input for every user. ftr_tbase is split into
       modules and its routed netlist is proved part by part
     - make pnr (doc/layout.rst)
   * - RV-1
     - The sync beat on the first sample of a new rate, boundary 10,172 with SYNC_SHIFT 10. Read by the
       text as any sync beat, it rounds to 10,240 and re-anchors the channel 68 samples off
     - high
     - The timebase already confirmed a beat on a pending boundary's index. A beat on an installed
       boundary's index is now confirmed too, and the text states both
     - tbase_rate, tbase_left_behind
   * - RV-2
     - A burst 5 samples late in its window at the minimum guard, k = 3 to k = 2. Its last symbol's
       matched filter span reaches four samples past its latest end, which are already of the new
       rate, with no flag
     - high
     - Boundaries stay where they are. A symbol whose read span through the matched filter and the
       interpolator reaches before the boundary that started its rate, or to the channel's next
       boundary, is emitted as zero with truncated and the new boundary flag (interface
       specification, Symbols at a rate boundary). Past the upper limit the rest of the burst is
       zero. A zeroed preamble or start-pass symbol also sets out of window
     - ted_bound_high (pending upper limit, installed during the burst), ted_bound_next (upper limit
       installed before the job), ted_bound_low (first symbols at the lower limit), ted_bound_lag
       (two more installs while the burst lags), top_rate_reach, top_rate_reach_early
   * - RV-3
     - Three grants of rates 3, 1 and 2 whose middle grant is 16 symbols long. The third is planned
       only after the second switch is installed, less than PLAN_LEAD before its own boundary, so
       it is always late
     - high
     - None. It needs a queue of pending boundaries per channel. Listed in the known issues
     - none
   * - RV-4
     - Back-to-back one-minislot grants at k = 1. The 64-tick band in which a window opens is wider
       than the margin before the next window turns late, so the model cannot predict its flag
     - high
     - None. The opening latency depends on the conversion and detection-record path shared by all
       channels and is not bounded below 64 ticks. Listed in the known issues
     - none
   * - RV-5
     - No earlier grant, k = 6 in effect, a k = 1 grant. The boundary rounded up past the window start
       cut half of the window
     - medium
     - The midpoint and the no-predecessor term are capped at the last grid point at or before the
       window start, never below the floor
     - grant_rate_cap, grant_rate
   * - RV-6
     - A forward jump of 200 ticks before the earlier grant's window opens. Its latest end moved with
       the anchors although its window is read in the new scale, and the later grant was reported
       late
     - medium
     - The latest end and the floor keep their tick value until the earlier grant's opening tick, which
       travels with the rate request. A jump between that tick and a later real opening is listed
     - grant_rate_jump, grant_rate_jump_open, tbase_floor_open
   * - RV-7
     - Expiry and the scale of the acceptance tick were decided inside free bands, so whether a
       boundary existed could differ between the block and a channelizer
     - medium
     - Expiry is judged from the acceptance tick, which keeps its tick value across a jump
     - grant_rate_expiry_accept, grant_rate_expiry
   * - RV-8
     - A forward jump of 100 ticks that leaves a pending boundary behind the timestamp. It switched at
       once on samples already received, and the later grant's anchor was 201 ticks off
     - medium
     - A boundary is reached when the timestamp reaches it. One that a jump leaves behind moves on by
       grid steps to the jump's first tick plus NOTICE, and the later window is cut by the same rule
     - tbase_left_behind, jump_coef_forward
   * - RV-9
     - A backward jump of 1 s with a boundary pending. The boundary kept its tick value and held the
       channel's planning, and then the grant port, for 1 s
     - medium
     - A pending boundary that a jump puts beyond the horizon is dropped and its grant reported early
     - tbase_drop, grant_rate_drop
   * - RV-10
     - A grant reported at once between A and B. B opens only after that grant's report, which waits
       for A's, so a long report stall makes B late
     - medium
     - None. It needs a second close record per channel. Listed in the known issues
     - none
   * - RV-11
     - SYNC_SHIFT 31 with k of 2 or more. t - B reaches -2^31 and the index wraps
     - low
     - SYNC_SHIFT is 5 to 30, and 31 is taken as 30
     - none, by reading of ftr_tbase
   * - RV-12
     - A jump of 2 ticks with a pending boundary at k = 3, half a sample, and no stated tie
     - low
     - The text states the tie (rounds up), the change of at most half a sample and when the move is
       exact
     - tbase_floor, tbase_strobe_rate (no exact tie among them)
   * - RV-13
     - A profile rewritten just after a grant's acceptance. The text did not say when the grant's rate
       and coefficient set are read
     - low
     - They are read at acceptance, as the register section already stated, and the rate section now
       says so
     - top_profile_snapshot
   * - RL-18
     - Five channels switch from k = 1 to k = 2 with a one-sample channelizer slip on the sync beat at
       the later window's start. The switch was installed up to a tick before boundary plus latency,
       the window was placed from the old anchor, and a beat that met the install was dropped. The
       later burst was ranged one sample off with no flag
     - high
     - The install tick is rounded up, and a sync beat that meets an install is applied after it, to
       the new anchor when it was read against the pending one
     - slip_switch, tbase_sync_install
   * - RL-19
     - A slip of the old-rate samples while a switch is pending. n_R kept its place, the boundary's
       first new-rate beat missed it and was rounded onto the sync grid, and the later grant was
       ranged wrong with no flag. The same followed from a slip during a request's conversion and
       from slips on several channels around a jump
     - medium
     - A slip of the earlier anchor moves the pending n_R by the same number of samples, also when it
       meets a request's conversion or a jump, with a hold per channel
     - slip_pending, tbase_sync_slip, tbase_sync_slip_jump, tbase_sync_slip_request,
       tbase_sync_slip_train
   * - RL-20
     - A grant with a rate boundary 90 ticks inside the horizon at planning was searched, where the
       text reported it early at the head of the window queue. Its window is placed only after its
       switch is installed, and the early test is made then
     - low
     - The text states the early test on the first window position when the window would open, which
       is after the grant's own switch is installed
     - horizon_hold
   * - RL-21
     - ftr_grant and ftr_interp laid out alone missed setup at WC on paths from input ports, which
       carry 30% of the period and about 500 ps of hold buffers
     - low
     - The grant beat is registered before its profile lookup, and ftr_interp compares its written
       words from a registered write index and adds only the fraction of the loop step after its
       port
     - make pnr (doc/layout.rst)
   * - RV-14
     - The floor moved to A's last read, sample x_A + post_A + max(2 x length_A + 12, 70), at k = 3 to
       k = 2 with an 8-symbol guard. B's window was then cut whole and B reported late although on
       time, and at k = 6 to 5 or 6 to 1 every B at the minimum guard was lost
     - high
     - That floor was not adopted. Boundaries stay on e_A, and a symbol whose read span crosses a
       boundary is zeroed and flagged (RV-2)
     - top_rate_reach, top_rate_reach_early
   * - RV-15
     - A jump of 2 ticks at k = 3 before A's opening tick, with the boundary on the floor. The
       boundary moved back by the nearest whole number of samples, half a sample before A's last
       read
     - high
     - Symbols that read across the boundary are zeroed and flagged. The placement rule is kept and
       listed in the known issues
     - none for the jump, the zeroing by top_rate_reach
   * - RV-16
     - A jump between A's opening tick and its later real opening, with B 20 symbols after A. The
       floor moved with the anchors while A was still read in the new scale
     - medium
     - Listed in the known issues. B is cut or late with its flag, and a symbol that reads across
       the boundary is zeroed and flagged
     - jump_late_open
   * - RV-17
     - Outcomes that the text leaves free around a jump (e_A in either form, late at planning within
       64 ticks) decide whether a grant takes part, which a channelizer cannot see
     - medium
     - None. Listed in the known issues
     - none
   * - RV-18
     - e_A = 0x7FFF_FF00 and s_B = 0x8000_0300. A 32-bit (e_A + s_B) / 2 wraps to 0x100
     - high
     - The block forms e_A + (s_B - e_A) / 2 with a signed difference, and the text now says so
     - none, by reading of ftr_grant_rate_boundary
   * - RV-19
     - An initial-ranging grant A1 with a window of 150 samples and a data grant A2 inside it. B's
       floor came from A2 only, and a late A1 read past the boundary
     - medium
     - Symbols that read across the boundary are zeroed and flagged
     - none for A1 and A2, the zeroing by top_rate_reach
   * - RV-20
     - A channel idle for 2^31 + 1,000 ticks. t_acc - e_A wraps negative, and A would count as recent
     - high
     - The block already dropped a kept grant 1.5 x 2^30 ticks old by the timestamp, and the text now
       says so
     - grant_rate_expiry
   * - RV-21
     - A burst whose timing loop moves its instants by more than a sample, 20 ppm over 25,000 symbols
     - medium
     - Symbols that read across the boundary are zeroed and flagged
     - none for the drift, the zeroing by ted_bound_high
   * - RV-22
     - k = 1 to k = 6 with the boundary on the cap, B early in its window. Its first symbols' filter
       and interpolator spans reached over k = 1 samples with no flag
     - medium
     - The lower limit zeroes such symbols, with truncated, boundary and out of window
     - top_rate_reach_early, ted_bound_low
   * - RV-23
     - k = 6 to k = 1, B lost to the cut. B still took part, and the next grant C was late
     - medium
     - None. C is reported late with its flag. Listed in the known issues
     - none
   * - RV-24
     - k = 5 to k = 6, B found on time in a cut window. Its report has out of window set
     - low
     - None. The flag marks every window cut at a boundary, as specified
     - top_rate_guard
   * - RL-22
     - A burst whose demodulation lags behind two later boundaries of its channel, under a stall of
       the symbol port. Its upper limit followed the newest install, and its symbols past the true
       limit were computed from samples of another rate with no flag
     - medium
     - Each job latches its own lower and upper limit, and later installs leave them alone
     - ted_bound_lag
   * - RL-23
     - An upper limit installed while the job's symbols are read. In the second cycle after the
       install no limit was valid, and a symbol reading past it was not zeroed
     - high
     - The install cycle itself counts as a valid upper limit
     - ted_bound_catch
   * - RL-24
     - A sync beat that moves the earlier anchor by -2 samples in the cycle of the install. The slip
       moved the stale pending index, which the interpolator took as n_R, two samples off the
       grant unit's
     - medium
     - The interpolator takes the installed boundary index on an install
     - ted_bound_carry
   * - RL-25
     - A jump with a pending boundary held at its floor. For a few cycles the pending index showed
       the floor before it moved on, and a symbol of the earlier burst was zeroed although its
       samples were of its own rate
     - medium
     - The interpolator issues no symbol for 12 cycles after a jump
     - ted_bound_jump
   * - RC-1
     - CTRL = 0, or the servo on with no step yet. Sync beats were ignored until the first jump, so
       every grant was reported unanchored
     - high
     - Sync beats are taken from the first one after a clk reset
     - top_anchor_free, top_anchor_free_servo, tbase_sync_free
   * - RC-2
     - pclk at exactly 8, 16, 24 or 32 clk periods. After a pclk reset the bridge waited for an idle
       count that wraps every 8 clk cycles to move, and the first transfer was never answered
     - high
     - After a pclk reset the bridge raises, drops and raises a flag that the clk side answers after
       three idle cycles, and counts only the second answer
     - rpt_apb_first_8 to rpt_apb_first_32 with their _near copies, top_reset_access_8 to
       top_reset_access_32, proof ftr_rpt_apb progress_8
   * - RC-3
     - A grant accepted 100 to 160 ticks inside HORIZON on a channel with a latency of 150 to 300
       ticks. The early test was made at the head of the window queue before the window's opening
       time, and the grant was reported early
     - high
     - A decision made before the opening time stands only when it is invalid, unanchored, or
       marked late or early by rate planning. Any other decision is made again at the opening
     - grant_horizon_latency, top_early_head
   * - RC-4
     - PREFERRED_LINK written while the servo runs, or the preferred link back after a failover. The
       servo stayed on the other link
     - medium
     - The servo returns to the preferred link once it is current and settled, through the bias of a
       failover
     - servo_preferred_start, servo_preferred_return, top_preferred_start, top_preferred_return
   * - RC-5
     - Reads of ID, TS_LO or IRQ_ENABLE at their address plus 1 to 3. Page 0 decoded address bits 1:0
       and answered PSLVERR
     - low
     - Page 0 ignores bits 1:0 like every other page
     - rpt_regs_unaligned, top_unaligned
   * - RC-6
     - A clk reset of one cycle in traffic. Checker properties that started at the reset edge compared
       the state from before the reset with the reset state, and a_end_at_length, a_sym_hold and
       a_valid_held fired
     - low
     - Properties that span a cycle leave out the reset edge, in the grant, interp, ted, rpt and
       anchor checkers
     - top_reset_one_cycle, grant_reset_one
   * - RC-7
     - Data grants of 16 to 31 symbols of the reset preamble at 40 dB, ranged up to 0.06 symbol off.
       The start offset divided by the slope of the whole preamble, and the second step was never
       taken because the ranging load is written at symbol L - 1
     - high
     - The slope of the symbols sent is summed from a table of 8 lags per coefficient set, in the
       start pass and over the held symbols
     - top_short_grant_offsets, top_short_ranging
   * - RC-8
     - A 64-symbol preamble from store symbol 401, noise-free. The held symbols drifted to 0.095 from
       their points (RMS 0.047 against B(N) of 0.030), because the start pass's frequency error built
       up before the first block correction
     - medium
     - A line through the errors of held symbols 0 to 23 corrects phase and frequency from symbol 29
     - ted_pre64_held, ted_pre64_held_60db, top_held_pre64, top_held_pre64_58db
   * - RC-9
     - Layout of ftr_grant after RC-3. The deadline adder behind the deadline margin port missed WC
       setup, and hold buffers on the rate boundary port lengthened the cut compare
     - low
     - The deadline margin and the installed rate boundaries are registered at the unit's input
     - make pnr (ftr_grant, doc/layout.rst)
   * - RC-10
     - Holdover entered with both links down, the other link back four exchange periods later while
       the lost link's average is still current. The exit latched the difference of the two averages
       as a bias, so ts_locked rose 2.5 ns off the new link's view and the error left only at the
       bias ramp
     - medium
     - The change out of holdover clears the bias on either link, and the loop removes the offset
     - servo_holdover_exit_link0, servo_holdover_exit_link1, top_holdover_other_view
   * - RC-11
     - A link counted as current in the cycle in which it came up, from its average before the
       outage, so a holdover exit or a return could act on that average before the restart cleared
       it
     - low
     - A link is current only from the cycle after it is up
     - servo_holdover_exit_short
   * - RC-12
     - Each unit took the whole register bundle as ports. Laid out alone, ftr_ingest, which reads no
       register, missed WC setup by 2.2 ps after the lag table joined the bundle, through hold
       buffers on its input ports
     - low
     - Each unit takes only the register fields that it reads, through a modport of its own or, per
       link, a struct port
     - make pnr (doc/layout.rst)
   * - RT-1
     - Active link up, but none of its exchanges passes. The servo keeps running on it without
       holdover
     - medium
     - None. The behaviour is unchanged by the return rule. A link whose frames stop is taken down
       by its missing-frame count, which starts the failover
     - none
   * - RT-2
     - A link back after an outage, with exchanges from before it still in the minimum filter
     - low
     - None needed. The minimum filter keeps delays only, and the average of offsets restarts when
       the link comes up
     - servo_preferred_return
   * - RT-3
     - Failover to a link that came up two exchanges ago, whose average has restarted
     - low
     - The restarted average starts from the next passed exchange, so the bias carries the noise of
       one exchange. The specification says so
     - servo_preferred_start
   * - RT-4
     - Links 300 ns apart after asymmetry, STEP_THRESHOLD 200 ns. The exchange after a failover is
       judged against the threshold without the bias
     - medium
     - None. The step rule is unchanged by the return rule and applies to failover as before
     - none
   * - RT-5
     - The new link goes down within the three cycles of a change
     - low
     - The change completes and the servo fails back in the next idle cycle, with a second FAILOVER
       event. The specification says so
     - none
   * - RT-6
     - A return while the bias of a failover is still ramping. The loop must follow twice the slope
     - low
     - None. The ramp rate is set by SLEW_LIMIT, and servo_preferred_return holds the failover bounds
       through a failover and two returns
     - servo_preferred_return
   * - RT-7
     - Budgets of the return that cannot be recomputed from the plan
     - low
     - None. The return is taken in the sequencer's next idle cycle, and the specification bounds it
       by 32 clk cycles
     - servo_preferred_return
   * - RT-8
     - A sync beat before the first jump, then a jump that is not a multiple of 2^SYNC_SHIFT ticks.
       The next beat of each anchored channel counts a slip
     - medium
     - The specification states the slip. A rate switch planned before that jump is moved by it, as
       listed in the known issues (boundary after a jump that is not a whole number of samples)
     - top_anchor_free, tbase_sync_free
   * - RT-9
     - "Uses PREFERRED_LINK whenever both links are up" against the rule that the preferred link must
       be current and settled
     - low
     - The specification states the condition once
     - none
   * - RB-1
     - pclk more than twice as fast as clk, a transfer set up just after a clk reset. The reset
       stays visible for more than 16 pclk cycles, and the transfer completes with PSLVERR
     - low
     - The specification bounds the recovery allowance to pclk at most twice as fast as clk and
       states the outcome above it
     - rpt_clk_reset_fast (pclk 1.45 times clk)
   * - RB-2
     - A one-cycle pclk reset while a request sits in the clk synchronizer, a new transfer then set
       up at once
     - low
     - No fault. The transfer registers load only in the cycle in which the request rises, which
       waits for the second answer of the clk side
     - rpt_apb_first_fast, rpt_pclk_reset_fast
   * - RB-3
     - Recovery of the bridge with pclk much faster than clk, recounted with late synchronizers
     - low
     - As RB-1
     - rpt_apb_first_fast
   * - RB-4
     - A grant decided before its opening, then a backward jump of 10^9 ticks. The grant waits for
       its opening in the new time scale and holds its channel's queue
     - medium
     - None. The grant's opening lies that far ahead after the jump. The grant port is held off
       once 16 grants of the channel are queued, as for any full queue
     - none
   * - RB-5
     - The anchor lost between the head of the queue and the opening of a deferred decision
     - low
     - The specification judges unanchored when the decision is made, at the head or at the opening
     - none
   * - RB-6
     - A grant shorter than its preamble with symbol 0 overwritten in the ring. The slope counts
       pairs with that symbol, and the offset moves by about 0.018 symbol
     - low
     - None. The report has truncated set, and the offset stays within 0.05 symbol
     - none
   * - RB-7
     - A coefficient set and its lag words rewritten while a channel uses them
     - low
     - The register document applies the rule of the coefficients to the lag words
     - none
   * - RB-8
     - Start step of an odd N, or of N above 32, whose start pass covers fewer symbols than were sent
     - low
     - None. The second step over the held symbols removes the error, as for a full preamble
     - top_short_grant_offsets, top_short_ranging
   * - RB-9
     - Lag words written so that the start slope is zero or negative
     - low
     - None. The reset lags keep the slope near N, and software writes the lags of its pulse
     - none
   * - RB-10
     - Line sums built by a job that never reads them
     - low
     - No fault. The line sums and flag are cleared when the carrier takes the channel's next job
     - ted_pre64_held
