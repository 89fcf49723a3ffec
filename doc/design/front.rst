Timebase
========

ftr_tbase holds the timestamp NCO, the per-channel symbol and minislot strobes, the channel anchors with
their rate switches, and the server that converts a timestamp to a fractional sample index. All of it
runs on clk. Anchors, pending switches with their floors, the last installed boundary and the profile in
effect are kept in flops, about 300 bits per channel. The modules of the unit are listed below. ftr_tbase itself only connects them.

.. list-table:: Timebase modules
   :header-rows: 1
   :widths: 22 12 66

   * - Module
     - Instances
     - Function
   * - ftr_tbase_nco
     - 1
     - Timestamp NCO, jump total, ts.now, ts.jump and ts.epoch
   * - ftr_tbase_strobe
     - 1
     - Symbol and minislot strobes
   * - ftr_tbase_core
     - 3
     - Conversion of a time in NCO time to a 32.13 sample index, for grants, sync beats and rate
       requests
   * - ftr_tbase_grant
     - 1
     - Grant start and calibration in NCO time, response channel
   * - ftr_tbase_sync
     - 1
     - Sync beat stamps, boundary, predicted index, confirmation on a pending or installed switch
       index, and the decision to write an anchor
   * - ftr_tbase_anchor
     - 1
     - Anchor tables, rate boundaries, pending switches with their floor, install and shift across a
       jump, boundaries moved on or dropped after a jump, the last installed boundary, anchor events

NCO and timestamp
-----------------

The NCO holds tick[31:0], the residue r in [0, 75) and the 40-bit fine phase as the
specification describes, and it never jumps. Commanded jumps are summed into a 32.16 jump total that is
added at the output, so ts.now is the NCO time plus the jump total. The fraction table floor(r x 65536 /
75) is a constant computed at elaboration. Because the table entry and the top 16 fine bits each
truncate by less than one LSB while the time advances by at least 1,600 LSB per cycle, the output never
steps backwards.

No stage of the timebase holds more than one carry chain of 32 bits. The 48-bit sums are split at
the fraction or at the top of a narrow operand, and the upper part is chosen from values formed in
parallel (the tick plus 1 or 2 for the NCO and the output sum, the jump total as a tick and a negated
fraction for subtractions from whole ticks, and plus or minus one above the calibration and latency
fields).

The timing of the ftr_ts_if outputs is given below.

.. list-table:: Timestamp timing
   :header-rows: 1

   * - Event
     - Timing
   * - NCO state to ts.now
     - 3 cycles (fraction sum, jump total sum, output register)
   * - nco.step in cycle n
     - ts.now includes the step from cycle n + 3
   * - ts.jump, ts.jump_amount
     - High for one cycle, in the first cycle whose ts.now includes the step
   * - ts.epoch
     - Increments in the cycle of ts.jump
   * - sym_strobe, minislot_strobe
     - Registered with ts.now, high in the cycle whose ts.now crossed the multiple

Only nco.step moves the timestamp. A software jump reaches the timebase through the servo, which also
settles a software jump that meets a servo step. After a clk reset the timestamp restarts at zero and
free-runs until a jump. Sync beats are taken from the first one after the reset, whether or not a jump
has been applied, and a later jump moves the anchors and pending switches they set like any other.

Anchors
-------

Every anchor (n, B, k) is stored with B in NCO time, which is the actual time minus the jump total.
A jump therefore moves every anchor in the cycle it is applied, and so does an anchor that is still in
the sync pipeline, because its B was converted with the jump total of its own stamp.

A pending rate switch is the exception. Its boundary keeps its tick value, so after ts.jump every
pending switch whose boundary has not been reached moves back in NCO time by the whole number of
current-rate samples nearest to J, but never past its floor. The floor lies pend_slack ticks before
the boundary, as req_slack gave it, and is fixed in NCO time like the burst before it. The sample
counts and tick shifts for k = 1 to 6 are registered from ts.jump_amount. In the cycle after ts.jump
each such switch is marked due, in the next the shift is compared with pend_slack, and in the third
the boundary, index, install time and slack all move by the shift, or by the whole slack where the
shift would pass the floor. Each stage has one 32-bit carry chain. A request that was converted to
NCO time before the jump is written unshifted and marked due, so it takes the same steps. A request
that arrives with ts.jump was planned in the old scale, so it is converted with the jump total of
the cycle before and marked as well.

The floor follows the jump only when the timestamp before the jump had reached req_open, the
opening tick of the grant ahead of the boundary. Before that tick the floor keeps its tick like the
boundary, so the shift is not limited and pend_slack is left as it was.

Three more stages then compare each shifted switch with the NCO time of the cycle of ts.jump. The
first forms the tick distances to that time plus NOTICE and from it, with the fraction compares
beside them. The second decides. A boundary at or before the jump is moved on by the distance to
NOTICE past it, rounded up to the grid of the larger rate, and a boundary more than HORIZON
samples of the new rate ahead is dropped. The third applies the move to the boundary, index,
install time and slack, or clears the switch and pulses rate.switch_dropped for the grant unit.
No switch of the channel is installed from the jump until the last of these stages.

A sync beat reaches the timebase two cycles after its port cycle. The timebase keeps ts.now and the jump
total of the last two cycles, so the stamp T is the timestamp of the port cycle. The check takes seven
cycles: T - LATENCY_c, the nearest multiple of 2^S (a tie rounds up), conversion to NCO time,
idx(B) from the anchor in force at B, rounding to the nearest sample, then the compare and the write.
A beat whose index equals the switch index of a pending rate switch, or rate.boundary_index while
boundary_recent is set, confirms the switch and changes nothing, because the first new-rate sample
lies on the rate boundary and not on a multiple of 2^S. A SYNC_SHIFT of 31 is taken as 30.

anchor.change reports every anchor write and every rate request, one channel per cycle. Changes that
meet in one cycle are flagged per channel and reported on following cycles in channel order.
anchor.slip reports a re-anchor of a valid anchor that has a rate, in the cycle after the write.

Conversion server
-----------------

The server accepts one request per cycle and answers 5 cycles later, in order, with the request's
channel. The stages are listed below.

.. list-table:: Conversion stages
   :header-rows: 1

   * - Cycle
     - Operation
   * - 1
     - t_start minus the jump total (NCO time), in 32.16, and CALIBRATION_c selected
   * - 2
     - t plus CALIBRATION_c / 256
   * - 3
     - t - B for the current and the pending anchor
   * - 4
     - Choice of anchor, arithmetic shift right by k + 2
   * - 5
     - Sum with n x 8192, registered as the response

The index is floor(n x 8192 + (t - B) x 8192 / 2^(k-1)) modulo 2^45, with t - B read as a signed 32.16
difference, so the result is exact across the 2^32 wrap. A time at or after the boundary of a pending
switch is converted with the pending anchor. resp_anchored is low when the channel has no valid anchor,
and resp_index is then not meaningful. Two further copies of stages 3 to 5 serve the sync check and the
rate requests, so neither takes a slot from the grant unit.

Rate switches
-------------

A channel has no rate after a clk reset (k_now reads 0, and no symbol strobe is given). Its sync beats
still set the anchor, but without a rate nothing can be predicted, so every sync beat rewrites it and no
slip is counted. Conversions on such a channel answer with resp_anchored low.

A request on rate.req_* is converted like a sync beat and written five cycles later. On a channel whose
anchor is usable, the request becomes a pending switch. Its anchor takes idx(boundary) rounded to the
nearest sample as n, the boundary as B and req_k as k, switch_index is that same n, and coef_next is
req_coef_set. On any other channel the request takes effect at once. It sets k_now and coef_now, and an
anchor taken before the first request keeps its n and B and gets the new rate.

The symbol strobe takes the pending rate at the boundary itself, in the cycle whose ts.now crosses
it, because the rate in effect changes there. A per-channel flag, registered beside the output
timestamp, records that NCO time has reached the pending boundary and selects the pending k for the
strobe until installation. A pending switch is installed once NCO time has passed the boundary plus
LATENCY_c plus 4 ticks. One
channel is examined per cycle, so installation is at most CHANNELS cycles later. By then every old-rate
sample has passed coefficient selection in the matched filter. Installation makes the pending anchor
current and copies the rate and coefficient set into k_now and coef_now. It changes no conversion of a
time at or after the boundary and raises no change event. A new request for a channel with a pending
switch replaces it.

Installation also copies the switch index into rate.boundary_index and sets rate.boundary_recent,
which the grant unit uses to cut every later window at the boundary. The install scan clears
boundary_recent once NCO time lies 2^29 ticks (BOUNDARY_EXPIRY_BIT) past the install time with no
switch pending, before a modular index compare against it could wrap. The checker asserts that no
pending switch lies before its floor and that a switch written without a jump's shift lies ahead of
NCO time.

Sample front end
================

ftr_ingest takes the sample port, numbers each channel's samples and writes the filtered samples into the
rings, and ftr_mf filters every beat in between. One beat per cycle flows through both, in any channel
order, and nothing stalls it.

Sample port
-----------

s_sample_tready is rst_n itself, so a beat in the first cycle after reset is taken. The beat is
registered, numbered from its channel's 32-bit counter and sent to the matched filter as a raw beat. A
beat with sync set is sent to the timebase in the same cycle. A beat whose channel is CHANNELS or more
is dropped and pulses level.stray.

The fixed delays of the front end are listed below.

.. list-table:: Front-end delays
   :header-rows: 1

   * - Path
     - Cycles
   * - Port beat to raw beat and sync beat
     - 2
   * - Raw beat to filtered beat
     - 8
   * - Filtered beat to level.write_index
     - 3
   * - Ring read request accepted to response
     - 4

Rings
-----

Each channel has a ring of RING_SAMPLES filtered samples, stored as 1,152 words of two samples. Word m
holds samples 2m (bits 31:0) and 2m + 1 (bits 63:32), each as {Q, I}. The rings sit in four single-port
banks chosen by channel[1:0], and channel c takes address word x (CHANNELS / 4) + c / 4 in its bank. At
CHANNELS = 32 a bank is 9,216 x 64 bits (36 macro tiles).

A filtered beat is written two cycles after it arrives. An even sample waits in the channel's staging
register, and an odd sample writes the word together with the staged one. level.write_index counts the
samples written or staged, and it advances one cycle after the write.

Lane 0 (ring0) reads the even channels from banks 0 and 2, and lane 1 (ring1) the odd channels from
banks 1 and 3, so the lanes never meet. A lane takes at most one request per cycle. The rules of the
read port are given below.

.. list-table:: Ring read port
   :header-rows: 1

   * - Item
     - Rule
   * - req_ready
     - Low when, and only when, the filtered beat in the same cycle has an odd index and the requested channel's
       bank (req_channel[1:0] equal to the beat's channel[1:0]), because its word write two cycles later
       takes the bank. The request is held until it is accepted
   * - resp_valid
     - 4 cycles after acceptance, in request order
   * - resp_data
     - Word m = req_index / 2, with sample 2m in resp_data[0] and sample 2m + 1 in resp_data[1]
   * - resp_ok
     - Applies to sample s = req_index only. It is high when 0 < write_index - s < RING_SAMPLES -
       RING_GUARD (2,240), with the write index of the accept cycle, and s has been written since reset
   * - Other sample of the word
     - Valid when it passes the same rule
   * - level.overflow
     - One pulse per accepted read with write_index - s of 2,240 or more

A read of a sample whose pair is not complete returns the staged sample, so staging adds no latency. The
guard covers the two samples that can be written between acceptance and the bank read. Overflow events
of the two lanes pass through a four-entry queue each, and the fuller queue is drained first. A
queue that is full drops its event, which only affects the overflow statistic.

Matched filter
--------------

The filter computes y(n) = sum over j = 0 to 16 of h(j) x(n - j) for I and Q, with h(j) equal to coefficient
abs(j - 8) of the channel's set. The output is (y + 2^13) >> 14, saturated to 16 bits. The filtered beat
keeps the channel, sync flag and index of its raw beat. The group delay of 8 samples is left in the data.

The pipeline stages are listed below.

.. list-table:: Matched-filter stages
   :header-rows: 1

   * - Cycle
     - Operation
   * - 0
     - Coefficient set choice, context read
   * - 1
     - History with bypass, context write-back, symmetric pre-add (17 bits)
   * - 2
     - 18 multiplies of 17 x 16 bits
   * - 3 to 6
     - Adder tree, 9 to 5 to 3 to 2 to 1
   * - 7
     - Rounding and saturation
   * - 8
     - Filtered beat

The set is coef_next when switch_pending is high and the beat's index minus switch_index, read as signed,
is zero or more, and coef_now otherwise, taken in the cycle of the raw beat.

Each channel's last 16 samples are held in a 512-bit context row of a one-read one-write RAM. A beat
reads its row in its own cycle and writes the new history one cycle later. When the next beat is of
the same channel it would read the old row, so it takes the history from a bypass register instead.
Context valid bits sit in reset flops, and a row that has not been written since reset reads as zero.

Verification
------------

The unit tests of the timebase, the matched filter and the front end run on fixed seeds with their
checkers bound, with the unit under test started from random state. Each compares the outputs with a
behavioural model written from the specification. They are run with ``make sim TEST=<name>``, and all of
them pass. The tests are listed below.

.. list-table:: Front-end unit tests
   :header-rows: 1

   * - Test
     - Checks
   * - tbase_nco
     - 400,000 cycles, every cycle against the exact rational NCO, corrections at both limits
   * - tbase_jump
     - Positive, negative and fractional jumps near the wrap, jump and epoch timing
   * - tbase_strobe
     - Symbol strobes at every k and minislot strobes at every M, through the wrap and a jump
   * - tbase_conv
     - A sync beat before the first jump on a channel without a rate, 2,800 conversions across the
       2^32 wrap, slips and kept anchors, sync beats at -3 to +3 cycles from a jump
   * - tbase_rate
     - Rate switches up and down, switch index, pending conversions, confirmation and installation
   * - tbase_strobe_rate
     - Switches between every pair of rates on anchored channels, a fractional jump with switches
       pending, strobes checked every cycle against the rate in effect at each boundary
   * - tbase_floor
     - Pending switches whose floors lie 0, 40 and 5,000 ticks behind the boundary and one without a
       floor, through jumps of +1,000 and -500.5 ticks. Strobes, switch indices and the installed
       boundary index follow the model
   * - tbase_left_behind
     - Switches 300 ticks ahead, one with a floor 2,000 ticks back, left behind by a jump of
       +1,000.25 ticks. Each moves on to NOTICE past the jump's timestamp on the grid of both
       rates, installs at its new index, and its first new-rate sample confirms it without a slip
   * - tbase_floor_open
     - As tbase_floor, with the opening tick of the grant ahead after the jump on two channels. Their
       boundaries move by the whole jump and keep their slack, and the other two stop at the floor
   * - tbase_sync_install
     - Sync beats with a slip, on the boundary and on time timed so that a switch install falls on
       every stage of the beat's pipeline. No beat is lost, and n_R stays the planned index
   * - tbase_sync_slip, tbase_sync_slip_jump
     - Slips of -3 to +2 samples of the earlier anchor while a switch is pending, alone and around
       jumps that shift or leave the switches behind. n_R moves with each slip, the boundary's beat
       confirms it, and one slip is counted
   * - tbase_sync_slip_request, tbase_sync_slip_train
     - A slip in each stage of a rate request's conversion, and slips on eight channels in
       consecutive cycles around a jump that leaves their switches behind. Every pending n_R carries
       its slip
   * - tbase_sync_free
     - Sync beats on a timestamp that never jumps. Every channel is anchored by its first beat,
       conversions follow the anchors, beats on the grid keep them and misplaced beats slip them.
       Switches are confirmed and installed, and the first jump then moves the anchors and shifts the
       switches still pending
   * - tbase_drop
     - A jump of -26,384 ticks drops the switches to k = 2, which then lie past the horizon, with a
       pulse on rate.switch_dropped, and keeps the switch to k = 6
   * - tbase_reset
     - clk reset in mid-traffic, a conversion in the first cycle after it, a fresh start
   * - mf_random
     - Random samples with saturation, any channel order, same channel in consecutive cycles
   * - mf_switch
     - Coefficient sets switched at random switch indices
   * - mf_reset
     - Reset in mid-traffic, histories restart from zero
   * - ingest_ring
     - Both lanes at full load, staging bypass, write priority, overflow and not-yet-written rules
   * - ingest_reset
     - Reset in mid-traffic, tready low only in reset, a beat in the first cycle after reset
   * - ingest_reduced
     - CHANNELS = 4, one channel per bank, stray channel numbers
   * - front_rate
     - Timebase, ingest and filter together, a channelizer model switching four channels at their
       rate boundaries across the 2^32 wrap, filtered samples and conversions against the true
       sample instants, no slip
