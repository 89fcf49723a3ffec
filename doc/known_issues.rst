==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets and features not yet built are listed here, one line each with the
reason. A test listed here stays in the test list with the status ``known``, so it runs in every
``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

The tests below fail and are listed with the status ``known`` in dv/tests.list.

.. list-table:: Known failing tests
   :header-rows: 1

   * - Test
     - Reason
   * - ted_soft
     - Soft symbols exceed the 0.1 bound at 30 dB for peak offsets of about 0.19 to 0.81 sample, because
       the carrier's start phase and frequency come from the correlator half sums at the integer peak
       and the preamble timing is held at the refined position. The float model misses the bound on
       the same bursts too.

Failing proofs
==============

The proof ``ftr_rpt_apb:reset_error`` fails and is listed in FORMAL_KNOWN in formal/formal.mk. A write
executed in the clk domain, followed by a clk reset before its acknowledge reaches pclk, completes with
OKAY instead of PSLVERR, although the register reset undoes the write. The window is about two pclk
cycles, the acknowledge synchronizer delay.

Surviving mutants
=================

Nine of the 28 drawn mutants survive their tests. Each is listed with its reason in
dv/mutants/survivors.txt (``make mutants``). Four look equivalent (M01, M02, M17, M23) but none is
proved so, and five show test weaknesses (M04, M05, M07, M26, M27) that need new tests. The two
mutants of ftr_rpt are not drawn yet.

Missed targets
==============

None listed yet.

Features not yet built
======================

None listed yet.
