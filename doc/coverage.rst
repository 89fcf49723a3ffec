==================
Fafe-TR Coverage
==================

.. sectnum::

Line and branch coverage of the RTL is measured with Verilator, because the simulator counts none.
``make coverage`` builds the tests of dv/tests.list a second time under Verilator, runs each with its
own seed and plusargs from a random initial state, and merges the coverage of the passing runs with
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
     - Builds of the tops in ``COV_OPTIMIZE`` (ftr_tb_top and tb_servo) without ``-G`` parameters,
       whose runs are long. The
       top-level testbench compiles in about 5 CPU minutes instead of 9 to 16 min at the default
       -Os, and runs as fast
   * - ``-MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1'``
     - Every other build. Their runs take seconds, and the model code compiles in about
       half the CPU time of -O1. A run leaves the same coverage data as at -O1
   * - ``-MAKEFLAGS 'OBJCACHE=ccache'``
     - The Verilator runtime library, about 30 CPU seconds of every build, is compiled once and then
       taken from the compiler cache in build/cov/ccache. It is left out where ccache is not installed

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

One build or run per core is active at a time (``COV_JOBS``), and each build compiles with two threads
(``COV_THREADS``). Under ``make -j`` every build and run also takes one of make's job slots, so that
coverage shares the cores with the other targets of the test command. The largest build starts at
once, beside the smallest, which puts the runtime library into the compiler cache for the others.
A run is queued when its build is done, and queued runs start ahead of the builds still waiting,
longest first by their cycle limits. The long top-level runs therefore start as soon as the
top-level build is done, and the unit builds fill the slots around them. A simulator run of
``COV_SKIP`` waits in a thread of its own and holds a slot only while it runs. ``COV_ONLY=<test>[,<test>]``
runs a subset. The target first writes the generated stimulus of make ted-ndv-gen, make load-cases and
make model-cases.

A run passes when it exits with 0, prints ``PASS <test>``, and prints no line containing ``FAIL`` or
``%Error``. Only passing runs are merged. Two groups of tests are not run under Verilator:

- Tests whose status is ``known`` (``COV_KNOWN=skip``). They fail, so their coverage could never be
  merged. They are listed in the report and do not fail the target.
- The tests of ``COV_SKIP``, listed below with their reasons. Their lines and branches are not
  counted. The target runs them in the simulator instead, in build/cov/<test>/, and for the cover
  point check they count as passing only when that run passes. Where the test target runs in the
  same make call, as in the test command of .ci/run, both targets take the one run made in
  build/tests/<test>/.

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
   * - model_ranging, model_ranging_reset, model_ranging_random
     - 2,000 bursts each from a 9 MB case written at test time, which would far outlast the other runs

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

The target fails when a required test fails under Verilator, when the simulator run of a test of
``COV_SKIP`` fails, when a file or the total is below 90% of its lines or branches (``COV_MIN``),
when a file with procedural code has no points, or when a cover point of the test plan is not reached
by a passing test and not only by known failing ones. ``make coverage-report`` repeats the count from the last runs.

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

The figures below were measured by ``make coverage`` within the test command of .ci/run, on a clean
clone of commit 0bca14c. 272 runs passed and were merged, and the 6 tests of ``COV_SKIP`` passed in
the simulator. No required test failed.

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
     - 16/16 (100%)
     - 11/11 (100%)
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
     - 116/116 (100%)
     - 45/45 (100%)
     - pass
   * - rtl/ftr_carrier_start.sv
     - 105/105 (100%)
     - 23/24 (95.8%)
     - pass
   * - rtl/ftr_carrier_sums.sv
     - 83/83 (100%)
     - 11/11 (100%)
     - pass
   * - rtl/ftr_carrier_track.sv
     - 124/124 (100%)
     - 50/50 (100%)
     - pass
   * - rtl/ftr_cordic.sv
     - 48/48 (100%)
     - 19/20 (95.0%)
     - pass
   * - rtl/ftr_deadline_time.sv
     - 18/18 (100%)
     - 8/8 (100%)
     - pass
   * - rtl/ftr_grant.sv
     - 166/166 (100%)
     - 64/64 (100%)
     - pass
   * - rtl/ftr_grant_convert.sv
     - 59/59 (100%)
     - 33/33 (100%)
     - pass
   * - rtl/ftr_grant_decide.sv
     - 150/150 (100%)
     - 27/27 (100%)
     - pass
   * - rtl/ftr_grant_lane.sv
     - 34/34 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_grant_pick.sv
     - 21/21 (100%)
     - 9/9 (100%)
     - pass
   * - rtl/ftr_grant_queue.sv
     - 39/39 (100%)
     - 26/26 (100%)
     - pass
   * - rtl/ftr_grant_rate.sv
     - 158/158 (100%)
     - 55/55 (100%)
     - pass
   * - rtl/ftr_grant_rate_boundary.sv
     - 147/147 (100%)
     - 18/18 (100%)
     - pass
   * - rtl/ftr_grant_request.sv
     - 10/10 (100%)
     - none
     - pass
   * - rtl/ftr_grant_window.sv
     - 64/64 (100%)
     - 32/32 (100%)
     - pass
   * - rtl/ftr_ingest.sv
     - 96/96 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_interp.sv
     - 322/322 (100%)
     - 134/135 (99.3%)
     - pass
   * - rtl/ftr_interp_farrow.sv
     - 99/99 (100%)
     - 4/4 (100%)
     - pass
   * - rtl/ftr_interp_fetch.sv
     - 37/37 (100%)
     - 18/18 (100%)
     - pass
   * - rtl/ftr_interp_pick.sv
     - 2/2 (100%)
     - none
     - pass
   * - rtl/ftr_mf.sv
     - 70/70 (100%)
     - 20/20 (100%)
     - pass
   * - rtl/ftr_pdet.sv
     - 74/74 (100%)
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
     - 79/79 (100%)
     - 18/18 (100%)
     - pass
   * - rtl/ftr_pdet_track.sv
     - 86/86 (100%)
     - 19/19 (100%)
     - pass
   * - rtl/ftr_rpt_apb.sv
     - 140/140 (100%)
     - 65/65 (100%)
     - pass
   * - rtl/ftr_rpt_cfg.sv
     - 140/140 (100%)
     - 53/53 (100%)
     - pass
   * - rtl/ftr_rpt_irq.sv
     - 32/32 (100%)
     - 6/6 (100%)
     - pass
   * - rtl/ftr_rpt_range.sv
     - 83/83 (100%)
     - 23/23 (100%)
     - pass
   * - rtl/ftr_rpt_regs.sv
     - 127/127 (100%)
     - 73/73 (100%)
     - pass
   * - rtl/ftr_rpt_stats.sv
     - 32/32 (100%)
     - 8/8 (100%)
     - pass
   * - rtl/ftr_rpt_stats_bank.sv
     - 71/71 (100%)
     - 26/26 (100%)
     - pass
   * - rtl/ftr_servo.sv
     - 277/280 (98.9%)
     - 123/128 (96.1%)
     - pass
   * - rtl/ftr_servo_link.sv
     - 57/57 (100%)
     - 25/25 (100%)
     - pass
   * - rtl/ftr_sym_merge.sv
     - 19/19 (100%)
     - 9/9 (100%)
     - pass
   * - rtl/ftr_tbase.sv
     - 5/5 (100%)
     - none
     - pass
   * - rtl/ftr_tbase_anchor.sv
     - 253/253 (100%)
     - 67/68 (98.5%)
     - pass
   * - rtl/ftr_tbase_core.sv
     - 37/37 (100%)
     - 11/11 (100%)
     - pass
   * - rtl/ftr_tbase_grant.sv
     - 24/24 (100%)
     - 7/7 (100%)
     - pass
   * - rtl/ftr_tbase_nco.sv
     - 67/67 (100%)
     - 23/23 (100%)
     - pass
   * - rtl/ftr_tbase_strobe.sv
     - 14/14 (100%)
     - 4/4 (100%)
     - pass
   * - rtl/ftr_tbase_sync.sv
     - 50/50 (100%)
     - 8/8 (100%)
     - pass
   * - rtl/ftr_tdelay.sv
     - 147/147 (100%)
     - 62/63 (98.4%)
     - pass
   * - rtl/ftr_ted.sv
     - 182/182 (100%)
     - 65/65 (100%)
     - pass
   * - rtl/ftr_ted_error.sv
     - 43/43 (100%)
     - 26/26 (100%)
     - pass
   * - rtl/ftr_ted_fifo.sv
     - 13/13 (100%)
     - 6/6 (100%)
     - pass
   * - rtl/ftr_ted_range.sv
     - 245/245 (100%)
     - 49/49 (100%)
     - pass
   * - rtl/ftr_ted_summary.sv
     - 82/82 (100%)
     - 31/31 (100%)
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
     - 4,675/4,678 (99.9%)
     - 1,600/1,611 (99.3%)
     - pass

The package, the interfaces, rtl/ftr_grant_pkg.sv and rtl/ftr_rpt.sv hold no procedural code and have
no points. Every file meets 90% of its lines and branches, the lowest being the branches of ftr_cordic
(95.0%). All 33 cover points of the test plan are reached by passing tests.

The unreached points after exclusions are listed below by unit.

.. list-table:: Unreached points
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Not reached
   * - ftr_servo
     - A zero BIAS_MAX, a jump while in frequency acquisition, an abort of the update sequence, and
       the arms of the split multiply for a negative ERROR_SCALE, which is a constant
   * - ftr_interp
     - A start request held while the start pass is busy
   * - ftr_tbase_anchor
     - A sync beat while an anchor change is pending
   * - ftr_tdelay
     - A jump in the first step of the exchange calculation
   * - ftr_tlink
     - A zero down-frame count
   * - ftr_carrier_start, ftr_cordic
     - The negative clamp of the gain shift and the else arm of the CORDIC iteration bound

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
   * - frac_table in ftr_tbase, preamble_reset in ftr_rpt_cfg, and half_table in ftr_carrier_start
       with the three functions that it calls
     - Constant functions that only set a localparam during elaboration and never run
   * - Default arms of the state registers of ftr_grant_lane, ftr_servo, ftr_tdelay, ftr_tlink,
       ftr_rpt_apb and ftr_rpt_regs
     - Each register is reset and only takes its enumerated values, so the arm is unreachable

Cover points
============

The cover points of the test plan are read from the cover point table of doc/verification.rst. A
point is reached when every test named in its row is in dv/tests.list and passes, under Verilator or,
for a test of ``COV_SKIP``, in the simulator. A point whose missing tests all have the status
``known`` is printed as known and does not fail the target, as those tests do not fail
``make test``. All 33 points were reached in the last run of ``make coverage``, three of them
(link stress, failover and holdover, strobes) through the simulator runs of top_link_stress and
top_failover.

Tests under Verilator
=====================

Every required test passes under Verilator from a random initial state. The failures of earlier
revisions had the causes below, all in testbenches.

.. list-table:: Testbench causes of Verilator failures
   :header-rows: 1
   :widths: 22 78

   * - Tests
     - Cause and fix
   * - ted_edge
     - The loop monitor and the symbol and summary sinks did not ignore their valid inputs during
       reset. From a random initial state a valid output in a reset cycle opened a phantom summary or
       moved a channel's tracked position. They are now gated by rst_n
   * - pdet_collision
     - Two scenarios depended on the preamble drawn with $urandom, whose sequence differs between
       simulators. The references are now drawn so that the intended peaks and collisions hold for
       every seed
   * - ted_lock and the other detector-loop tests
     - $abs, which Verilator does not know, in the carrier start check
   * - top_clk_reset, top_pclk_reset, top_link_reset, top_failover
     - Verilator's $sscanf returns -1 when a line has fewer fields than the format, so event lines
       with fewer than three values were refused
   * - rpt_regs and the other report unit tests
     - Their PASS line carries a note, which the coverage runner did not accept
