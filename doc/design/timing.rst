Timing client
=============

The timing client measures the local timestamp against the timing server and steers the timestamp
NCO of ftr_tbase (ftr_tbase_nco). Each link has its own ftr_tlink and ftr_tdelay, and one ftr_servo
serves both links. Everything runs on clk and updates once per exchange (16 us), so the arithmetic
is sequential and each unit is small. The modules are listed below.

.. list-table:: Timing client modules
   :header-rows: 1
   :widths: 20 14 66

   * - Module
     - Instances
     - Function
   * - ftr_tlink
     - LINKS
     - Deframer with CRC-32 check, error counters and link state, client framer
   * - ftr_tdelay
     - LINKS
     - Delimiter stamps, t3 table, offset and delay, minimum filter
   * - ftr_servo
     - 1
     - Step, frequency estimate, PI loop with gear shift, lock, holdover and failover
   * - ftr_servo_link
     - 1
     - Exchange average and freshness of each link, difference of the averages for the failover bias

Link framer and deframer
------------------------

The deframer shifts every received bit into a 31-bit register. While it is idle it compares that
register and the current bit with the delimiter, so rx_delimiter is raised combinationally in the
cycle of the delimiter's last strobe, together with that strobe's rx_phase. The type, the body and the
CRC follow. The CRC-32 is computed serially, one bit per strobe, over the type, the body and the
received CRC, and a good frame leaves a zero residue. A server frame is 208 bits after the delimiter
and a client frame 64. The outcome of a frame is registered, so rx_frame or rx_drop is raised in the
cycle after its last strobe. Received client frames (a loopback) are counted as good frames but do not
raise rx_frame and do not bring the link up.

A frame is dropped and counted as a framing error when its type is unknown or when a delimiter
appears inside it. In the second case the new delimiter starts the next frame, so a frame cut short
by a bit slip or a line fault costs only itself. A bit slip inside a frame shows as a CRC error.

The link is up after 2 consecutive good server frames. A silence counter restarts at each good server
frame. Server frames start on bit slots, so their spacing jitters by up to a bit, and the first period
is therefore counted 768 cycles late. Each further 6,144 cycles without a good server frame counts one
missing period while the link is up, and the link goes down after DOWN_FRAMES of them (a value of 0
acts as 1). A CRC or framing error also clears the run of good frames. With ENABLE clear the deframer
stays idle, the link is down and the framer holds tx_bit at 0. It restarts with the sequence number
at 0 when ENABLE is set again. The signals of ftr_frame_if are listed
below.

.. list-table:: ftr_frame_if signals
   :header-rows: 1
   :widths: 22 12 66

   * - Signal
     - Driver
     - Meaning
   * - rx_delimiter, rx_phase
     - tlink
     - Strobe of a received delimiter's last bit and its sub-cycle phase
   * - rx_frame
     - tlink
     - Good server frame, one cycle. rx_echo, rx_seq, rx_t1 and rx_t4 are valid and held
   * - rx_drop
     - tlink
     - Frame dropped (CRC, unknown type or delimiter inside it), one cycle
   * - tx_delimiter, tx_phase, tx_seq
     - tlink
     - Strobe of a sent delimiter's last bit, its phase and the frame's sequence number
   * - tx_locked
     - tdelay
     - Servo lock, sent as bit 0 of the client status
   * - link_up
     - tlink
     - Link state

The framer raises a frame request every 6,144 cycles and starts the frame at the next transmit
strobe. tx_bit is the bit on the line, and the transceiver takes it at a strobe, after which the next
bit is presented. The CRC register absorbs the type, status and sequence bits as they are sent and
then shifts out. Between frames the line carries 0, 1, 0, ... starting with 0 after each frame. The
sequence number starts at 0 after reset. During a clk reset tx_bit is held at 0.

Exchange timing
---------------

ftr_tdelay stamps each delimiter in three stages. The first holds ts.now and ts.epoch of the strobe
cycle. The second turns the phase into 1/65536 tick as (phase x 1,789,570 + 2^15) >> 16, which is
phase x 2/(75 x 64) tick rounded, and also forms the tick field plus one. The third adds the phase
term to the 16-bit fraction and takes the tick field or its increment by the carry, so no stage holds
a 48-bit add. Receive stamps (t2) are kept until the frame ends, and transmit stamps (t3) are written to a 16-entry table indexed by seq[3:0] with the full
sequence number, the epoch, a valid bit and a used bit.

A server frame with echo valid set makes an exchange when the entry at its seq[3:0] is valid and
unused, holds the same sequence number, and was stamped in the same epoch as t2, and when that epoch
is still the current one. The entry is then marked used, so a repeated echo is dropped. An entry is
overwritten 16 client frames after it was written, so a stale echo no longer matches.

The exchange is computed in the sequence below. Each 48-bit add or subtract is split into 24-bit
halves in consecutive cycles with the carry registered between them, and the halves of successive
operations overlap, so the sequence is as long as with whole adds. The widest add in one cycle is the
33-bit limit. Any jump, or the servo's restart, during the sequence drops the exchange, because its
stamps would straddle the jump.

.. list-table:: Exchange sequence
   :header-rows: 1
   :widths: 16 10 74

   * - Step
     - Cycles
     - Operation
   * - Legs
     - 1
     - Low halves of t2 - t1 and t4 - t3, 48 bits, modular
   * - Sums
     - 1
     - High halves of the legs, low halves of their difference and sum
   * - Asymmetry
     - 1
     - High halves of the difference and sum, low half of the difference minus LINK_ASYMMETRY. The
       delay (sum / 2, saturated to unsigned 16.16) is written to the delay window
   * - Scan
     - 16
     - Minimum over the valid window entries, one compare per cycle. The first cycle also forms the
       high half of the difference minus LINK_ASYMMETRY
   * - Limit and output
     - 2
     - clean is set when the delay is at most the minimum plus DELAY_MARGIN

Offsets and delays are halved by an arithmetic shift. Every computed exchange enters the 16-entry
delay window and is delivered with xchg.valid. Only those with clean set are used by the servo. The
window is emptied on every jump and on xchg.restart, so the first exchanges of a new epoch always
pass.

The signals of ftr_xchg_if are listed below.

.. list-table:: ftr_xchg_if signals
   :header-rows: 1
   :widths: 22 12 66

   * - Signal
     - Driver
     - Meaning
   * - valid
     - tdelay
     - One exchange, one cycle
   * - offset, delay
     - tdelay
     - Signed 32.16 ticks, held until the next exchange
   * - clean
     - tdelay
     - The exchange passed the minimum filter
   * - link_up
     - tdelay
     - Link state from ftr_tlink
   * - restart
     - servo
     - Empties the delay window, one cycle after each jump
   * - locked
     - servo
     - Lock state for the client frame status

Servo
-----

ftr_servo contains the update sequence, the PI and slew arithmetic and the outputs. Its submodule
ftr_servo_link keeps the exchange average of each link, whether the link is fresh, and the difference
of the two averages from which the bias of a link change is taken.

Offsets are signed 32.16 ticks, so one unit is 2^-16 tick (1.49 ps). A correction of one unit
(2^-40 tick per cycle) moves the phase by 3 x 2^-13 units per exchange, so an error e is removed in
one exchange by a correction of e x 2^13 / 3. The servo uses e x 2,731 and applies the gains as right
shifts of that product. The product is formed by a sequential shift-and-add multiplier in 12 cycles.
Its 52-bit accumulator adds in 26-bit halves, the high half one cycle behind the low half, and the
first bit of 2,731 is loaded with the operand, so the product is complete at the end of the 12th
cycle. The other 48-bit sums of an update (error, absolute values, half sums, integrator and bias) are
split into 24-bit halves in the same way, within the steps of the sequence. The widest add in one
cycle is the 35-bit correction target, and an update takes about 22 cycles. The states are listed
below.

.. list-table:: Servo states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Behaviour
   * - FREE
     - Servo disabled or no exchange yet. With SERVO_ENABLE clear the correction is zero
   * - STEP
     - A jump by minus the error was commanded. The correction is set to the integrator, dropping the
       proportional term
   * - FREQ
     - The correction is held while 2^m exchanges are summed in two halves (S1, S2), where 2^m is
       the largest power of two not above FREQ_EXCHANGES. The integrator then changes by
       -(S2 - S1) x 2,731 / 2^(2m - 2)
   * - PHASE
     - PI loop with the acquire gains
   * - LOCKED
     - PI loop, the gains step from acquire to track
   * - HOLDOVER
     - No usable link. The correction is the integrator, the last averaged frequency

Each passed exchange of the active link is handled as follows. Its error is the offset minus the
failover bias. If the magnitude of the error exceeds STEP_THRESHOLD and 16 exchanges have passed
since the last jump, the servo jumps by minus the error. Inside those 16 exchanges an error beyond the
threshold is skipped, because the loop would otherwise wind up on it. A first exchange within the
threshold starts the frequency estimate, or the loop when FREQ_EXCHANGES is below 2.

The loop sets the correction to F - (e x 2,731 >> KP), where F is the integrator in 2^-16 units of
correction and changes by -(e x 2,731 >> KI) per update. A gain field of 15 turns its term off. The
change of the correction per update is limited to SLEW_LIMIT, and the integrator does not change in an
update where the limit acts.

Lock is judged on the filtered offset of the active link minus the bias, an exponential average with
weight 1/16. The servo locks when it has stayed below LOCK_THRESHOLD for LOCK_EXCHANGES updates and
unlocks when it exceeds 4 x LOCK_THRESHOLD. The raw offset carries the full timestamp noise, which would
make lock and unlock random. At lock the gains do not change at once. Each gain moves one step from its
acquire value toward its track value every 32 updates. A single change of several steps would leave the
frequency error that the proportional term was holding as a phase error of up to 2^(KP_TRACK -
KP_ACQUIRE) times the acquire value.

A jump restarts the filtered offsets of both links and the minimum filters (xchg.restart). A jump
during the frequency estimate restarts the estimate. A software jump and a servo step in one cycle
apply the software jump, and the servo re-evaluates after its hold-off.

Holdover and failover
---------------------

A link is current when it is up and has passed an exchange in the last 16 exchange periods. The
average of a link restarts at every jump and in the cycle the link comes up, so offsets from before an
outage never enter a bias, and a counter per link marks it settled after 8 exchanges since then. When
the active link goes down the servo fails over to the other link if that link is current. The servo
returns to PREFERRED_LINK when the active link is the other one and is still up, and the preferred link
is current and settled. The return is checked in every idle cycle of the sequencer, so a write of
PREFERRED_LINK takes effect in the same way. Before the first exchange (state FREE) the preferred link
is taken as soon as it is current, with no bias and no event.

A failover and a return take the same three steps of the sequencer. The first loads the lead of the
active link's average over the other's and forms the low half of the bias minus that lead, the second
forms the high half, and the third writes the bias, changes the active link and pulses the failover
event. The error seen by the loop therefore does not move. The bias then ramps to zero by 3 x
SLEW_LIMIT / 2^18 units per update (at least one unit), the phase rate of a correction of
SLEW_LIMIT / 32. The track loop follows that ramp without unlocking, so the timestamp moves over to
the new link without a step in phase or frequency. A difference of 2 ns takes about 60 exchanges with
SLEW_LIMIT at 2^21. Because a change adds to the bias that is still ramping, a return soon after a
failover is as hitless as the failover. If the filtered offset of the old link is not current (no
exchange passed in the last 16 exchange periods) the bias is cleared instead. The exchange that
arrives on the active link while a change is due is not taken.

If the other link is not current the servo enters holdover. It leaves holdover when the active link
returns and has passed a new exchange, or when the other link becomes current. In either case no bias
is latched, however recent the last exchange of the old link, and the measured offset is removed by
the loop with the acquire gains. A bias latched at the exit would hide the drift of the holdover from
the loop and from lock, and keep it as a phase error until the bias had ramped out.

Settings and results
--------------------

The loop needs a slew limit well above the proportional term's response to timestamp noise.
Otherwise the limit acts on every update and the loop settles into a limit cycle. The settings used by
the servo testbench are listed below. With 2 ns RMS noise on t1 and t4 the proportional term moves by
about 3 x 10^5 per update with KP_ACQUIRE at 3, so SLEW_LIMIT is set to 2^21, about seven times that.

.. list-table:: Servo settings of the testbench
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Value
     - Note
   * - STEP_THRESHOLD
     - 500 ns
     -
   * - LOCK_THRESHOLD
     - 1 ns
     - On the filtered offset
   * - SLEW_LIMIT
     - 2^21
     - About 72 ppm per update
   * - KP_ACQUIRE, KI_ACQUIRE
     - 3, 8
     -
   * - KP_TRACK, KI_TRACK
     - 6, 13
     - Reached 160 updates after lock
   * - FREQ_EXCHANGES, LOCK_EXCHANGES
     - 64, 64
     -
   * - DELAY_MARGIN
     - 6 ns
     -

The servo testbench (dv/unit/servo) runs ftr_tlink, ftr_tdelay and ftr_servo for two links against a
timing-server model. The model has 50 us of cable with 2 us of asymmetry, 2 ns RMS noise on each server
timestamp, a local clock 20 ppm fast, a 1 us initial offset and 2% of frames corrupted. The timestamp
comes from a behavioural NCO, or from ftr_tbase in servo_acquire_tbase. The phase error is sampled once
per exchange against the true server time. The results of servo_acquire (seed 1) and the other tests
are listed below. Over seeds 11 to 26 the lock took 199 to 278 exchanges and the RMS phase error was
0.14 to 0.35 ns.

.. list-table:: Servo results
   :header-rows: 1
   :widths: 36 20 44

   * - Figure
     - Target
     - Measured (make test)
   * - Exchanges to lock
     - 512
     - 261 (servo_acquire)
   * - RMS phase error over 1,024 exchanges
     - 0.5 ns
     - 0.199 ns (servo_acquire)
   * - Largest phase change per exchange at failover
     - 0.3 ns
     - 0.089 ns (servo_failover)
   * - Largest correction change per update at failover
     - 2^19
     - 179,450 (servo_failover)
   * - Mean phase error after holdover and failover
     - 0.5 ns
     - -0.149 ns (servo_holdover)

The tests are listed below.

.. list-table:: Timing client tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - servo_acquire
     - Lock and RMS targets, exactly one servo step, no phantom offset after it, no unlock
   * - servo_acquire_tbase
     - The same on ftr_tbase
   * - servo_dr4
     - Software jump of 1 us while locked with 7 client frames in flight. No exchange reads about half
       the jump, exactly one step back after the hold-off, at least 32 clean exchanges after it, lock
       again, and RMS phase error within 0.5 ns once the track gains have settled
   * - servo_failover
     - Both links up, link 1 reads 20 ns below link 0. Link 0 drops. One failover, no step, no
       holdover, no unlock, phase change per exchange and correction change per update bounded
   * - servo_holdover
     - Link 1 down. Link 0 drops, holdover holds the correction while the clock moves by 2 ppm.
       Link 1 comes up, failover without bias, lock again and no residual offset
   * - servo_holdover_exit_link0, servo_holdover_exit_link1
     - Noise-free stamps, PREFERRED_LINK p (0, 1) and SERVO_COUNTS 0x0404. Locked on link p, link 1-p
       drops, then link p, and the clock moves by 12.5 ppm. Link 1-p resumes four exchange periods into
       the holdover while the average of link p is still current. No bias at the exit, no lock while
       the phase error exceeds LOCK_THRESHOLD plus 0.5 ns, the phase within 2 ns ten exchange periods
       after the exit, one link change and no step
   * - servo_holdover_exit_short
     - As servo_holdover_exit_link0, with link 1 back within 16 exchange periods of its own last
       exchange. The servo may leave holdover only after link 1 has passed an exchange
   * - servo_outliers
     - Locked as in servo_acquire and settled on the track gains, then 256 exchanges with queueing
       spikes of 200 to 500 ns on 5% of the frames of each path, so about one exchange in ten. No
       exchange may pass whose spikes raise its delay by more than DELAY_MARGIN plus 20 ns (for the
       timestamp noise) above the least raised exchange of its window. RMS phase error within 0.5 ns,
       phase change per exchange within 0.3 ns, no step and no unlock. A single accepted 100 ns offset
       would move the phase by about 1.1 ns in one exchange at the slew limit and unlock the servo
   * - servo_preferred_start
     - Both links down at reset, link 1 preferred and 20 ns below link 0. Link 0 comes up four frames
       first and the servo steps on it. Link 1 must be active within 34 exchanges, with one link
       change, one step and no unlock. The change comes during the frequency estimate, so the phase
       at lock must lie within the bias ramp's reach of link 0 (plus 2 ns), and once locked the
       phase change per exchange is bounded as in servo_failover
   * - servo_preferred_return
     - As servo_failover, then link 0 resumes and must be active again within 30 frame periods, and
       then PREFERRED_LINK is written to 1 while both links are up. Three link changes, no step,
       holdover or unlock, and the failover bounds on phase and correction throughout
   * - servo_resume
     - Preferred link down at start, frequency estimate off. Holdover and return of the same link,
       then servo disabled and enabled again, then a 10 ppm frequency step that must unlock. No
       failover, one step, lock again each time
   * - servo_stress
     - servo_acquire on link 0 with 200 ns of asymmetry registered to match and the server 20 ppm
       fast. The slew limit may act on at most one update in 20 while locked
   * - servo_stress_reset
     - The same with the register reset values of the servo. SLEW_LIMIT (2^17) lies below the
       proportional term's response to timestamp noise at KP_ACQUIRE 2 and KP_TRACK 4, so the limit
       acts on about half the updates and the phase swings by about 15 ns. This test fails until the
       reset values change
   * - tlink_loopback
     - Client frames looped back with random phases, a flipped, a dropped and a repeated bit, reset
       in mid-frame, then server frames with CRC, type and cut-short errors, link up, down after
       DOWN_FRAMES and up again, fields and time of day, then a disabled link
