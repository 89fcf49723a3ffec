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

The make targets below run synthesis. Units are synthesized one after another, each run with three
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
listed as failed and makes the target fail. A run whose worst slack is negative, or whose summary
holds no slack, fails as well, so ``make pnr`` stops before the layout of a unit that misses the
clock. ``make synth-units`` then marks the unit's line as missed.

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
     - fakeram_256x64 (lib/NLDM), read after the cells. The one-read one-write arrays are built from
       two banks of it.
   * - Wire estimate
     - technology LEF and the RVT cell LEF (lef/)
   * - Cells not used
     - ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``, as in the platform's flow
   * - Registers
     - Every register stores the RTL value, never its complement, so that the netlist can be checked
       register by register against the RTL.
   * - Reset inputs
     - rst_n, and presetn where the top has it
   * - Hierarchy
     - flattened, except the six parts of ftr_tbase when it is synthesized alone (SYN_PARTS_ftr_tbase
       in syn/syn.mk). These keep their own ports, so that layout can prove each part against its
       RTL, and no logic is optimized across those ports.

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
     - the clock crossing of ftr_rpt only, as in the full block

Every other unit port, interface members included, is timed on clk. A unit therefore gets 70% of the
period for the logic between another unit's register and its own first register. Paths that cross
from one unit into another through logic on both sides are timed only in the full block.

Clock crossing
--------------

clk and pclk have no phase relation. The only paths between them lie in the register bridge of
ftr_rpt (ftr_rpt_apb), which carries each APB transfer into clk by a request and acknowledge
handshake. The direction, address, write data and strobes are held in pclk registers while the
request passes a two-stage synchronizer, and the read data and error are held in clk registers while
the acknowledge passes back. The reset flag, the busy flag and a Gray-coded idle count also cross,
each through a synchronizer of its own.

Every path from a register of one clock to a register of the other is bounded to one clk period
(2,604 ps), measured without clock latency. A held word is sampled no earlier than two periods of the
sampling clock after it was loaded, so the bound leaves it at least one clk period to settle. The
bits of the idle count arrive within one clk period of each other, so a pclk sample never catches two
of them changing. Hold is not checked between the clocks, because their edges drift freely and the
handshake keeps a held word stable while it is sampled. Both constraint files hold the exceptions
listed below.

.. list-table:: Clock crossing exceptions
   :header-rows: 1
   :widths: 44 12 12 32

   * - Command
     - From
     - To
     - Check
   * - ``set_max_delay -ignore_clock_latency``
     - clk
     - pclk
     - setup, at most 2,604 ps
   * - ``set_max_delay -ignore_clock_latency``
     - pclk
     - clk
     - setup, at most 2,604 ps
   * - ``set_false_path -hold``
     - clk
     - pclk
     - hold, not checked
   * - ``set_false_path -hold``
     - pclk
     - clk
     - hold, not checked

The bound is written with ``-ignore_clock_latency``, the SDC form of a datapath-only limit. The
option ``-datapath_only`` is not SDC. The router stops reading the constraints at it, and synthesis
drops the command and then times each path against the closest approach of the two clock edges,
4 ps. Asynchronous clock groups must not be set beside the bound, because synthesis and the router
then leave the crossing untimed.

Results
=======

Synthesis trades spare time for area, so a unit that meets the clock shows a small positive slack.
The slack is that of the tool's layout estimate, which includes wires, the clock tree and buffer
trees on wide nets such as RAM addresses. The speed column gives the slack that a build for speed
would leave, and is the better guide to the headroom of a unit. Synthesis gives no speed figure
where its own estimate comes within 3% of the clock, and the column then shows a dash. A negative
slack is a missed clock and is fixed in the RTL, never by relaxing the clock.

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
   * - timing_crossing.txt
     - every path between two clocks by its endpoint, and the worst in full, for a top with two
       clocks
   * - removed.txt
     - why each register bit of the RTL has no flip-flop (unread, constant, equal to another bit)
   * - memories.txt, cells.txt, area.txt
     - arrays built from flip-flops, cell usage and area
   * - netlist.v, synth.log
     - the gate netlist and the run's messages
   * - stages/
     - the design after each inner step of synthesis, with hints for the equivalence check

The unit figures below were measured by ``make synth-unit-<unit>``, which ``make pnr`` runs ahead of
each layout, on commit 3b9cf56. Every unit meets the clock alone, the tightest by +0.1 ps (ftr_tbase
and ftr_mf). The deadline time of ftr_grant sums its 48-bit jump total in three 16-bit carry-select
sections, because synthesis builds a plain add of that width as a ripple chain of full adders to save
area, and that chain misses the clock. The build for speed was not run on this revision. Areas are
in um^2 and times in ps.

.. list-table:: Units alone (make synth-unit-<unit>)
   :header-rows: 1
   :widths: 16 12 12 10 14 12

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
     - Slack
   * - ftr_tlink
     - 2,463
     - 718
     - 0
     - 358
     - 419.5
   * - ftr_tdelay
     - 9,208
     - 2,646
     - 0
     - 1,400
     - 180.6
   * - ftr_servo
     - 8,317
     - 1,896
     - 0
     - 1,217
     - 74.3
   * - ftr_tbase
     - 118,095
     - 18,565
     - 0
     - 17,215
     - 0.1
   * - ftr_ingest
     - 22,990
     - 4,163
     - 144
     - 102,372
     - 12.8
   * - ftr_mf
     - 15,278
     - 2,695
     - 16
     - 13,335
     - 0.1
   * - ftr_pdet
     - 49,657
     - 14,581
     - 30
     - 28,183
     - 28.2
   * - ftr_grant
     - 86,846
     - 21,241
     - 40
     - 40,228
     - 5.2
   * - ftr_interp
     - 114,749
     - 24,908
     - 0
     - 17,169
     - 62.2
   * - ftr_carrier
     - 86,600
     - 21,965
     - 0
     - 13,447
     - 2.5
   * - ftr_ted
     - 78,774
     - 22,109
     - 4
     - 14,640
     - 23.5
   * - ftr_sym_merge
     - 1,811
     - 511
     - 0
     - 263
     - 1189.8
   * - ftr_rpt
     - 106,772
     - 29,254
     - 0
     - 15,606
     - 231.0

No stage holds more than one add of about 32 bits. The timebase keeps one 32-bit carry chain per
stage. ftr_tdelay and ftr_servo split their 48-bit sums, and the servo's 52-bit multiplier
accumulator, into halves added in consecutive cycles with the carry registered between them. Their
widest single adds are the servo's 35-bit correction target and slew bounds, its 34-bit bias limit and
the delay unit's 33-bit limit. The halves and carries held between cycles add 76 flip-flops to
ftr_tdelay and 278 to ftr_servo, against ``make synth-units`` on commit a93cdd0.

Full block
==========

The full block is synthesized by ``make synth`` at CHANNELS = 32 and LINKS = 2 with syn/ftr_top.sdc.
The tree of commit ed3b443 includes the demodulator's second carrier estimate from the held preamble
and its data-aided tracking of long held preambles, the start-pass ranging word in every profile
(which widens the grant entry to eight macro columns), and the split adds of ftr_tdelay and
ftr_servo. Commit 2d24752 adds the carrier and ted splits, the grant rate marks and boundary fixes,
the timebase's pending boundaries and the deadlines kept across a jump, and the W-sample
initial-ranging window. Commit 441fd8a builds the one-read one-write arrays from two banks of
single-port macros. Commit 75cff0b adds the restated rate rules and the
split timebase and grant units. Commit ec615e4 adds the zeroing of symbols across a rate boundary
with the interpolator's limits per job, the registered grant beat and write index, and the
timebase's handling of sync slips at a rate switch. Commit ab61f16 adds the ranging of grants
shorter than the preamble with its lag table, the line correction of held preambles, the servo's
return to the preferred link, the bridge's handshake after a pclk reset, and the registered deadline
margin and rate boundaries of the grant unit. Commit 01d11f5 gives each unit only the register
fields that it reads and clears the servo's bias when it leaves holdover. Commit 3b9cf56, this
revision, sums the jump total of the grant unit's deadline time in carry-select sections. The figures
of the eight are listed below.

.. list-table:: Full block (make synth)
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12 12

   * - Item
     - ed3b443
     - 2d24752
     - 441fd8a
     - 75cff0b
     - ec615e4
     - ab61f16
     - 01d11f5
     - 3b9cf56
   * - Cells
     - 829,159
     - 851,439
     - 857,297
     - 908,255
     - 935,253
     - 973,322
     - 972,017
     - 972,770
   * - Flip-flops
     - 205,540
     - 205,927
     - 207,114
     - 217,851
     - not given
     - 235,520
     - 235,519
     - 235,519
   * - RAM macros
     - 211
     - 211
     - 238
     - 238
     - 238
     - 238
     - 238
     - 238
   * - Area (um^2)
     - 255,118
     - 258,222
     - 292,116
     - 299,565
     - not given
     - 310,142
     - 310,055
     - 310,049
   * - Slack before layout (ps)
     - +5.8
     - -2.4
     - +5.2
     - +8.2
     - +4.9
     - +9.1
     - +8.3
     - +12.3
   * - Slack in a build for speed (ps)
     - 710
     - not given
     - 711
     - not given
     - not given
     - 665
     - 660
     - 660
   * - Worst path
     - g_lane[0].u_carrier.u_start.u_first_slope.angle_q[77] to
       g_lane[0].u_carrier.u_start.u_first_slope.x_q[119]
     - u_tbase.rate_jumped[5] to u_tbase.pend_index[767]
     - u_tbase.rate_jumped[5] to u_tbase.pend_bound[526]
     - g_lane[1].u_interp.issue_lc_q[3] to
       g_lane[1].u_interp.farrow_in_token[22]
     - not given
     - g_lane[1].u_interp.issue_lc_q[3] to
       g_lane[1].u_interp.farrow_in_bound
     - u_tbase.u_anchor.cur_k[25] to u_tbase.u_anchor.pend_bound[431]
     - g_lane[1].u_interp.issue_lc_q[0] to
       g_lane[1].u_interp.farrow_in_bound

The slack is that of the estimate before layout. The block has not been placed and routed, so no
figure after layout is given. Commit 2d24752 missed the clock by 2.4 ps, and pend_index[575] by
0.1 ps, on a carry chain of 33 full adders that starts at rate_jumped[5] in ftr_tbase. Commit
441fd8a meets it by 5.2 ps on a path of the same start, so that chain is the one to shorten in the
RTL.

The tree of commit ed3b443 with the earlier asynchronous clock groups in place of the crossing bound
gave 821,063 cells, 254,622 um^2 and +13.9 ps, with its worst path from
g_lane[0].u_interp.issue_lc_q[0] to g_lane[0].u_carrier.issue_phase[413].

Clock crossing results
======================

Each run whose top has two clocks lists the paths between them in timing_crossing.txt. The crossing
has 94 endpoints. From clk they are the 32 bits of prdata, pslverr and the first stages of the flag,
busy, acknowledge and idle count synchronizers. From pclk they are op_write, op_addr, op_wdata,
op_strb and the first stages of the request and seen synchronizers. The router's timing was also read
on the synthesized netlists, with the same constraint files and slow-corner libraries and without
wires. The worst slack of each direction on commit ed3b443 is listed below, in ps against the
2,604 ps bound.

.. list-table:: Clock crossing slack
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Direction
     - Endpoints
     - ftr_rpt, synthesis
     - ftr_top, synthesis
     - ftr_rpt, router
     - ftr_top, router
   * - clk to pclk
     - 39
     - 2,220.1
     - 2,190.0
     - 2,317.4
     - 2,317.4
   * - pclk to clk
     - 55
     - 2,429.6
     - 2,423.7
     - 2,449.2
     - 2,449.2

The synthesis figures come from ``make synth-units`` and ``make synth``. The worst path from
clk runs from resp_error through the read data multiplexer into prdata, and the worst from pclk from
a held transfer bit (xfer_addr, xfer_strb) into its op register. The router found no hold check
between the clocks. On commit 441fd8a ``make synth`` gave the same 94 endpoints, with a worst slack
of 2,305.0 ps from clk and 2,418.9 ps from pclk.
