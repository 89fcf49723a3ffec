ftr_pdet searches every open window for the grant's 32-symbol QPSK preamble. One shared pipeline serves
all channels. Every filtered beat updates its channel's sample history, and a beat whose position lies
in its channel's open window completes one correlator position. When the window ends, the best position
is refined by a parabola and one detection record goes back to the grant unit. The unit is split into
the modules below.

.. list-table:: ftr_pdet modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ftr_pdet
     - Sample narrowing, window state, deadline closes, reference and parameter memories
   * - ftr_pdet_hist
     - Sample history rows and the running window energy
   * - ftr_pdet_corr
     - Multiplierless correlation, half sums and squared magnitude
   * - ftr_pdet_track
     - Peak context per channel: best position, neighbours, second peak
   * - ftr_pdet_refine
     - Flags, parabolic refinement through ftr_div, detection record

Samples and history
-------------------

A filtered sample x (16-bit I or Q) is narrowed to s = min(max(x >>> PDET_SHIFT, -128), 127), an
arithmetic shift without rounding. The history holds one row per channel and index parity, 32 samples of
16 bits in each, the newest in the top slot. A beat reads its row, shifts its sample in, drops the
oldest and writes the row back. After the beat with index n the row holds samples n - 62, n - 60, ...,
n, which are the samples of position p = n - 62. Beats of one channel carry consecutive indices,
so a row is never read in the cycle after its own write and the read-modify-write needs no bypass
(assertion a_beat_parity).

The window energy of a row, the sum of I^2 + Q^2 over its 32 samples, is kept as a running sum in a
second memory. Each beat adds the power of the new sample and subtracts the power of the dropped one.
Both memories have a written bit per row in reset flops, and a row never written since reset reads as
zero, so the history and its energy agree from any initial state.

Windows
-------

An open request for channel c stores the beat index of the first position's last sample (start + 62)
and that of the last position (stop + 61). The reference symbols, PEAK_THR, the window start,
ENERGY_THR and COLLISION_THR go into two small memories. The open must be presented at least one
cycle before the beat with index start + 62. A beat presented in the cycle of the open never belongs to
the new window.

A beat of an open window is searched when its position p lies in [start, stop). The window ends when
the beat of position stop - 1 is searched, or when a beat arrives whose position is at or beyond
stop - 1. An open that comes after the beat of position start therefore searches only the positions
of later beats, and one that comes after the window has passed ends it at the next beat with nothing
searched. A close request ends the window early. A close in cycle t keeps
the positions whose beats were presented up to cycle t - 2. When that is the beat of the last position,
the close and the natural end are one close. A close for a channel without an open window is ignored.

Every close needs the peak-context read port at stage 8. A window that ends on a beat uses that beat's
slot. A close request marks its channel pending instead, and the lowest pending channel takes the next
stage 2 slot that carries no beat of an open window, so closes of many channels in the same cycles are
queued and none is lost. At most one window per channel is open, and the next open of a channel must
wait for its detection record.

Correlation
-----------

Reference symbol m is the point (a + jb) with a = 1 - 2 r[2m] and b = 1 - 2 r[2m + 1], r being
open_reference, so each point has magnitude sqrt(2). Position p computes, with s_m the sample p + 2m,

  corr = sum over m = 0..31 of conj(a_m + j b_m) x s_m

as additions and subtractions only, term by term I' = a I + b Q and Q' = a Q - b I. The first half sum
covers m = 0 to 15 and the second m = 16 to 31. The adder tree takes two narrow levels per stage. The
squared magnitude \|corr\|^2 comes from two 15-bit squarers in one stage and their sum in the next.

Detection rules
---------------

Position p is above threshold when \|corr\|^2 x 4 > PEAK_THR x E(p), E(p) being its window energy. With
the sqrt(2) reference this is a normalized correlation \|corr\|^2 / (64 E) above PEAK_THR / 256, which
equals the register's rule with a unit-magnitude reference. The rules below decide the record.

.. list-table:: Detection rules
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - Best position
     - The first position with the largest \|corr\|^2 among the positions above threshold
   * - found
     - A best position exists and its energy is at least ENERGY_THR
   * - no energy
     - No position was searched, or every searched position's energy is below ENERGY_THR
   * - Second peak
     - The largest \|corr\|^2 of any searched position at least 4 positions from the best
   * - collision
     - found, and second x 256 > COLLISION_THR x \|corr\|^2 of the best
   * - Edge
     - The best is the first searched position or the last searched position
   * - out of window
     - found and edge

Peak tracking
-------------

The peak context of a channel is updated at every searched position and read back through a one-cycle
forward, so positions of one channel in consecutive cycles are exact. A new window starts from an
empty context whatever the memory holds. The context holds the fields below (395 bits).

.. list-table:: Peak context
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Content
   * - any, best_valid
     - A position was searched, a best position exists
   * - best_pos, best
     - Best position (offset from start, 11 bits for the 2,048 positions of the widest window) and its
       \|corr\|^2
   * - left, left_valid
     - \|corr\|^2 of the position before the best, and whether it was searched
   * - right, right_pending
     - \|corr\|^2 of the position after the best, and whether it is still to come
   * - second
     - Second-peak magnitude
   * - recent[0..3], early
     - \|corr\|^2 of the last four positions, largest \|corr\|^2 of all older positions
   * - energy, energy_max
     - Energy of the best position, largest energy of the window
   * - corr, first, second half
     - Correlation and half sums of the best position

A new best at q takes max(early, recent[3]) as its second peak, the largest magnitude of all positions up
to q - 4. Later positions at least 4 from the best raise it. The second peak is therefore exact on both
sides of the final best without any search.

Refinement and record
---------------------

For a best position with both neighbours, the fraction is

  refine = 0.5 x (m[+1] - m[-1]) / (2 m[0] - m[-1] - m[+1])

in 1/8192 sample. The divider computes \|m[+1] - m[-1]\| x 4096 / (2 m[0] - m[-1] - m[+1]) with 13
quotient bits and the remainder rounds the result to nearest, halves upwards. The result is limited to
[-4096, 4095]. The neighbours are not held to the peak threshold, so one of them can be larger than
m[0]. Stage 2 therefore forms the denominator at full signed width and flags it when it is not
positive. The divider's answer is then ignored and refine is the limit toward the larger neighbour, or
zero when the neighbours are equal. A saturated quotient takes the same limit. An edge gives
refine = 0.

The record fields are scaled as listed below. A window without a best position reports zero in every
field except no energy and peak_index, which is then the window start.

.. list-table:: Detection record
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Scale
   * - peak_index
     - Raw sample index p of the best position, modulo 2^32
   * - refine
     - Signed, 1/8192 sample, added to peak_index
   * - corr
     - Signed integer correlation of the best position against the sqrt(2) reference points, in
       8-bit sample units. Samples A x u_m x e^(j phi) with unit reference symbols u_m give
       corr = 32 sqrt(2) A e^(j phi), at most 8,192 on each axis
   * - corr_first, corr_second
     - The half sums on the same scale, 16 sqrt(2) A e^(j phi) each
   * - energy
     - Unsigned sum of I^2 + Q^2 of the best position's 32 samples in 8-bit units, 32 A^2, below 2^21
   * - found, no_energy, out_of_window, collision
     - As in the detection rules

Pipeline and latency
--------------------

The stages are listed below. The limit of one 32-bit add or one 16 x 16 multiply per stage holds
everywhere except the output stage, which compares the remainder, adds the rounding bit and limits the
14-bit result.

.. list-table:: ftr_pdet stages
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Narrowed beat registered. History, reference and window offsets read
   * - 2
     - Window check and state update, deadline slot, history row shifted and written back
   * - 3
     - Row registered, terms conj(ref) x s formed, squares of the new and dropped sample
   * - 4 to 6
     - Adder tree to the half sums, sample powers, energy delta
   * - 6, 7
     - Energy read-modify-write. Correlation sum
   * - 7 to 9
     - Squares and \|corr\|^2. PEAK_THR x energy
   * - 8
     - Peak context read
   * - 9
     - Threshold compare, peak context update and write
   * - 10 to 12
     - Final context, flags, collision product, divider operands
   * - 13 to 26
     - ftr_div, 13 quotient bits
   * - 27
     - Rounding and detection record

det_valid is asserted 27 cycles after the cycle in which the window's last beat is on filtered. A
close request that finds a free slot at once gives its record 26 cycles after the request. Records
leave one per cycle at most.

Memories
--------

The memories of ftr_pdet are listed below. All go through ftr_ram_2p, so the 32-channel build maps the
history and the peak context onto two banks of fakeram_256x64 tiles and keeps the rest in flops. Window state
(two 32-bit beat indices and the open, fresh and close-pending flags, which are reset) is held in
flops per channel.

.. list-table:: ftr_pdet memories
   :header-rows: 1
   :widths: 30 22 48

   * - Memory
     - Size
     - Use
   * - History rows
     - 2 x CHANNELS x 512
     - Read at stage 1, written at stage 2
   * - Row energy
     - 2 x CHANNELS x 21
     - Read at stage 5, written at stage 6
   * - Peak context
     - CHANNELS x 396
     - Read at stage 8, written at stage 9
   * - Reference and PEAK_THR
     - CHANNELS x 72
     - Written at the open, read by every beat
   * - Close parameters
     - CHANNELS x 56
     - Start, ENERGY_THR, COLLISION_THR, read at the close

Assertions
----------

ftr_pdet_chk is bound to ftr_pdet and checks the properties below.

.. list-table:: ftr_pdet assertions
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Property
   * - a_one_window, a_det_for_open
     - One record per open, and a record only for a channel with an open request outstanding
   * - a_no_lost_close
     - A closed window yields its record within 8,192 cycles
   * - a_open_channel, a_beat_channel, a_open_length
     - Channels within the build, windows of at most 2,048 positions
   * - a_beat_parity
     - Consecutive beats of one channel alternate index parity
   * - a_det_known, a_refine_range, a_flags
     - Record known, refine in [-4096, 4095], flags consistent
   * - a_open_outstanding, a_pending_closed
     - Window state agrees with the outstanding requests

Verification
------------

The unit testbench dv/unit/pdet/ftr_pdet_tb.sv drives filtered beats and window requests and compares
every record field for field with a behavioural detector that correlates the stored samples directly.
Bursts are raised-cosine shaped (roll-off 0.25). Where the burst position is known, the refined peak
must also lie within a tolerance of it. The parabola through \|corr\|^2 is biased by up to 0.068 sample at
roll-off 0.25, so noise-free fractional bursts are checked to 0.12 sample. ftr_pdet_refine_tb.sv drives
the refinement stage alone with random and exactly tied operands. The tests are listed below.

.. list-table:: ftr_pdet tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - pdet_single
     - Single peaks at integer positions, saturated samples, a window of 2,048 positions (the widest
       initial-ranging window), a window across the 2^32 index wrap
   * - pdet_fraction
     - 32 bursts at fractional positions, refinement within 0.12 sample
   * - pdet_no_energy
     - Silence, weak noise, and data without a preamble
   * - pdet_collision
     - Bursts 20 symbols and more than a preamble apart, 2 and 3 symbols apart in a 16-position
       window, three overlapping preambles, a weak burst after a strong foreign transmission. The
       three overlapping preambles use a reference with an autocorrelation of at most 2 at their
       spacing, and the foreign transmission ends before the weak burst, so the expected flags and
       the peak hold for every seed (seeds 1 to 60 run)
   * - pdet_edge
     - Bursts just before and just after the window
   * - pdet_channels
     - All 32 channels interleaved at one beat per cycle, windows closing in consecutive cycles,
       deadline closes of eight channels together
   * - pdet_rates
     - One channel at one beat per cycle next to a channel at one beat per 64 cycles
   * - pdet_deadline
     - Close requests before any position, on the peak, and one and two cycles after the last beat.
       Opens after the window start and after the window end
   * - pdet_reset
     - Reset with windows open, then new windows whose history must read as zero
   * - pdet_random
     - Random windows of 8 to 2,048 positions, bursts, thresholds, closes and channel order
   * - pdet_refine
     - Refinement and flags with exact ties on every comparison, and neighbours larger than the best
       position (each side, a zero denominator, equal neighbours, a saturated quotient)
