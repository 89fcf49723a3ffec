ftr_grant keeps a queue of 16 grants per channel, places each grant's search window, schedules the rate
boundaries between grants, and hands every grant to its demodulator lane as one job, in grant order per
channel. All queue entries of all channels share one single-port SRAM. Pointers and entry states are
kept in flops, so no step searches the RAM. The unit is split into the modules below.

.. list-table:: ftr_grant modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ftr_grant
     - Grant port, RAM arbitration, rate marks and hold, decision write-back
   * - ftr_grant_queue
     - Channel pointers and entry states
   * - ftr_grant_request
     - Requests for the entry RAM and their round-robin picks
   * - ftr_grant_convert
     - Conversion requests, stale tracking, decision outcome and deferred windows
   * - ftr_deadline_time
     - Registered timestamp and deadline time
   * - ftr_grant_rate
     - Rate planning, kept grant of each channel, marks and requests
   * - ftr_grant_rate_boundary
     - Boundary candidates rounded to the sample grid (rate stages 4 to 8)
   * - ftr_grant_decide
     - Profile snapshot, window bounds, deadline and the skip decision
   * - ftr_grant_window
     - Window open, deadline close, detection record hold
   * - ftr_grant_lane
     - Job assembly for one lane (two instances)
   * - ftr_grant_pick
     - Round-robin choice of one requesting channel
   * - ftr_grant_pkg
     - Entry layout and constants

Entry layout
------------

An entry takes two words of the entry RAM. The address is {word, channel, slot}, so the RAM holds
2 x CHANNELS x 16 words of 458 bits, set by word 0. Above 4,096 bits the RAM wrapper maps it to
256 x 64 macros, eight across and four deep at 32 channels. The start-pass ranging word of the
profile snapshot took word 0 past seven columns, so the eighth column holds its top 10 bits and leaves
54 bits unused. The RAM has no write mask, so every write carries a whole word, and no field is
updated by read-modify-write.

At 32 channels ftr_grant alone has 86,706 cells, 20,169 flops and 40 RAM macros (32 of them the entry
RAM), and meets the 2.604 ns clock at the slow corner with 17.0 ps to spare (make synth-unit-ftr_grant).
Synthesis trades spare time for area, and a build for speed would leave about 645 ps. The worst path
runs from the channel register of rate stage 1 through the selected kept end plus jump_total into
stage 2. The decision's ring distance, the worst path before its write index was registered a stage
earlier, is no longer among the critical paths. Laid out alone on commit 2d7e7e0, the unit meets
every layout criterion, with +1.0 ps of setup at WC on a path from the deadline margin register port
through the decision's deadline adder (doc/layout.rst).

The reference symbols in word 0 take one macro column and 384 flops in the decision write-back queue
and the lanes' entry registers, and no logic stage.

The words are written at the times given below.

.. list-table:: Entry words
   :header-rows: 1
   :widths: 14 26 60

   * - Word
     - Written
     - Content
   * - 0
     - When the grant is accepted
     - tag, length, t_start, class, profile, window W, invalid, the profile's K, coefficient set,
       WINDOW_PRE and WINDOW_POST, and ts.now.tick of the acceptance
   * - 0
     - When the window decision is made
     - The same grant fields, the full profile snapshot, the expected index x, the deadline, the skip
       flags and the 32 reference symbols (64 bits)
   * - 1
     - When the detection record arrives
     - det_t from the correlator, unchanged

t_start is computed on acceptance as (minislot << (6 + MINISLOT_SHIFT)) mod 2^32, with the channel's
shift at that time.

Pointers and entry states
-------------------------

Each channel has five pointers of 5 bits (4 slot bits and a wrap bit). They move in this order, and the
distance of each from head never decreases along the list.

.. list-table:: Channel pointers
   :header-rows: 1
   :widths: 14 86

   * - Pointer
     - Advances when
   * - tail
     - A grant is accepted
   * - rate
     - The rate stage has handled the entry
   * - window
     - The window decision for the entry is committed
   * - demod
     - The lane takes the entry's job
   * - head
     - done.valid reports the entry's report

Each entry also has a 3-bit state in flops, with the transitions listed below. A REPORTED entry is a
free slot like a FREE one. The state is kept apart from FREE only for the checker.

.. list-table:: Entry state transitions
   :header-rows: 1
   :widths: 20 20 60

   * - From
     - To
     - Event
   * - FREE, REPORTED
     - QUEUED
     - Word 0 written after acceptance
   * - QUEUED
     - OPEN
     - Decision committed with a window
   * - QUEUED
     - DETECTED
     - Decision committed as a skip (no window)
   * - OPEN
     - DETECTED
     - Detection record written to word 1
   * - DETECTED
     - DEMOD
     - Job taken by the lane
   * - DEMOD
     - REPORTED
     - done.valid for the channel

Grant port
----------

s_tready is rst_n and not full for the channel in the tdata being offered, so a grant for a full channel
blocks every channel behind it and nothing else ever lowers tready. A channel field of CHANNELS or more
is queued on channel mod CHANNELS and reported invalid there. done.accepted pulses one cycle after each
accepted grant, with its channel.

A grant is invalid, and becomes a skip job with the invalid flag, when any of these holds: class 3,
length 0, channel out of range, PRE_LENGTH of the profile zero, K of the profile outside 1 to 6, or an
initial-ranging window W of 0 or above 1,024. The PRE_LENGTH test is repeated on the snapshot.

Timestamp input
---------------

The timestamp port (ts.now, ts.jump and ts.jump_amount) is registered once at the unit's input, and
the rate stage, the deferred scan, the decision's opening test and the deadline time all take the
registered copy. The port carries 30% of the period as input delay, which left too little of the
cycle for the rate stage's lead and for jump_total. The extra cycle (2/75 tick) lies well inside the
64 ticks that rate planning may take, and can only open a window later, never before its opening
time. The rate stage uses the registered copy as it arrives and adds no register of its own.
Conversions are still staled by ts.jump from the port, in the cycle in which the timebase applies the
jump.

The grant beat, its channel and its queue slot are registered as they arrive, with no enable, and the
profile, the minislot shift and the validity checks are read from those registers in the next cycle,
the enqueue cycle. Word 0 is written from a store register one cycle later, two cycles after the
acceptance. The logic behind the grant port is then a channel select of the full flags only, because
the port carries 30% of the period as input delay. A profile or MINISLOT_SHIFT write that reaches clk
in the cycle after an acceptance can thus be taken by that grant, which the specification allows
while the write's APB transfer is in progress.

The acceptance tick t_acc is taken from the registered timestamp in the enqueue cycle, one cycle after
the acceptance. It is therefore exactly ts_tick of the acceptance cycle, as the specification
requires.

Rate stage
----------

The rate stage reads word 0 of the entry at the rate pointer and compares it with the last grant of
the channel that took part in rate changes. It keeps that grant's latest end, K and coefficient set
in flops. Invalid grants pass without effect. When K or the coefficient set differs, it sends one
request on rate.req_* with the boundary

.. math::

   \mathrm{boundary} = \max\left(F,\ \min(M, C),\ N\right) \bmod 2^{32}, \qquad m = \max(k_A, k_B)

on the grid of 2^(m-1) ticks, with

.. math::

   F = \lceil e_A + c/256 \rceil_m, \quad
   M = \lceil e_A + \max(s_B - e_A, 0)/2 + c/256 \rceil_m, \quad
   C = \lfloor s_B + c/256 \rfloor_m, \quad
   N = \lceil t_\mathrm{acc} + \mathrm{NOTICE} \rceil_m

where e_A = t_A + (post_A + 2 x length_A) x 2^(kA-1) is A's latest possible burst end and
s_B = t_B - pre_B x 2^(kB-1) is B's earliest window start, in ticks, with pre and post in samples as
in the specification (W each for initial ranging). c is the channel's CALIBRATION in 1/256 tick, and
t_acc is the timestamp written into word 0 when B was accepted. NOTICE is 128 ticks
(NOTICE_TICKS). A negative gap leaves the midpoint at e_A + c/256, so the boundary never lies
before A's latest end. The half tick of an odd gap and c are summed as a fraction in 1/256 tick, and
any remainder rounds up. C takes the whole ticks of c rounded down. The four points are formed
separately, and the choice is made from compares of every pair, registered one stage ahead of the
midpoint compare, so that each stage holds one carry chain.

Each request also carries req_slack, the ticks from the boundary back to its floor, the first grid
point at or after e_A + c/256. The timebase never moves a pending boundary further back than that
across a jump. A boundary without a kept grant has no floor and carries SLACK_NONE (2^30 ticks).

Without a kept grant (the first valid grant after a clk reset, or an expired one) B is compared with
the profile in effect, rate.k_now and the set left by the last grant, and the boundary is max(C, N),
with m the larger of kB and rate.k_now. A channel whose rate.k_now is still 0 takes the first valid
grant's request at once, whatever its marks.

The latest end is kept in kept time, the tick value less a running sum of jumps, each rounded up to a
whole tick. A jump therefore moves it like the anchors. Until the kept grant's opening tick,
t_start - pre x 2^(k-1) - OPEN_LEAD_TICKS, the end is held as a tick value instead, because a jump
before that tick moves the grant's window in samples. The channel sweep brings it into kept time once
the timestamp reaches that tick, in no cycle of a jump. Each request carries the kept grant's opening
tick on req_open, so the timebase can tell which jumps the floor follows. The acceptance time is brought into kept time
in stage 1, and a kept grant whose end lies more than 2^30 ticks (RATE_EXPIRY_BIT) before it counts as
expired, so the outcome never depends on when the grant is planned. A sweep of one channel per cycle
also drops a kept grant 1.5 x 2^30 ticks behind the timestamp and leaves its profile as the one in
effect, so no signed age of 32 bits ever wraps.

A pulse on rate.switch_dropped means that the timebase has dropped the pending switch after a jump.
The channel's kept grant is then cleared, and rate.k_now and rate.coef_now become the profile to
compare with. ftr_grant marks the entry that requested the switch, the one just behind the rate
pointer, as early. Its conversion has waited for the switch, so the mark is in place before its
decision.

The stage marks a grant late or early for the specification's rules at rate planning. Against
the registered timestamp, a window start below -62 x 2^(kB-1) ticks marks it late and one
above HORIZON x 2^(kB-1) ticks marks it early. A boundary less than 64 ticks (PLAN_LEAD_TICKS) ahead
of the timestamp also marks it late, because the timebase could not install it in time. So does a
jump while the entry is in the stage, from the cycle before its read to the cycle before its
request, because its boundary would then miss the jump's shift and its floor. A marked grant sends no
request and does not replace the kept grant.

The stages are listed below. The entry is read at the rate pointer, and its results are written at
the end, so the state of a channel is read at least RATE_HOLD cycles after its last write.

.. list-table:: Rate stage pipeline
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - 1
     - Window extent and latest end in samples
   * - 2
     - s_B, e_B, the lead and the limits in ticks, t_acc + NOTICE, and the kept grant of the channel
       converted to ticks
   * - 3
     - Marks, comparison with the kept grant, the gap s_B - e_A
   * - 4
     - Half gap, grid mask, fraction of the half tick and c, e_B in kept time
   * - 5
     - Midpoint, floor before rounding, t_acc + NOTICE rounded up
   * - 6, 7
     - Midpoint plus the fraction, floor and midpoint rounded up
   * - 8
     - The later candidate
   * - 9
     - PLAN_LEAD check, kept grant update, request and marks registered

The stage handles a channel only while rate.switch_pending is low, and holds the channel for 8 cycles
after each request, within which the timebase shows the switch as pending. The entry's conversion also
waits for the hold, so it is made with the pending anchor. The grant that requested a pending switch
is not converted until the switch is installed. Its index is then taken with the new anchor, and
its window opens after the boundary, so a jump can't move a pending boundary into an open window. The
marks are kept in two flop bits per entry, written when the rate pointer moves, and travel into the
decision in the flags field of the entry.

Window decision
---------------

An entry between the rate and window pointers is converted as soon as the channel has no conversion in
flight. Its t_start goes to conv.req_*, and the answer is matched by resp_channel, so any fixed
conversion latency works. An anchor.change for the channel, or a jump (ts.jump), at any time between
the request and the commit marks the result stale. A jump moves every anchor, so it stales the held
conversions of all channels at once. A stale answer or a stale decision is dropped and the entry is converted
again.

When the answer is in and the channel has no window open and no detection record pending, the entry is
read again and goes through the decision pipeline, 6 cycles from the RAM read data. It takes the live
profile for every field except K, coefficient set, WINDOW_PRE and WINDOW_POST, which stay as accepted
because the rate boundary was computed from them. The reference symbols are PRE_OFFSET to
PRE_OFFSET + 31 of the preamble store, modulo 1,024. They go to the correlator with the window open
and into word 0, from which the job carries them to the demodulator as pre_reference, so the
correlator and the demodulator of one grant use the same copy.

Window bounds are correlator positions, which count filtered samples by the raw index they carry. The
first preamble position of a burst expected at x is therefore ceil(x) + 8 (MF_DELAY), and

.. math::

   \mathrm{start} = \lceil x \rceil - \mathrm{pre} + 8, \qquad \mathrm{stop} = \lceil x \rceil +
   \mathrm{post} + 8

in samples (pre and post as in the specification). If start lies before the stop of the channel's
previous window, start is moved to that stop, and stop is raised to start if it is lower. If start
then lies before rate.boundary_index + 8, the index of the first sample after the channel's last
installed boundary, start is moved there and the entry gets out of window in its flags. A cut that
leaves no position makes the grant late. The timebase drops boundary_recent 2^29 ticks after the
install, before the index compare could wrap. The stops
are compared as modular 32-bit indices, so the deadline scan also forgets a channel's last window once
level.write_index is 2^30 samples past its stop. An old stop is then never taken for one ahead of a
new window, however long the channel stays idle. With w the channel's level.write_index as registered
in stage 4 of the decision, the outcome is chosen in this order. w is taken a stage ahead of the ring
distance formed in stage 5, to keep the channel mux off that subtract, so it is one cycle old there.

.. list-table:: Decision outcomes
   :header-rows: 1
   :widths: 34 16 50

   * - Condition
     - Flag
     - Result
   * - Invalid grant
     - invalid
     - Skip job
   * - resp_anchored low
     - unanchored
     - Skip job, expected index 0
   * - Marked late, start + 62 < w + 8 (signed), or no position left after the boundary cut
     - late
     - Skip job
   * - Marked early, or start - w > HORIZON (signed)
     - early
     - Skip job
   * - Otherwise
     - out of window if cut
     - Window opened

A committed decision writes word 0 through a 4-entry write-back queue, moves the window pointer and, for
a window, sends win.open_* one cycle later. The deadline is t_start + DEADLINE_MARGIN +
(post + 2 x length + 80) x 2^(k-1) ticks with post in samples. The sample count is shifted by k and
halved rather than shifted by k - 1, to keep the deadline of an invalid grant whose profile has K = 0
defined. The deadline is written into the entry and the window in deadline time (below), and travels
in every job.

A decision made before the entry's opening time, t_start - pre x 2^(k-1) - 256 ticks with pre in
samples, is committed only for a grant that is invalid, unanchored, or marked late or early by the
rate stage. These outcomes are settled at the head of the window queue, so such a grant is still
reported at once. Every other decision is deferred, whether it would open a window or skip the grant
on a test against w or the boundary cut, because those tests apply when the window would open. Made
earlier, the HORIZON test would count the channel latency and the 256-tick lead against the grant.
The channel is marked deferred with the opening time, keeps its conversion, and asks for no further
decision until a scan of one channel per cycle finds now_q.tick at or past the time. The decision is
then made again with every test. A jump or an anchor change while the entry waits stales the
conversion as above, so the window opens, or the grant is skipped, in the new time scale. The lead of
256 ticks covers the full calibration range (plus or minus 128 ticks) with the decision latency to
spare. The settled flag is registered from stage 5 beside the opening test, so the deferral lengthens
no path of the decision. A window that is already open keeps its bounds across a jump.

Deadline and detection records
------------------------------

Deadlines past the window pointer are held in deadline time, the timestamp in ticks less the sum of
every jump since reset. The unit adds each registered jump amount into jump_total (32.16) and registers
deadline_now, the tick part of now_q - jump_total, in every cycle but that of jump_q. The add is made
in three 16-bit sections, each above the first summed for both carries in and chosen by the carry of
the section below, so its stage meets the clock whichever adder synthesis builds. In the cycle of jump_q
now_q already carries the jump and jump_total does not yet, so deadline_now holds. A committed
decision has seen no jump since its read, because a jump stales it, so its deadline is converted by
subtracting the tick part of jump_total at the commit. The open window, the entry RAM and the job all
carry the converted value. A jump then moves no deadline in sample terms, whether the window is open,
the entry waits for its job or the job runs, and no entry word is rewritten. Dropping the fraction of
jump_total makes a deadline fall due up to one tick late, never early, and deadline_now follows the
timestamp port two cycles late.

One channel per cycle is compared with deadline_now. A channel whose window is still open when
deadline_now - deadline is not negative gets one win.close pulse, within CHANNELS + 3 cycles of the
deadline. The correlator must ignore a close for a window that it has just closed itself. The
checker keeps its own sum of the jumps from the timestamp port and asserts that deadline_now is the
timestamp less that sum two cycles later, and that it holds in the cycle after a jump.

A detection record is taken only for a channel with an open window. It is written into a 1R1W hold RAM
by channel, its channel number goes into a FIFO, and it is copied into word 1 of the entry in arrival
order. The channel's next window waits until the copy is done, so the hold RAM never has two records of
one channel.

Jobs
----

A channel is ready for a job when head equals demod (no job in flight), the entry at demod is DETECTED
and its word 0 has been written. Each lane picks one of its channels round-robin, reads words 0 and 1,
and offers the job on job.valid until job.ready. A skip job carries det = 0. The entry stays DEMOD until
done.valid for the channel moves head.

RAM arbitration
---------------

The entry RAM serves one access per cycle with this fixed priority.

.. list-table:: Entry RAM users
   :header-rows: 1
   :widths: 10 26 64

   * - Order
     - User
     - Access
   * - 1
     - Enqueue
     - Write word 0, two cycles after acceptance
   * - 2
     - Detection record
     - Write word 1
   * - 3
     - Write-back queue
     - Write word 0 after a decision
   * - 4
     - Lanes, alternating
     - Read word 0, then word 1
   * - 5
     - Decision
     - Read word 0, only with a free write-back slot
   * - 6
     - Conversion
     - Read t_start
   * - 7
     - Rate stage
     - Read word 0

Enqueue comes first so that the grant port never waits for the RAM. A grant needs eight accesses in its
life. At the full load of one grant per 168.75 cycles the RAM is busy about 5% of the time. When
32 aligned windows close together, the 32 record copies and 64 job reads take about 100 cycles, which
lies within the catch-up slack of the demodulator budget. grant_load measured at most 109 cycles from a
record to its job with both lanes always ready, and 118 cycles with the lanes ready 70% of the time.

Reset
-----

A clk reset clears every pointer, state, flag and pipeline valid bit, so every queued grant is dropped
without a report. The RAM contents are not reset. s_tready is low during reset and a grant in the first
cycle after it is accepted.

Verification
------------

The unit testbench (dv/unit/grant) drives ftr_grant with behavioural models of the timebase (timestamp,
anchors, conversion with a latency of 1 to 8, rate switches that show after a set latency), the ring
write index, the correlator and both lanes with the report path. Expected windows, rate boundaries,
flags, deadlines and job order are computed by the testbench from the grants. The checker
ftr_grant_chk asserts pointer order, occupancy against an independent count, one window per channel,
one job per channel, job order, tready low only for a full queue, and that a deferred entry is not
read for a decision before its opening time. The unit tests are listed below.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - grant_fill
     - A channel fills while reports are held, tready low blocks a grant of another channel, then drains
   * - grant_skip
     - Unanchored, late, early and invalid grants in order between normal grants, an overlapping window
   * - grant_wrap
     - Windows, bursts and deadlines across the 2^32 tick wrap and the 2^32 index wrap, K = 1, 5 and 6
   * - grant_rate
     - Rate changes at the minimum guard in both directions, coefficient set only, initial ranging
       with the widest window (W = 1,024) followed by another rate, K = 5 and 6, and K = 5 to 6 and
       back with midpoints on the grid and calibrations of +64 and -300 (1/256 tick)
   * - grant_deadline
     - Samples of one channel stop with 18 grants for it on the port. Every window closes at its
       deadline, its queue drains and another channel's grants get through
   * - grant_reset
     - clk reset of 7 cycles in mid-traffic, a grant in the first cycle after reset
   * - grant_reset_one
     - grant_reset with a clk reset of one cycle, at an edge at which a lane holds a job that is not
       taken (lanes ready 30% of cycles)
   * - grant_anchor
     - Anchor changes while the next entry waits, at delays covering the conversion and the decision in
       flight
   * - grant_profile
     - Profile rewrite while one grant is open and the next waits. The thresholds and ranging fields,
       the start-pass ranging word included, differ between profiles, and every job's profile snapshot
       is compared whole
   * - grant_jump
     - Jumps of +37 and -29 ticks while each channel's next entry waits with its conversion behind an
       open initial-ranging window, a jump of +300 ticks while single grants are deferred, then 12
       jumps at random times through grants on all 32 channels. Every window must open no earlier than
       its opening time. A window open across a jump must close at its deadline moved by the jump, and
       every job must carry its deadline in deadline time
   * - grant_load
     - 32 aligned channels at K = 1, 56-symbol grants with 8-symbol guards, job delay after the record
   * - grant_random
     - Random rates, classes, windows and lengths on all 32 channels, random anchor moves and
       backpressure
   * - grant_random_small, grant_skip_small
     - grant_random and grant_skip with CHANNELS = 4
   * - grant_idle
     - A channel left without windows for 2^27 and for 2^31 samples, time and index stepping 2^24
       per cycle, then granted again. Every grant must open its window. The testbench
       (dv/unit/grant/ftr_grant_edge_tb.sv) models one channel's correlator, reports and switches
   * - grant_early_rate
     - A grant at another rate far beyond the horizon between two grants of one channel. It is
       reported early, no switch is requested and the next grant must still open its window (same
       testbench)
   * - grant_late_rate
     - A grant with another coefficient set whose window started 20,000 ticks before acceptance,
       between two grants of one channel. It is reported late, no switch is requested and both
       other grants open their windows (same testbench)
   * - grant_horizon_edge
     - Two grants whose window starts lie 100 ticks outside and inside the horizon when they are
       planned, and well inside it when they reach the head of the window queue. The outer one is
       reported early and the inner one opens its window (same testbench)
   * - grant_horizon_latency
     - Grants on an empty queue whose window starts lie 100 to 160 ticks inside HORIZON (800 to
       1,200) at acceptance, with the write index 150 to 300 ticks behind the timestamp. Each
       opens its window. A grant that is still beyond a HORIZON of 400 at its opening is reported
       early (same testbench)
   * - grant_rate_notice
     - A grant with another coefficient set after an idle gap of 100,000 ticks, accepted 100 ticks
       before its start. Its boundary is NOTICE after the acceptance, inside its wide window, which
       is cut there with out of window set (dv/unit/grant/ftr_grant_rate_tb.sv)
   * - grant_rate_no_room
     - The same grant accepted 20 ticks before its start. The cut leaves no position, so it is
       reported late and still switches the channel (same testbench)
   * - grant_rate_floor
     - A grant one minislot after the previous one, before its latest end. The boundary is that end
       with no slack, and the window is cut there (same testbench)
   * - grant_rate_jump
     - A jump of +300.5 ticks between the planning of two grants, before the first grant's opening
       tick, leaves the kept end on its tick value (same testbench)
   * - grant_rate_jump_open
     - The same jump after the first grant's opening tick moves the kept end by 301 ticks (same
       testbench)
   * - grant_rate_expiry
     - Idle gaps of 1.25 x 2^30 and 2.25 x 2^30 ticks with time stepping 2^24 per cycle. The kept
       grant expires, and the next grant with another set has its boundary at its own window start
       (same testbench)
   * - grant_rate_cap
     - A first grant at k = 2 with a calibration of +0.25 tick has its boundary on the last grid
       point at or before its window start (same testbench)
   * - grant_rate_expiry_accept
     - The kept end counts for a grant accepted 2^30 - 2,500 ticks after it, whose boundary is NOTICE
       after its acceptance, and not for one accepted 2^30 + 100 ticks after the next end (same
       testbench)
   * - grant_rate_drop
     - The timebase drops a pending switch. Its grant is reported early, and the next grant on the
       same set gets a boundary against the set still in effect (same testbench)
