=======================
Fafe-TR Synthesis
=======================

.. sectnum::

Fafe-TR is synthesized for ASAP7 at the slow corner (SS, RVT cells) against its 384 MHz core clock
(2,604 ps). Synthesis runs on the full block and on each unit alone. A unit is synthesized as the
top, and every member of its interface ports becomes a port of its own, so no wrapper is needed. The
commands of the synthesis tool and its script are kept in tools/ (see tools/README.rst).

Running synthesis
=================

The make targets below run synthesis. Units are synthesized one after another, each run with four
threads.

.. list-table:: Synthesis targets
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Run
   * - ``make synth``
     - ftr_top at CHANNELS = 32 and LINKS = 2, constraints syn/ftr_top.sdc, summary in
       build/syn/full.txt
   * - ``make synth-units``
     - each unit alone, constraints syn/ftr_unit.sdc, one summary line per unit in
       build/syn/units.txt
   * - ``make synth-unit-<unit>``
     - one unit alone, for example ``make synth-unit-ftr_pdet``

The sources are the package and interface lists (rtl/ftr_top.f for the full block, rtl/ftr_if.f for
a unit) and the unit's own file. Submodules are found by their file names in rtl/ and rtl/common/.
The checkers in rtl/checkers/ are not read. A unit whose file is missing, or whose run fails, is
listed as failed and makes the target fail.

The libraries are read in place from ``$FLOW_HOME/platforms/asap7``. Nothing of the platform is
copied into the project.

.. list-table:: Libraries and settings
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Setting
   * - Standard cells
     - asap7sc7p5t AO, INVBUF, OA, SEQ and SIMPLE, RVT, SS corner (lib/NLDM)
   * - RAM macros
     - fakeram_256x64 and fakeregfile_128x64 (lib/NLDM), read after the cells
   * - Wire estimate
     - technology LEF and the RVT cell LEF (lef/)
   * - Cells not used
     - ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``, as in the platform's flow
   * - Registers
     - Every register stores the RTL value, never its complement, so that the netlist can be checked
       register by register against the RTL.
   * - Reset inputs
     - rst_n, and presetn where the top has it

Constraints
===========

The full block is synthesized with syn/ftr_top.sdc, the constraints that the layout also uses. A
unit alone is synthesized with syn/ftr_unit.sdc, whose figures are listed below. Both files are
plain SDC. Times in syn/ftr_unit.sdc are in ps, the unit of the ASAP7 libraries.

.. list-table:: Unit constraints
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - clk
     - 2,604 ps
   * - pclk (ftr_rpt only)
     - 10,000 ps, asynchronous to clk
   * - Input and output delay
     - 30% of the period of the port's clock (maximum), 0 (minimum)
   * - Ports on pclk
     - psel, penable, pwrite, paddr, pwdata, pstrb, pprot, prdata, pready and pslverr
   * - Reset inputs
     - untimed, because resets are unbuffered before placement
   * - Timing exceptions
     - none

Every other unit port, interface members included, is timed on clk. A unit therefore gets 70% of the
period for the logic between another unit's register and its own first register. Paths that cross
from one unit into another through logic on both sides are timed only in the full block.

Results
=======

Synthesis trades spare time for area, so a unit that meets the clock shows a small positive slack.
The slack is that of the tool's layout estimate, which includes wires, the clock tree and buffer
trees on wide nets such as RAM addresses. The speed column gives the slack that a build for speed
would leave, and is the better guide to the headroom of a unit. A negative slack is a missed clock
and is fixed in the RTL, never by relaxing the clock.

Each run leaves its netlist and reports in build/syn/full/ or build/syn/units/<unit>/. The files are
listed below.

.. list-table:: Files of one run
   :header-rows: 1
   :widths: 24 76

   * - File
     - Content
   * - summary.txt
     - cells, flip-flops, RAM macros, area, worst slack and the worst path
   * - estimate.txt
     - the latest paths from and to ports and registers, cell by cell, with the slack of the
       estimate
   * - timing.txt, timing_internal.txt, timing_inputs.txt, timing_outputs.txt
     - the ten worst paths, and the four worst of each kind, timed before buffer trees are built, so
       they read worse than the estimate on wide nets
   * - removed.txt
     - why each register bit of the RTL has no flip-flop (unread, constant, equal to another bit)
   * - memories.txt, cells.txt, area.txt
     - arrays built from flip-flops, cell usage and area
   * - netlist.v, synth.log
     - the gate netlist and the run's messages
   * - stages/
     - the design after each inner step of synthesis, with hints for the equivalence check

The unit figures below were measured by ``make synth-units`` on commit 4176416. The ftr_grant row
was measured again by ``make synth-unit-ftr_grant`` after the rate stage gained its late and early
marks. Areas are in um^2 and times in ps.

.. list-table:: Units alone (make synth-units)
   :header-rows: 1
   :widths: 14 11 10 9 12 10 10

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
     - Slack
     - Speed
   * - ftr_tlink
     - 2,456
     - 718
     - 0
     - 359
     - 798.9
     - 873
   * - ftr_tdelay
     - 9,190
     - 2,646
     - 0
     - 1,399
     - 158.9
     - 975
   * - ftr_servo
     - 8,263
     - 1,885
     - 0
     - 1,203
     - 64.6
     - 888
   * - ftr_tbase
     - 43,340
     - 9,644
     - 0
     - 6,573
     - 6.8
     - 1,340
   * - ftr_ingest
     - 23,074
     - 4,163
     - 144
     - 102,377
     - 4.6
     - 827
   * - ftr_mf
     - 14,953
     - 2,662
     - 8
     - 4,477
     - 10.1
     - 1,162
   * - ftr_pdet
     - 49,202
     - 14,462
     - 15
     - 11,562
     - 44.7
     - 1,419
   * - ftr_grant
     - 72,187
     - 16,631
     - 36
     - 33,422
     - 8.2
     - 706
   * - ftr_interp
     - 100,735
     - 21,314
     - 0
     - 15,025
     - 14.7
     - 769
   * - ftr_carrier
     - 81,592
     - 20,766
     - 0
     - 12,697
     - 15.4
     - 1,115
   * - ftr_ted
     - 65,383
     - 19,603
     - 4
     - 11,082
     - 11.9
     - 1,113
   * - ftr_rpt
     - 102,501
     - 28,483
     - 0
     - 15,060
     - 271.5
     - 927

Every unit meets the clock alone.

No stage holds more than one add of about 32 bits. The timebase keeps one 32-bit carry chain per
stage. ftr_tdelay and ftr_servo split their 48-bit sums, and the servo's 52-bit multiplier
accumulator, into halves added in consecutive cycles with the carry registered between them. Their
widest single adds are the servo's 35-bit correction target and slew bounds, its 34-bit bias limit and
the delay unit's 33-bit limit. The halves and carries held between cycles add 76 flip-flops to
ftr_tdelay and 278 to ftr_servo, against ``make synth-units`` on commit a93cdd0.

Full block
==========

The full block was synthesized by ``make synth`` on commit 4176416, at CHANNELS = 32 and LINKS = 2 with
syn/ftr_top.sdc. That tree includes the demodulator's second carrier estimate from the held preamble
and its data-aided tracking of long held preambles, the start-pass ranging word in every profile
(which widens the grant entry to eight macro columns), and the split adds of ftr_tdelay and ftr_servo.
Its figures are listed below.

.. list-table:: Full block (make synth)
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Cells
     - 821,063
   * - Flip-flops
     - 205,540
   * - RAM macros
     - 211
   * - Area
     - 254,622 um^2
   * - Slack before layout
     - +13.9 ps
   * - Slack in a build for speed
     - 710 ps
   * - Worst path
     - g_lane[0].u_interp.issue_lc_q[0] to g_lane[0].u_carrier.issue_phase[413]

The slack is that of the estimate before layout. The block has not been placed and routed, so no
figure after layout is given.
