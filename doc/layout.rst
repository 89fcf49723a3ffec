==============
Fafe-TR Layout
==============

.. sectnum::

Fafe-TR is laid out unit by unit on ASAP7, because the full block (972,770 cells in ``make synth`` on
3b9cf56) is far past the 40,000 cells that one layout takes. Each of the 13 units that ftr_top
instantiates is synthesized alone, and
its netlist is placed, given a clock tree and routed by the router under the stock OpenROAD flow,
all from one configuration (syn/layout/config.mk) and the unit constraints (syn/ftr_unit.sdc). Each
routed netlist is then proved equal to its RTL, ftr_tbase by way of its synthesized parts. The
reduced build (CHANNELS = 4, LINKS = 1) is synthesized whole, and its netlist runs two top-level
tests from X. The tools that run each step are listed in tools/README.rst.

Running the layout
==================

The make targets below run the layout. Each layout runs on three cores (PNR_CORES), and ``make pnr``
runs as many units at a time as the machine has cores for (PNR_JOBS, the core count divided by
PNR_CORES, two on an 8-core machine). Each unit leaves its database, reports and logs in
build/pnr/<unit>/, and ``make pnr`` adds wall.txt there with the wall time of its layout and of its
proof in seconds.

.. list-table:: Layout targets
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Run
   * - ``make pnr``
     - every unit (layout and equivalence, PNR_JOBS at a time), the unit table in build/pnr/units.txt,
       then the netlist simulation. A unit that fails does not stop the others, but fails the target
   * - ``make pnr-layout-<unit>``
     - synthesis of one unit (``make synth-unit-<unit>``), then its layout through to GDS
   * - ``make pnr-equiv-<unit>``
     - the equivalence proof of the unit's routed netlist against its RTL
   * - ``make pnr-table``
     - the unit table from the layouts already run
   * - ``make pnr-gate``
     - synthesis of the reduced build and its two top-level tests from X
   * - ``make pnr PNR_UNITS="<units>"``
     - the same as ``make pnr`` on a subset of the units, started in the order given
   * - ``make pnr PNR_JOBS=<n>``
     - the same as ``make pnr`` with n units at a time

Settings
========

The layout of every unit uses the settings below. The platform's own defaults hold for everything
that is not listed.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Setting
   * - Netlist
     - the unit's synthesized netlist, read as it stands (SYNTH_NETLIST_FILES)
   * - Constraints
     - syn/ftr_unit.sdc, as in synthesis (see the synthesis document, Constraints)
   * - Reset inputs
     - rst_n on clk and presetn on pclk get 30% of their clock's period as maximum delay and 0 as
       minimum delay from clock tree synthesis on (syn/layout/reset_delays.tcl), because before
       placement a reset drives every register of the unit unbuffered
   * - Hold repair
     - after clock tree synthesis, where hold still fails, a second hold repair with a limit of 60% of
       the instances in buffers (syn/layout/hold_repair.tcl). Each input port has a minimum delay of
       0 while the clock reaches the unit's registers 300 to 500 ps later, so every input bit needs a
       chain of hold buffers, and the flow's own limit of 20% stopped that repair in ftr_grant
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), RVT cells, NLDM libraries
   * - RAM macros
     - fakeram_256x64 only, placed by the flow's macro placer with a halo of 2 um
   * - Die
     - square, with a side of the synthesized area at 45% or 0.015 um per port bit, whichever is
       larger, plus 5 um. The core is 2 um inside the die
   * - Pins
     - on M4 and M5, one per track (PLACE_PINS_ARGS)
   * - Placement density
     - 0.60
   * - Hierarchy
     - flat, except the six parts of ftr_tbase, which stay modules (OPENROAD_HIERARCHICAL = 1)

A unit alone carries every member of its interface ports as a port, and of the register bundle only
the fields that it reads, from 176 port bits (ftr_sym_merge) to 10,212 (ftr_grant). The synthesized area
sets the die size of every unit except ftr_tbase, whose count of port bits includes the ports of its
six kept parts. The wires from the pins to the first cells are longer than those between units in the
full block, so the port paths are timed more harshly here than they would be there.

The RAM macro has a single Liberty view, which is used at both corners.

RAM macros
==========

Every RAM array over 4,096 bits is built from fakeram_256x64 tiles, whose obstruction covers the whole
macro on M1 to M4 and whose pins route clean. The one-read one-write wrapper (ftr_ram_2p) keeps each
such array in two banks of single-port tiles, each bank the full depth of the array. A live value
table, one reset flop per address, gives the bank that holds the newest value of each address. The
read goes to that bank, a write in the same cycle goes to the other bank, and the table then points at
the written bank. A write with no read in its cycle goes to bank 0. One read and one write of any two
addresses are therefore taken in every cycle, and a read of the address written in the same cycle
returns the old data. The two banks double the tiles of each such array.

The register file macro fakeregfile_128x64 is not used. Its M4 pins sit 24 nm from the ends of its own
M4 power straps, inside the 0.1 um that it leaves clear of its M4 obstruction, and every unit that
contained it ended detailed routing with 150 to 1,735 DRC violations at those pins, also with a 5 um
halo and with every macro turned to R0.

The table lookup lies on the path from the read address to the address and enable pins of the tiles.
unit_report.tcl gives the worst setup slack at those pins of each unit (ram_pin_setup_WC and
ram_pin_setup_BC in unit_summary.txt).

Pass criteria
=============

A unit passes when all of the following hold on its final database:

- every signal net with two or more pins has wiring,
- the router's final DRC report lists no violation,
- the worst setup slack and the worst hold slack are 0 or more at WC and at BC,
- every input and output other than the clocks has a minimum and a maximum delay (check_setup),
- the equivalence proof of the routed netlist ends with a proof (for ftr_tbase, every proof of its
  parts, of its top and of the routed netlist against the synthesized one).

A unit whose layout stops before the final report fails, and the table gives its DRC count.

Equivalence
===========

The routed netlist (6_final.v, without fill and tap cells) is proved against a reference written from
the unit's RTL. The RAM macros are compared at their pins. Registers are matched freely, so registers
that synthesis merged or removed do not fail the proof, and the netlist must behave as the RTL does for
every power-up state of the netlist. An x in the RTL is first held to whatever value it takes, and is
taken as don't care only where that fails and the reference shows an x. Only a proof passes. A
difference, no answer, or a search still open after 30 minutes fails.

ftr_tbase is too large for one proof of the routed netlist against the RTL of the whole unit, which
ended without an answer on commit 90eb64e. Its six parts, listed below, are kept as modules with
their own ports by synthesis (SYN_PARTS_ftr_tbase in syn/syn.mk) and through layout
(OPENROAD_HIERARCHICAL). Layout adds ports to the parts it keeps, for buffered copies of clk, rst_n
and the nets between parts, so a routed part cannot be proved alone against its RTL module. The
proof is therefore made in two steps. Each part of the synthesized netlist, where nothing crosses
its ports, is proved against its own RTL module, and the top of the unit against ftr_tbase.sv with
the parts as black boxes compared at their pins. The three conversion cores are instances of one
module, which is proved once. The whole routed netlist is then proved against the synthesized
netlist. The unit is proved only when all eight proofs pass, and equiv/result.txt gives the verdict
of each.

.. list-table:: Parts of ftr_tbase
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Content
   * - ftr_tbase_nco
     - timestamp NCO, jump total, timestamp output and epoch
   * - ftr_tbase_strobe
     - symbol and minislot strobes
   * - ftr_tbase_core
     - conversion of NCO time to a sample index (three instances: grant, sync, rate)
   * - ftr_tbase_grant
     - grant start and calibration in NCO time, response channel
   * - ftr_tbase_sync
     - sync beat stamps, predicted index, confirmation on a switch index and the write decision
   * - ftr_tbase_anchor
     - anchor tables, rate boundaries, pending switches with their floor, install and shift across a
       jump, boundaries moved on or dropped after a jump, and anchor events

No logic is optimized across the ports of the parts. On commit be98546 the unit synthesized to
105,159 cells and 17,404 flip-flops with a slack of +0.7 ps, against 104,285 cells, 17,240
flip-flops and +25.6 ps for the same RTL synthesized flat.

ftr_rpt is proved with both of its clocks counted. Glitches and clock crossings between clk and pclk
are not checked by that proof.

Gate-level simulation
=====================

The reduced build (CHANNELS = 4, LINKS = 1) is synthesized whole with syn/ftr_top.sdc, and its
netlist replaces the RTL in the top-level testbench, with the kit's cell models and their timing
checks off. Every register and RAM starts at X, and nothing is set by the testbench before reset. The
two tests are listed below.

.. list-table:: Gate-level tests
   :header-rows: 1
   :widths: 16 44 14 26

   * - Test
     - Stimulus
     - Seed
     - Same stimulus in RTL
   * - gate_smoke
     - register identification and read-back (``+check_regs``)
     - 3
     - smoke_reduced
   * - gate_k1
     - one 64-symbol burst on channel 0 at k = 1 after a software jump, from grant to report
       (case one_k1_jump)
     - 11
     - top_k1

The checker dv/gate/ftr_gate_xcheck.sv is bound into the testbench. It counts the unknown output bits
at the first clock edge, to show that the netlist starts from X. From the first edge with rst_n high it
flags any unknown bit of an output that has no valid (the ready signals, valids, strobes, timestamp,
status, interrupt and link transmit bit) on every clk edge, and any unknown data while its valid is
asserted. On pclk it does the same for pready, and for pslverr and prdata in the access phase.

Results
=======

The figures below were measured by ``make pnr-layout-<unit>`` and ``make pnr-equiv-<unit>``, run one
after the other for each unit by ``make pnr`` or ``make pnr-unit-<unit>``, and collected by ``make
pnr-table``. Every unit was laid out with the settings above on a commit whose RTL is that of this
revision, given in the Commit column. Units were laid out on three cores each, two at a time. Cells
are the instances of the routed netlist without fill, tap and decap cells, so they include the
buffers, clock tree and hold cells that the layout adds. Slacks are in ps. The wall time is that of
the layout and the proof together.

.. list-table:: Units after layout (make pnr)
   :header-rows: 1
   :widths: 11 8 7 7 5 7 7 7 7 14 7 9

   * - Unit
     - Cells
     - Macros
     - Routed
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Equivalence
     - Wall (min)
     - Commit
   * - ftr_tlink
     - 2,828
     - 0
     - all
     - 0
     - 779.3
     - 0.0
     - 911.7
     - 0.0
     - proved
     - 1.4
     - 3b9cf56
   * - ftr_tdelay
     - 11,486
     - 0
     - all
     - 0
     - 95.7
     - 0.0
     - 986.5
     - 0.0
     - proved
     - 1.7
     - 3b9cf56
   * - ftr_servo
     - 11,235
     - 0
     - all
     - 0
     - 69.0
     - 47.8
     - 893.9
     - 14.4
     - proved
     - 1.8
     - 3b9cf56
   * - ftr_tbase
     - 146,137
     - 0
     - all
     - 0
     - 47.6
     - 25.8
     - 983.5
     - 10.5
     - proved (8 proofs)
     - 12.1
     - 3b9cf56
   * - ftr_ingest
     - 49,107
     - 144
     - all
     - 0
     - 85.0
     - 43.3
     - 644.1
     - 17.6
     - proved
     - 6.7
     - 3b9cf56
   * - ftr_mf
     - 22,125
     - 16
     - all
     - 0
     - 199.5
     - 45.1
     - 1059.3
     - 22.5
     - proved
     - 4.3
     - 3b9cf56
   * - ftr_pdet
     - 61,055
     - 30
     - all
     - 0
     - 396.8
     - 43.2
     - 1145.4
     - 10.5
     - proved
     - 5.2
     - 3b9cf56
   * - ftr_grant
     - 181,979
     - 40
     - all
     - 0
     - 165.8
     - 36.2
     - 645.7
     - 14.5
     - proved
     - 12.0
     - 3b9cf56
   * - ftr_interp
     - 156,702
     - 0
     - all
     - 0
     - 79.6
     - 45.1
     - 643.5
     - 14.0
     - proved
     - 21.5
     - 3b9cf56
   * - ftr_carrier
     - 102,109
     - 0
     - all
     - 0
     - 81.5
     - 42.2
     - 1007.9
     - 14.8
     - proved
     - 5.6
     - 3b9cf56
   * - ftr_ted
     - 94,441
     - 4
     - all
     - 0
     - 138.9
     - 39.1
     - 1028.3
     - 8.8
     - proved
     - 4.8
     - 3b9cf56
   * - ftr_sym_merge
     - 2,398
     - 0
     - all
     - 0
     - 1428.0
     - 48.7
     - 1626.0
     - 11.5
     - proved
     - 1.4
     - 3b9cf56
   * - ftr_rpt
     - 128,371
     - 0
     - all
     - 0
     - 462.8
     - 47.0
     - 890.7
     - 17.4
     - proved (clock crossings unchecked)
     - 6.0
     - 3b9cf56

All 13 units meet every criterion, and all 13 routed netlists are proved equal to their RTL. Every
layout was run by one plain ``make pnr`` on a clean clone of 3b9cf56 on 8 cores, after ``make
synth``. The two passed, in 345 s and 2,900 s.

ftr_grant meets with +165.8 ps of setup at WC. After clock tree synthesis 11,767 of its endpoints
fail hold, by up to 550 ps at u_time.now_q, which the timestamp port drives with a minimum delay of 0.
The flow's own hold repair stopped at its buffer limit of 20% of the instances with 3,556 endpoints
still failing. The second hold repair (syn/layout/hold_repair.tcl) completed it, and the unit grew to
181,979 cells. The deadline margin and the installed rate boundaries are registered at the unit's
input, so that no hold chain of those ports lies on a setup path through the deadline adder or the
cut compare of the window decision.

A hold slack of 0.0 ps is a path from an input port straight to an output port of the same unit,
both of which have a minimum delay of 0. ftr_tbase is proved in eight proofs, as described above.

The full block is not laid out whole. Its timing after synthesis is given in the synthesis document.

Gate-level results
------------------

The reduced build was synthesized by ``make pnr-gate``, run by ``make pnr``, from the RTL of commit
3b9cf56, this revision's, to 496,361 cells with 52 RAM macros, and both tests passed on its netlist. The results are
listed below.

.. list-table:: Gate-level results (make pnr-gate)
   :header-rows: 1
   :widths: 16 14 26 24 20

   * - Test
     - Result
     - Unknown output bits at the first edge
     - Edges checked out of reset (clk, pclk)
     - Unknown outputs out of reset
   * - gate_smoke
     - PASS
     - 63
     - 2,312, 601
     - 0
   * - gate_k1
     - PASS
     - 63
     - 32,982, 8,579
     - 0
