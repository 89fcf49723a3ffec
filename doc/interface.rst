==================================
Fafe-TR Interface Specification
==================================

.. sectnum::

Fafe-TR locks a 10.24 MHz timestamp to a headend timing server over one of two timing links and times
every granted QPSK-preamble burst of up to 32 upstream channels. This document defines what is seen at
the ports and registers. It is the reference for the testbench and the reference model. Where the RTL and
this document disagree, this document decides which one is fixed.

Conventions
===========

A tick is one period of the 10.24 MHz headend reference (97.65625 ns). Timestamps are unsigned 32.16
fixed point in ticks and wrap at 2^32 ticks. A channel at rate k (1 to 6) runs at 10.24 MHz / 2^k
symbols per second, so a symbol lasts 2^k ticks. Every channel is sampled at 2 samples per symbol, so a
sample lasts 2^(k-1) ticks. Signed fields are two's complement. Differences of timestamps and sample
indices are taken modulo 2^32 and read as signed, so no interval of interest may exceed 2^31 ticks or
samples.

Sample indices count the samples of one channel from the first sample after the end of a clk reset,
starting at zero. Fractional sample indices are unsigned 32.13 fixed point (1/8192 sample).

Clocks and resets
=================

The block has two clock domains.

.. list-table:: Clock domains
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset
     - Contents
   * - clk
     - 384 MHz, 75/2 of the 10.24 MHz reference, phase-locked to it
     - rst_n, synchronous, active low
     - every unit, the timing links and every stream port
   * - pclk
     - up to 100 MHz, asynchronous to clk
     - presetn, synchronous, active low
     - the pclk side of the APB bridge only

One clk cycle lasts exactly 2/75 tick. The reset of each domain can be asserted alone, at any time,
for at least one cycle of its own clock. Section `Resets of one domain`_ gives the outcome.

Ports
=====

The top level, ftr_top, has the parameters CHANNELS (32, or 4 in the reduced build) and LINKS (1 or 2).
Its ports are listed below. Every port except the APB port is synchronous to clk.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - clk, rst_n
     - in
     - 1
     - Core clock and its reset
   * - pclk, presetn
     - in
     - 1
     - APB clock and its reset
   * - link_rx_strobe
     - in
     - LINKS
     - Receive bit strobe per link, one bit per strobe
   * - link_rx_bit
     - in
     - LINKS
     - Receive bit, valid with the strobe
   * - link_rx_phase
     - in
     - 6 x LINKS
     - Sub-cycle phase of the received bit edge, valid with the strobe (link l at bits 6l+5:6l)
   * - link_tx_strobe
     - in
     - LINKS
     - Transmit bit strobe per link from the line transceiver
   * - link_tx_bit
     - out
     - LINKS
     - Transmit bit, taken by the transceiver at each strobe
   * - link_tx_phase
     - in
     - 6 x LINKS
     - Sub-cycle phase of the transmitted bit edge, valid with the strobe
   * - s_sample_tvalid, s_sample_tready
     - in, out
     - 1
     - Sample stream handshake
   * - s_sample_tdata
     - in
     - 32
     - {Q[15:0], I[15:0]}, signed
   * - s_sample_tuser
     - in
     - 6
     - {sync, channel[4:0]}
   * - s_grant_tvalid, s_grant_tready
     - in, out
     - 1
     - Grant stream handshake
   * - s_grant_tdata
     - in
     - 96
     - Grant descriptor (section `Grants`_)
   * - m_sym_tvalid, m_sym_tready
     - out, in
     - 1
     - Soft symbol stream handshake
   * - m_sym_tdata
     - out
     - 32
     - {Q[15:0], I[15:0]} soft symbol, signed Q2.13
   * - m_sym_tuser
     - out
     - 25
     - {first, channel[7:0], tag[15:0]}
   * - m_sym_tlast
     - out
     - 1
     - Last symbol of a burst
   * - m_rpt_tvalid, m_rpt_tready
     - out, in
     - 1
     - Report stream handshake
   * - m_rpt_tdata
     - out
     - 128
     - Report record (section `Reports`_)
   * - ts_tick, ts_frac
     - out
     - 32, 16
     - Timestamp, 32.16 ticks
   * - sym_strobe
     - out
     - CHANNELS
     - Symbol strobe per channel
   * - minislot_strobe
     - out
     - CHANNELS
     - Minislot strobe per channel
   * - ts_locked, ts_holdover, ts_active_link
     - out
     - 1
     - Servo status
   * - irq
     - out
     - 1
     - Interrupt, level, clk domain
   * - psel, penable, pwrite, paddr[15:0], pwdata[31:0], pstrb[3:0], pprot[2:0]
     - in
     - 
     - APB4 requester signals, pclk domain
   * - prdata[31:0], pready, pslverr
     - out
     - 
     - APB4 completer signals, pclk domain

Every stream port follows AXI4-Stream. A transfer takes place in a cycle in which both tvalid and tready
are high. Outputs hold tvalid and their data until the transfer.

Timestamp
=========

The timestamp is kept as a whole tick count, a residue r in 1/75 tick and a 40-bit fine phase in
2^-40 tick. Every clk cycle r advances by 2 with a carry into the tick count at 75, and the fine phase
adds the servo's signed 32-bit correction with a carry into the tick count. The nominal rate is therefore
exactly 2/75 tick per cycle, and the correction trims it by up to about 7% in steps of 2^-40 tick per
cycle (0.034 ppb). ts_frac is the sum of floor(r x 65536 / 75) and the top 16 bits of the fine phase,
with its carry into ts_tick.

With the servo disabled and no correction, ts_tick advances by exactly 2 x N / 75 ticks over N cycles,
with no drift over any number of wraps. The timestamp never decreases except on a jump. A jump adds a
signed 32.16 amount in one cycle. Jumps are made only by the servo's step threshold or by a software jump
command (register JUMP_CMD).

sym_strobe[c] is high for one cycle in each cycle in which the timestamp crosses a multiple of 2^k ticks,
where k is the rate in effect on channel c. A channel without a rate has no symbol strobe.
minislot_strobe[c] is high in each cycle in which it crosses a
multiple of 2^(6+M) ticks, where M is the channel's MINISLOT_SHIFT field. A crossing made by a jump does
not pulse the strobes. No strobe pulses in the cycle in which a jump is applied.

Timing links
============

Bit interface
-------------

Each link carries 20.48 Mbit/s, one bit per strobe, 18.75 clk cycles per bit on average. The line
transceiver owns the bit timing in both directions. On receive it presents each bit with link_rx_strobe
high for one cycle. On transmit it raises link_tx_strobe for one cycle per bit and takes link_tx_bit in
that cycle, after which the block presents the next bit. With each strobe the transceiver gives the
6-bit phase of the bit edge. The edge lies phase/64 of a cycle after the start of the strobe cycle.

The stamp of an event is the timestamp of its strobe cycle plus phase x 2/(75 x 64) tick, rounded to
1/65536 tick.

Frame format
------------

Frames are sent MSB first in every field. Between frames the line carries idle fill, alternating bits
starting with 0. Every frame starts with the 32-bit delimiter 0x1ACFFC1D. The delimiter instant is the
edge of the delimiter's last bit, and its stamp is the frame's time stamp. An 8-bit type, the body and a
CRC-32 follow. The CRC covers the type and the body. It uses the polynomial 0x04C11DB7 with initial value
0xFFFFFFFF, no reflection and no final inversion, MSB first (the CRC of the ASCII string "123456789" is
0x0376E6E7).

The server frame is sent by the timing server once per 16 us. Its fields are listed below in order of
transmission.

.. list-table:: Server frame (type 0x01, 240 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - delimiter
     - 32
     - 0x1ACFFC1D
   * - type
     - 8
     - 0x01
   * - status
     - 8
     - bit 0 echo valid, bit 1 server traceable, others zero
   * - seq
     - 16
     - Sequence number of the client frame being answered
   * - t1
     - 48
     - Server time of this frame's delimiter instant, 32.16 ticks
   * - t4
     - 48
     - Server time of the answered client frame's delimiter instant, 32.16 ticks
   * - tod
     - 48
     - Time of day, seconds
   * - crc
     - 32
     - CRC-32 over type to tod

The client frame is sent by the block once every 6,144 clk cycles (16 us) on each enabled link, with a
sequence number that increases by one per frame and wraps at 2^16. A disabled link holds link_tx_bit at
0 and restarts its sequence number at 0 when enabled.

.. list-table:: Client frame (type 0x02, 96 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - delimiter
     - 32
     - 0x1ACFFC1D
   * - type
     - 8
     - 0x02
   * - status
     - 8
     - bit 0 locked, others zero
   * - seq
     - 16
     - Sequence number
   * - crc
     - 32
     - CRC-32 over type to seq

A received frame with a CRC error, an unknown type, or a delimiter that breaks into it is dropped and
counted (LINK_CRC_ERRORS, LINK_FRAMING_ERRORS). A link is up after 2 consecutive good server frames and
down after DOWN_FRAMES frame periods (16 us each) without a good server frame, counted in LINK_MISSING.
The first missing period is counted 768 cycles after the expected frame, because the server's frame
spacing varies by up to one bit. A good client-type frame is counted as a good frame but neither raises
an exchange nor brings the link up.

Exchanges
---------

An exchange pairs a server frame (t1 in the frame, t2 its receive stamp) with the client frame whose
sequence number it echoes (t3 its transmit stamp, t4 in the server frame). The block keeps the last 16
transmit stamps by sequence number. An echo with the echo-valid bit clear, of a sequence number not
sent among the last 16, or of one already used, is dropped. So is an exchange whose t3 and t2 lie in
different jump epochs (a jump came between them).

.. math::

   \mathrm{offset} = \frac{(t_2 - t_1) - (t_4 - t_3) - \mathrm{asymmetry}}{2}, \qquad
   \mathrm{delay} = \frac{(t_2 - t_1) + (t_4 - t_3)}{2}

Both are signed 32.16 ticks. The asymmetry register holds the forward (server to client) minus the
reverse path delay. The minimum filter passes an exchange only if its delay is at most the minimum delay
of the last 16 exchanges, itself included, plus DELAY_MARGIN. A positive offset means that the local
timestamp is ahead of the server.

Servo
-----

The servo updates once per passed exchange of the active link. Its behaviour at the ports is as follows.

- With SERVO_ENABLE clear the correction is zero and the timestamp free-runs.
- If the magnitude of the offset exceeds STEP_THRESHOLD, the servo jumps the timestamp by -offset. It makes no further step
  until 16 clean exchanges have passed, and the minimum filters restart after each jump.
- It then estimates the frequency error over the largest power of two of exchanges not above
  FREQ_EXCHANGES (none below 2), and closes a PI loop with the acquire gains. Lock is judged on the
  filtered offset (an average of weight 1/16, less any failover bias). When it has stayed below
  LOCK_THRESHOLD for LOCK_EXCHANGES exchanges, ts_locked rises and the gains step towards the track
  gains by one shift every 32 updates. ts_locked falls if the filtered offset later exceeds
  4 x LOCK_THRESHOLD.
- Within the 16 exchanges after a jump, an exchange beyond STEP_THRESHOLD is skipped rather than fed to
  the loop.
- The change of the correction per update is limited to SLEW_LIMIT.
- When the active link goes down the servo holds the last averaged frequency (ts_holdover high). If the
  other link is up it fails over to it (ts_active_link changes).
- A link's filtered offset is current when the link has passed an exchange in the last 16 exchange
  periods, and a link is current when it is up and its offset is current. The filtered offset restarts
  from the next passed exchange when the link comes up and at every jump, and the link is settled once
  8 exchanges have passed since then.
- The servo uses PREFERRED_LINK whenever both links are up and the preferred link is current and
  settled. Before its first exchange it takes the
  preferred link as soon as that link is current. The first exchange can come from the other link
  while the preferred link is not yet current, and the return below then follows. While the active
  link is the other one and is up, the servo returns to the preferred link within 32 clk cycles of
  the preferred link being current and settled. This also holds after PREFERRED_LINK is written while
  the servo runs. A write with only one link up changes nothing until the other link is current
  and settled.
- A failover or a return adds the difference of the two filtered offsets (new link minus old link) to
  the bias, which then ramps to zero by 3 x SLEW_LIMIT / 2^18 per update, so neither phase nor
  frequency steps. Where the old link's offset is not current the bias is cleared instead. After
  holdover no bias is latched, whichever link ends it, and the measured offset is removed through the
  loop. Each change of the active link after the first exchange raises the FAILOVER event. A change
  that has started completes even if the new link goes down within its three cycles, and the servo
  then fails back in the next idle cycle with a second FAILOVER event.

The targets are lock within 512 exchanges from a 20 ppm frequency error and a 1 us offset, then an RMS
phase error of at most 0.5 ns over 1,024 exchanges, with 2 ns RMS noise on the server's timestamps and
50 us of cable.

Samples
=======

The channelizer presents the samples of all channels interleaved, at most one per cycle. s_sample_tready
is high in every cycle in which clk is out of reset, so the input is never backpressured. A beat with a
channel number of CHANNELS or more is dropped and counted (STRAY_SAMPLES). Each channel's samples must
arrive in order. The rate of channel c is set by its grants (section `Rate changes`_).

The channelizer raises sync on a sample whose sampling instant is a multiple of 2^S ticks, where S is
SYNC_SHIFT (5 to 30). It raises it again on the first sample after a rate change.

Anchors
-------

Each channel has an anchor (n, B, k): a sample index n, the timestamp B of that sample's instant, and the
rate k. The mapping from a time t to a fractional sample index is

.. math::

   \mathrm{idx}(t) = n + \frac{t - B}{2^{k-1}}

with t - B read as a signed 32-bit tick difference. On a sync beat of channel c, with sample index n
presented when the timestamp is T, the boundary B is the multiple of 2^S nearest to T - LATENCY_c (the
channel's channelizer latency, 16.8 ticks). If the channel has a valid anchor and idx(B) equals n, nothing
changes. Otherwise the anchor becomes (n, B, k) and, if it was valid, a sync slip is counted. An anchor
is valid from the first sync beat after a clk reset until the next clk reset. A jump of J adds J to every
anchor's B in the same cycle. A jump that is not a multiple of 2^S ticks therefore moves every valid
anchor off the channelizer's sync grid, so the next sync beat of each anchored channel counts a slip,
also at the first jump after a clk reset. Before a channel has a rate, a sync beat sets its anchor and counts no slip.

A sync beat whose index is the first new-rate sample n_R of a pending rate boundary, or of the last
installed one, changes nothing and counts no slip. That sample lies on the boundary, which need not be
a multiple of 2^S, and the anchor at the boundary is set by the rate change (section `Rate changes`_).

A sync beat whose B lies at or after a pending rate boundary is taken against the anchor that the
boundary sets, and any other beat against the anchor in effect before it. This holds whether or not
the switch has been installed when the beat arrives, so no beat is lost at an installation. A beat
that does not confirm the boundary moves that anchor and counts one slip. n_R is the index that the
new anchor holds when the switch is installed, so it takes the index of such a beat only if the beat
comes first. For a beat presented within two ticks of the installation instant (boundary plus
LATENCY_c plus 4 ticks) the order is free. A beat taken against the earlier anchor that comes after
the installation is counted as a slip where it differs and moves no anchor.

A beat taken against the earlier anchor that moves it while a switch is pending also moves n_R by
n - idx(B), with idx(B) taken before the move and rounded to the nearest sample (a tie rounded up).
The first new-rate sample then confirms the boundary at its slipped index. n_R moves in the same way
where the beat comes while the rate request is still being converted, and where slips of several
channels come in consecutive cycles around a jump.

A jump changes the time scale in which the ticks of queued grants are read. A grant whose search
window opened before the jump keeps its window, its deadline and its burst on the same samples. A grant
whose window opens after the jump is read in the new scale, its minislot included. The window of a
grant opens at the latest of these instants:

- its acceptance;
- the close of its predecessor's window (section `Report latency`_), or the predecessor's report when
  that grant was reported at once;
- its opening time, when ts_tick reaches t_start - pre x 2^(k-1) - 256 ticks (pre in samples);
- for a grant with a rate boundary, the installation of its rate switch, when ts_tick reaches the
  boundary plus LATENCY_c plus 4 ticks.

The window opens within 64 ticks after the latest of these instants, so a jump in that band may find
the window open or not, and the outcome is free. Section `Rate changes`_ gives the rule for rate
boundaries and for the latest end of the previous grant across a jump.

Grants
======

The MAC sends one grant per burst. The descriptor fields are given below.

.. list-table:: Grant descriptor (s_grant_tdata)
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 15:0
     - tag
     - Returned in the report and the symbol stream
   * - 31:16
     - length
     - Burst length in symbols, preamble included, 1 or more
   * - 63:32
     - minislot
     - Start minislot
   * - 71:64
     - channel
     - Channel, below CHANNELS
   * - 75:72
     - profile
     - Burst profile, 0 to 15
   * - 77:76
     - class
     - 0 data, 1 periodic ranging, 2 initial ranging, 3 reserved (invalid)
   * - 90:80
     - window
     - Initial-ranging window W in symbols, 1 to 1,024 (other classes ignore it)
   * - 95:91, 79:78
     - 
     - Zero

A grant is accepted when its channel's queue (16 entries) has room. Otherwise s_grant_tready is low until
an entry of that channel frees, which blocks grants of every channel. Each accepted grant yields exactly
one report. Reports of one channel leave in grant order. The order between channels is free.

Expected position
-----------------

The expected start of a burst is t_start = (minislot << (6 + M)) mod 2^32 ticks. Its expected sample
index is

.. math::

   x = \mathrm{idx}(t_\mathrm{start} + \mathrm{CALIBRATION}_c / 256)

in 32.13, where CALIBRATION_c is the channel's signed receive-path calibration in 1/256 tick. x is the
sample index at which the centre of the first preamble symbol is expected. A burst that arrives d ticks
late is reported with offset d.

Search window
-------------

The search window is the half-open range of preamble start instants [x - pre, x + post) in samples.
For data and periodic ranging pre and post are the profile's WINDOW_PRE and WINDOW_POST in symbols,
times 2. A data window with WINDOW_PRE and WINDOW_POST zero has no position. Its burst is demodulated
at x with found clear and no energy set.
For initial ranging they are W samples each, so the window is W symbols wide and centred on
x. The correlator searches the positions [ceil(x - pre) + 8, ceil(x + post) + 8) in filtered-sample
indices, because the matched filter delays the preamble by 8 samples.

Windows of one channel must not overlap. A window that would overlap its predecessor's is started at
the predecessor's window end. Such a window opens at its predecessor's close, when its first position
has passed, so it is reported late.
A window must also not reach back across the last rate boundary
installed on its channel before it opens, whose first new-rate sample has the index n_R (section `Rate
changes`_). A boundary still pending when a window opens does not bound it. Positions below
n_R + 8 are not searched, so the first position is raised to n_R + 8 where it lies below. A grant whose
window is cut in this way has out of window set in its report. When the cut leaves no position, the
grant is reported late at once with no symbols.

A grant with a channel of CHANNELS or more is queued and reported on channel number modulo CHANNELS,
and its report carries the channel number modulo CHANNELS, not the grant's. A grant is reported at
once, in order, with no symbols, in these cases:

.. list-table:: Grants reported without a burst
   :header-rows: 1

   * - Case
     - Flag
   * - Class 3, length zero, channel out of range, profile rate outside 1 to 6, profile preamble length
       zero, or an initial-ranging window of zero or over 1,024 symbols
     - invalid
   * - Channel without a valid anchor when the grant reaches the head of the window queue, or, for a
       grant whose decision waits for its window to open, when it opens
     - unanchored
   * - Earliest window start, t_start - pre x 2^(k-1) ticks at the grant's own rate, more than
       62 x 2^(k-1) ticks behind ts_tick when the grant is taken for rate planning
     - late
   * - Rate boundary of the grant less than PLAN_LEAD (64 ticks) ahead of ts_tick when the grant is
       taken for rate planning
     - late
   * - First window position can no longer be searched: the first position plus 62 is below the
       channel's write index plus 8 when the window would open
     - late
   * - No window position left above the channel's latest rate boundary (n_R + 8)
     - late
   * - Earliest window start more than HORIZON x 2^(k-1) ticks ahead of ts_tick when the grant is
       taken for rate planning
     - early
   * - First window position more than HORIZON samples above the channel's write index when the
       window would open, which for a grant with a rate boundary is after its own switch is installed
     - early

The write index of a channel is the count of its samples written to its ring. It trails the sample
port by the samples of the channel taken in the last 14 cycles, which is at most one sample at the
channel's rate.

Where several cases apply, the flag of the first one in the table is reported. A flag from rate
planning and the cases found at the head are taken together in this order. A grant is taken for
rate planning after its acceptance, after the earlier grants of its channel, and after the
installation of a rate switch pending on its channel (boundary plus LATENCY_c plus 4 ticks). This
happens within 64 ticks of the latest of these events, so the outcome of a grant whose earliest window
start or rate boundary lies within 64 ticks of a limit tested at rate planning is free. A grant that
is late or early when taken for rate planning is reported with that flag when it reaches the head of
the window queue, even if its window has come within reach by then. A grant reported at once leaves in
its channel's report order, with no latency bound of its own.

Deadline
--------

Each grant has a deadline, t_start + (post/2 + length + 40) x 2^k ticks + DEADLINE_MARGIN, with post in
samples, so even a one-symbol grant's last window position is searched before it. A window still open at the deadline is closed with the positions searched so far.

The deadline limits the wait for samples that have not arrived, and nothing else. When the demodulator
reaches a symbol at or after the deadline and the samples that the symbol needs have not all been
received, that symbol and every later symbol of the burst are emitted as zero, and the report has
truncated and deadline set. Samples that have been received and are still in the ring are demodulated
however late the demodulator reaches them. A stall of the symbol or report port delays the demodulator
but not the samples, so it can truncate a burst only through a ring overrun, which sets truncated
without deadline. A grant whose channel stops delivering samples is still reported, and its queue still
drains.

The deadline is taken in the time scale in effect when the grant's window opens. A jump of J after that
adds J to it in the cycle in which the jump is applied to the anchors, so the deadline stays on the same
samples as the window and the burst, through the search and the demodulation alike. A deadline is
reached at most one tick after the timestamp reaches it, and never before.

Rate changes
------------

The profile in effect on a channel (rate k and coefficient set) changes at a rate boundary, never at a
queue event. The channelizer must switch at the same boundary and flag the first new-rate sample with
sync. The block derives the later grant's anchor from the boundary: idx(boundary) under the earlier
anchor becomes n, and the boundary becomes B. This n is n_R, the index that bounds the later windows
of the channel (section `Search window`_). The later grant's expected index x is always taken with the
new anchor, also where t_start lies before the boundary. The boundary keeps the burst positions of
each rate apart, but the matched filter and the interpolator of a symbol next to it can still reach
across it, and such a symbol is emitted as zero (section `Symbols at a rate boundary`_).

Boundary of a grant
~~~~~~~~~~~~~~~~~~~

Boundaries lie on the grid of multiples of 2^(m-1) ticks, where m is the larger of the two rates, so
every boundary is a sample instant of both. For grant B after grant A with another rate or coefficient
set, where A is the last earlier grant of the channel that took part in rate changes, m = max(kA, kB)
and these instants are used:

- A's latest possible burst end e_A, the instant of sample x_A + post_A + 2 x length_A in A's ticks;
- B's earliest window start s_B, the instant of sample x_B - pre_B;
- t_acc, ts_tick in the cycle in which B was accepted.

Both e_A and s_B are expected positions and carry CALIBRATION_c / 256. From them the block forms the
floor F, the first grid point at or after e_A, the cap C, the last grid point at or before s_B, the
midpoint M, the first grid point at or after e_A + (s_B - e_A) / 2 with a signed difference, and the notice point N, the first grid
point at or after t_acc + NOTICE, where NOTICE is 128 ticks. The boundary is

.. math::

   \mathrm{boundary} = \max\left(F,\ \min(M, C),\ N\right)

with the instants compared as signed differences. B's boundary therefore never lies before A's latest
possible end, and it cuts B's window only where F or N lies after s_B. t_acc is seen at the grant
port, so a channelizer that is told of the grant by the MAC computes the same boundary. NOTICE covers
the 64 ticks within which a grant is taken for rate planning and PLAN_LEAD, so a grant planned at once
is never late for its boundary, and it gives the channelizer 12.5 us of notice.

A grant takes its rate and coefficient set from its profile when it is accepted (section
`Registers`_). After a clk reset a channel has no rate until its first valid grant reaches the rate
planning, which is within 64 ticks of its acceptance. That grant's rate is applied to the channel's
anchor as it stands, so the channelizer must already run at that rate. Its coefficient set is used by
the matched filter from the rate planning on, so a window that needs samples filtered within 64 ticks
of the acceptance may see either set. A later
grant B with another rate or coefficient set and no earlier grant that took part has the boundary
max(C, N), where m is the larger of kB and the rate in effect. Such a boundary has no floor across a
jump (section `Boundaries and jumps`_).

An invalid grant, and a grant that is late or early when taken for rate planning (section `Search
window`_), takes no part in rate changes. It has no boundary, and the next grant's boundary is placed
from the last grant of the channel before it that took part. A grant that turns late or early only at
the head of the window queue keeps the boundary planned for it. A channel without a rate still takes
the rate and coefficient set of its first valid grant at once when that grant is late or early.

A is no earlier grant that took part for B when t_acc of B lies more than 2^30 ticks after e_A, with
e_A read in the time scale in effect when B is taken for rate planning. B is then compared with the rate
and coefficient set in effect. t_acc keeps its tick value across a jump, like t_start, and the
expiry is judged from t_acc and e_A alone, so it never depends on when B is planned. The block also
drops a kept grant once ts_tick passes its e_A by 1.5 x 2^30 ticks, so a gap of 2^31 ticks or more,
whose signed difference would wrap, never counts as recent.

Boundaries and jumps
~~~~~~~~~~~~~~~~~~~~

A's opening tick o_A is t_A - pre_A x 2^(kA-1) - 256 ticks, the earliest instant at which its window
can open (section `Anchors`_). Until ts_tick reaches o_A, e_A and the floor F keep their tick values
across a jump, because A's window is then read in the new scale. From o_A on, or from A's rate
planning if that is later, e_A is fixed on the channel's samples, and a jump of J moves it and F with
the anchors, by J rounded up to a whole tick. A jump within one tick of o_A, or within 64 ticks of
A's planning when that comes after o_A, may find e_A in either form. A grant with a rate
boundary that is taken for rate planning within 64 ticks of a jump may be reported late, as if its
boundary lay less than PLAN_LEAD ahead, and then takes no part in rate changes.

A boundary is reached when ts_tick reaches it. From then on it moves with the anchors. A boundary
that has not been reached when a jump of J is made keeps its tick value up to a fraction of a sample,
because the later grant's window opens after the boundary is installed (section `Anchors`_) and is
read in the new scale. Against the anchor in effect, at rate k, the boundary moves back by the whole
number of samples nearest to J / 2^(k-1), a tie rounded up. Its tick value therefore changes by
J minus that number of samples, at most half a sample, and it is kept exactly when J is a multiple of
2^(k-1) ticks. The boundary never moves before its floor F as it was when B was planned, which moves
with the anchors like A's burst. A jump that would move the boundary before F places it on F. A burst
whose window has opened therefore keeps its rate and coefficient set up to its latest possible end.
Before o_A the floor keeps its tick like the boundary, so it does not stop the move.

The jump is then checked against the boundary as moved, with t_J the timestamp in the first cycle
whose timestamp includes the jump. These cases apply in order:

- A boundary at or before t_J (left behind) is moved later by the least multiple of 2^(m-1) ticks that
  places it at or after t_J + NOTICE. The channelizer must switch there.
- A boundary more than HORIZON x 2^(kB-1) ticks after t_J is dropped. The channel keeps the rate and
  coefficient set in effect, B is reported early, and the next grant finds no earlier grant that took
  part. Whole ticks are compared, so a boundary within one tick of the limit may be kept or dropped.
- Any other boundary stays where the move left it.

A boundary that is left behind or dropped has no sample that the channelizer has already produced at
the new rate, and a backward jump never holds a channel's planning for longer than the horizon.

Bursts and symbols
==================

Every sample passes the matched filter, a symmetric 17-tap FIR at 2 samples per symbol. Its 9 unique
coefficients c0 (centre tap) to c8 come from the coefficient set in effect on the channel, as signed
Q1.14 values. The filtered sample is

.. math::

   y_n = \mathrm{sat}_{16}\left(\left(c_0 x_{n-8} + \sum_{j=1}^{8} c_j (x_{n-8-j} + x_{n-8+j}) + 2^{13}\right) \gg 14\right)

computed on I and Q alone, where x_n is the sample with index n. The filtered sample y_n carries the
index n of the newest sample it uses, so it is centred on x_(n-8). This group delay of 8 samples is a
constant of the ranging arithmetic, and correlator positions and peak indices count in filtered-sample
indices. Samples before the first sample after a clk reset count as zero.

Every grant not reported at once is demodulated. Its preamble is searched in the window. A correlator
position p correlates the 32 reference symbols (the profile's preamble from PRE_OFFSET) with the matched
filter outputs p, p+2, ..., p+62. The best position above the threshold is taken. A second position above
the collision threshold at least 4 samples outside the main peak sets collision suspected, and the
stronger peak is used. A best position at the first or last searched position of the window sets out of window.
If no position exceeds the threshold, or the window energy stays below ENERGY_THR, found is clear and the
burst is demodulated at the expected position x.

The best position p is refined by a parabola through the squared correlation magnitudes m(p-1), m(p)
and m(p+1), whether or not the two neighbours exceed the threshold. With d = 2 m(p) - m(p-1) - m(p+1),
the refinement is 0.5 (m(p+1) - m(p-1)) / d sample. Its magnitude is rounded to the nearest 1/8192
sample, halves upward, and the result is limited to -4096 to 4095 in 1/8192 sample. When d is zero or
negative, which happens when a neighbour under the threshold is larger than m(p), the refinement is
the limit toward the larger neighbour (4095 when m(p+1) > m(p-1), -4096 when m(p-1) > m(p+1)) and zero
when the neighbours are equal. A best position at a window edge has a refinement of zero.

The burst then emits exactly length symbols on m_sym, in order, the first with first set and the last
with tlast set. Symbols of different channels interleave. Bursts of one channel do not interleave on
m_sym. A symbol whose samples were overwritten in the
ring before they were read, or had not arrived when the demodulator reached it after the deadline
(section `Deadline`_), is emitted as zero and the report has truncated set. Symbols are corrected in timing and carrier phase and scaled to the unit constellation in
Q2.13 (8192 is 1.0, so a QPSK point lies at (+-5793, +-5793)).

Symbols at a rate boundary
--------------------------

A symbol is computed only from raw samples of its own burst's rate segment. The instant t of a symbol
is its position in filtered-sample indices. The symbol is interpolated between y_n and y_(n+1) with
n = floor(t), and its pulse is centred on raw sample t - 8. The first symbol's instant t0 is the
refined peak when the preamble was found and x + 8 otherwise, and the timing loop places every later
symbol about 2 samples after the one before it.

The interpolator reads the filtered samples listed below, and y_n uses the raw samples n - 16 to n.
The read span of a symbol is the range of raw samples in the last column. Symbols are counted from 0
at the burst's first symbol, and PRE_LENGTH is the profile's, not limited by the grant length.

.. list-table:: Read span of a symbol with n = floor(t)
   :header-rows: 1

   * - Symbol
     - Filtered samples
     - Raw samples
   * - Symbol i with i + 1 < PRE_LENGTH, whose timing derivative enters the ranging sums
     - y_(n-4) to y_(n+5)
     - n - 20 to n + 5
   * - Every other symbol
     - y_(n-2) to y_(n+3)
     - n - 18 to n + 3

Before the burst's symbols are emitted, its first M symbols are interpolated once at the instants
t0 + 2i, i = 0 to M - 1, for the start estimates of timing and carrier. M is 2 min(floor(L' / 2), 16)
with L' = min(PRE_LENGTH, length), and 1 where L' is below 2. These estimate symbols are not emitted
and have the read spans of the table, with i their own index.

A burst has two limits, given as the index n_R of a boundary of its channel (section `Rate
changes`_). Every boundary counts, also one that changes only the coefficient set. The lower limit L
is the boundary that installed the rate and coefficient set of the burst's own grant, and the upper limit U is the channel's next boundary after it, where the
channelizer switches after any move by a jump. A side has no limit where there is no such boundary,
because no boundary was installed since the clk reset, the next grant keeps the rate and coefficient
set, or its boundary was dropped. A symbol whose read span runs from raw sample a to raw sample b is
computed normally when L <= a and b < U. Otherwise it is emitted as zero, and the report has
truncated and boundary set. The two limits act differently on the symbols that follow:

- A symbol zeroed at U is followed by zeros up to the end of the burst, whatever their instants.
- At L only the symbols that fail the rule are zeroed. These are the first symbols of the burst.
- Estimate symbols are checked one by one, at either limit, and their zeroing does not carry over
  to the emitted symbols.

When an estimate symbol or an emitted symbol with i < L' is zeroed at a limit, the report has out of
window set as well, because its offset, cfo, power and mer were taken over zeroed symbols. These four
fields are not bounded in such a report. Where an estimate symbol was zeroed, the soft values of the
burst's other symbols are not bounded either, because they are corrected with the timing, gain and
phase of the start estimates.

The demodulator judges the rule on its own instants, which the timing loop places a fraction of a
sample away from those of a reference receiver. A symbol whose span ends within one sample of a
limit may therefore be zeroed or not. For a symbol with the raw span n - c to n + d from the table, a
reference model must expect the following, and the flags follow the symbols:

.. list-table:: Zeroing at the limits, for instant t
   :header-rows: 1

   * - Instant
     - Symbol
   * - t < L + c - 1, or t >= U - d + 1
     - Zero
   * - L + c + 1 <= t < U - d - 1
     - Not zeroed for a boundary
   * - Otherwise
     - Either

Reports
=======

Each report is one 128-bit beat.

.. list-table:: Report record (m_rpt_tdata)
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 15:0
     - tag
     - The grant's tag
   * - 23:16
     - channel
     - The grant's channel modulo CHANNELS
   * - 39:24
     - flags
     - See the flag table
   * - 63:40
     - offset
     - Signed ranging offset in 1/256 tick
   * - 79:64
     - cfo
     - Signed carrier frequency offset in 2^-20 cycles per symbol
   * - 95:80
     - power
     - Mean of I^2 + Q^2 of the on-time matched-filter interpolants over the preamble, divided by 2^16,
       saturated
   * - 111:96
     - mer
     - Preamble MER in 1/256 dB, 10 log10(N / E) saturated to 0 and 65535, with E the sum of
       abs(y - c)^2 over the N counted preamble symbols on the unit constellation (see below)
   * - 127:112
     - 
     - Zero

.. list-table:: Report flags
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - found
     - The preamble was found in the window
   * - 1
     - no energy
     - The window energy stayed below ENERGY_THR
   * - 2
     - out of window
     - The peak lies at a window edge, the offset saturated, the window was cut at a rate boundary, or
       a preamble or estimate symbol was zeroed at a rate boundary
   * - 3
     - collision
     - A second peak was seen (section `Bursts and symbols`_)
   * - 4
     - truncated
     - At least one symbol was emitted as zero
   * - 5
     - late
     - Reported at once, window already passed
   * - 6
     - early
     - Reported at once, window beyond the horizon
   * - 7
     - unanchored
     - Reported at once, channel not anchored
   * - 8
     - invalid
     - Reported at once, descriptor invalid
   * - 9
     - deadline
     - Samples of the burst had not arrived when they were needed after the deadline
   * - 10
     - boundary
     - A symbol needed samples across a rate boundary (section `Symbols at a rate boundary`_)
   * - 15:11
     - 
     - Zero

The counted preamble symbols of a burst are its first L' = min(PRE_LENGTH, length) symbols, less any
emitted as zero. c is the known preamble symbol and y the symbol's on-time interpolant, the cubic
interpolant of the filtered samples at the symbol's instant, derotated and scaled by the carrier
phase, frequency and gain estimated from the first M preamble symbols (section `Symbols at a rate
boundary`_). From symbol M on, a preamble's derotation is also tracked against its known symbols.
The mer field takes log2 N and log2 E each from the leading one and the five bits below it, through a
32-entry table of log2(1 + i/32), so it lies within 0.14 dB of the exact 10 log10(N / E).

The offset is the arrival minus the expected position. With a the estimated sample index of the first
preamble symbol's centre (32.13), offset = ((a - x) << (k - 1)) >>> 5 in 1/256 tick, saturated to signed
24 bits, in which case out of window is set. cfo, power and mer are zero when found is clear.

Report latency
--------------

The last sample of a burst is the received sample 8 after the instant of its last symbol, where the
received pulse of that symbol ends within the matched filter's span. A burst that arrives late in its
window is counted from its own last sample. The window's close is the cycle in which raw sample
ceil(x + post) + 8 - 1 + 62 is presented, the last sample that the last window position needs. The
bounds below hold with the symbol and report ports ready. A stall on either port adds its length.

The latency of each grant shape is listed below. Full load is the requirements' load of one grant per
72 symbols on every channel. At k = 1 a minislot is 32 symbols, so a channel's grants can't start 72
symbols apart, and full load spaces them by guards of 0, 0, 0 and 32 symbols in turn. This keeps the
grant rate and symbol load of 8-symbol guards and includes back-to-back grants.

.. list-table:: Report latency
   :header-rows: 1
   :widths: 44 56

   * - Grant
     - The report leaves within
   * - Full load: all 32 channels at k = 1, 64-symbol data grants spaced by guards of 0, 0, 0 and 32
       symbols in turn, windows of plus or minus 4 symbols, 32-symbol preambles
     - 512 cycles of the burst's last sample
   * - Data or periodic ranging of at least PRE_LENGTH symbols, k = 1 or 2, any other load
     - the later of the window's close plus T_close and 512 cycles after the burst's last sample
   * - Data or periodic ranging of at least PRE_LENGTH symbols, k >= 3
     - the later of the window's close plus T_close and 150 x 2^(k-1) + 170 cycles after the burst's
       last sample, because the last symbol needs ring samples up to four samples past it
   * - Initial ranging, and any grant shorter than PRE_LENGTH
     - the later of the window's close plus T_close and the bound of the two rows above for its k,
       except that a grant shorter than PRE_LENGTH at k >= 3 has the later of the window's close plus
       T_close plus 1 cycle and 225 x 2^(k-1) + 170 cycles after the burst's last sample. Its last
       symbol is a preamble symbol whose read span runs to five samples past it, and a burst on a
       sample instant is read as far as a burst just past that instant, whose last sample is one
       later

T_close is computed from the grant and its lane as follows:

    T_close = 120 + r (M + max(F - 1, 0)) + 22 (length - max(F - 1, 0)) + W + 170 cycles, r = max(3, 1.15 n)

with L' = min(PRE_LENGTH, length), M = 2 min(floor(L' / 2), 16), and F = L' for a burst found with
PRE_LENGTH >= 2 or not found at all (F = 0 otherwise). W is 30 cycles for a found burst with F >= 2
and length > F, and 0 otherwise. n is the number of channels of the grant's lane with a grant in
progress at its window's close, the grant itself included, where a grant is in progress from its
window's close until its report leaves. n = 16 gives a bound for any load. The 120 cycles are the job
accept with the first prefetch, the estimate with the start offset, and the prefetch after the start
pass. 22 cycles is the loop round trip, W is the wait of the first symbol after the preamble for the
second carrier estimate, and 170 covers the datapath, the summary, the ranging arithmetic and up to 31
reports queued ahead.

At full load the report leaves within 378 cycles of the burst's last sample (load_aligned, make test).
The measured latency of the other shapes is listed in doc/known_issues.rst where it misses 512 cycles
after the last sample.

Verification bounds
-------------------

The reference model and the RTL are compared as follows. Counts, order per channel, tags and flags must
match exactly. The other fields must lie within these bounds, for bursts of 500 to 7,000 RMS per axis
at the sample port. The model's float receiver searches and refines each burst on the samples narrowed
by PDET_SHIFT, as the correlator does, and demodulates the float samples.

.. list-table:: Bounds on report and symbol values
   :header-rows: 1

   * - Quantity
     - Bound
   * - offset, single burst, Es/N0 of 20 dB or more, found
     - within 0.05 symbol of the true offset
   * - offset, 2,000 bursts at Es/N0 = 10 dB, roll-off 0.25, 32-symbol preamble
     - RMS error at most 0.025 symbol and at most 1.25 times the model's RMS error
   * - cfo, Es/N0 of 20 dB or more, 32 or more preamble symbols sent
     - within 2^-10 cycles per symbol (a burst that sends fewer preamble symbols has no cfo bound)
   * - power
     - within 0.5 dB of the model
   * - mer, model MER from 10 to 30 dB
     - within 1 dB of the model
   * - soft symbols of a burst that a row of the e0 table covers, Es/N0 of 60 dB or more, data loop
       at its reset gains, data not tracked by ELD or MELD
     - within 0.1 of the unit constellation point
   * - soft symbols of a burst that a row of the e0 table covers, against the model's float receiver
       on the same samples, Es/N0 of 30 dB or more and below 60 dB, or of 60 dB or more with a
       data-loop gain above its reset value
     - within 0.03 of the model's soft value (246 in Q2.13)
   * - RMS distance of the N soft symbols of a burst that a row of the e0 table covers from their
       unit constellation points, Es/N0 of 30 dB or more and below 60 dB, or of 30 dB or more for a
       burst whose data ELD or MELD track
     - at most B(N), below

The data-loop gains are KP_DATA and KI_DATA of PROF_LOOP. A field value n gives 2^-n, so a gain is
above its reset value when its field is below the reset field. The data of a burst are tracked by ELD
or MELD when its profile's DETECTOR is ELD or MELD, its MODULATION is BPSK or QPSK and its grant is
longer than PRE_LENGTH.

A tracking detector's self-noise moves the loop's timing off the true instants by an amount that depends
on the data, and a raised data-loop gain moves it further. With MELD this takes single data symbols past
0.1 at the reset gains. On bursts of 110 to 120 symbols at 60 dB, with profile 0 at its reset values
except for DETECTOR, MODULATION and the detector's DETECTOR_GAIN, MELD puts a data symbol past 0.1 in 5
of 256 QPSK bursts and in 61 of 256 BPSK bursts (up to 0.145 and 0.204), and the float receiver puts the
same symbols as far off (0.144 and 0.204, make soft-sweep). ELD comes to 0.098 there and the float
receiver to 0.097. The 0.1 bound therefore holds only for data that ZCD, MZCD or MMD track, and only at
the reset gains. A burst whose data ELD or MELD track is held to B(N) at every Es/N0 from 30 dB up, and
at a raised gain every soft symbol is also held against the float receiver on the same samples, as below
60 dB.

Below 60 dB a bound on single noisy symbols can't be met even by an ideal receiver. At 30 dB the noise
alone puts a soft symbol more than 0.1 from its point with probability exp(-10), once in 22,026
symbols. Each burst is therefore held to a bound on its RMS error instead. After the receiver's unit
gain the noise has the variance sigma^2 = 10^(-Es/N0 / 10) per complex symbol, so the mean square of
the noise over N symbols is sigma^2 chi^2(2N) / 2N. The receiver's own error, whose RMS over a
noise-free burst is at most e0, adds at most e0 to the RMS of the sum whatever its correlation with
the noise. The bound is::

   B(N) = e0 + sigma sqrt(q(N))
   q(N) = (1 - 1/(9N) + z / (3 sqrt(N)))^3
   z    = 4.753, the standard normal quantile of 10^-6

q(N) is the Wilson-Hilferty form of the 10^-6 upper quantile of chi^2(2N) / 2N, so a burst of an
ideal receiver fails the bound with a probability of about 10^-6. It lies at most 1.5 percent above
the exact quantile for N of 8 or more. e0 bounds the noise-free RMS error of the float receiver over a
burst, at roll-offs 0.25, 0.5 and 1.0, preambles of 32 to 256 symbols, grants of up to 1,024 symbols,
carrier offsets up to 2.5 x 10^-3 cycle per symbol, a KP_DATA of 4 or 5 with the other fields of
PROF_LOOP at reset, and bursts of 500 to 4,096 RMS per axis with PDET_SHIFT at its reset value. It
depends on the burst as listed below. make e0-sweep measured each row over these conditions, at 4,096
RMS per axis and with ARGS="--levels 500,2048" at 500 and 2,048, on three draws of 32 bursts at 16
values of mu for every detector, coefficient set, PRE_LENGTH and KP_DATA, and the largest error of each
row is given in the table. make model-test checks a sample of the rows on noise-free QPSK
and BPSK bursts. BPSK data keep the preamble's frequency estimate, so their error grows with the grant
length, and their rows end at 256 symbols, or 512 where MELD tracks them. Data above QPSK and BPSK data
of longer grants are in no row, and no soft-symbol bound of this section holds them.

.. list-table:: Noise-free error e0 of the float receiver
   :header-rows: 1

   * - Burst
     - e0
     - Largest measured
   * - Grant of PRE_LENGTH symbols or more, QPSK data tracked by ZCD, MZCD or MMD
     - 0.03
     - 0.0271
   * - Grant of PRE_LENGTH symbols or more, QPSK data tracked by ELD or MELD
     - 0.05
     - 0.0486
   * - Grant of PRE_LENGTH to 256 symbols, BPSK data tracked by ZCD, MZCD, MMD or ELD
     - 0.05
     - 0.0485
   * - Grant of PRE_LENGTH to 512 symbols, BPSK data tracked by MELD
     - 0.1
     - 0.0841
   * - Grant shorter than PRE_LENGTH
     - 0.05
     - 0.0370

A case whose bursts fall in more than one row takes the largest e0 of them. The bound at 30 dB is
listed below for the grant lengths of the tests.

.. list-table:: B(N) at Es/N0 = 30 dB
   :header-rows: 1

   * - N
     - q(N)
     - B(N), e0 = 0.03
     - B(N), e0 = 0.05
   * - 21
     - 2.408
     - 0.0791
     - 0.0991
   * - 33
     - 2.060
     - 0.0754
     - 0.0954
   * - 64
     - 1.712
     - 0.0714
     - 0.0914
   * - 96
     - 1.563
     - 0.0695
     - 0.0895
   * - 288
     - 1.306
     - 0.0661
     - 0.0861

Registers
=========

The register map is in the register document (doc/registers.rst), which is part of this specification.
Registers that configure profiles, coefficients and preambles may be written at any time. A grant takes
the rate, coefficient set, WINDOW_PRE and WINDOW_POST of its profile when it is accepted, because its
rate boundary is planned while it is queued. It takes every other profile field and the first 32
symbols of its preamble when its window is decided, at the head of the window queue or, for a grant
that waits there for its window to open, when it opens. A write therefore affects only grants
accepted, or decided, afterwards. A grant accepted while the APB transfer that writes
its profile or its channel's MINISLOT_SHIFT is in progress may take the old or the new value.

Preamble symbols 32 and up of a longer preamble are read from the store when they are demodulated. The
store words that hold them must not be rewritten while a grant of that profile is between the head of
the window queue and its report, or those symbols of that grant take the new values.

Register access time
--------------------

Every APB transfer is answered within 7 pclk cycles plus 46 clk cycles, whatever the traffic at the
other ports. The time is counted from the rising pclk edge that ends the setup phase to the rising pclk
edge at which PREADY is sampled high. It holds for any ratio of the two clocks and for back-to-back
transfers, and covers a synchronizer that resolves one cycle late on each crossing. A transfer that
meets a reset of either domain is excluded (section `Resets of one domain`_). A transfer whose setup
phase ends within 24 pclk cycles plus 24 clk cycles after a reset of either domain ends also waits for
the bridge to recover, and is answered within the sum of the two bounds. The recovery allowance
holds while pclk runs at most twice as fast as clk. With pclk faster than that, a transfer set up in
the first pclk cycles after a clk reset can see the reset for 16 pclk cycles and completes with
PSLVERR and no effect.

The bound is set by a read of a statistics low word, which can wait for up to 31 clk cycles while
events of other channels that were held back for earlier reads are added to the same counter. Every
other transfer is answered within 7 pclk cycles plus 15 clk cycles.

Resets of one domain
====================

A clk reset clears every clk-domain state and every queued grant without reports. During it
s_sample_tready and s_grant_tready are low, every output valid is low and link_tx_bit is held at 0.
After it the timestamp restarts at zero, every anchor is invalid, and the registers hold their reset
values. ts_tick and ts_frac read zero for the first three cycles after a clk reset and then advance by
2/75 tick per cycle.

An APB transfer that meets a clk reset has one of the outcomes below, and its answer tells software
whether it took effect. The clk side sees the reset at the first clk edge with rst_n low.

.. list-table:: APB transfer and clk reset
   :header-rows: 1
   :widths: 40 60

   * - When the clk side sees the reset
     - Outcome
   * - Before the transfer has been passed to the clk domain
     - The transfer waits for the reset to end and is then executed once and answered normally. If the
       reset stays visible to the pclk side for 16 pclk cycles, it completes with PSLVERR and no
       effect
   * - After the transfer has been passed to the clk domain, before it is executed
     - PSLVERR. The transfer is dropped
   * - After the write was executed, at least three pclk cycles before the rising pclk edge at which
       PREADY is sampled
     - PSLVERR. The write is undone by the reset
   * - After the write was executed, less than three pclk cycles before that edge
     - Either as in the row above, or, when the reset reaches the pclk side only after the answer,
       the transfer keeps its normal answer (OKAY for a valid address), its write is undone, and the
       next transfer completes with PSLVERR and is not executed
   * - Less than one pclk cycle after that edge
     - The transfer keeps its answer. The next transfer may complete with PSLVERR and is then not
       executed

Every transfer answered with OKAY has therefore been executed exactly once, and no clk reset seen
before its answer has undone its write unless the next transfer is answered with PSLVERR. A pclk reset between the two transfers cancels the
refusal of the second. The three-cycle bound holds while pclk is slower than clk, and a synchronizer
that resolves late can stretch it by one pclk cycle.

A pclk reset alone aborts the APB transfer in progress. The clk side finishes or drops it without a
partial write and never executes it twice. The clk domain is not affected otherwise.

No port accepts a transfer while the logic behind it is in reset. An access in the first cycle after a
reset ends is served normally, except for the refusal that follows a late clk reset.

Contention and ordering
=======================

Where requests can meet on one resource the outcome is fixed as follows.

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two grants of one channel
     - Reported in grant order
   * - Grants of different channels
     - Report order between channels is free
   * - Sync beat in the cycle of a jump
     - The anchor is computed in the new time scale and is correct
   * - Sync beat, rate switch installation and window opening on one channel
     - The beat is taken as section `Anchors`_ gives, in whichever order it meets the installation.
       The later grant's window is placed only after the installation, so a beat at or after the
       boundary that is presented before the timestamp passes the installation instant places that
       window with the anchor it has moved. A beat presented up to 64 ticks after that instant may
       find the window open, and the window then keeps its positions. Which of the two applies is
       free
   * - Jump while grants are queued
     - A grant whose search window has not opened is placed in the new time scale. Windows open no
       earlier than 256 ticks before t_start - pre x 2^k (pre in symbols), so a jump before then moves
       the window with the anchors. A window already open keeps its sample positions
   * - Software jump and servo step in one cycle
     - The software jump is applied and the servo step is dropped. The servo judges the offset again
       after the 16-exchange hold-off that follows every jump. A servo step that falls due within two
       cycles after a software jump may be applied or dropped
   * - Profile, coefficient or preamble write while a grant using it is queued or in flight
     - Grants past the head of the window queue keep their snapshot, which holds the first 32 preamble
       symbols (section `Registers`_). The coefficient set of a channel changes only at a rate boundary
   * - APB write and hardware update of one status or statistics register
     - The hardware update is applied after the write, so no event is lost. A write-1-to-clear clears only
       the bits written
   * - Two statistics events for one channel counter in one cycle
     - Both are counted
   * - Statistics read and an event on the same counter in every cycle
     - The read takes the counter's slot and is answered within the bound of section `Register access
       time`_. Each event held back for it is added later, so no event is lost or counted twice
