==============================
Fafe-TR Register Map
==============================

.. sectnum::

The registers sit in the clk domain behind an APB4 completer on pclk. The data bus is 32 bits wide and
the address is a 16-bit byte address. Every register is one aligned 32-bit word, so paddr[1:0] and pprot
are ignored. Bits that a table does not list are reserved, read as zero and ignore writes. The C header
sw/ftr_regs.h holds the same map.

Access
======

Each APB transfer crosses into the clk domain on its own and completes with PREADY after the clk side has
executed it. A transfer takes a few pclk and clk cycles, and the number is not fixed. Writes honour
pstrb: a byte whose strobe is low is left as it was, also in write-1-to-clear and command registers.

PSLVERR is returned in the following cases, and the transfer then has no effect:

- the address is not in the map (this includes link 1 when LINKS is 1, channels from CHANNELS upwards,
  the reserved words of each block and offsets 0x34 to 0x3C of a coefficient set);
- a clk reset meets the transfer after it has been passed to the clk domain;
- the clk domain is in reset when the transfer starts and stays in reset for 16 more pclk cycles;
- a clk reset came too late to be answered on the previous transfer.

The interface specification (section Resets of one domain) gives the outcome of each case where a
transfer meets a clk reset, with its cycle bounds. A transfer that starts while the clk domain is
leaving reset waits for it and is served normally, so an access in the first pclk cycle after either
reset ends completes without error unless it follows a late clk reset. A pclk reset aborts the transfer
in progress. The clk side then either completes it or drops it, and never writes part of it or executes
it twice.

A write to a read-only register is ignored and completes without error. A read of a write-only register
returns zero.

Several values are wider than 32 bits and are read as a low and a high word. A read of any low word (a
register whose name ends in _LO, or the low word of a statistics counter) loads the high half of that
value into one shared snapshot register, and a read of any high word returns the snapshot. Software reads the low word first and the high word next, and
the two halves then belong to the same instant.

Address map
===========

The blocks of the map are listed below.

.. list-table:: Address blocks
   :header-rows: 1
   :widths: 22 20 58

   * - Offset
     - Block
     - Content
   * - 0x0000 to 0x003F
     - Block control
     - Identification, control, software jump
   * - 0x0040 to 0x007F
     - Status
     - Servo and link state, timestamp, time of day, servo readings, stray samples
   * - 0x0080 to 0x00FF
     - Interrupts
     - Status and enable
   * - 0x0100 to 0x013F
     - Servo
     - Thresholds, gains and counts
   * - 0x0140 to 0x017F
     - Burst
     - Sync shift, correlator shift, horizon, deadline margin
   * - 0x0200 to 0x023F
     - Links
     - 0x20 bytes per link
   * - 0x0400 to 0x05FF
     - Channels
     - 0x10 bytes per channel
   * - 0x0800 to 0x0BFF
     - Profiles
     - 0x40 bytes per profile, 16 profiles
   * - 0x0C00 to 0x0CFF
     - Coefficients
     - 0x40 bytes per set, 4 sets of 9 coefficients
   * - 0x1000 to 0x10FF
     - Preamble store
     - 64 words of 16 symbols
   * - 0x2000 to 0x27FF
     - Statistics
     - 0x40 bytes per channel, 8 counters of 64 bits

Block control and status
========================

The registers of the first two blocks are listed below. Access is RO (read only), RW (read and write),
WO (write only, reads zero) or W1C (write 1 to clear).

.. list-table:: Block control and status registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ID
     - RO
     - 0x46545231
     - Block identifier ("FTR1")
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in bits 15:0
   * - 0x0008
     - BUILD
     - RO
     - 0x00000220
     - CHANNELS in bits 7:0, LINKS in bits 11:8 (0x00000220 in the full build, 0x00000120 with one
       link, 0x00000204 in the reduced build)
   * - 0x0010
     - CTRL
     - RW
     - 0x00000001
     - See the CTRL field table
   * - 0x0014
     - JUMP_LO
     - RW
     - 0x00000000
     - Software jump amount, bits 31:0 of a signed 32.16 tick value
   * - 0x0018
     - JUMP_HI
     - RW
     - 0x00000000
     - Software jump amount, bits 47:32 in bits 15:0
   * - 0x001C
     - JUMP_CMD
     - WO
     - 0
     - Writing 1 to bit 0 (GO) commands a jump by the amount in JUMP_HI and JUMP_LO
   * - 0x0040
     - STATUS
     - RO
     - 0x00000000
     - See the STATUS field table
   * - 0x0044
     - TS_LO
     - RO
     - live
     - Timestamp bits 31:0, that is tick[15:0] and the 16-bit fraction
   * - 0x0048
     - TS_HI
     - RO
     - live
     - Snapshot, tick[31:16] in bits 15:0
   * - 0x004C
     - TOD_LO
     - RO
     - live
     - Time of day of the active link in seconds, bits 31:0
   * - 0x0050
     - TOD_HI
     - RO
     - live
     - Snapshot, time of day bits 47:32 in bits 15:0
   * - 0x0054
     - OFFSET_LO
     - RO
     - live
     - Last servo offset, signed 32.16 ticks, bits 31:0
   * - 0x0058
     - OFFSET_HI
     - RO
     - live
     - Snapshot, offset bits 47:32 sign-extended to 32 bits
   * - 0x005C
     - DELAY_LO
     - RO
     - live
     - Last path delay, 32.16 ticks, bits 31:0
   * - 0x0060
     - DELAY_HI
     - RO
     - live
     - Snapshot, delay bits 47:32 in bits 15:0
   * - 0x0064
     - CORRECTION
     - RO
     - live
     - Signed NCO correction in 2^-40 tick per cycle
   * - 0x0068
     - STRAY_SAMPLES
     - RO
     - 0x00000000
     - Sample beats dropped for a channel number of CHANNELS or more, wraps at 2^32

The fields of CTRL are listed below.

.. list-table:: CTRL fields
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Bits
     - Field
     - Access
     - Reset
     - Content
   * - 0
     - SERVO_ENABLE
     - RW
     - 1
     - The servo runs. When clear, the correction is zero and the timestamp free-runs
   * - 4
     - PREFERRED_LINK
     - RW
     - 0
     - Link the servo uses when both are up. After a failover, or a write with the servo running,
       the servo returns to it hitlessly once it is current and settled (interface specification,
       section Servo). A write with only one link up takes effect when the other link qualifies
   * - 8
     - STATS_CLEAR
     - WO
     - 0
     - Writing 1 clears every statistics counter and STRAY_SAMPLES

The fields of STATUS are listed below.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Content
   * - 2:0
     - SERVO_STATE
     - 0 free, 1 step, 2 frequency, 3 phase, 4 locked, 5 holdover
   * - 4
     - LOCKED
     - Same as ts_locked
   * - 5
     - HOLDOVER
     - Same as ts_holdover
   * - 8
     - ACTIVE_LINK
     - Same as ts_active_link
   * - 16
     - LINK0_UP
     - Link 0 is up
   * - 17
     - LINK1_UP
     - Link 1 is up, zero when LINKS is 1

The jump amount is added to the timestamp and to every channel anchor in one cycle, a few cycles after
the write of JUMP_CMD. Writing JUMP_LO and JUMP_HI does nothing by itself.

OFFSET and DELAY are those of the last exchange of the active link that passed the minimum filter,
whether or not the servo took it. They also follow the exchanges of PREFERRED_LINK while SERVO_ENABLE
is clear, and are undefined until the first such exchange after a clk reset.

Interrupts
==========

An interrupt bit is set by its event and stays set until software writes 1 to it. irq is high while any
bit is set in both IRQ_STATUS and IRQ_ENABLE. An event in the cycle of a clearing write sets the bit
again, so no event is lost.

.. list-table:: Interrupt registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0080
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - Event bits, see the table below
   * - 0x0084
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - Enable per event bit

The event bits are the same in both registers.

.. list-table:: Interrupt events
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Event
     - Set when
   * - 0
     - LOCK
     - ts_locked rises
   * - 1
     - UNLOCK
     - ts_locked falls
   * - 2
     - HOLDOVER
     - ts_holdover rises
   * - 3
     - FAILOVER
     - The servo changes the active link
   * - 4
     - LINK_DOWN
     - A link that was up goes down
   * - 5
     - JUMP
     - The timestamp jumps, by the servo or by software
   * - 6
     - OVERFLOW
     - A burst loses a sample to a ring overrun
   * - 7
     - SYNC_SLIP
     - A sync beat moves a valid anchor

Servo
=====

The servo registers are listed below. Thresholds and margins are unsigned 16.16 ticks (1/65536 tick),
compared with the magnitude of the signed 32.16 offset or delay. Gains are powers of two, a field value
n giving 2^-n. A write takes effect at the next servo update.

.. list-table:: Servo registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0100
     - STEP_THRESHOLD
     - RW
     - 0x00051EB8
     - Offset beyond which the servo jumps (5.12 ticks, 500 ns)
   * - 0x0104
     - LOCK_THRESHOLD
     - RW
     - 0x0000029F
     - Lock threshold (about 1.0 ns)
   * - 0x0108
     - SLEW_LIMIT
     - RW
     - 0x00200000
     - Largest change of the correction per update, in 2^-40 tick per cycle
   * - 0x010C
     - SERVO_GAINS
     - RW
     - 0x0000D683
     - KP_ACQUIRE in bits 3:0, KI_ACQUIRE in 7:4, KP_TRACK in 11:8, KI_TRACK in 15:12
   * - 0x0110
     - SERVO_COUNTS
     - RW
     - 0x00004040
     - FREQ_EXCHANGES in bits 7:0, LOCK_EXCHANGES in 15:8
   * - 0x0114
     - DELAY_MARGIN
     - RW
     - 0x00000FBB
     - Minimum filter margin (about 6.0 ns)

Burst
=====

The burst registers apply to every channel and are listed below.

.. list-table:: Burst registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0140
     - BURST_CTRL
     - RW
     - 0x0000060A
     - SYNC_SHIFT in bits 4:0 (5 to 30), PDET_SHIFT in bits 10:8
   * - 0x0144
     - HORIZON
     - RW
     - 0x00002000
     - Early limit in samples, bits 15:0
   * - 0x0148
     - DEADLINE_MARGIN
     - RW
     - 0x00000100
     - Deadline margin in ticks, bits 15:0

SYNC_SHIFT is the S of the anchor rule and must match the channelizer, so it is written before samples
flow. A value of 31 is taken as 30, because idx(t) reads t - B as a signed 32-bit difference and a sync
interval of 2^31 ticks would wrap it. PDET_SHIFT is the right shift that takes matched-filter samples to the correlator's 8-bit samples,
with saturation. HORIZON is read when a grant is taken for rate planning and again when it reaches
the head of the window queue. DEADLINE_MARGIN is read at the head.

Links
=====

Link l occupies 0x0200 + 0x20 x l. Its registers are listed below. Counters are 16 bits and wrap.

.. list-table:: Link registers (offset within the link)
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - LINK_CTRL
     - RW
     - 0x00000401
     - ENABLE in bit 0, DOWN_FRAMES in bits 15:8
   * - 0x04
     - LINK_ASYMMETRY
     - RW
     - 0x00000000
     - Forward minus reverse path delay, signed 16.16 ticks
   * - 0x08
     - LINK_STATUS
     - RO
     - 0x00000000
     - UP in bit 0
   * - 0x0C
     - LINK_FRAMES
     - RO
     - 0x00000000
     - Good frames of either type, bits 15:0
   * - 0x10
     - LINK_CRC_ERRORS
     - RO
     - 0x00000000
     - Frames dropped for a CRC error, bits 15:0
   * - 0x14
     - LINK_FRAMING_ERRORS
     - RO
     - 0x00000000
     - Frames dropped for an unknown type or a lost delimiter, bits 15:0
   * - 0x18
     - LINK_MISSING
     - RO
     - 0x00000000
     - Frame periods without a good server frame, bits 15:0

LINK_ASYMMETRY and DOWN_FRAMES are used from the next exchange and the next frame period. Clearing
ENABLE takes the link down.

Channels
========

Channel c occupies 0x0400 + 0x10 x c. Its registers are listed below.

.. list-table:: Channel registers (offset within the channel)
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0
     - CHAN_CTRL
     - RW
     - 0x00000001
     - ENABLE in bit 0, MINISLOT_SHIFT in bits 6:4
   * - 0x4
     - CHAN_LATENCY
     - RW
     - 0x00000000
     - LATENCY, channelizer latency in 16.8 ticks, bits 23:0
   * - 0x8
     - CHAN_CALIBRATION
     - RW
     - 0x00000000
     - CALIBRATION, signed receive-path calibration in 1/256 tick, bits 15:0

LATENCY is used at the next sync beat of the channel. CALIBRATION and MINISLOT_SHIFT are used at the
next conversion of a grant, so they are written before the channel's grants are queued. ENABLE is
stored and has no effect.

Profiles
========

Profile p occupies 0x0800 + 0x40 x p. Its registers are listed below, and offsets 0x24 to 0x3C are
reserved. A grant takes its rate, coefficient set, WINDOW_PRE and WINDOW_POST when it is accepted and
every other field when it reaches the head of the window queue, as the interface specification states
under Registers.

The fields that a grant copies at the head of the window queue are taken in one cycle, but software
writes them one word at a time. A profile whose preamble and ranging constants change together
(PROF_PREAMBLE, PROF_GAINS, PROF_RANGING, PROF_START and the preamble store words that hold its
preamble) is therefore rewritten only while no accepted grant of that profile has yet reached the head
of the window queue. Otherwise a grant can take some of the new words with the old ones.

.. list-table:: Profile registers (offset within the profile)
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - PROF_MODE
     - RW
     - see below
     - K in bits 2:0, MODULATION in 5:4, DETECTOR in 10:8, COEF_SET in 13:12
   * - 0x04
     - PROF_PREAMBLE
     - RW
     - 0x00200000
     - PRE_OFFSET in bits 9:0, PRE_LENGTH in 24:16
   * - 0x08
     - PROF_WINDOW
     - RW
     - 0x00000404
     - WINDOW_PRE in bits 7:0, WINDOW_POST in 15:8, in symbols
   * - 0x0C
     - PROF_DETECT
     - RW
     - 0x80800100
     - ENERGY_THR in bits 15:0, PEAK_THR in 23:16, COLLISION_THR in 31:24
   * - 0x10
     - PROF_LOOP
     - RW
     - 0x00009573
     - KP_PRE in bits 3:0, KI_PRE in 7:4, KP_DATA in 11:8, KI_DATA in 15:12
   * - 0x14
     - PROF_CARRIER
     - RW
     - 0x00000083
     - KC_PHASE in bits 3:0, KC_FREQ in 7:4
   * - 0x18
     - PROF_GAINS
     - RW
     - 0x551F4A5C
     - DETECTOR_GAIN in bits 15:0, RANGE_GAIN in 31:16
   * - 0x1C
     - PROF_RANGING
     - RW
     - 0xFDDE067A
     - RANGE_SLOPE in bits 15:0, RANGE_OFFSET in 31:16
   * - 0x20
     - PROF_START
     - RW
     - 0xFDDE067A
     - START_SLOPE in bits 15:0, START_OFFSET in 31:16

The fields take the following values.

.. list-table:: Profile fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Values
   * - K
     - Symbol rate 10.24 MHz / 2^K, 1 to 6. Reset value (p mod 6) + 1, so profiles 0 to 5 run at K = 1 to 6
   * - MODULATION
     - 0 BPSK, 1 QPSK (reset), 2 16-QAM, 3 64-QAM
   * - DETECTOR
     - 0 ZCD (reset), 1 MZCD, 2 ELD, 3 MELD, 4 MMD
   * - COEF_SET
     - Matched-filter coefficient set, reset 0
   * - PRE_OFFSET, PRE_LENGTH
     - First symbol in the preamble store and preamble length in symbols, 1 to 256. Preamble symbol n
       is store symbol (PRE_OFFSET + n) mod 1,024, so a preamble can run past the end of the store and
       continue at symbol 0. The correlator uses the first 32 symbols. A PRE_LENGTH of 257 to 511 is
       outside the specification. Such a grant is demodulated as any other and reported once with its
       granted symbols, but the verification bounds of doc/interface.rst do not apply to its values
       and symbols
   * - ENERGY_THR
     - No energy is flagged when the best position's window energy is below this value
   * - PEAK_THR
     - A position is above threshold when \|corr\|^2 x 256 exceeds PEAK_THR x energy x 32, with corr
       taken against unit-magnitude reference symbols and energy summed over the same 32 samples
   * - COLLISION_THR
     - A second peak counts when its \|corr\|^2 x 256 exceeds COLLISION_THR x the main peak's \|corr\|^2
   * - Gains
     - Value n gives 2^-n, and 15 turns the term off (an integral gain of 15 gives a first-order loop).
       KP_PRE and KI_PRE act only when PRE_LENGTH is 1. With a longer preamble a found burst holds its
       timing loop over the preamble and loads the ranging estimate after it. KC_PHASE and KC_FREQ also
       set the carrier tracking over a held preamble, within the limits that doc/design/demod.rst gives
       under Held preamble tracking
   * - DETECTOR_GAIN, RANGE_GAIN, RANGE_SLOPE, RANGE_OFFSET, START_SLOPE, START_OFFSET
     - Constants of the pulse and the preamble, see the next section. The reset values hold for
       roll-off 0.25 with coefficient set 0, the ZCD detector and the reset preamble store with
       PRE_OFFSET 0 and PRE_LENGTH 32

Ranging constants
-----------------

The timing loop divides each detector error by the slope of the detector's S-curve, and the
ranging estimator scales the preamble's derivative errors by the curvature of the pulse and
corrects them for the preamble's own intersymbol interference. These quantities depend on the
transmit pulse, the coefficient set and the preamble, so software computes them and writes them
with the profile. The block does not derive them.

The formulas use the combined pulse p(t), which is the transmit root-raised-cosine pulse of the
burst's roll-off followed by the 17-tap matched filter of the profile's coefficient set, with t in
samples and the peak at t = 0. The preamble symbols are a_0 to a_(L-1) of unit magnitude, with
L = PRE_LENGTH, taken from the store from PRE_OFFSET. The last preamble symbol is not used by the
estimator, so the sums over n end at L - 2.

.. list-table:: Ranging constant fields
   :header-rows: 1
   :widths: 18 18 64

   * - Field
     - Format
     - Value
   * - DETECTOR_GAIN
     - unsigned 16-bit
     - round(2^15 x sqrt(2) / (-sigma)), where sigma is the slope at zero offset of the mean error of
       the profile's detector against the timing offset in samples, for random QPSK symbols with
       interpolants normalized to +-1 on each axis. sigma is taken with the block's Farrow
       interpolants and derivative filter on the combined pulse, and is negative for every detector.
       At roll-off 0.25 with coefficient set 0 the values are 19,036 (ZCD), 38,072 (MZCD), 19,034
       (ELD), 39,361 (MELD) and 24,742 (MMD)
   * - RANGE_GAIN
     - unsigned 16-bit
     - round(2^15 / (1.25 x sqrt(2) x (-kappa))), where kappa = p''(0) / p(0) in 1/sample^2
   * - RANGE_SLOPE
     - unsigned, 1/64
     - round(64 x S), where S is the sum over n = 0 to L - 2 and m = 0 to L - 1 of
       Re(conj(a_n) a_m) p''(2(n - m)) / p''(0)
   * - RANGE_OFFSET
     - signed, 1/1024 sample
     - round(1024 x C), where C is the same sum with p'(2(n - m)) in place of p''(2(n - m))
   * - START_SLOPE
     - unsigned, 1/64
     - round(64 x S0), where S0 is S summed over n = 0 to N - 1 only, with N = min(L - 1, 32)
   * - START_OFFSET
     - signed, 1/1024 sample
     - round(1024 x C0), where C0 is C summed over the same n

At reset S is 25.90 and C is -0.533 sample. The nominal values S = L - 1 and C = 0 would move the
estimate of a burst with the reset preamble by up to 0.022 sample. The loop is held over a preamble of
two or more symbols, so the estimate is the loop's start position plus (C - E) / S, where E is the
preamble sum of the per-symbol derivative errors over kappa. At the reset values, rounding
RANGE_OFFSET moves the estimate by less than 2 x 10^-5 sample, and rounding each of the other fields
scales the correction (C - E) / S by less than 3 x 10^-4 of itself. A DETECTOR_GAIN of zero holds
the timing loop.

The start pass that places the held loop sums the derivative errors of the first N preamble symbols
only, so the loop starts at t0 + (C0 - E0) / S0, where t0 is the correlator's refined start and E0 is
the sum of the same N errors. For L of 33 or less N is L - 1, so S0 and C0 equal S and C. The block
then takes them from RANGE_SLOPE and RANGE_OFFSET and ignores PROF_START, which is used from
L = 34 upwards. PROF_START resets to the value of PROF_RANGING.

A grant shorter than PRE_LENGTH sends only its own preamble symbols, so the block does not use
RANGE_SLOPE, RANGE_OFFSET or PROF_START for it. It sums the slope of the symbols sent from the lag
table of the profile's coefficient set, LAG_1 to LAG_8 (section Coefficients), with

    LAG_k = round(16384 x p''(2k) / p''(0)), signed 16-bit

and takes the offset sums of those symbols as 0. doc/design/demod.rst gives the arithmetic under
Grants shorter than the preamble. The lags of a coefficient set depend on the pulse alone, not on the
preamble, so a set and its lags are written together.

Coefficients
============

Coefficient n (0 to 8) of set s is at 0x0C00 + 0x40 x s + 4 x n, a signed Q1.14 value in bits 15:0.
Coefficient 0 is the centre tap and coefficient n multiplies the taps n samples either side of it. The
matched filter uses the registers as they are written, so a set and its lag words are rewritten only
while no channel uses them. The reset values are root-raised-cosine filters of unit energy, listed below.

.. list-table:: Coefficient reset values
   :header-rows: 1
   :widths: 10 10 80

   * - Set
     - Roll-off
     - Coefficients 0 to 8 (decimal)
   * - 0
     - 0.25
     - 12379, 7205, -744, -1973, 615, 757, -435, -212, 246
   * - 1
     - 0.5
     - 13169, 6704, -1229, -869, 492, -174, 35, 124, -117
   * - 2
     - 1.0
     - 14751, 4917, -983, 421, -234, 149, -103, 76, -58
   * - 3
     - 0.25
     - Same as set 0

Lag word j (0 to 3) of set s is at 0x0C24 + 0x40 x s + 4 x j. It holds LAG_(2j + 1) in bits 15:0 and
LAG_(2j + 2) in bits 31:16, the ranging lags of the set's combined pulse (section Ranging constants).
The demodulator reads them while it ranges a grant of the set, so they are rewritten with the
coefficients, while no channel uses the set. Their reset values, for the roll-off of each set, are
listed below.

.. list-table:: Lag reset values
   :header-rows: 1
   :widths: 10 10 80

   * - Set
     - Roll-off
     - LAG_1 to LAG_8 (decimal)
   * - 0
     - 0.25
     - -10140, 2830, -1374, 760, -391, 171, -52, -8
   * - 1
     - 0.5
     - -10281, 2681, -575, -141, 158, -18, -23, -1
   * - 2
     - 1.0
     - -7773, -342, -82, -30, 50, 13, 3, 0
   * - 3
     - 0.25
     - Same as set 0

Preamble store
==============

The store holds 1,024 QPSK symbols. Word w, at 0x1000 + 4 x w, holds symbols 16w to 16w + 15, symbol
16w + j in bits 2j + 1 (Q negative) and 2j (I negative). A symbol value of 0 is +1 + j. A grant copies
its 32 reference symbols when it reaches the head of the window queue.

At reset the store holds the maximum-length sequence of 1 + D^6 + D^7 with its first seven bits set to
one, b(n) = b(n - 6) xor b(n - 7), two bits per symbol with b(2m) the I bit and b(2m + 1) the Q bit of
symbol m. The first two reset words are 0x8A18207F and 0x5F2B9A27.

Statistics
==========

Each channel has eight 64-bit event counters. Counter t of channel c has its low word at
0x2000 + 0x40 x c + 8 x t and its high word 4 bytes above. The counters are read only, wrap at 2^64 and
are cleared by a clk reset and by CTRL.STATS_CLEAR.

.. list-table:: Statistics counters
   :header-rows: 1
   :widths: 10 22 68

   * - t
     - Counter
     - Counts
   * - 0
     - GRANTS
     - Grants accepted at the grant port
   * - 1
     - REPORTS
     - Reports accepted at the report port
   * - 2
     - FOUND
     - Reports with found set
   * - 3
     - NO_ENERGY
     - Reports with no energy set
   * - 4
     - COLLISION
     - Reports with collision set
   * - 5
     - TRUNCATED
     - Reports with truncated set
   * - 6
     - OVERFLOW
     - Ring overrun events
   * - 7
     - SYNC_SLIP
     - Sync beats that moved a valid anchor

Events that occur in the same cycle are all counted. The low-word read returns the count of every event
up to a cycle within the read. It is served even while its counter takes an event in every cycle, and is
answered within the bound of the interface specification (section Register access time). Events in the few cycles before a STATS_CLEAR write takes effect are cleared with the counts.
