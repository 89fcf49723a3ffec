==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets, failing proofs, surviving mutants and features not yet built are listed
here, each with its reason. A failing test stays in dv/tests.list with the status ``known``, so it runs
in every ``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

Most top-level burst tests that fail do so only on the preamble MER against the model. Counts, order,
tags, flags and offsets match in them. The tests are listed below.

.. list-table:: Known failing tests
   :header-rows: 1

   * - Test
     - Reason
   * - ted_soft
     - 6 of 1,536 data symbols lie 0.104 to 0.154 from their points at 30 dB. Every preamble symbol is
       within the bound. The six-point interpolant leaves up to about 0.04 at mu = 0.5 (roll-off 0.25)
       and the data loop's timing wander adds to it, so noise of 2.5 to 3 times its RMS on one axis
       crosses the bound
   * - model_one_k1, model_one_k6, model_zero_offset, model_four_channels, model_backpressure,
       model_immediate, model_wrap
     - The preamble MER of 1 to 6 reports per case is 2 to 3.5 dB above the model's. A found burst now
       holds its preamble at the start offset of the start pass whatever KP_PRE says, and the model
       still tracks it through the loop. Soft symbols, offsets, cfo and power agree
   * - model_rolloffs, model_rolloff_bias
     - Offsets are within 0.05 symbol at every roll-off and detector. Soft symbols miss the 0.1 bound
       (119 at roll-off 0.25, 49 at 0.5 and 8 at 1.0 in model_rolloffs), and the MER of 8 of its 30
       reports is more than 1 dB from the model's
   * - model_ranging
     - Offsets meet the ranging target (RMS 0.0213 symbol, float model 0.0211 symbol). The preamble MER
       of 417 of the 2,000 reports is more than 1 dB from the model's at Es/N0 = 10 dB. Power agrees
       within 0.05 dB
   * - top_four, top_backpressure
     - The burst on channel 2 (roll-off 1.0, MMD) reports a power 0.53 dB below a unit burst, over the
       0.5 dB bound. The case runs with the reset ranging constants (see Work not done), so its start
       offset, and with it the timing of the held preamble, is scaled for roll-off 0.25. Report times,
       soft symbols and offsets are within their bounds
   * - load_aligned, load_staggered, load_backpressure, latency_one_40_w4, latency_one_48_w4,
       latency_one_48_w8, latency_one_64_w4, latency_one_64_w8, latency_one_256_w4,
       latency_one_256_w8, latency_lane_64_w4, latency_lane_256_w4, latency_lane_256_w8
     - Preamble MER outside 1 dB of the model on most found reports (351 of 480 in load_aligned), the
       cause given for the model cases. In load_aligned 406 of 480 reports also leave up to 374 cycles
       after their limit (see the missed targets). Counts, order, tags, flags, offsets and symbol
       counts match
   * - latency_one_33_w4, latency_one_33_w8, latency_one_40_w8
     - Reports leave 702, 1,087 and 1,006 cycles after the burst's last sample (make test), over the
       512 allowed (1,035, 1,522 and 1,339 before the start pass). The window closes near or after the
       last sample, so the start pass, the held preamble and the data symbols all follow the close.
       The MER misses above also occur. latency_one_40_w4 and latency_one_48_w8 now leave 481 and 367
       cycles after the last sample and fail only on MER
   * - latency_lane_33_w4, latency_lane_33_w8, latency_lane_40_w4, latency_lane_40_w8,
       latency_lane_48_w4, latency_lane_48_w8, latency_lane_64_w8
     - The same shapes on 16 channels of one lane leave 1,691, 2,264, 1,356, 1,893, 932, 1,516 and 665
       cycles after the last sample (make test). 48-symbol grants at plus or minus 4 symbols and
       64-symbol grants at plus or minus 8 met the limit before the start pass and miss it now, and
       the others miss it by more than before, for the cause given for load_aligned in the missed
       targets. The MER misses above also occur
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
     - Missed at full load: load_aligned (make test) reports 406 of 480 reports up to 374 cycles past
       the limit. Every burst reads its preamble from the ring twice, in its start pass and for its held
       preamble, which makes 1,648 ring words per lane and grant period instead of about 1,100, all of
       them after the aligned windows close. No output symbol leaves during the first start passes,
       and each channel's 32 loop symbols follow its own held preamble at one per 22-cycle round trip.
       Neither issuing output symbols ahead of start-pass symbols nor a deeper prefetch changed the
       result. Keeping the start pass's interpolants for the held preamble, so that the preamble is
       read once, is the change still to be made. The shorter
       grants are listed with their tests above. At k >= 3 the last symbol needs ring samples up to four
       samples past the burst's last sample, 600 cycles at k = 3, so the bound can't be met there at
       any issue rate
   * - One 32-bit add per stage at 2,604 ps
     - Not every stage keeps to 32 bits. ftr_tdelay and ftr_servo compute their sequential arithmetic
       one 48-bit add per cycle (52 bits in the servo's multiplier). Every unit meets the clock alone
       (make synth-units), and the full block meets by 27.4 ps before layout (make synth), both on the
       RTL of commit fd1cde9
   * - Soft symbols within 0.1 of the unit point at 30 dB
     - See ted_soft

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
   * - Carrier start at the refined start
     - The start pass runs at t0, the correlator's refined start, which is up to 0.1 sample off the true
       one. The start's phase and gain errors reach 0.026 rad and -1.4 percent at roll-off 0.25 and
       -4.0 percent at 1.0 (ted_start, make test). A start pass at t0 + e0 would remove most of it, at
       the cost of one more pass over the preamble
   * - Carrier
     - Decision-directed phase tracking runs on QPSK data only. A burst without a detection takes its
       carrier estimate from a start pass at the expected position
   * - Start offset for preambles over 33 symbols
     - The start pass sums the derivative over at most 31 symbols, but the offset divides by the
       profile's S for all L - 1 symbols, so for L > 33 it is too small by about 31 / (L - 1). The
       ranging estimate after the preamble removes it, but the held preamble symbols keep the rest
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
