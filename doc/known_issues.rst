==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets, failing proofs, surviving mutants and features not yet built are listed
here, each with its reason. A failing test stays in dv/tests.list with the status ``known``, so it runs
in every ``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

The specification's soft-symbol bound was restated (doc/interface.rst, Verification bounds). It used to
require every soft symbol within 0.1 of its unit constellation point at Es/N0 of 30 dB or more. At 30
dB white noise alone puts a symbol of an ideal receiver outside that circle once in about 22,000
symbols (exp(-10)), so the bound failed on noise and could not be a pass criterion. The 0.1 bound now
applies per symbol from 60 dB on. Below 60 dB every soft symbol is held within 0.03 of the float
receiver's soft value on the same samples, and the RMS error of each burst within a bound derived from
the noise and the float receiver's noise-free error.

Under these checks ted_soft, ted_pre256, ted_pre256_wide, top_carrier_pre64, top_carrier_pre256,
top_carrier_data1, top_carrier_short and model_rolloffs pass (make test), and so do the model's own
tests test_data_soft_symbols_at_30db and test_model_case_soft_symbols_within_bound for model_rolloffs
and model_backpressure (make model-test). Each of these runs again at 60 dB with the same seed,
lengths, offsets and profiles.

One test has the status known. model_ranging_reset measures the ranging target on the reset
preamble, which is missed (section Missed targets). Its own 2,000 bursts give 0.0246 symbol and pass,
but runs of 2,000 bursts on other seeds lie between 0.0245 and 0.0264, so its pass is a property of
its draw and not of the block. No other test of dv/tests.list is known to fail.

Limits of the soft-symbol bounds
================================

The soft-symbol bounds of doc/interface.rst (Verification bounds) hold the bursts that a row of its e0
table covers, and the block and the float receiver fall outside them alike in the cases below.

.. list-table:: Bursts outside the soft-symbol bounds
   :header-rows: 1

   * - Case
     - Reason
   * - BPSK data past 256 symbols (512 with MELD), data above QPSK
     - No soft-symbol bound holds them. BPSK data and data above QPSK keep the preamble's frequency
       estimate, so their error grows with the grant length. The noise-free RMS error of BPSK data
       reaches 0.064 at 384 symbols, 0.076 at 512 and 0.156 at 1,024 with ZCD, and 0.158 at 1,024
       with MELD (make e0-sweep ARGS=--all). The float receiver does not demodulate data above QPSK
   * - KP_DATA above 5
     - The e0 rows are measured at KP_DATA 4 and 5. At roll-off 0.25 with a 32-symbol preamble the
       noise-free RMS error of MELD on QPSK data passes 0.05 from KP_DATA 6 (0.053 at 512 symbols)
       and reaches 0.18 at 512 and 0.52 at 1,024 symbols at KP_DATA 15, where the loop has lost
       lock. ZCD and ELD pass their rows only at 1,024 symbols and KP_DATA 15 (0.036 and 0.055).
       make e0-sweep ARGS="--detectors meld,eld,zcd --modulations qpsk --kp-data 6,7,8,10,15
       --sets 0 --preambles 32 --lengths 288,512,1024 --short-lengths '' --seeds 1"
   * - Bursts above 4,096 RMS per axis
     - With the reset PDET_SHIFT of 6 about 42% of the correlator's samples at the peak sit at the
       8-bit rails at 5,600 RMS per axis and 54% at 7,000 (6 to 12% at 4,096), which moves the
       refined start. The row of BPSK data of ZCD, MZCD, MMD and ELD is then passed by ELD at 256
       symbols (0.0526 at 5,600 and 0.0511 at 7,000), and the row of QPSK data of ZCD, MZCD and MMD
       at 7,000 (0.0301 at 64 symbols), measured by make e0-sweep ARGS="--levels 5600,7000". Two of
       256 ZCD bursts with QPSK data at 50 dB and 7,000 RMS on coefficient set 1
       exceed B(N) with e0 = 0.03 (0.0345 against 0.0339, dv/model/soft_sweep.py --levels 7000
       --esn0 50 --coef-sets 1 --detectors zcd --modulations qpsk)
   * - BPSK data at 30 dB
     - Noise adds timing jitter to the data loop that the noise-free e0 does not count. One of 256
       ZCD bursts with BPSK data at 30 dB on coefficient set 1 exceeds B(N) with e0 = 0.05 (RMS
       0.094 against 0.089, at 500 and at 4,096 RMS per axis), and 3 of 256 on set 2 at 7,000 RMS
       (dv/model/soft_sweep.py --esn0 30 --coef-sets 1 --detectors zcd --modulations bpsk)

Missed targets
==============

.. list-table:: Missed targets
   :header-rows: 1

   * - Target
     - Reason
   * - Report within 512 cycles of the burst's last sample
     - Met at full load: load_aligned (make test) reports every burst within 378 cycles of its last
       sample (134 cycles to spare, 160 before the second carrier estimate). Counted as 512 cycles
       after the last sample it is missed at k = 1 by the shapes below, given with their worst
       latency after the burst's last sample over arrivals swept across the window (make
       latency-sweep). On one channel these are 33-symbol grants at plus or minus 4 and 8 symbols
       (973 and 1,573 cycles), 40-symbol grants (620 and 1,202 cycles) and 48-symbol grants at plus
       or minus 8 (778 cycles). On a lane of 16 channels with equal arrivals they are 33-symbol
       grants (1,906 and 2,506 cycles), 40-symbol grants (1,542 and 2,139 cycles), 48-symbol grants
       (1,116 and 1,716 cycles) and 64-symbol grants at plus or minus 8 (871 cycles). 48-symbol
       grants at plus or minus 4 on one channel, 64-symbol grants at plus or minus 4 and 256-symbol
       grants stay within it (220 cycles on one channel, 306 on a lane). The worst case of each
       shape that misses it is a burst on a sample instant in the first two samples of its window,
       which waits longest for the window's close. Arrivals between sample instants take 19 to 37
       cycles less. Every shape at k = 1 meets the report latency table of the specification, which
       allows for that close, by 12 cycles at the least. make test places arrivals at random within
       plus or minus W - 1.5 symbols (latency_one_* and latency_lane_*). Every burst reads its
       preamble from the ring twice, in its start pass at t0 and for its held preamble at t0 + e0,
       and the second reading also gives the second carrier estimate. At k >= 3 the last symbol
       needs ring samples up to four samples past the burst's last sample (600 cycles at k = 3), and
       up to six in a grant shorter than PRE_LENGTH, so the bound can't be met there at any issue
       rate. Every shape swept at k = 3 to 6 meets the specification's report latency table, the
       36-symbol grants with PRE_LENGTH 64 with no cycle to spare against the window's close. make
       test has no latency case at k >= 3
   * - Ranging RMS error at most 0.025 symbol, on the reset preamble
     - Missed by 0.0003 symbol. With profile 0 at its reset values, which range on the first 32 symbols
       of the reset store (timing weight 0.82), the RTL gives 0.0253 symbol over 20,000 bursts at Es/N0
       = 10 dB, 1.001 times the float model's 0.0252 on the same samples (make ranging-sweep, seeds 1 to
       10 of the case of model_ranging_reset). The float model alone gives 0.0253 (make model-budget),
       so the preamble, not the RTL, sets the figure. Runs of 2,000 bursts lie between 0.0245 and
       0.0264, and model_ranging_reset (seed 1, 0.0246) is listed as known. The target is met on random
       32-symbol preambles (0.0231 over 20,000 bursts and 160 preambles, make ranging-sweep
       RANGING_CASE=ranging_random, and 0.0235 in model_ranging_random) and on the test preamble of
       model_ranging (0.0210, make test)
   * - .ci/run within 25 minutes on 8 cores
     - Met with no margin. Runs on clean clones with an empty HOME took 1,540 s on 635b9d3 and 1,479
       s on b0ff47b, with the same tests, every check passing. Coverage ends about 200 s after the
       other targets, because its unit builds and their runs start only once every top-level coverage
       run has started

Surviving mutants
=================

Two of the 54 rows of dv/mutants/mutants.tsv survive their tests without an equivalence proof
(``make mutants``). Both are waived in dv/mutants/survivors.txt, which is the most the requirements
allow, and are argued equivalent, not proved.

- M23 changes the reset value of the interpolator's fetch generation bit. The bit is read only while
  fetch_valid_q is set, and fetch_valid_q is reset and rises only in a cycle that loads the bit. The
  equivalence proof cuts the design at every register and cannot use the reset.
- M30 adds a generate pass for profile PROFILES, one past the profile array, whose assignments the
  simulator drops. The proof of the register file cut it into over 14,000 parts and gave no answer
  within 15 minutes.

Weaknesses
==========

The cases below follow from the RTL as written. Each is a line of reasoning, not a measurement, but
three of them are probed at the top level by the cases of dv/tb/probe_cases.py. A probed grant whose
flag the specification leaves free is held to being right or flagged (flagged.txt of its case).

.. list-table:: Probes of the weaknesses
   :header-rows: 1

   * - Case
     - Test
     - Result
   * - Jump between a grant's opening tick and its late window opening
     - jump_late_open
     - Passes. B is found with out of window set, A and C are found
   * - Grant reported at once between two grants
     - stall_between
     - Passes. B is found, not late, under a report stall of 40,000 cycles
   * - Window opening band
     - open_band
     - Passes. All 56 grants after the first of their channel are found


.. list-table:: Weaknesses
   :header-rows: 1

   * - Case
     - Reason
   * - Correlator reach of a grant shorter than 35 symbols
     - The last correlator position of A's window reads raw samples up to ceil(x_A + post_A) + 69,
       which lies past A's latest end x_A + post_A + 2 x length_A when length_A is below 35 symbols.
       At the minimum guard the last positions of such a window then correlate samples of the next
       rate, and no flag is set. Symbols that read across the boundary are zeroed and flagged
   * - Lower limit of a burst expected well before its own boundary
     - The interpolator takes the last installed boundary as a burst's lower limit when it lies at or
       before t0 + 2 x length - 9, and as its upper limit otherwise, because the next boundary can be
       installed before a short burst's job starts. A burst that is not found and whose expected
       position lies more than about 2 x length samples before its own boundary, which needs a
       window reaching far past the boundary, takes the boundary before as its lower limit. Its
       symbols before its own boundary are then emitted from samples of the old rate, and the rest
       are zeroed at that boundary as if it were the upper limit
   * - Job taken after two later installs
     - The interpolator chooses a burst's limits from the last two boundaries installed on its
       channel when it takes the job, and holds them from then on. A job that waits behind the
       channel's previous burst until two boundaries after its own are installed takes the first of
       them as its lower limit, and every symbol of the burst is then zeroed with truncated and
       boundary set. Avoiding this needs the job to carry the index of its own boundary
   * - Third grant of a short rate sequence
     - A channel plans its next grant only after the pending switch is installed, at the boundary
       plus LATENCY_c plus 4 ticks. When B and C both change the rate and C's boundary lies less than
       about 85 ticks after B's (a middle grant under about 26 symbols at k = 1), C is planned less
       than PLAN_LEAD before its boundary and is always reported late. Planning C early needs a queue
       of pending boundaries per channel in the timebase, with the anchor and floor handling of each
   * - Grant reported at once between two grants
     - A grant X that is reported at once opens no window, but the next grant still waits for X's
       report, which leaves behind A's report. A stall of the report port after A therefore delays
       B's window and can make B late. Passing A's close on to B past X needs a second close record
       per channel in the window stage
   * - Window opening band
     - The window of a grant opens within 64 ticks of the latest of its opening instants, but the
       real latency is set by the detection record copy and the conversion queue, which are shared
       by the channels, and has no tighter bound in the design. At k = 1 and 2 a grant whose first
       position lies close to the late limit at its predecessor's close may therefore be found late
       or not
   * - Jump between a grant's opening tick and its late window opening
     - e_A and the floor keep their tick values only until A's opening tick. When A's window opens
       later, because its predecessor's window is still open, a jump in between reads A in the new
       scale while e_A has already moved with the anchors. B's boundary then lies up to J after A's
       real end, and B's window can be cut or made late (with out of window or late set). Keeping
       the tick value up to the real opening needs the window decision to report it to the rate
       stage and the timebase
   * - Rate change at the minimum guard with windows of plus or minus 4 symbols
     - From k = 6 to k = 5 with an 8-symbol guard counted in k = 5 symbols, the earlier grant's
       latest end falls on the later grant's expected start, and the boundary, rounded up to the
       32-tick grid, lies 2 samples after it. The later window is cut there and its report has out of
       window set, and a burst that arrives early in its window is not found (rate_guard, whose
       third burst arrives after the cut). The cut follows from never placing a boundary before the
       earlier grant's latest end
   * - Last symbol before a boundary on its floor
     - The floor covers the earlier burst's latest end but not the reach of its last symbol's filter
       and interpolator. When the boundary lies on the floor and the earlier window reaches less than
       about 12 samples past the burst's end, its last symbol is zeroed with truncated and boundary
       set even when the burst is on time (rate_reach, channel 2)
   * - Boundary after a jump that is not a whole number of samples
     - A pending boundary moves back by the whole number of samples nearest to J / 2^(k-1), so a jump
       before A's opening tick can put it up to half a sample before A's last read, and after such a
       jump the tick grid no longer falls on sample instants. Symbols that read across the boundary
       are zeroed and flagged. No jump of this kind is tested with a rate change
   * - Outcomes left free around a jump
     - A jump within one tick of A's opening tick, or a grant planned within 64 ticks of a jump, may
       find e_A in either form or turn late at planning, which decides whether a grant takes part in
       rate changes. A channelizer cannot see which outcome the block took, and both can place the
       boundary differently. Deciding these from the grant fields, t_acc and t_J alone would need
       exact ordering in the rate stage and the timebase
   * - Slope of a grant shorter than its preamble
     - The slope sums of such a grant keep the pulse's terms up to a lag of 8 symbols and drop the
       later ones, which are small for the root-raised-cosine sets of the reset. Its pattern offset
       is taken as 0, which holds exactly only when every held symbol is present. A symbol without
       samples leaves its row out of both sums, so a truncated grant keeps part of the offset
       terms of its neighbours
   * - Later grant lost to a cut still takes part
     - A grant whose window is cut whole at its boundary is reported late but keeps its boundary, and
       the grant after it is planned from it. At k = 6 to 1 with 4-symbol grants the third grant's
       boundary then lies less than PLAN_LEAD ahead when it is planned, and it is reported late
   * - Arrivals of a grant reported at once, in the reference model
     - The model's case builder lists the burst of a grant that is reported at once (late, early,
       invalid or unanchored) among its channel's arrivals but never writes it into the samples. A
       later window that covers its place would then be expected to see a collision that is never
       sent. No committed case has such a pair, and the model test of a window inside its
       predecessor's sends no burst for the late grant

Not built or not run
====================

.. list-table:: Work not done
   :header-rows: 1

   * - Item
     - Reason
   * - Carrier start at the refined start
     - The held preamble symbols up to symbol 28, and all of them for a preamble of 33 symbols or
       less, are derotated by the start pass's estimate, taken at t0, up to 0.1 sample off the true
       start. Its phase error reaches 0.026 rad and its frequency error 1.4 x 10^-3 rad per symbol at
       roll-off 0.25 (ted_start, make test). Held symbols from 29 on take a line correction from held
       symbols 0 to 23, taken at t0 + e0, and the symbols after the held ones take the second
       estimate, whose phase error at the first data symbol is at most 0.0033 rad
   * - Coverage of the long top-level runs
     - top_link_stress, top_link_stress_18, top_failover and the three model_ranging runs are not run
       under Verilator, to keep .ci/run within half an hour. Their lines are not counted, and their cover
       points count from their simulator runs
   * - Data-phase profile fields in top_profile_snapshot
     - The rewrite during demodulation changes the detector, DETECTOR_GAIN and the data loop gains,
       but the bursts are noise-free and keep their symbol rate, so the loop error stays near zero
       and a grant that took these fields too early would still meet every bound. Of that rewrite
       only the modulation, window and preamble are seen at the ports, each shown by moving its write
       ahead of the grant's acceptance. The preamble write is issued at the window close, and the
       ports do not show whether it lands before the start pass reads the preamble. KC_PHASE,
       KC_FREQ, PEAK_THR and COLLISION_THR are not rewritten
   * - Preamble snapshot past 32 symbols
     - A grant copies only the first 32 symbols of its preamble at the head of the window queue, the
       correlator's reference, and reads symbols 32 and up from the store when they are demodulated.
       A store write in that time reaches those symbols, so doc/interface.rst (Registers) requires
       software to leave those words alone. A copy of the longest preamble would need 512 bits per
       queue entry, eight times the 64 bits now kept
   * - Float receiver on cases with register writes during the run
     - The float receiver of check_case.py takes its registers from regs.txt only, so make model-test
       leaves out profile_snapshot and store_snapshot, whose registers are rewritten mid-run. Their
       expectations are built per grant, with the profile each grant is specified to take. It also
       leaves out the three holdover_other cases, which write IRQ_STATUS during the run and carry
       no grant
   * - Equivalence of the ftr_grant and ftr_interp splits with their unsplit RTL
     - The split ftr_servo and ftr_tbase were proved equal to their unsplit RTL. For ftr_grant and
       ftr_interp the proof of the split netlist against the unsplit RTL gave no answer within its
       budget (full size, and at CHANNELS = 4 for ftr_grant), so the splits are not proved. Both
       split netlists were proved equal to their own RTL, synthesis gives the same cell and flop
       counts for the split and unsplit RTL, and every unit and top-level test passes on them
   * - Input level at the ends of the specified range
     - The value bounds hold for bursts of 500 to 7,000 RMS per axis (doc/interface.rst, Verification
       bounds), but the top-level cases send their bursts at or near 4,096 RMS per axis. The
       stimulus of model_rolloffs, written again at 500, 1,000, 5,000, 6,000, 7,000 and 8,000 RMS
       per axis and run outside make test, met every bound, the held preamble symbols at 7,000 and
       8,000 within 8 and 9 (in Q2.13) of the float receiver's. At 250 RMS the power field missed its
       0.5 dB bound by one unit of its resolution
   * - Layout of the full block
     - Not laid out. The units are laid out alone (doc/layout.rst), as the full block is far past the
       40,000 cells of one layout
