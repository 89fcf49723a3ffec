==============
Fafe-TR Layout
==============

.. sectnum::

Fafe-TR is laid out unit by unit on ASAP7, because the full block (935,253 cells in ``make synth`` on ec615e4)
is far past the 40,000 cells that one layout takes. Each of the 12 units is synthesized alone, and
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

A unit alone carries the whole register bundle and every interface member as ports, 7,795 to 10,673
port bits. The pins therefore set the die size of most units, and their cells fill only a small part
of it. The wires from the pins to the first cells are longer than those between units in the full
block, so the port paths are timed more harshly here than they would be there.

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
after the other for each unit by ``make pnr-unit-<unit>``, and collected by ``make pnr-table``. The
Commit column gives the commit each row was laid out on. The six units whose RTL changed for the
release were laid out again on this revision's RTL: ftr_rpt and ftr_pdet on commit 03f3c49, ftr_servo
on c64bace, ftr_tbase on 4ec653b, ftr_grant on 2d7e7e0 and ftr_interp on 188eb3f. ftr_tlink and
ftr_tdelay (a80033f), ftr_ingest
(8f4833b), and ftr_mf, ftr_carrier and ftr_ted (90eb64e) hold the same RTL as this revision and were
not laid out again. Units were laid out on two or three cores each (PNR_CORES), beside other jobs.
Cells are the instances of the routed netlist without fill, tap and decap cells, so they include the
buffers, clock tree and hold cells that the layout adds. Slacks are in ps. The wall time is that of
the layout and the proof together, on a build machine shared with other jobs.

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
     - 2,873
     - 0
     - all
     - 0
     - 732.6
     - 0.0
     - 892.5
     - 0.0
     - proved
     - 2.8
     - a80033f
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
     - 2.1
     - a80033f
   * - ftr_servo
     - 11,850
     - 0
     - all
     - 0
     - 25.4
     - 57.8
     - 909.1
     - 15.7
     - proved
     - 3.0
     - c64bace
   * - ftr_tbase
     - 148,046
     - 0
     - all
     - 0
     - 121.2
     - 34.0
     - 1024.3
     - 17.3
     - proved (8 proofs)
     - 15.8
     - 4ec653b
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
     - 16.9
     - 8f4833b
   * - ftr_mf
     - 23,479
     - 16
     - all
     - 0
     - 126.9
     - 51.7
     - 1045.0
     - 21.9
     - proved
     - 6.7
     - 90eb64e
   * - ftr_pdet
     - 62,561
     - 30
     - all
     - 0
     - 428.1
     - 30.2
     - 1188.9
     - 5.7
     - proved
     - 9.0
     - 03f3c49
   * - ftr_grant
     - 142,181
     - 40
     - all
     - 0
     - 1.0
     - 21.4
     - 581.3
     - 9.3
     - proved
     - 17.4
     - 2d7e7e0
   * - ftr_interp
     - 152,529
     - 0
     - all
     - 0
     - 98.3
     - 46.7
     - 704.7
     - 17.1
     - proved
     - 31.2
     - 188eb3f
   * - ftr_carrier
     - 97,769
     - 0
     - all
     - 0
     - 126.3
     - 43.2
     - 1027.3
     - 16.4
     - proved
     - 14.3
     - 90eb64e
   * - ftr_ted
     - 76,769
     - 4
     - all
     - 0
     - 100.6
     - 41.6
     - 1018.5
     - 7.9
     - proved
     - 14.3
     - 90eb64e
   * - ftr_rpt
     - 123,211
     - 0
     - all
     - 0
     - 441.2
     - 55.5
     - 853.8
     - 19.5
     - proved (clock crossings unchecked)
     - 12.7
     - 03f3c49

Every unit meets every criterion.

ftr_grant meets every criterion on 2d7e7e0, with +1.0 ps of setup slack at WC. Its worst path runs
from the input port cfg.burst (the deadline margin) through the deadline adder of the decision to
its output register. The layouts before it missed setup at WC, each on a path from an input port.
On 90eb64e the miss was -66.5 ps from ts.now through the subtraction of the rate stage, and on
5476cc5 it was -44.5 ps from ts.now to the jump total of the deadline time. Commit 072489d registers
the whole timestamp port at the unit's input and missed by -38.2 ps from s_tdata through the profile
lookup to the enqueue register. About 1,000 ps of that path were hold buffers, 517 ps of them at the
port, because the capture clock arrives some 500 ps after the edge at which the port's minimum delay
of 0 is counted. A try that registered the whole grant ahead of the lookup missed by -81.6 ps of
setup at WC on win.det_channel and -55.8 ps of hold at BC on rate.boundary_index. Commit 2d7e7e0
takes the grant beat, its channel and its slot into registers that load in every cycle, so the port
drives no enable, and does the profile and minislot shift lookup and the validity checks in the next
cycle from those registers. The grant is written to the entry RAM one cycle later than before.

The margin of ftr_grant is small, and the next paths lie on other input ports. A timing run on the
routed netlist of 2d7e7e0 puts job0.ready to the entry states at +58 ps, anchor.change_channel to
the write-back queue at +60 ps, s_tdata to s_tready at +69 ps and rate.switch_pending to the address
of the entry RAM at +78 ps. Commit 94b962f also registered the horizon and the deadline margin at the
input, which took the worst path of 2d7e7e0 away. Its layout missed by -50.4 ps of setup at WC from
rate.switch_pending to the address of the entry RAM, by -48.5 ps of hold at BC from
rate.boundary_index to the cut check of the decision (s4_start_behind_cut) and by -0.2 ps of hold at
WC, with 149,665 cells, although its routed netlist was proved equal. The change was reverted, and
the RTL at the head of this revision is that of 2d7e7e0.

ftr_tbase meets every criterion on 4ec653b, which holds the ordering of sync beats and switch
installs and the pending boundary that follows a slip, with +121.2 ps of setup at WC. The later
commits change only names and comments in its RTL. On be98546 it met with +23.6 ps. Its eight proofs
took 1.5 minutes together, and the proof of
ftr_tbase_anchor alone took 37 seconds. That proof had ended without an answer while the jump
shift tables of the part were read past their end for a channel without a valid rate, which left
the value open in the RTL. Commit 2d5e873 gives every rate code an entry, and the reach table of
the drop check after a jump has one for every rate code as well. Among the units that meet, the
tightest slacks are +1.0 ps of setup at WC (ftr_grant) and 0.0 ps of hold. A hold slack of 0.0 ps is
a path from an input port straight to an output port of the same unit, both of which have a minimum
delay of 0. All twelve routed netlists are proved equal to their RTL.

ftr_interp met with +14.3 ps on 90eb64e. On c64bace, after its split, it missed setup at WC by 19.3
ps on a path from the input port ts.jump_amount to the jump total of its deadline time. Commit
76b0892 takes the deadline time from the shared module that registers the timestamp at the unit's
input, and the layout on 36102d5 missed by 19.0 ps on a path from the input port level.write_index
through the compare of written words to the expiry register expire_q. Commit 01910fd makes that
compare from a register of the write index. A job expires only in a cycle in which the port still
equals the register, so a word written in the cycle before never lets a job expire. Its layout met
with +6.2 ps of setup at WC (49.8 minutes), on a path from the input port loop.channel through the
selected mu and the 32-bit step add to back_sum_q. Commit c2702e5 adds only the 24-bit fraction of
the loop step and of the start offset after their ports, and its carry joins the whole samples when
the base is written. Its layout, shown in the table, meets with +91.7 ps of setup at WC on a path
from the input port loop.start_channel to offset_mu_q. Synthesis of c2702e5 alone meets the clock by
+30.0 ps, on a path inside the Farrow. Commit 188eb3f adds the check of symbols against the rate
boundaries of their burst, with registered limits per job and the compare a stage after the read.
Its layout, shown in the table, meets with +98.3 ps of setup at WC, and synthesis of the unit alone
meets by +17.0 ps on a path from the issued channel to the registered boundary compare.

The six units laid out and proved on 90eb64e took 128.0 minutes of wall time between them,
ftr_interp 47.8 of it (20.2 for the layout and 27.7 for the proof, within the 30 minutes that a proof is given). The worst
setup slack at the address and enable pins of the RAM tiles is +112.6 ps at WC, in ftr_grant. In the
layout of ftr_grant on 2d7e7e0 it is +77.9 ps.

The full block is not laid out. Its timing after synthesis is given in the synthesis document.

Gate-level results
------------------

The reduced build was synthesized by ``make pnr-gate`` from the RTL of commit 75cff0b to 466,767
cells with 52 RAM macros, and both tests passed on its netlist. The results are listed below.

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
