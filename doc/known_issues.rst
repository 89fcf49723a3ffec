==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets, failing proofs, surviving mutants and features not yet built are listed
here, each with its reason. A failing test stays in dv/tests.list with the status ``known``, so it runs
in every ``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

The burst tests that fail do so on single soft symbols against the specification's bound of 0.1 from
the unit constellation point at Es/N0 = 30 dB. Counts, order, tags, flags and offsets match in them,
and where the case carries the float receiver's soft values every symbol lies within their 0.03 bound.
Note that the bound is a per-symbol one on a noisy value. At 30 dB the noise is 0.0224 RMS per axis, so
white noise alone puts a symbol outside the 0.1 circle with probability exp(-10), once in 22,026
symbols, and an ideal receiver fails a 4,096-symbol check on about 17 percent of seeds. The
specified receiver adds its noise-free error of up to about 0.04 (the six-point soft interpolant near
mu = 0.5 and the data timing loop's wander), and the float model misses 2 to 4 symbols in 4,096 on the
same samples. The bound is kept as written, so these tests stay listed. The tests are listed below.

.. list-table:: Known failing tests
   :header-rows: 1

   * - Test
     - Reason
   * - ted_soft
     - 4 of 1,536 data symbols lie 0.100 to 0.153 from their points at 30 dB. Every preamble symbol is
       within the bound, and every burst's estimate is within 0.0002 sample of the model. The float
       model, with the case's loop gains (KP_DATA 4, twice the reset proportional gain) and the same
       second carrier estimate, misses these 4 symbols and one more on the same samples
       (dv/unit/ted/gen_ted_case.py --soft-check). The misses come from the data timing loop's
       self-noise on top of the noise, not from the carrier
   * - model_rolloffs
     - 2 data symbols lie 0.101 and 0.113 from their points at Es/N0 = 30 dB (make test). The float
       model misses the same 2 symbols by 0.101 and 0.113 on the same samples (dv/model/check_case.py,
       and test_model_case_soft_symbols_within_bound below). Offsets, MER and power agree
   * - top_carrier_pre64
     - Held preamble symbol 41 of burst 0xA00 lies 0.103 from its point at 30 dB, and the float model
       puts it at 0.096 on the same samples (dv/model/check_case.py). Every other symbol and every MER
       is within its bound, and every symbol lies within 66 (0.008) of the float receiver's soft value
       (make test), so the symbol lies on the noise tail as in top_carrier_data1. The same case written
       at 60 dB passes (make sim-one)
   * - top_carrier_pre256
     - 7 of 1,152 soft symbols lie 0.100 to 0.117 from their points at 30 dB (held preamble symbols 7,
       32, 35, 37, 38, 91 and 135). Symbol 7 is not tracked, and symbols 32 to 38 carry the start
       pass's extrapolation until the first block correction lands at symbol 40. The float model, which
       tracks the held preamble in the same blocks, misses 5 of the same symbols by 0.100 to 0.115 (7,
       32, 37, 91 and 135, dv/model/check_case.py), and every RTL symbol lies within 55 (0.007) of its
       soft value (make test). Offsets, cfo and MER are within their bounds. Before the held preamble
       was tracked, 518 symbols missed by up to 0.59
   * - ted_pre256
     - Held symbol 26 of the MELD burst (not tracked) lies 0.106 from its point, and data symbols 290
       and 314 lie 0.100 and 0.101 away, at 30 dB. Every tracked held symbol is within the bound. The
       float model puts symbol 26 at 0.109, and the data misses are those of ted_soft
   * - ted_pre256_wide
     - The pre256_r25 case with KC_PHASE 0. Held symbol 26 misses as in ted_pre256, and data symbol
       290 of the MELD burst lies 0.104 from its point under the wide data loop. Every tracked held
       symbol is within the bound
   * - top_carrier_data1
     - Held preamble symbol 2 of burst 0xA02 lies 0.111 from its point at 30 dB, and the float model
       misses the same symbol by 0.110 on the same samples (dv/model/check_case.py). The same case
       written at 60 dB passes in the RTL (make sim-one) and in the float model, so the miss is the
       noise at 30 dB, as in model_rolloffs
   * - top_carrier_short
     - Held preamble symbol 2 of burst 0xA41 (24 symbols) lies 0.112 from its point at 30 dB, and the
       float model misses it by 0.104. At 60 dB both pass, as for top_carrier_data1

The reference model's own tests that fail are marked as expected failures in dv/model/tests, so
``make model-test`` prints them as xfailed and still passes. They are listed below.

.. list-table:: Known failing model tests
   :header-rows: 1

   * - Test
     - Reason
   * - test_data_soft_symbols_at_30db
     - Noise-free, the float model's data symbols already lie up to 0.04 from their points (the
       six-point interpolant near mu = 0.5 and the loop's wander, make model-test). At Es/N0 = 30 dB
       the noise is 0.022 RMS on each axis, so noise of about 2.7 times that on one axis crosses the
       bound, and the float model puts 3 of 4,096 data symbols 0.102 to 0.113 from their points (make
       model-test). White noise alone would put about one in 22,000 there
   * - test_model_case_soft_symbols_within_bound[model_rolloffs]
     - The float receiver puts 2 of the case's 1,920 soft symbols, both data symbols, 0.101 and 0.113
       from their points (make model-test)
   * - test_model_case_soft_symbols_within_bound[model_backpressure]
     - The float receiver puts data symbol 106 of burst 0x502 at 0.1005 from its point at 30 dB, 1 of
       the case's 1,536 soft symbols (make model-test). The test passed while the model's carrier loop
       took its error against the unit decision, which gave sqrt(2) less loop gain than the block's
       sign decision. The RTL passes model_backpressure on the same samples (make test)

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
   * - Soft symbols within 0.1 of the unit point at 30 dB
     - See ted_soft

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
   * - Layout of the units with fakeregfile_128x64 macros (make pnr)
     - ftr_mf, ftr_pdet, ftr_grant and ftr_ted end detailed routing with 579, 1,735, 150 and 742 DRC
       violations, nearly all at the M4 pins of their fakeregfile_128x64 macros, whose pins sit within
       24 nm of the macro's own M4 straps. A larger halo and a fixed orientation did not clear them.
       Extraction refuses the shorts, so these units have no timing after layout. Building those
       1R1W arrays from two banks of single-port fakeram macros, which route clean, is the open fix
   * - Layout of the full block
     - Not laid out. The units are laid out alone (doc/layout.rst), as the full block is far past the
       40,000 cells of one layout
