=====================
Fafe-TR Formal Proofs
=====================

.. sectnum::

The properties that simulation reaches least easily are proven with SymbiYosys on small harnesses in
formal/. Each harness (formal/ftr_<unit>_prove.sv) instantiates one unit at a reduced size, drives its
inputs from free variables, constrains them only as far as the unit's neighbours are specified to
behave, and states every property as a clocked assertion of one expression. ``make formal`` runs every
proof listed in formal/formal.mk, one per core or in make's job slots under ``make -j``, and fails
unless each of them passes. A proof that gives no answer within 1,800 seconds counts as failed.

Results
=======

The table below was measured with ``make formal`` on the shared 8-core machine, after the profile
gained its ninth word and the grant entry grew from 426 to 458 bits. Every proof passed, and the target
took 6 min 16 s. An earlier run of the same revision, at a load average of about 40, gave no answer
within 300 s for ftr_grant-control, ftr_grant-order, ftr_grant-reach and ftr_rpt_apb-progress, so the
limit was raised to 900 s, which leaves room for the grant unit's larger entry and for runs beside the
other targets of the test command. On the release revision ftr_rpt_apb-reset_error, whose PDR run
takes about a minute alone, gave no answer within 900 s in a run of the test command beside synthesis
of the full block and a layout proof, and passed in 158 s when it was run again beside them, so the
limit is now 1,800 s. An unbounded proof holds for every reachable
state. A bounded proof holds for every trace of the stated number of steps from reset, and one step is
one clk cycle unless the table says otherwise. The times are wall-clock seconds with two proofs running
at once. The three
ftr_grant runs were measured again at depth 44, three at a time beside a layout. The four ftr_rpt_apb
rows were measured again after the bridge gained its pclk reset handshake, each proof run alone by its
own make target (for example ``make build/formal/ftr_rpt_apb-progress_8.result``), two at a time.

.. list-table:: Proof results
   :header-rows: 1
   :widths: 22 26 18 10 10 8

   * - Proof
     - Unit and size
     - Kind
     - Depth
     - Result
     - Time
   * - ftr_fifo-depth4
     - ftr_fifo, 4 x 4 bits
     - unbounded, PDR
     - all
     - pass
     - 2 s
   * - ftr_fifo-depth3
     - ftr_fifo, 3 x 4 bits
     - unbounded, PDR
     - all
     - pass
     - 1 s
   * - ftr_div-wide_num
     - ftr_div, 8 / 4 to 4 bits
     - k-induction
     - 8
     - pass
     - 1 s
   * - ftr_div-wide_quo
     - ftr_div, 6 / 5 to 8 bits
     - k-induction
     - 12
     - pass
     - 1 s
   * - ftr_rpt_apb-safety
     - ftr_rpt_apb, free clocks
     - unbounded, PDR
     - all
     - pass
     - 44 s
   * - ftr_rpt_apb-progress
     - ftr_rpt_apb, pclk = clk / 4
     - bounded, BMC
     - 420 half clk cycles
     - pass
     - 118 s
   * - ftr_rpt_apb-progress_8
     - ftr_rpt_apb, pclk = clk / 8
     - bounded, BMC
     - 840 half clk cycles
     - pass
     - 722 s
   * - ftr_rpt_apb-reset_error
     - ftr_rpt_apb, free clocks
     - unbounded, PDR
     - all
     - pass
     - 22 s
   * - ftr_grant-control
     - ftr_grant, 4 channels, RAM cut
     - bounded, BMC
     - 44
     - pass
     - 153 s
   * - ftr_grant-order
     - ftr_grant, 4 channels
     - bounded, BMC
     - 44
     - pass
     - 349 s
   * - ftr_grant-reach
     - ftr_grant, 4 channels, RAM cut
     - cover
     - 44
     - pass
     - 243 s
   * - ftr_sym_merge-prove
     - ftr_sym_merge
     - unbounded, PDR
     - all
     - pass
     - 36 s
   * - ftr_deadline_time-prove
     - ftr_deadline_time
     - k-induction
     - 6
     - pass
     - 2 s
   * - ftr_deadline_time-reach
     - ftr_deadline_time
     - cover
     - 6
     - pass
     - 1 s

Harnesses
=========

Free inputs and reset
---------------------

Every harness holds reset in the first step and leaves it free afterwards, except where a section below
says otherwise. Registers that the RTL does not reset start from arbitrary values, so the proofs also
cover a random start state. The FIFO, divider, merge and APB harnesses also run in the simulator under
random stimulus as the test ``formal_sim`` (formal/ftr_formal_tb.sv), and so does the deadline time
harness, with jump amounts whose 16-bit sections often sit at 0xffff or 1. There each property is checked
in its single-expression form and again as concurrent SVA with implications.

Two clocks
----------

The APB bridge is proven with pclk and clk as free inputs, so their edges fall in any order and at any
relative phase. The one assumption, in formal/ftr_formal_clocks.sv, is that at least one clk edge falls
between two pclk edges, because clk (384 MHz) is always faster than pclk (at most 100 MHz). Synchronizers
are modelled as plain flop chains, so metastability and the one-cycle uncertainty that follows from it
are not covered.

FIFO
====

ftr_fifo is proven 4 bits wide at depths 4 and 3, the second one covering the pointer wrap of a depth
that is not a power of two. One pushed word, chosen by the solver, is followed to the output together
with the number of words ahead of it.

The properties are listed below.

.. list-table:: FIFO properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_count_matches
     - count equals pushes minus pops since reset
   * - a_count_bound
     - count never exceeds DEPTH
   * - a_ready_when_room, a_valid_when_held
     - in_ready and out_valid follow count
   * - a_tracked_in_fifo, a_tracked_head_valid
     - the tracked word stays in the FIFO until it is popped, and it is visible when it is first
   * - a_tracked_data
     - the tracked word leaves unchanged and in its turn, so nothing is lost, duplicated or reordered
   * - a_tracked_within_depth
     - the tracked word leaves within DEPTH pops

Divider
=======

ftr_div is proven at NUM_W 8, DEN_W 4, QUO_W 4 (numerator wider than the quotient) and at NUM_W 6,
DEN_W 5, QUO_W 8 (quotient wider than the numerator). The harness divides with the language operators at
a width where the quotient cannot overflow and delays the result by QUO_W + 1 cycles.

The properties are listed below.

.. list-table:: Divider properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_valid_latency
     - out_valid follows in_valid after exactly QUO_W + 1 cycles
   * - a_quotient
     - the quotient equals the reference, or all ones when saturated
   * - a_saturated
     - saturated is set exactly when the denominator is zero or the quotient does not fit
   * - a_remainder
     - the remainder equals the reference when not saturated
   * - a_user
     - out_user belongs to the same operation

APB bridge
==========

ftr_rpt_apb is proven with an APB requester in the harness that puts a 4-bit sequence number into the
address and write data of every transfer, so an operation on the clk side names the transfer it came
from. The requester is reset with pclk, as a host on the same reset would be, and may start a transfer
in the first cycle after reset. A responder stands in for the register file. It raises op_done one to
four clk cycles after op_valid and forgets the operation on a clk reset. Both resets are free at every
step, and an operation seen while rst_n is low does not count as executed, because the register file
is in reset then.

The properties are listed below.

.. list-table:: APB bridge properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_once
     - no transfer is executed twice, across any sequence of clk and pclk resets
   * - a_current_or_cut
     - an executed operation belongs to the transfer in progress, or to the previous one if a pclk
       reset cut it and the new one has not been executed yet
   * - a_not_after_completion
     - a transfer is never executed after the requester has seen it complete
   * - a_untorn, a_direction
     - address, data and direction of an operation come from one transfer
   * - a_ready_in_access, a_error_with_ready, a_ready_one_cycle
     - pready only in the access phase and for one cycle, pslverr only with pready
   * - a_done_in_time
     - every transfer completes within 48 pclk cycles
   * - a_okay_executed
     - a transfer answered with OKAY was executed
   * - a_error_after_clk_reset
     - a transfer during which the pclk side sees a clk reset at least three pclk edges before the
       edge that samples pready completes with pslverr
   * - a_error_when_owed, a_owed_not_executed
     - after an OKAY answer whose write a later clk reset undid, the next transfer completes with
       pslverr and is never executed

a_done_in_time is a bounded check at a fixed clock ratio, run at two ratios. clk toggles at every step,
and pclk at every fourth step in ftr_rpt_apb-progress and at every eighth in ftr_rpt_apb-progress_8,
from any phase. The first is close to the 384 MHz and 100 MHz of the block. The second is a whole ratio
(48 MHz from 384 MHz), at which every pclk edge meets clk at the same phase, so a wait that sampled a
clk-side count once per pclk cycle could see it stand still. The 420 and 840 steps cover every transfer
that starts in the first four pclk cycles after reset, with clk and pclk resets free throughout.
Repeated clk resets stretch a transfer well past the 16-cycle wait of the bridge, because that wait
counts only cycles in which the reset is visible on the pclk side. A bound of 40 cycles was exceeded at
pclk = clk / 4, and 48 held at both ratios.

Whole ratios of 16, 24 and 32 would need 1,680 steps and more. They are not run, because the 840 steps
at pclk = clk / 8 already take 722 s and the time grows faster than the depth. The bridge waits only for levels after either reset, never for a count to change, so no
ratio is special to it, and the unit tests rpt_apb_first_16, rpt_apb_first_24 and rpt_apb_first_32 and
their near variants check the first transfer after a reset at those ratios against the bound of the
interface specification (Register access time).

The last four properties form the reset_error run, which checks the outcomes of doc/interface.rst,
section Resets of one domain. A clk reset reaches pclk through two synchronizer stages, so a reset
asserted after the clk side has executed a transfer can arrive after its answer. That transfer then
keeps its OKAY although the reset undid its write, and the bridge refuses the next transfer with
pslverr instead. The first three properties are checked at pclk edges and the last at clk edges.

Grant queues
============

ftr_grant is checked at CHANNELS = 4 with its full 16-entry queues. The conversion, rate, anchor,
detector, demodulator and report sides are free inputs. They answer only what was asked: a conversion
response only for a channel with a request outstanding, a detection only for a channel with an open
window, and a report only for a channel with a job outstanding. Channel numbers from these sides are
below CHANNELS. Grant fields are free, except that the tag of every grant holds its queue and its number
within the queue. Profile p has rate 1 + p mod 6 and the last profile has no preamble, so invalid grants
occur. Minislot shifts, horizon and deadline margin are arbitrary constants.

Three runs share the harness. The control run replaces the entry RAM read data with free values, which
removes the RAM from the model and leaves every property that does not depend on it. The order run keeps
the RAM and checks the tags of the jobs. The reach run shows that a queue fills after 18 steps and that
the first job is issued after 40 steps, so both bounded runs see jobs. The pipeline from grant to job
is about 40 cycles long and a channel has one job at a time, so a second job of one channel needs about
58 steps, which is beyond what fits in the time limit. Ordering beyond the first job of each channel
therefore rests on the slot assertions, which hold for every job in the 44 steps. The
depth was raised from 40 to 44 when the first job moved from step 37 to step 40, after the revised
rate rules and the grant unit's timestamp register.

The properties are listed below.

.. list-table:: Grant queue properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_ready_unless_full
     - s_tready is high exactly when the addressed queue holds fewer than 16 grants not yet reported
   * - a_ready_low_in_reset
     - s_tready is low during reset
   * - a_tail, a_head, a_demod, a_pointer_order
     - the queue pointers count accepted grants, reports and jobs, and stay in queue order
   * - a_held_bound, a_one_in_demod, a_jobs_behind
     - at most 16 grants are held, at most one job per channel is out, and jobs never pass grants
   * - a_enqueue_slot, a_job0_slot, a_job1_slot
     - the k-th grant of a queue is written to slot k mod 16 and its job is read from that slot
   * - a_lane0_slot, a_lane0_free, a_lane0_parity (and lane 1)
     - a busy lane holds the slot at its channel's demodulation pointer, for a channel with no job out
   * - a_job0_accepted, a_job1_accepted
     - a job is issued only for a grant that was accepted
   * - a_job0_lane, a_job1_lane, a_jobs_apart
     - lane 0 serves even channels and lane 1 odd channels
   * - a_job0_order, a_job1_order
     - the job carries the tag of the grant in its slot (order run only)

Symbol merge
============

ftr_sym_merge is proven with both lanes free. Each lane numbers its symbols in the tag and repeats the
number in I, with first and last repeated in Q. Lane 0 carries even channels and lane 1 odd ones.

The properties are listed below.

.. list-table:: Symbol merge properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_lane_order, a_sent_before
     - symbols of one lane leave in order, each once, and only after they were sent
   * - a_fields_together
     - data, markers and tag of an output beat belong to one symbol
   * - a_stable_under_backpressure
     - the output beat holds while m_tready is low
   * - a_no_starvation
     - a lane with symbols waiting sends one within 12 cycles with m_tready high

Deadline time
=============

ftr_deadline_time is proven with the timestamp, the jump and its 48-bit amount free in every cycle,
and with the deadline time checker (rtl/checkers/ftr_deadline_time_chk.sv) bound in. The harness
keeps its own plain 48-bit sum of the jumps. Six more assertions tie the checker's and the
harness's state to the unit's registers, so that induction closes. The two ftr_deadline_time rows of
the results table were measured by their own make targets.

The properties are listed below.

.. list-table:: Deadline time properties
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - a_deadline_time_follows, a_deadline_time_holds
     - the deadline time is the timestamp less every jump, two cycles late, and holds in the cycle
       after a jump (the checker's)
   * - a_jump_total
     - the jump total is the wrapping sum of every jump since reset
   * - a_jump_sum
     - the sum of the carry-select sections equals the plain 48-bit sum
   * - c_carry_low, c_carry_through, c_total_wraps, c_frac_borrow
     - reached: a carry out of the fraction section, a carry that runs on past bit 32, a total that
       wraps and a fraction borrow of the deadline time

Not covered
===========

The proofs leave out the following, which remain with simulation:

- metastability in the APB synchronizers;
- completion of APB transfers that start after a long history of resets, beyond the bounded check;
- the order of the second and later jobs of one grant queue through the entry RAM, and everything in
  the grant unit past 40 cycles from reset;
- the values of windows, deadlines and rate boundaries computed by the grant unit, which only reach
  free neighbours in the harness.
