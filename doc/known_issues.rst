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
lengths, offsets and profiles. The tests that still fail are listed below.

.. list-table:: Known failing tests
   :header-rows: 1

   * - Test
     - Reason
   * - ted_soft_60db
     - Data symbols 78 and 81 of the MELD burst on channel 26 (mu = 0.8125) lie 0.102 and 0.111 from
       their points at 60 dB. The float model puts the same two symbols 0.101 and 0.110 away on the
       same samples (dv/unit/ted/gen_ted_case.py --soft-check), so the specified receiver itself misses
       the bound here. The case runs the data loop at KP_DATA 4, twice the reset proportional gain, and
       the MELD loop's self-noise takes its timing up to 0.109 sample off the true instants. With the
       true timing the same symbols lie within 0.018 of their points. Every other burst of the case
       is within the bound, and at 30 dB every RTL soft symbol of the case lies within 11 (in Q2.13) of
       the float model's (ted_soft)
   * - stress_jump
     - A software jump of +4,096 ticks lands in the preamble of burst 8205 (channel 1, coefficient set
       2), while the boundary to the next grant 8206 (set 0) is pending, planned before the jump. The
       specification's rule for a jump (Rate changes) keeps an unreached boundary at its tick value,
       so it moves 4,096 samples earlier, is already behind and takes effect at once. Symbols 77 to
       262 of 8205 are filtered with set 0, up to 1,156 (in Q2.13) from the float receiver's values,
       MER 22.9 dB against 27.0 dB. The RTL follows the specification, and the float receiver with
       the same switch matches the RTL within 7.5. The rule places a boundary inside a burst in
       progress whenever a jump exceeds the gap between two grants of different sets, and has to be
       restated, for example by never placing a boundary before the earlier grant's latest end.
       Reports, flags and symbol counts match, and no burst is truncated

The reference model's own test that fails is marked as an expected failure in
dv/model/tests/test_case.py, so ``make model-test`` prints it as xfailed and still passes.

.. list-table:: Known failing model tests
   :header-rows: 1

   * - Test
     - Reason
   * - test_committed_case_agrees_with_float_receiver[stress_jump]
     - The float receiver misses grants 16395, 4123 and 8218, which the case names in the new time
       scale just after the -512 tick jump. check_case.py takes such a grant's window as open at the
       jump and places it 512 ticks off, while the case writer places it in the new scale. The RTL
       reports all three as expected. Which scale a minislot named next to a backward jump refers to
       is not settled by the specification

Missed targets
==============

.. list-table:: Missed targets
   :header-rows: 1

   * - Target
     - Reason
   * - Report within 512 cycles of the burst's last sample
     - Met at full load: load_aligned (make test) reports every burst within 378 cycles of its last
       sample (134 cycles to spare, 160 before the second carrier estimate). Counted as 512 cycles
       after the last sample it is missed by grants of 48 symbols or less on a loaded lane (up to
       2,310 cycles, latency_lane_33_w8), by 64-symbol grants at plus or minus 8 on a loaded lane (706
       cycles, latency_lane_64_w8) and on one channel by 33-symbol grants and by 40-symbol grants at
       plus or minus 8 (up to 1,114 cycles, latency_one_33_w8). 40-symbol grants at plus or minus 4
       on one channel stay 4 cycles inside it (latency_one_40_w4). These shapes meet the report
       latency table of the specification, which allows for the window's close. Every burst reads
       its preamble from the ring twice, in its start pass at t0 and for its held preamble at t0 +
       e0, and the second reading also gives the second carrier estimate. At k >= 3 the last symbol needs ring samples up
       to four samples past the burst's last sample, 600 cycles at k = 3, so the bound can't be met
       there at any issue rate
   * - No negative setup slack after layout, ftr_grant at WC
     - Missed by 44.5 ps after two layouts (make pnr, commit 5476cc5, and -66.5 ps on 90eb64e). Both
       worst paths start at the unit's timestamp input port, which carries 30% of the period as input
       delay, and end in the rate stage's lead and the deadline time's jump total. Every other
       criterion is met and the routed netlist is proved equal (doc/layout.rst). The unit now
       registers the timestamp at its input, and meets the clock before layout with 3.5 ps to spare
       on another input path (level.write_index to the decision's ring distance), but has not been
       laid out again
   * - Routed netlist of ftr_tbase proved equal to its RTL
     - The proof of the layout of commit 90eb64e ended with no answer (make pnr), so it does not pass.
       The layout itself meets every criterion
   * - Soft symbols within 0.1 of the unit point at Es/N0 of 60 dB or more
     - Missed by the MELD burst of ted_soft_60db, whose data loop runs at KP_DATA 4, by the float
       model as well (section `Failing tests`_). Met by every other 60 dB test

Surviving mutants
=================

Two of the 45 rows of dv/mutants/mutants.tsv survive their tests without an equivalence proof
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

The cases below follow from the RTL as written but have no failing test. Each is a line of reasoning,
not a measurement.

.. list-table:: Weaknesses
   :header-rows: 1

   * - Case
     - Reason
   * - Peak refinement next to a position below the peak threshold
     - The neighbours of the best position enter the parabola whatever their own normalized
       correlation. When a neighbour's magnitude is larger than the peak but its energy keeps it
       under PEAK_THR, 2b - l - r can turn negative, wraps in the unsigned denominator, and the
       refinement comes out near zero instead of at the half-sample clamp
   * - Statistics read while one counter takes an event every cycle
     - A counter read is served only in a cycle without an event for that counter. Overflow events
       can arrive every cycle while many channels of both lanes read lost ring words, and a read of
       that counter, with the APB transfer behind it, then waits until the overflow stops
   * - Rate change after a long idle channel
     - The rate stage takes the gap between the last grant's end and the new window start as a
       signed 32-bit tick difference, and keeps the last grant as its reference however old it is.
       After 2^31 ticks or more (210 s) the boundary lands 2^31 ticks from the midpoint. After
       shorter idle gaps the specified midpoint already lies in the past when the grant arrives, so
       the switch is installed at once from an anchor taken at that past instant, which a
       channelizer told of the grant only then cannot match
   * - Grant just inside the horizon at rate planning
     - The rate stage measures the horizon in ticks from the timestamp, and the decision in samples
       from the write index, which lags the timestamp by the channelizer latency. A grant whose
       window start lies within that latency, the calibration and 8 samples of the horizon when it
       is planned can plan a boundary and then be reported early, if it reaches the head of the
       window queue at once. Its switch then stays pending for at most about the horizon, which
       holds the channel's later grants in the rate stage for that long
   * - Previous grant's end across a jump at rate planning
     - The rate stage keeps the latest end of a channel's previous grant in ticks and does not move it
       by a jump. If that grant's window opened before a jump and the next grant is accepted after
       it, the midpoint is off by J/2, and a negative jump can put the boundary inside the next
       grant's window
   * - Sync beat in the cycle of a rate switch install
     - ftr_tbase drops a sync beat of the channel whose pending switch is installed in the same
       cycle. A slip that only this beat would show is corrected at the channel's next sync beat

Not built or not run
====================

.. list-table:: Work not done
   :header-rows: 1

   * - Item
     - Reason
   * - Carrier start at the refined start
     - The held preamble symbols are derotated by the start pass's estimate, taken at t0, up to 0.1
       sample off the true start. Its phase error reaches 0.026 rad at roll-off 0.25 (ted_start, make
       test). The symbols after the held ones take the second estimate, taken at t0 + e0, whose phase
       error at the first data symbol is at most 0.0033 rad
   * - Ranging of grants shorter than the preamble
     - Such a burst holds only the grant's first N symbols of the preamble, but the start offset and the
       ranging load divide its errors by S and C of the whole preamble, whose intersymbol terms include
       symbols that were not sent. Noise-free over mu at roll-off 0.25 the float model, which follows
       the block here, ranges such a burst within 0.040 symbol at N = 8, 0.012 at N = 16 and 0.004 at
       N = 31, against 0.0014 for a full preamble (make model-test,
       test_grant_shorter_than_the_preamble_ranges_within_bound). This is inside the report's 0.05
       symbol bound, and shorter grants were not measured
   * - Coverage of the long top-level runs
     - top_link_stress, top_link_stress_18, top_failover and model_ranging are not run under
       Verilator, to keep .ci/run within half an hour. Their lines are not counted, and their cover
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
       expectations are built per grant, with the profile each grant is specified to take
   * - Coverage figures of this revision
     - make coverage checks 90% of lines and branches per file in every run of the test command, but
       the figures in the README and doc/coverage.rst were measured on commit 07fcc9b. The files added
       since (ftr_carrier_sums, ftr_carrier_track, ftr_ted_range) have no row of their own there
   * - Rate boundary across a jump
     - The rule that keeps a pending boundary at its tick value across a jump places it inside a
       burst in progress when the jump exceeds the gap between two grants of different rate or
       coefficient set (stress_jump, section `Failing tests`_). The rule and the timebase's shift of
       pending switches have to be restated together, so the 32-channel build is not released while
       this stands
   * - Layout of the full block
     - Not laid out. The units are laid out alone (doc/layout.rst), as the full block is far past the
       40,000 cells of one layout
