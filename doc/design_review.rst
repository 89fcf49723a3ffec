===============
Design Review
===============

.. sectnum::

The architecture was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. They worked concrete cases through the plan and reported only faults they
could show. A second reading of the plan and the requirements added the cases R2-1 to R2-6. Each fault,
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
     - Full-load throughput test: not yet written
   * - DR-2
     - Grant A at k = 1, grant B at k = 2 with an 8-symbol guard. Switching rate, strobes and filter at the
       window pointer changes them 28 symbols before A ends and converts B with A's anchor
     - high
     - The profile in effect changes only at a rate boundary in the guard. B's anchor is derived from the
       boundary and checked by the sync beat. Profile fields are snapshotted per grant
     - Rate change at minimum guard: not yet written
   * - DR-3
     - An on-time burst with a nonzero channelizer latency reads an offset equal to that latency, because
       the latency was removed on both sides
     - high
     - One sample-index to time mapping for both sides. The calibration sits only in the expected index
     - Zero-offset bursts at k = 1 and k = 6 with latency and calibration set: not yet written
   * - DR-4
     - A servo step of -1 us with 7 requests in flight pairs new t2 with old t3, gives a phantom offset,
       starves the minimum filter and steps again. A sync beat in the jump cycle leaves the anchor off by J
     - high
     - Jump epoch per t3 entry, straddling exchanges dropped, filters restarted, no step for 16 clean
       exchanges, J applied inside the anchor write path
     - Servo testbench acquisition, timebase jump test: not yet written
   * - DR-5
     - Random context RAMs after power-up or a clk reset keep a random correlator energy and random
       statistics forever
     - medium
     - Valid bits in reset flops for every RAM context, zero on an invalid read, fill counts before
       running sums, statistics sweep after reset
     - Top-level tests from random initial state: not yet written
   * - DR-6
     - A grant accepted in the first cycle after a clk reset is converted with the reset anchor, lies
       minutes ahead, fills its queue and blocks every channel
     - high
     - Anchor valid bit, immediate in-order report for an unanchored, early or late window, conversion
       again on every anchor change
     - clk reset in mid-traffic with a grant in the first cycle after reset: not yet written
   * - DR-7
     - Grant A with coefficient set 0 and B with set 1. The filter followed the window pointer and filtered
       A's last symbols with B's coefficients. A profile rewrite during a burst gave neither outcome
     - medium
     - Profile snapshot at the window pointer, coefficient set switched at the rate boundary
     - Back-to-back grants with different coefficient sets: not yet written
   * - DR-8
     - An APB write in flight meets a 4-cycle clk reset, is executed twice, and the next transfer completes
       on a stale acknowledge
     - medium
     - Reset-aware four-phase handshake: the clk side waits for request low after reset, the clk reset is
       stretched into pclk, the request rises only after the acknowledge is low
     - Short clk resets at every phase of an APB transfer: not yet written
   * - DR-9
     - Ranging with the tracking detector: data-aided Mueller-Muller has a floor of 0.030 symbol RMS
       over 31 errors, over the 0.025 target
     - high
     - A fixed data-aided maximum-likelihood ranging estimator, independent of the tracking detector,
       with an error budget shown by the float model first
     - make model-budget, ranging test of 2,000 bursts: not yet written
   * - DR-10
     - Initial ranging at k = 6 with a peak at +511.5 symbols overflows the signed 24-bit offset
     - low
     - Half-open window of [x - 1,024, x + 1,024) samples, saturation with the out-of-window flag
     - Initial ranging at k = 6 with bursts at both window edges: not yet written
