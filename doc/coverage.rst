==================
Fafe-TR Coverage
==================

.. sectnum::

Line and branch coverage of the RTL is measured with Verilator, because the simulator counts none.
``make coverage`` builds every test of dv/tests.list a second time under Verilator, runs it with its own
seed and plusargs from a random initial state, and merges the coverage of the passing runs with
verilator_coverage. The merged figures are counted per file of rtl/ and checked against the
requirement of 90% of lines and 90% of branches. The same target checks that every cover point of the
test plan in doc/verification.rst is reached.

Measurement
===========

Builds and runs
---------------

Each distinct combination of testbench top, file list and ``-G`` parameters is built once, and all
tests that share it run on the same executable. The RAM macro models of rtl/common/sim/ are added to
every build, as in the simulator runs. The Verilator options are listed below.

.. list-table:: Build options
   :header-rows: 1
   :widths: 40 60

   * - Option
     - Use
   * - ``--binary --timing``
     - Testbench with its own clocks, delays and event controls
   * - ``--assert``
     - Immediate and concurrent assertions, including the bound checkers
   * - ``--coverage-line``
     - Line and branch points
   * - ``--coverage-user``
     - Cover statements and covergroups, where a testbench has them
   * - ``--x-initial unique --x-assign unique``
     - Every register, memory and explicit X gets a value drawn at run time
   * - ``-Wno-fatal -Wno-lint -Wno-style``
     - Warnings do not stop the build, because lint is checked by ``make lint``
   * - ``-MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'``
     - The top-level testbench compiles in about 2 min instead of 9 to 16 min at the default -Os, and
       runs as fast

Each run is started in build/cov/<test>/ with the plusargs below added to those of its test line. The
run folder is as deep as the simulator's, so relative case paths resolve the same way.

.. list-table:: Run plusargs
   :header-rows: 1
   :widths: 40 60

   * - Plusarg
     - Use
   * - ``+verilator+rand+reset+2``
     - Random initial state of the whole model, testbench included
   * - ``+verilator+seed+<seed>``
     - Seed of the test line, for the initial state and for $urandom
   * - ``+verilator+error+limit+1000``
     - A run continues after an $error, so that it reaches its FAIL line
   * - ``+build=<run folder>``
     - As in the simulator runs

At most three builds or runs are active at a time, and each build compiles with two threads. The
limits are set by ``COV_JOBS`` and ``COV_THREADS``, and .ci/run sets ``COV_JOBS=6``.
``COV_ONLY=<test>[,<test>]`` runs a subset. The target first writes the generated stimulus of
make ted-ndv-gen and make load-cases.

A run passes when it exits with 0, prints ``PASS <test>``, and prints no line containing ``FAIL`` or
``%Error``. Only passing runs are merged. Two groups of tests are not run under Verilator:

- Tests whose status is ``known`` (``COV_KNOWN=skip``). They fail, so their coverage could never be
  merged. They are listed in the report and do not fail the target.
- The tests of ``COV_SKIP``, listed below with their reasons. Their lines and branches are not
  counted. For the cover point check they count as passing only when the simulator log of
  ``make test`` (build/tests/<test>/sim.log) shows their PASS line.

.. list-table:: Tests left out of the Verilator runs
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top_link_stress, top_link_stress_18
     - 5.5 million cycles each, about 7.5 minutes under Verilator. The link, exchange and servo files
       are covered by their unit tests
   * - top_failover
     - 5 million cycles, 12 minutes under Verilator on the shared machine, the longest run of the
       target. Link 1 and failover are covered by the servo unit tests
   * - model_ranging
     - 2,000 bursts from a 9 MB case written at test time, which would far outlast the other runs

Counting
--------

Verilator places line points on the statements of always blocks, initial blocks, functions and tasks.
Continuous assignments and instances carry no line points, so a package, an interface or a purely
structural module has no points and is listed as such. The counting rules are as follows:

- A line is a source line inside the span of a point. It is covered when any point that spans it ran
  in any instance or parameter set.
- A branch is an arm of an if (an if without else has an implied else arm), of an else-if chain, of a
  case statement (each item and the default) or of the ``?:`` operator, also in continuous
  assignments. Verilator files some of these arms as line points, and they are counted as branches too.
- Points are merged across instances and parameter sets by file, line, column and kind.
- The files are those of rtl/ftr_top.f and any other file under rtl/ that a test compiles. A file of
  rtl/ftr_top.f with procedural code but no points fails the check, because no passing test builds or
  instantiates it.

The target fails when a required test fails under Verilator, when a file or the total is below 90%
of its lines or branches (``COV_MIN``), when a file with procedural code has no points, or when a cover
point of the test plan is not reached. ``make coverage-report`` repeats the count from the last runs.

Outputs
-------

The target writes the files below into build/cov/.

.. list-table:: Outputs
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - results.json
     - Result, reason and run time of every test
   * - merged.dat
     - Merged coverage of the passing runs
   * - merged.info
     - The same data in lcov format
   * - annotate/
     - Sources annotated by verilator_coverage, with unreached points marked
   * - holes.txt
     - Every unreached line and branch after exclusions, with its source line

Results
=======

The figures below were measured by ``make coverage`` on the 76 tests of dv/tests.list (20 builds).
54 runs passed and were merged. 18 tests have the status ``known`` and failed as they do in the
simulator, and 3 required tests fail under Verilator only (section `Tests that fail under Verilator`_).
The run took 15 min 43 s from an empty build folder on the shared 8-core machine, most of it in the two
top-level link stress runs of about 7.5 min each.

.. list-table:: Line and branch coverage per file
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Lines
     - Branches
     - Result
   * - rtl/common/ftr_div.sv
     - 27/27 (100%)
     - 8/8 (100%)
     - pass
   * - rtl/common/ftr_fifo.sv
     - 20/20 (100%)
     - 13/13 (100%)
     - pass
   * - rtl/common/ftr_ram_2p.sv
     - 9/9 (100%)
     - 6/6 (100%)
     - pass
   * - rtl/common/ftr_ram_sp.sv
     - 9/9 (100%)
     - 6/6 (100%)
     - pass
   * - rtl/common/ftr_sync.sv
     - 5/5 (100%)
     - 2/2 (100%)
     - pass
   * - rtl/ftr_carrier.sv
     - 96/96 (100%)
     - 32/32 (100%)
     - pass
   * - rtl/ftr_carrier_start.sv
     - 40/40 (100%)
     - 11/12 (91.7%)
     - pass
   * - rtl/ftr_cordic.sv
     - 48/48 (100%)
     - 19/20 (95%)
     - pass
   * - rtl/ftr_grant.sv
     - 226/226 (100%)
     - 103/103 (100%)
     - pass
   * - rtl/ftr_grant_decide.sv
     - 130/130 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_grant_lane.sv
     - 33/33 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_grant_pick.sv
     - 21/21 (100%)
     - 9/9 (100%)
     - pass
   * - rtl/ftr_grant_rate.sv
     - 102/102 (100%)
     - 23/23 (100%)
     - pass
   * - rtl/ftr_grant_window.sv
     - 61/61 (100%)
     - 29/29 (100%)
     - pass
   * - rtl/ftr_ingest.sv
     - 96/96 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_interp.sv
     - 179/183 (97.8%)
     - 67/70 (95.7%)
     - pass
   * - rtl/ftr_interp_farrow.sv
     - 99/99 (100%)
     - 4/4 (100%)
     - pass
   * - rtl/ftr_mf.sv
     - 70/70 (100%)
     - 20/20 (100%)
     - pass
   * - rtl/ftr_pdet.sv
     - 75/75 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_pdet_corr.sv
     - 56/56 (100%)
     - none
     - pass
   * - rtl/ftr_pdet_hist.sv
     - 53/53 (100%)
     - 12/12 (100%)
     - pass
   * - rtl/ftr_pdet_refine.sv
     - 75/75 (100%)
     - 15/15 (100%)
     - pass
   * - rtl/ftr_pdet_track.sv
     - 86/86 (100%)
     - 19/19 (100%)
     - pass
   * - rtl/ftr_rpt_apb.sv
     - 108/118 (91.5%)
     - 54/58 (93.1%)
     - pass
   * - rtl/ftr_rpt_cfg.sv
     - 94/103 (91.3%)
     - 41/48 (85.4%)
     - fail
   * - rtl/ftr_rpt_irq.sv
     - 31/32 (96.9%)
     - 5/6 (83.3%)
     - fail
   * - rtl/ftr_rpt_range.sv
     - 81/81 (100%)
     - 21/21 (100%)
     - pass
   * - rtl/ftr_rpt_regs.sv
     - 87/127 (68.5%)
     - 48/73 (65.8%)
     - fail
   * - rtl/ftr_rpt_stats.sv
     - 29/32 (90.6%)
     - 6/8 (75%)
     - fail
   * - rtl/ftr_rpt_stats_bank.sv
     - 56/56 (100%)
     - 17/17 (100%)
     - pass
   * - rtl/ftr_servo.sv
     - 255/260 (98.1%)
     - 120/127 (94.5%)
     - pass
   * - rtl/ftr_sym_merge.sv
     - 19/19 (100%)
     - 9/9 (100%)
     - pass
   * - rtl/ftr_tbase.sv
     - 244/247 (98.8%)
     - 58/59 (98.3%)
     - pass
   * - rtl/ftr_tdelay.sv
     - 122/124 (98.4%)
     - 53/59 (89.8%)
     - fail
   * - rtl/ftr_ted.sv
     - 211/212 (99.5%)
     - 63/64 (98.4%)
     - pass
   * - rtl/ftr_ted_error.sv
     - 41/43 (95.3%)
     - 25/26 (96.2%)
     - pass
   * - rtl/ftr_ted_summary.sv
     - 64/64 (100%)
     - 22/22 (100%)
     - pass
   * - rtl/ftr_tlink.sv
     - 141/141 (100%)
     - 70/71 (98.6%)
     - pass
   * - rtl/ftr_top.sv
     - 1/1 (100%)
     - none
     - pass
   * - Total
     - 3,200/3,280 (97.6%)
     - 1,110/1,171 (94.8%)
     - pass

The package, the interfaces, rtl/ftr_grant_pkg.sv and rtl/ftr_rpt.sv hold no procedural code and have
no points. The total meets 90%, and five files do not, so the target fails.

The unreached points after exclusions are listed below by unit. Most of the register file's points
are reached only by register tests, which are not yet in dv/tests.list.

.. list-table:: Unreached points
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Not reached
   * - ftr_rpt_regs
     - Reads of the TS, TOD, OFFSET, DELAY, CORRECTION, STRAY and IRQ registers, the snapshot of the
       high words, link frame and error counters of link 1, statistics reads and their clear
   * - ftr_rpt_cfg
     - Writes and reads of the servo, link, coefficient and preamble blocks
   * - ftr_rpt_irq, ftr_rpt_stats
     - A write of the interrupt enable, a statistics read request and its completion
   * - ftr_rpt_apb
     - A transfer cut by a clk reset (PSLVERR) and the reset wait ending during a request
   * - ftr_tdelay
     - An abort in the LEGS, SUMS, ASYM, SCAN and LIMIT calculation states
   * - ftr_servo
     - A zero BIAS_MAX, a jump while in frequency acquisition, an abort of the update sequence, failover
       without a fresh bias candidate, the positive bias clamp and the frequency term switched off
   * - ftr_tbase
     - A sync beat while an anchor change is pending
   * - ftr_tlink
     - A zero down-frame count
   * - ftr_interp
     - A ring read past the overflow guard and the burst deadline expiring
   * - ftr_ted, ftr_ted_error
     - A skipped job at burst start and the negative clamp of the half-symbol error
   * - ftr_carrier_start, ftr_cordic
     - A positive gain shift clamp and the else arm of the CORDIC iteration bound

Exclusions
==========

The exclusions are kept in cov/exclusions.txt, one line each with a path pattern, a place and a reason.
A place is a whole file, a line range, a regular expression on the line of a point, a named function,
or every function with an early return. An exclusion that matches no point is printed as a note. The
exclusions in force are listed below.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 70

   * - Exclusion
     - Reason
   * - rtl/checkers/
     - Bound assertion checkers are verification code and are not synthesized
   * - rtl/common/sim/
     - Simulation models of the RAM macros, which the PDK's macros replace in layout
   * - Functions with an early return
     - Verilator 5.052 counts no arm of an if whose body returns, and counts the last return of the
       function as run on every call. Neither figure can be trusted, so these functions are not
       measured. This affects ftr_servo (four saturation functions and the gain gear), ftr_pdet,
       ftr_ted, ftr_interp, ftr_interp_farrow and ftr_carrier
   * - frac_table in ftr_tbase, preamble_reset in ftr_rpt_cfg
     - Constant functions that only set a localparam during elaboration and never run
   * - Default arms of the state registers of ftr_grant_lane, ftr_servo, ftr_tdelay, ftr_tlink,
       ftr_rpt_apb and ftr_rpt_regs
     - Each register is reset and only takes its enumerated values, so the arm is unreachable

Cover points
============

The cover points of the test plan are read from the cover point table of doc/verification.rst. A
point is reached when every test named in its row is in dv/tests.list and passes under Verilator. One
of the twelve is reached. The others name top-level tests that have the status ``known``.

.. list-table:: Test plan cover points
   :header-rows: 1
   :widths: 50 30 20

   * - Cover point
     - Tests not passing
     - Reached
   * - Rates k = 1, 2, 4 and 6
     - top_four, top_k6_link
     - no
   * - Rate change k = 1 to 2 and 2 to 1 with a coefficient set change
     - top_rate_switch
     - no
   * - Window across the 2^32 tick wrap
     - top_wrap
     - no
   * - Coefficient sets 0, 1 and 2, detectors ZCD, MZCD, ELD and MMD
     - top_four
     - no
   * - Grant classes data and initial ranging
     - top_four, top_ir_double
     - no
   * - Flags found, no energy, collision and unanchored
     - top_ir_double, top_reset
     - no
   * - Report and symbol stalls during a burst
     - top_backpressure
     - no
   * - Software jump and lock over link 0
     - top_k6_link
     - no
   * - Server frames with CRC errors, cable asymmetry, 20 ppm, stamp noise, link drop and holdover
     - top_link_stress
     - no
   * - clk reset with a burst queued, grant in the first cycle after reset
     - top_reset
     - no
   * - Nonzero latency and calibration, positive and negative
     - top_k6_link, top_four
     - no
   * - APB access in the first pclk cycle after presetn, with rst_n released one cycle earlier
     - none
     - yes

Tests that fail under Verilator
===============================

The required tests below pass in the simulator and fail under Verilator. They are not counted.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Failure
   * - pdet_collision
     - Channel 10 (three unshaped preambles 1.5 symbols apart, window [292, 308)) expects a collision,
       and the testbench's own model gives none for the preamble drawn with seed 14. The preamble is
       drawn with $urandom, whose sequence differs between the two simulators. Seeds 15 and 16 pass
       under Verilator, so the expected flag depends on the drawn preamble
   * - ted_edge
     - Channel 4 (samples stopped at 150) gives no summary and channel 30 (skipped grant) gives one
       symbol where none is granted. The test passes with ``+verilator+rand+reset+0`` and fails with
       random or all-ones initial state. In the simulator it passes with random state in ftr_ted,
       ftr_interp or ftr_carrier, so the failing run depends on the initial value of a testbench
       variable or an interface signal
   * - model_ir_empty_double
     - The report and the 64 symbols of the second grant (channel 0, tag 514, the doubly occupied
       initial-ranging window) never arrive, and the watchdog ends the run at 1,000,000 cycles. The
       first grant (tag 513, empty window) is reported. The run fails in the same way from an all-zero
       initial state, so it does not depend on the initial state
