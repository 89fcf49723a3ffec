==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets, failing proofs, surviving mutants and features not yet built are listed
here, each with its reason. A failing test stays in dv/tests.list with the status ``known``, so it runs
in every ``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

Most top-level burst tests fail only on the soft-symbol bound (within 0.1 of the unit constellation
point at 30 dB). Counts, order, tags, flags and offsets match in them. The tests are listed below.

.. list-table:: Known failing tests
   :header-rows: 1

   * - Test
     - Reason
   * - ted_soft
     - Soft symbols exceed the 0.1 bound for peak offsets of about 0.19 to 0.81 sample, because the
       carrier's start phase and frequency come from the correlator half sums at the integer peak and
       the preamble timing is held at the refined position. The float model misses the bound on the
       same bursts too
   * - top_k6_link, top_ir_double, top_reset, top_rate_switch, top_wrap, model_one_k1,
       model_one_k6, model_zero_offset, model_four_channels, model_backpressure, model_immediate,
       model_wrap
     - Soft symbols beyond the 0.1 bound, the cause given for ted_soft (3 to 25 symbols in each
       hand-made case). In the model cases the preamble MER of some reports is also lower than the
       model's by more than 1 dB (up to 5.1 dB in model_four_channels), while cfo and power agree
   * - model_rolloffs, model_rolloff_bias
     - Offsets are within 0.05 symbol at every roll-off and detector. Soft symbols miss the 0.1 bound
       (119 at roll-off 0.25, 49 at 0.5 and 8 at 1.0 in model_rolloffs), and the MER of 8 of its 30
       reports is more than 1 dB from the model's
   * - model_ranging
     - Offsets meet the ranging target (RMS 0.0213 symbol, float model 0.0211 symbol). The preamble MER
       of 417 of the 2,000 reports is more than 1 dB from the model's at Es/N0 = 10 dB. Power agrees
       within 0.05 dB
   * - top_four, top_backpressure
     - The same soft-symbol misses. In top_four a 40-symbol grant with a window of plus or minus 4
       symbols is reported 152 cycles after its limit (see the missed targets)
   * - load_aligned, load_staggered, load_backpressure, latency_one_48_w4, latency_one_64_w4,
       latency_one_64_w8, latency_one_256_w4, latency_one_256_w8, latency_lane_48_w4,
       latency_lane_64_w4, latency_lane_64_w8, latency_lane_256_w4, latency_lane_256_w8
     - Preamble MER outside 1 dB of the model on most found reports (306 of 480 in load_aligned), in
       both directions, because the carrier start still comes from the correlator at the integer
       peak. Counts, order, tags, flags, offsets, symbol counts and report times match
   * - latency_one_33_w4, latency_one_33_w8, latency_one_40_w4, latency_one_40_w8, latency_one_48_w8
     - Reports leave 1,035, 1,522, 814, 1,339 and 802 cycles after the burst's last sample (make test),
       over the 512 allowed. The window closes near or after the last sample, and all the burst's
       symbols are then demodulated at one per loop round trip. The MER misses above also occur
   * - latency_lane_33_w4, latency_lane_33_w8, latency_lane_40_w4, latency_lane_40_w8,
       latency_lane_48_w8
     - The same shapes on 16 channels of one lane, 1,330, 1,895, 963, 1,513 and 1,135 cycles (make
       test), with the MER misses above
   * - top_rate_guard, top_mu_wrap
     - Soft symbols beyond the 0.1 bound, the cause given for ted_soft (20 and 1 symbols). Flags and
       offsets match, also at the rate changes between k = 5 and 6 and at both window edges
   * - top_apb_clk_reset
     - A write that the clk side has executed, met by a clk reset less than 3 pclk cycles before its
       answer, is answered OKAY, the reset undoes it, and the next transfer is served instead of being
       refused (the failing proof ftr_rpt_apb:reset_error)

The reference model's own tests that fail are marked as expected failures in dv/model/tests, so
``make model-test`` prints them as xfailed and still passes. They are listed below.

.. list-table:: Known failing model tests
   :header-rows: 1

   * - Test
     - Reason
   * - test_data_soft_symbols_at_30db
     - At Es/N0 = 30 dB the noise on a unit point is 0.032 RMS, so even the float model puts 4 of
       4,096 data symbols more than 0.1 from their points. The bound is per symbol, so every
       top-level case at 30 dB with a few hundred checked symbols can miss it by noise alone

Missed targets
==============

.. list-table:: Missed targets
   :header-rows: 1

   * - Target
     - Reason
   * - Report within 512 cycles of the burst's last sample
     - Met at full load (296 cycles to spare, load_aligned) and by 64- and 256-symbol grants at both
       windows and 48-symbol grants at plus or minus 4 symbols (6 cycles to spare on one lane). Missed
       by 33- and 40-symbol grants at both windows and 48-symbol grants at plus or minus 8, by up to
       1,383 cycles (latency_lane_33_w8), all at k = 1 and measured by make test. Such a burst's window
       closes near or after its last sample, so all its symbols are demodulated after the close at one
       per 22-cycle loop round trip. Issuing held-loop preamble symbols without waiting for
       write-back, or a rule on the shortest grant, is needed. For a 33-symbol grant at plus or minus 8
       symbols the last window position needs raw samples up to about 13 past the burst's last sample
       (about 490 cycles), so the bound as now stated can't be met for that shape at any issue rate
   * - One 32-bit add per stage at 2,604 ps
     - ftr_ted alone misses by 4.1 ps (make synth-units) on a 40-bit add into the per-channel drift sum.
       The full block meets by 21.9 ps before layout (make synth)
   * - Soft symbols within 0.1 of the unit point at 30 dB
     - See ted_soft

Failing proofs
==============

The proof ``ftr_rpt_apb:reset_error`` fails and is listed in FORMAL_KNOWN in formal/formal.mk. A write
executed in the clk domain, followed by a clk reset before its acknowledge reaches pclk, completes with
OKAY instead of PSLVERR, although the register reset undoes the write. The window is about two pclk
cycles, the acknowledge synchronizer delay.

Surviving mutants
=================

Ten of the 30 drawn mutants survive their tests. Each is listed with its reason in
dv/mutants/survivors.txt (``make mutants``). Five look equivalent (M01, M02, M17, M23, M30) but none is
proved so, and five show test weaknesses (M04, M05, M07, M26, M27) that need new tests. This is more
than the two waivers the requirements allow.

Not built or not run
====================

.. list-table:: Work not done
   :header-rows: 1

   * - Item
     - Reason
   * - Pulse droop per profile
     - The carrier start corrects the burst gain for the refinement offset with a table for roll-off
       0.25 and the block's matched filter. Other roll-offs leave a gain error of the soft symbols
   * - Carrier
     - Decision-directed phase tracking runs on QPSK data only, and a burst without a detection gets no
       carrier estimate
   * - Full load with an 8-symbol guard after every grant
     - A minislot is 32 symbols at k = 1, so grants of one channel can't start 72 symbols apart. The
       full-load tests keep the rate of one grant per 72 symbols with guards of 0, 0, 0 and 32 symbols
   * - Coverage in CI
     - make coverage runs (total 97.6% of lines, 94.8% of branches) but fails: five ftr_rpt and ftr_tdelay
       files are below 90%, 11 of 12 cover points are in known tests, and ted_edge and pdet_collision
       fail under Verilator (ted_edge from a random initial state, pdet_collision on a seed-dependent
       preamble). It is not yet part of .ci/run
   * - Layout, equivalence and gate-level simulation (make pnr)
     - Not run. The SDC times the resets only after placement
   * - Lint waivers
     - The demodulator files carry inline Verilator waivers (unused bits, open helper outputs), most
       without a written reason
