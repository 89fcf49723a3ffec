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

Missed targets
==============

None listed yet.

Features not yet built
======================

None listed yet.
