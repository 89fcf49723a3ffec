==============
Fafe-TR Layout
==============

.. sectnum::

Fafe-TR is laid out unit by unit on ASAP7, because the full block (821,063 cells in ``make synth``)
is far past the 40,000 cells that one layout takes. Each of the 12 units is synthesized alone, and its
netlist is placed, given a clock tree and routed by the router under the stock OpenROAD flow, all from
one configuration (syn/layout/config.mk) and the unit constraints (syn/ftr_unit.sdc). Each routed
netlist is then proved equal to its RTL. The reduced build (CHANNELS = 4, LINKS = 1) is synthesized
whole, and its netlist runs two top-level tests from X. The tools that run each step are listed in
tools/README.rst.

Running the layout
==================

The make targets below run the layout. Each layout runs on three cores (PNR_CORES) and leaves its
database, reports and logs in build/pnr/<unit>/.

.. list-table:: Layout targets
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Run
   * - ``make pnr``
     - every unit in turn (layout and equivalence), the unit table in build/pnr/units.txt, then the
       netlist simulation. A unit that fails does not stop the others, but fails the target
   * - ``make pnr-layout-<unit>``
     - synthesis of one unit (``make synth-unit-<unit>``), then its layout through to GDS
   * - ``make pnr-equiv-<unit>``
     - the equivalence proof of the unit's routed netlist against its RTL
   * - ``make pnr-table``
     - the unit table from the layouts already run
   * - ``make pnr-gate``
     - synthesis of the reduced build and its two top-level tests from X
   * - ``make pnr PNR_UNITS="<units>"``
     - the same as ``make pnr`` on a subset of the units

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
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), RVT cells, NLDM libraries
   * - RAM macros
     - fakeram_256x64 and fakeregfile_128x64, placed by the flow's macro placer with a halo of 2 um
   * - Die
     - square, with a side of the synthesized area at 45% or 0.015 um per port bit, whichever is
       larger, plus 5 um. The core is 2 um inside the die
   * - Pins
     - on M4 and M5, one per track (PLACE_PINS_ARGS)
   * - Placement density
     - 0.60

A unit alone carries the whole register bundle and every interface member as ports, 7,795 to 10,673
port bits. The pins therefore set the die size of most units, and their cells fill only a small part
of it. The wires from the pins to the first cells are longer than those between units in the full
block, so the port paths are timed more harshly here than they would be there.

The RAM macros have a single Liberty view, which is used at both corners.

Pass criteria
=============

A unit passes when all of the following hold on its final database:

- every signal net with two or more pins has wiring,
- the router's final DRC report lists no violation,
- the worst setup slack and the worst hold slack are 0 or more at WC and at BC,
- every input and output other than the clocks has a minimum and a maximum delay (check_setup),
- the equivalence proof of the routed netlist ends with a proof.

A unit whose layout stops before the final report fails, and the table gives its DRC count.

Equivalence
===========

The routed netlist (6_final.v, without fill and tap cells) is proved against a reference written from
the unit's RTL. The RAM macros are compared at their pins. Registers are matched freely, so registers
that synthesis merged or removed do not fail the proof, and the netlist must behave as the RTL does for
every power-up state of the netlist. An x in the RTL is first held to whatever value it takes, and is
taken as don't care only where that fails and the reference shows an x. Only a proof passes. A
difference, no answer, or a search still open after 30 minutes fails.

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

The figures below were measured by ``make pnr`` on the RTL of commit 6aa9ac9, one unit at a time
(``make pnr-layout-<unit>`` and ``make pnr-equiv-<unit>``), and collected by ``make pnr-table``.
Cells are the instances of the routed netlist without fill, tap and decap cells, so they include the
buffers, clock tree and hold cells that the layout adds. Slacks are in ps.

.. list-table:: Units after layout (make pnr)
   :header-rows: 1
   :widths: 12 9 7 8 7 8 8 8 8 25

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
   * - ftr_tlink
     - 2,873
     - 0
     - all
     - 0
     - 732.6
     - 0.0
     - 892.5
     - 0.0
     - proved
   * - ftr_tdelay
     - 11,352
     - 0
     - all
     - 0
     - 86.3
     - 0.0
     - 976.5
     - 0.0
     - proved
   * - ftr_servo
     - 11,775
     - 0
     - all
     - 0
     - 85.0
     - 52.7
     - 897.6
     - 16.0
     - proved
   * - ftr_tbase
     - 53,474
     - 0
     - all
     - 0
     - 45.3
     - 48.1
     - 974.6
     - 21.4
     - proved
   * - ftr_ingest
     - 49,714
     - 144
     - all
     - 0
     - 16.9
     - 47.6
     - 652.8
     - 18.1
     - proved
   * - ftr_mf
     - not reported
     - 8
     - with violations
     - 579
     - not reported
     - not reported
     - not reported
     - not reported
     - proved
   * - ftr_pdet
     - not reported
     - 15
     - with violations
     - 1,735
     - not reported
     - not reported
     - not reported
     - not reported
     - proved
   * - ftr_grant
     - not reported
     - 36
     - with violations
     - 150
     - not reported
     - not reported
     - not reported
     - not reported
     - proved
   * - ftr_interp
     - 123,335
     - 0
     - all
     - 0
     - 24.6
     - 42.6
     - 695.6
     - 14.4
     - proved
   * - ftr_carrier
     - 97,655
     - 0
     - all
     - 0
     - 147.8
     - 36.1
     - 1034.3
     - 12.4
     - proved
   * - ftr_ted
     - not reported
     - 4
     - with violations
     - 742
     - not reported
     - not reported
     - not reported
     - not reported
     - proved
   * - ftr_rpt
     - 122,841
     - 0
     - all
     - 0
     - 459.7
     - 48.8
     - 913.7
     - 20.8
     - proved (clock crossings unchecked)

Eight of the 12 units meet every criterion. Every signal net is routed in them, the router leaves no
DRC violation, and the tightest slacks are +16.9 ps of setup at WC (ftr_ingest) and 0.0 ps of hold.
A hold slack of 0.0 ps is a path from an input port straight to an output port of the same unit, both
of which have a minimum delay of 0. The four units that contain fakeregfile_128x64 macros fail on
DRC, as described below. All 12 routed netlists are proved equal to their RTL.

The full block is not laid out. Its timing after synthesis is given in the synthesis document.

Units with fakeregfile_128x64 macros
------------------------------------

The units that contain fakeregfile_128x64 macros (ftr_mf, ftr_pdet, ftr_grant and ftr_ted) end
detailed routing with DRC violations, and nearly all of them lie at the M4 pins of those macros. Each
of these pins is a 24 nm square at the macro edge. The macro keeps 24 nm between a pin and the end of
its own M4 power straps, and leaves 0.1 um between the edge and its M4 obstruction. The wire that
reaches a pin, on M4 or through a via from M5, ends inside that space and breaks the spacing,
end-of-line or corner rules against the straps or the obstruction, and some wires short to the
straps. On ftr_mf the violations stayed with a macro halo of 5 um and with every macro turned to R0,
and on ftr_ted a repair pass after routing removed few of them (742 to 728). The fakeram_256x64
macros, whose M4 obstruction covers the whole macro, route clean (144 in ftr_ingest, 32 in ftr_grant).

The flow's final report stops at these faults, because extraction refuses a layout with shorts. Those
units therefore have no timing after layout, and their table row gives the DRC count of the router's
final report. The equivalence proof runs on their routed netlist all the same.

Gate-level results
------------------

The reduced build was synthesized by ``make pnr-gate`` from the RTL of commit 6aa9ac9 to 450,522
cells with 44 RAM macros, and both tests passed on its netlist. The results are listed below.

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
     - 2,319, 603
     - 0
   * - gate_k1
     - PASS
     - 63
     - 32,989, 8,581
     - 0
