The demodulator has two identical lanes, lane 0 for the even channels and lane 1 for the odd ones. A
lane is ftr_interp, ftr_carrier and ftr_ted in a ring: interp issues one symbol, carrier derotates it,
ted forms the timing error and writes the next step back to interp. A channel has at most one symbol in
the ring, so its loop delay is exactly one symbol. ftr_sym_merge joins the symbol streams of both lanes.
The lane modules are listed below.

.. list-table:: Demodulator modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ftr_interp
     - Job accept, channel context, ring prefetch, issue scheduler, loop write-back
   * - ftr_interp_farrow
     - Cubic Farrow for the on-time and mid-symbol points, quintic soft value and quintic
       interpolation of the derivative
   * - ftr_carrier
     - Derotation and gain, decision-directed phase tracking, carrier context
   * - ftr_carrier_start
     - Phase, frequency and gain of a burst from its detection record
   * - ftr_cordic
     - Pipelined CORDIC, vectoring or rotation
   * - ftr_ted
     - Detector context, loop filter, ranging sums, symbol and summary FIFOs
   * - ftr_ted_error
     - ZCD, MZCD, ELD, MELD and MMD errors
   * - ftr_ted_summary
     - Ranging correction, power and MER of a burst
   * - ftr_sym_merge
     - One FIFO per lane and a round-robin merge to the symbol port

Lane interfaces
---------------

Three interfaces close the ring. ftr_farrow_if carries the interpolants and, separately, the job start
to the carrier. ftr_derot_if carries the derotated values and the job to ted. ftr_loop_if carries the
step back to interp together with the credits of ted's output FIFOs. The signals are listed below.

.. list-table:: Lane interface signals
   :header-rows: 1
   :widths: 22 24 54

   * - Interface
     - Signal
     - Meaning
   * - ftr_farrow_if
     - valid, channel
     - One symbol of that channel
   * -
     - first, last, preamble, pre_last
     - Symbol 0, symbol length - 1, symbol index below pre_length, symbol pre_length - 1
   * -
     - zero, flags
     - Samples missing (the values are zero), TRUNCATED and DEADLINE so far
   * -
     - pre_symbol
     - cfg.preamble[pre_offset + n]
   * -
     - on_time, mid, derivative
     - 0.75 y(t), 0.75 y(t - 1) and 0.9375 y'(t), in sample units per sample
   * -
     - soft_symbol
     - 0.75 y(t) from the six quintic nodes, for the symbol output
   * -
     - start_valid, start_ready, start_job
     - Job start, accepted when start_ready is high
   * -
     - started_valid, started_channel
     - Carrier context loaded, the first symbol may issue
   * - ftr_derot_if
     - valid ... pre_symbol
     - As in ftr_farrow_if, four cycles later
   * -
     - soft_symbol
     - Derotated and scaled like on_time, the value sent to the symbol port
   * -
     - on_time, mid, derivative
     - Derotated and scaled, Q2.13 on the unit constellation. The derivative reads 1.25 times its
       unit value
   * -
     - raw, cfo
     - On-time point before derotation, carrier frequency in 2^-20 cycle per symbol
   * -
     - start_valid, start_job
     - The job, one cycle after the carrier took it
   * - ftr_loop_if
     - valid, channel, step
     - Step to the next symbol in samples, unsigned Q8.24, within [1, 3)
   * -
     - symbol_credit, summary_credit
     - One entry left the symbol or summary FIFO

Jobs and the start point
------------------------

interp accepts a job when the channel has no active job and no other start is waiting for the carrier.
A skip job, or a job of length 0, goes to the carrier and ted as a start with skip set. It produces a
summary at once and no symbols. Any other job loads the channel context and starts the carrier
estimate. Its symbols issue only after started_valid.

The start point t0 = base + mu is in the ring's own index, which is the raw index of the filtered beat.
With a detection, t0 = peak_index + refine / 8192. A negative refine lowers the base by one and its low
13 bits become mu. Without one, t0 = x + 8, the expected index plus the MF delay. mu is kept in 24 bits,
and the Farrow uses its top 14.

Prefetch and issue
------------------

Symbol n with base b needs samples b - 4 to b + 5: the cubic nodes b - 1 to b + 2, the mid-symbol nodes
b - 2 to b + 1, the soft value nodes b - 2 to b + 3, and the five-tap derivative around each of the
quintic nodes b - 2 to b + 3. The loop
moves the base by one to three samples, so the next symbol needs at most sample b + 8. The channel keeps
eight ring words (16 samples) in flops as a circular buffer indexed by word[2:0]. The prefetch rules are
listed below.

.. list-table:: Prefetch and issue rules
   :header-rows: 1
   :widths: 28 72

   * - Rule
     - Condition
   * - Request word w
     - Channel active and not in zero mode, 2w <= b + 8, 2w + 2 <= write_index
   * - Ring port
     - One request per lane per cycle, round robin over channels, held while req_ready is low
   * - Responses
     - Matched to requests through an 8-entry tag FIFO, so any fixed latency below 7 cycles works. A
       response of an ended job is dropped by its generation bit
   * - Issue
     - Channel active, started, no symbol in flight, every word up to sample b + 5 received for a
       symbol that enters the ranging sums (index below pre_length - 1), up to sample b + 3 for any
       other, a free symbol credit, and a free summary credit for the last symbol
   * - Overwrite safety
     - Word w replaces word w - 8, which is below word (b - 3) / 2 of the next symbol

Words are taken whole, so the last symbol of a burst needs ring samples up to b + 3 for an even base and
up to b + 4 for an odd one. With the MF delay this is 11 or 12 raw samples after the last symbol's
instant. A symbol whose needed words include a response with resp_ok low is issued with zero samples and
zero set, and the job's TRUNCATED flag is set. A channel that waits for samples after its deadline tick
enters zero mode: every remaining symbol issues at once with zero set, and TRUNCATED and DEADLINE are
set. Either way the burst gives exactly its length in symbols. The symbol and summary FIFOs in ted hold
32 and 4 entries, and interp issues against those credits, so ted never stalls. Backpressure on the
symbol or report port therefore stops issue and never drops a symbol.

Farrow
------

For nodes x[-1] to x[2] around a base the interpolant is y(mu) = c0 + c1 mu + c2 mu^2 + c3 mu^3 with
the coefficients below, kept as six times their value so that only shifts and adds are needed.

.. list-table:: Farrow coefficients (times six)
   :header-rows: 1

   * - Term
     - x[-1]
     - x[0]
     - x[1]
     - x[2]
   * - 6 c0
     - 0
     - 6
     - 0
     - 0
   * - 6 c1
     - -2
     - -3
     - 6
     - -1
   * - 6 c2
     - 3
     - -6
     - 3
     - 0
   * - 6 c3
     - -1
     - 3
     - -3
     - 1

The on-time point uses nodes b - 1 to b + 2, and the mid-symbol point, one sample earlier, nodes b - 2
to b + 1 with the same mu. Both are 6 y shifted right by 3 and saturated to 16 bits, which is 0.75 y.
The carrier gain restores the scale.

The derivative is taken at the sample instants b - 2 to b + 3 with the maximally flat five-tap FIR
d[k] = (h1 (x[k + 1] - x[k - 1]) + h2 (x[k + 2] - x[k - 2])) >> 14, with h1 = 10,923 and h2 = -1,365
(2/3 and -1/12 in Q1.14). A six-point (quintic) Lagrange Farrow takes d to mu, with the weights below
times 120. The cubic slope is not used because it biases ranging by up to 0.048 symbol, and the cubic
interpolation of d would leave 0.004 symbol. The sum of the six terms is 120 y', and the bits dropped on
the way leave 0.9375 y' at the output.

.. list-table:: Quintic derivative weights (times 120)
   :header-rows: 1

   * - Power of mu
     - d[b-2]
     - d[b-1]
     - d[b]
     - d[b+1]
     - d[b+2]
     - d[b+3]
   * - 0
     - 0
     - 0
     - 120
     - 0
     - 0
     - 0
   * - 1
     - 6
     - -60
     - -40
     - 120
     - -30
     - 4
   * - 2
     - -5
     - 80
     - -150
     - 80
     - -5
     - 0
   * - 3
     - -5
     - -5
     - 50
     - -70
     - 35
     - -5
   * - 4
     - 5
     - -20
     - 30
     - -20
     - 5
     - 0
   * - 5
     - -1
     - 5
     - -10
     - 10
     - -5
     - 1

The symbol port takes its value from a third interpolant, the soft value, which applies the same
quintic weights to the samples b - 2 to b + 3. The cubic on-time point misses the unit constellation
point by up to 0.095 at mu = 0.5 (roll-off 0.25) on a noise-free burst, and the six-point form cuts this
to 0.039. Its weights are those of the table times 0.75 x 2^14 / 120 (12,288 for the x[b] term of
power 0), so the soft value has the 0.75 scale of the other interpolants. The terms of powers 1 and 5
that fall on 0.4 LSB are rounded so that every row still sums to zero. The coefficients and the sum are
rounded to nearest. The timing and phase loops, power and MER keep the cubic points, which are the
points of the float model that the delay variance and ranging figures are compared with.

Carrier
-------

ftr_carrier_start takes the correlation c and the half sums c1 (symbols 0 to 15) and c2 (16 to 31) of
the detection record. Three vectoring CORDICs (18 iterations, 24-bit angles) give phi = arg c, delta =
arg c2 - arg c1 and K abs(c). The frequency is delta / 16 per symbol, and the phase of symbol 0 is phi -
delta x 31 / 32, because phi belongs to the centre of the 32 symbols. The gain follows from the
correlator's scale: a unit symbol of amplitude g gives abs(c) = 32 sqrt(2) g p(r) / 2^pdet_shift, where
p(r) is the combined pulse normalized to p(0) = 1 and r the refine fraction, because the integer peak
sits r off the pulse peak. The divider computes q = floor(N p(r) / (K abs(c) << z)) with
N = 8192 / 0.75 x 32 sqrt(2) x 2^20 = 518,314,751,996 and z the leading zeros of K abs(c) in 26 bits.
N p(r) comes from a 64-entry table indexed by abs(refine) in bins of 1/128 sample, each entry taken at
the centre of its bin (p = 0.8987 in the last one). A negative refine is folded by its one's complement.
The table holds for roll-off 0.25 with the block's 17-tap matched filter. Without the factor the
symbols come out up to 11.5 percent large when the peak lies half a sample off the grid. A rotation
CORDIC turns (q, 0) by minus the phase, and its gain K cancels the one in the magnitude. Every
derotated value is then (y x P) >> (20 + pdet_shift - z), with P the stored phasor. A start takes
about 50 cycles and one start can enter every cycle.

Each symbol is derotated in four stages: context read, sixteen 16 x 16 products, complex sums, and the
shift with saturation to Q2.13. On QPSK data outside the preamble the phase error
e = Im(y conj(d)) of the hard decision d updates phase and frequency:
theta += f + (e << 15) >>> kc_phase and f += (e << 15) >>> kc_freq, in 2^-32 turn, with GAIN_OFF
switching a term off. A rotation CORDIC of 14 iterations, two per stage, makes the next phasor. It is
written 11 cycles after the symbol leaves the carrier, well before the channel's next symbol arrives 22
cycles after the last one. BPSK data and modulations above QPSK keep the preamble frequency.

Timing error detectors and loop
-------------------------------

The detectors work on the derotated points, with d[n] the decision of symbol n: the known symbol on
the preamble and the hard decision after it. Decisions are signs per axis. The errors, summed over
both axes, are listed below.

.. list-table:: Detector errors per axis
   :header-rows: 1
   :widths: 14 56 30

   * - Detector
     - Error
     - History needed
   * - ZCD
     - (d[n-1] - d[n]) mid[n]
     - one symbol
   * - MZCD
     - Table weight w(d[n-1], d[n]) in {-1, 0, +1} times mid[n]. The table mean is 0 wherever the
       weight is not, so the S-curve is half that of the ZCD
     - one symbol
   * - ELD
     - d[n-1] (mid[n] - mid[n-1]), the error of symbol n - 1
     - one symbol
   * - MELD
     - As ELD where d[n-2] = d[n] on that axis, else 0
     - two symbols
   * - MMD
     - d[n-1] on[n] - d[n] on[n-1]
     - one symbol

BPSK data uses the I axis only. After the preamble the loop holds (error 0) for modulations above QPSK,
and it never runs for a burst without a detection or for a symbol with zero set.

The error is multiplied by the detector gain, the inverse of the detector's S-curve slope, so that it
reads in 2^-24 sample of timing error. The table below gives the gains for roll-off 0.25 (ftr_ted
parameter DETECTOR_GAIN, in 2^-4 units) and the slopes they were taken from.

.. list-table:: Detector gains at roll-off 0.25
   :header-rows: 1

   * - Detector
     - Slope (error per sample, unit points scaled by sqrt(2))
     - DETECTOR_GAIN
   * - ZCD
     - -2.434
     - 19,036
   * - MZCD
     - -1.217
     - 38,072
   * - ELD
     - -2.435
     - 19,034
   * - MELD
     - -1.177
     - 39,361
   * - MMD
     - -1.873
     - 24,742

The loop is step = 2 + (e >>> kp) + I with I += e >>> ki, where kp and ki are kp_pre and ki_pre on the
preamble and kp_data and ki_data after it (the gear shift). ki = GAIN_OFF gives the first-order loop.
I is held within +-0.5 sample and the correction (e >>> kp) + I within +-(1 - 2^-24) sample, so the
step stays in (1, 3) and the base moves one to three samples.

With kp_pre = GAIN_OFF, a detection and a preamble of two symbols or more, the loop holds t0 over the
preamble (every step is 2) and the step after the last preamble symbol carries the ranging load
defined below, so the data loop starts from the ranging estimate. This is the setting for ranging.

Loop round trip
---------------

The round trip of a channel, from its pick to the earliest next pick, is 22 cycles. The stage list is
given below, with cycle 1 the pick.

.. list-table:: Loop round trip stage list
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Unit
     - Work
   * - 1
     - interp
     - Round-robin pick over ready channels, in_flight set
   * - 2
     - interp
     - Context and buffer read, word rotation, sample alignment, preamble symbol lookup
   * - 3
     - interp
     - Cubic coefficients, derivative differences, mu^2
   * - 4
     - interp
     - Derivative tap products, mu^3 and mu^4
   * - 5
     - interp
     - Derivative at the six nodes, mu^5
   * - 6
     - interp
     - Value terms c_p mu^p, weighted derivative points and soft value nodes
   * - 7
     - interp
     - On-time and mid-symbol sums, quintic derivative and soft value coefficients
   * - 8
     - interp
     - Derivative and soft value terms
   * - 9
     - interp
     - Derivative and soft value sums, ftr_farrow_if valid
   * - 10
     - carrier
     - Context read (phasor, shift)
   * - 11
     - carrier
     - Products
   * - 12
     - carrier
     - Complex sums
   * - 13
     - carrier
     - Shift and saturation, ftr_derot_if valid
   * - 14
     - ted
     - Context read, decisions, detector terms
   * - 15
     - ted
     - Sum of the axes
   * - 16
     - ted
     - Error times detector gain
   * - 17
     - ted
     - Gain shifts, integral
   * - 18
     - ted
     - Proportional plus integral, or the hold and the load
   * - 19
     - ted
     - Clamp and step, ftr_loop_if valid
   * - 20
     - interp
     - mu plus step
   * - 21
     - interp
     - Base plus the integer advance, in_flight cleared
   * - 22
     - interp
     - Ready vector registered

The bound checker asserts that every write-back comes within 21 cycles of its issue (19 by design),
which holds the round trip at 24 cycles or less. A lane issues at most one symbol per cycle, so 16 busy
channels keep a lane issuing on 16 of every 22 cycles.

Start pass and free issue
-------------------------

A burst's carrier estimate comes from a start pass over its own preamble, interpolated at the refined
start t0. The symbols that need no loop write-back, the start pass itself and the preamble while the
loop is held, issue without waiting for the round trip. The notation below is used throughout: L is the
profile's PRE_LENGTH, N the grant length in symbols, L' = min(L, N) the preamble symbols the burst
holds, c[n] the known preamble symbol (+-1 +-j) and s[n] the soft value of symbol n (the six-point
interpolant, 0.75 scale).

Start pass
~~~~~~~~~~

Every job other than a skip job starts with a start pass. interp sets t0 = base + mu from the
detection record as before (the refined peak, or x + 8 without a detection) and issues the first M
preamble symbols at t0 + 2n, n = 0 to M - 1, with mu unchanged and no loop write-back. The pass length
follows from the half length h = min(floor(L' / 2), 16), with M = 2h. A burst with L' = 1 takes
M = 1 and h = 1, and symbol 0 is added to both halves.

Start-pass symbols run through the Farrow like any other symbol, reach the carrier, and stop there.
They are not derotated, never reach ted, produce no output symbol and use no credit. The carrier forms
conj(c[n]) s[n] (sign changes and one add per axis) and sums it per channel into S1 over n < h and S2
over h <= n < 2h, in 22-bit I and Q. With the sum of the last start symbol, S1 and S2 go to
ftr_carrier_start, which computes the following:

1. Two vectoring CORDICs (18 iterations) give phi1 = arg S1, phi2 = arg S2 and K abs(S1), K abs(S2).
2. delta = phi2 - phi1, wrapped to a half turn, and G = K (abs(S1) + abs(S2)).
3. The frequency f = delta / h per symbol, as delta times a 16-entry table of 2^16 / h.
4. The phase of symbol 0, theta0 = phi1 - f (h - 1) / 2.
5. The gain. The pipelined divider gives q = floor(NG[h] / (G << z)), with z the leading zeros of G in
   24 bits and NG[h] = 8192 sqrt(2) x 2^23 x 2h / 2^e(h), e(h) = ceil(log2(2h)), from a 16-entry
   table, so q lies between 2,896 and 11,585 and the phasor stays below 2^15. The derotation shift is
   23 - e(h) - z, limited to 0 to 31. A unit symbol of amplitude g then gives
   G = 0.75 sqrt(2) x 2h x g K and derotates to 8192 on the unit constellation, because the CORDIC
   gains K of the magnitude and of the phasor cancel.
6. A rotation CORDIC turns (q, 0) by -theta0 into the phasor P0.

The results (theta0, f, q, shift and P0) load the carrier context as before, and started_valid lets
the burst's output symbols issue. From the last start-pass pick to started_valid takes 64 cycles. The
carrier takes one set of sums per cycle, so start passes of several channels can end in consecutive
cycles.

At t0 the interpolants sample the combined pulse at the symbol instants, where it is free of
intersymbol interference, so conj(c[n]) s[n] has the mean 0.75 sqrt(2) g exp(j (theta0 + 2 pi f n))
whatever the position of t0 on the sample grid and whatever the roll-off. Nothing in the estimate
depends on the integer peak or on a pulse shape, and the p(r) table goes. The remaining error sources
are the soft value's interpolation error, the offset of t0 from the true start (the correlator's
refinement error), and noise. The gain uses abs(S1) + abs(S2) rather than abs(S1 + S2), which keeps
the loss from a frequency offset at (pi f h)^2 / 6 instead of (2 pi f h)^2 / 6.

The detection record still gives the peak index, the refinement, the window energy and the flags. Its
correlation and half sums are no longer read by the demodulator.

Free issue
~~~~~~~~~~

A channel's job goes through three phases. In START it issues its start-pass symbols. In WAIT it waits
for started_valid while its prefetch restarts. In OUTPUT it issues its N symbols, first free ones and
then loop symbols.

A free symbol issues without waiting for any write-back: interp adds 2 to the base at issue, keeps mu,
and sets no in_flight. The output pass has F free symbols, with F = L' for a job whose loop is held
over the preamble (found, kp_pre = GAIN_OFF and L >= 2, the ranging setting) or whose loop never runs
(no detection), and F = 0 otherwise. Symbols 0 to F - 2 issue free. ted still returns a step for each,
marked free, which is exactly 2 and which interp drops. Symbol F - 1 (the last preamble symbol, or the
burst's last symbol when N <= L) is the tracked symbol: it issues once F - 1 free symbols have issued,
sets in_flight, and takes its step at write-back. That step carries the ranging load, so the first loop
symbol starts from the ranging estimate. All symbols from F on are loop symbols with one in flight, as
before. With kp_pre on and a detection, F = 0: the start pass runs first and the whole preamble then
tracks through the loop as before.

Start-pass symbols are free in the same way. When the last one has issued, interp sets the base back to
t0, clears the count, and restarts the prefetch at t0 - 4 (read and receive words reset, generation
toggled so that responses still in flight for the pass are dropped).

The issue condition of a free symbol is the same as for a loop symbol without the in_flight term:
channel active, samples present (up to b + 5 for a symbol that enters the ranging sums, up to b + 3
otherwise), a symbol credit for an output symbol, and a summary credit for the burst's last symbol.
Start-pass symbols need samples up to b + 3 and no credit. The round-robin scheduler picks one ready
channel per cycle as before. Because count and base are updated in the cycle after the pick and the
ready vector is registered from them, a channel is masked for the two cycles after its own pick. A
channel therefore issues free symbols at most every third cycle, and a lane issues one per cycle when
three or more of its channels have free symbols ready. The tracked symbol waits at least five cycles
after the channel's previous free symbol (see the hazards below).

The preamble symbols of a held loop are emitted from t0 and carry its error. The float model shows
noise-free preamble soft symbols up to 0.136 from their points at roll-off 0.25 and 0.110 at 0.5,
because the parabolic refinement is up to 0.1 sample off the true peak. The start pass removes the
carrier part of the soft-symbol error, and this timing part stays until the refinement improves.

Back-to-back hazards
~~~~~~~~~~~~~~~~~~~~

Two free symbols of one channel are at least three cycles apart in every stage. Each piece of context
that a symbol reads and a later symbol of the same channel needs is handled as follows.

.. list-table:: Context hazards of free symbols
   :header-rows: 1
   :widths: 24 76

   * - Context
     - Handling
   * - interp base, count
     - Updated at issue for free symbols, so the write-back of a free symbol changes nothing
   * - Carrier phasor
     - Per-symbol formula. In the cycle after a free symbol's pick, interp signals its channel to the
       carrier, which reads the channel's issue phase theta_i (loaded with theta0 with the estimate),
       adds f to it in the same cycle, and starts a 12-iteration rotation CORDIC (two iterations per
       stage) on (q, 0) by -theta_n. The phasor leaves the CORDIC in cycle 9, in step with the symbol's
       interpolants, and replaces the context phasor in the first carrier stage. The residual angle of
       12 iterations is below 2^-11 rad
   * - Carrier theta
     - theta_n travels with the symbol, and the phase update writes theta = theta_n + f from it (no phase
       step on the preamble). Writes land in symbol order, so after the tracked symbol theta is
       theta0 + L' f and the context phasor is its rotation, written 11 cycles after the symbol leaves
       the carrier and at least 11 cycles before the first loop symbol reads it
   * - Start sums S1, S2
     - Read, added and written in one carrier stage, so any spacing is safe
   * - ted detector history and integral
     - Read and written in one stage, as before, so any spacing is safe
   * - ted preamble sums (ranging, drift, power, miss and the counts)
     - Read two stages before their write, which is safe at a spacing of two cycles or more. The 40-bit
       sums are split into a 24-bit low part written in one stage and a 16-bit high part that takes the
       carry one stage later, so no stage adds more than 24 bits. The high part is then read three
       stages before its write, safe at a spacing of three
   * - ted ranging load
     - The tracked symbol reads the ranging sum in the second ted stage, and that sum must hold every
       earlier counted symbol, whose high part is written five stages after its own second stage. The
       tracked symbol therefore issues at least five cycles after the channel's previous free symbol,
       which costs at most two cycles once per burst
   * - ted drift
     - Every free symbol has a correction of 0, so drift[n] is 0 over the ranging sums and its late
       write is never needed by a free symbol. The checker asserts that the step of every free symbol
       is exactly 2
   * - Ring prefetch
     - A free symbol moves the base by exactly 2, one ring word. The prefetch reach (b + 8) stays four
       samples ahead of the next symbol's last sample, and the eight-word buffer is never overrun
       because a word is requested only when word w - 8 is below the next symbol's first word

Loop round trip
~~~~~~~~~~~~~~~

The round trip of a loop symbol stays 22 cycles. The changed stages are listed below, with cycle 1 the
pick. The others are as in the stage list further down.

.. list-table:: Changed stages of the loop round trip
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Unit
     - Work
   * - 2
     - interp, carrier
     - Free notice. Issue phase read, add of f, and CORDIC input, beside the context read of interp
   * - 3 to 9
     - carrier
     - Free phasor CORDIC (pre-rotation and six stages), beside the Farrow
   * - 10
     - carrier
     - Context read, with the free phasor selected for a free symbol
   * - 11, 12
     - carrier
     - Start-pass terms conj(c) s, then the in-stage start sums, beside the products and sums
   * - 18, 19
     - ted
     - Low and high parts of the preamble sums (the high part one stage after the low part)

Lane budget
~~~~~~~~~~~

The budget below is for one lane at full load: 16 channels at k = 1 with aligned 64-symbol grants,
32-symbol preambles, 8-symbol guards and windows of plus or minus 4 symbols. Windows close about 2,925
cycles into the burst, and the last sample arrives at 4,763. A grant period is 72 symbols, 5,400
cycles.

.. list-table:: Lane work per grant period at full load
   :header-rows: 1

   * - Item
     - Issues
     - Ring words
   * - Start passes, 16 x 32 symbols
     - 512
     - 560
   * - Free preamble symbols, 16 x 32
     - 512
     - 576
   * - Loop symbols, 16 x 32
     - 512
     - 512
   * - Total
     - 1,536 (28 percent of the period)
     - 1,648 (31 percent)

The ring port delivers about 0.89 words per cycle to a lane, because bank writes (11 percent) take
priority. The start passes take about 630 cycles after the close and the estimates 64 more. The free
preambles take about 650 cycles, so every channel enters loop issue by cycle 4,270 with 25 symbols
waiting. Loop issue runs at one symbol per 22 cycles per channel (16 / 22 of the lane), which catches
up with the arriving symbols at 1/22 - 1/75 symbols per cycle. By the time the last symbol's samples
are in the ring, at about 4,913 (three or four samples after the last sample), each channel has about
2.5 symbols left, which take 55 cycles. The last symbol issues at about 4,970, and its report, behind
up to 31 others, leaves under 170 cycles later, about 5,140, which is 377 cycles after the last sample,
against 512. These figures are a budget. They are to be measured by the full-load throughput test.

Report latency
~~~~~~~~~~~~~~

The latency statement of doc/interface.rst is the following. Every case assumes that the report and
symbol ports are ready, and backpressure on either port adds its stall time. Full load is the load of
the requirements: all 32 channels at k = 1, grants of 64 symbols with 8-symbol guards, 32-symbol
preambles and windows of plus or minus 4 symbols. Traffic within full load is any traffic with fewer
channels, higher k, longer grants or guards, or narrower windows.

.. list-table:: Report latency
   :header-rows: 1
   :widths: 40 60

   * - Grant
     - Report leaves within
   * - Data or periodic ranging, N >= L, k = 1 or 2, traffic within full load
     - 512 cycles of the burst's last sample
   * - As above at k >= 3
     - 150 x 2^(k-1) + 170 cycles of the burst's last sample, because the last symbol needs ring
       samples up to four samples past the burst's last sample (600 cycles at k = 3)
   * - Initial ranging, any grant with N < L, or traffic beyond full load
     - the bound above, or the window's close plus T_close, whichever is later

T_close covers a burst whose samples are all in the ring when its window closes, with n channels of
the lane issuing at that time:

    T_close = 80 + r (M + L' - 1) + 22 (N - L' + 1) + 170 cycles, with r = max(3, 1.15 n)

The 80 cycles are the job accept, the first prefetch and the 64-cycle estimate, r is the spacing of the
burst's free symbols under round robin and ring retries, 22 cycles is the loop round trip and 170 covers
the datapath, the summary, the ranging arithmetic and up to 31 reports queued ahead. For one channel,
M = L' = N = 32 gives 461 cycles. An initial-ranging burst of 32 preamble and 8 data symbols lying in
the ring at the close gives 637 cycles, so its report can leave 125 cycles later than 512 cycles after the
close.

Special cases
~~~~~~~~~~~~~

The cases below involve a start pass in progress.

.. list-table:: Start pass in special cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Window closes while another channel of the lane is in its start pass
     - The new job is accepted when its channel is free and the lane's start handshake is idle (one
       cycle). Both start passes run interleaved by the scheduler, each to its own sums. Their sums
       reach ftr_carrier_start in different cycles, because one symbol leaves the Farrow per cycle
   * - Ring words missing during the start pass (overrun)
     - The start symbol issues with zero samples and adds nothing to S1 or S2. TRUNCATED is set. The
       gain reads high by the missing share, and the output symbols of those words are zero as well
   * - Deadline reached during the start pass
     - The channel enters zero mode. The remaining start symbols issue at once with zero samples, the
       estimate is formed from what was summed (a zero G saturates the divider), and every output symbol
       issues at once as zero. TRUNCATED and DEADLINE are set and the burst gives exactly N symbols
   * - clk reset during the start pass or the estimate
     - Every valid bit of interp, the carrier, ftr_carrier_start, the CORDICs, the divider and ted is
       reset, so no estimate lands after the reset. The job is cleared without a report, as every queued
       grant is. Start sums are held in flops without reset and are overwritten by the first start
       symbol of the next job
   * - Skip job or length 0
     - No start pass. The summary goes out at once with no symbols, as before
   * - No detection
     - The start pass runs at x + 8. The loop never runs, so the whole preamble issues free. The
       estimate is formed from whatever the ring holds there

Ranging estimator
-----------------

The ranging estimator is fixed and does not depend on the profile's detector. It is built from the
data-aided maximum-likelihood errors of the preamble symbols, started from the refined detector position
t0. For each preamble symbol n < L - 1 with its samples present (the last preamble symbol is left out,
because the unknown data after it adds self-noise), with c[n] the known symbol and D[n] the derotated
derivative:

* s[n] = sum over both axes of sign(c[n]) D[n], in Q2.13 per sample
* late[n] = -s[n] x RANGE_GAIN / 16 in 2^-24 sample, which is Re(conj(c[n]) y'(t[n])) / p''(0) with
  RANGE_GAIN = 21,791 = 2048 x 16 / (1.25 sqrt(2) abs(p''(0) / p(0))) for the combined pulse at
  roll-off 0.25
* drift[n] = the sum of the loop corrections (step - 2) of symbols 0 to n - 1, in 2^-24 sample
* E = sum of late[n], D0 = mean of drift[n], over the same symbols

The estimate less t0 is D0 + (C - E) / S, where S is the sum of the preamble's slope weights
w[n] = sum over m of Re(conj(c[n]) c[m]) p''(2(n - m)) / p''(0) and C the sum of its pattern offsets
with p' in place of p'', both over n < L - 1. With the loop held over the preamble D0 is 0, and
(C - E) / S is the load of the step after the last preamble symbol. The block takes S = L - 1 and C = 0,
computing 2^16 / (L - 1) with the divider when the job starts. (C - E) is taken in 2^-16 sample.

The summary correction is the estimate less t0 in 1/8192 sample, saturated to +-32,767. The burst's
ranged position in the ring is peak_index + (refine + correction) / 8192 samples, and the arrival is

    a = peak_index x 8192 + refine + correction - 65,536 (1/8192 sample)

The pipeline constant is therefore exactly 65,536, the MF group delay of 8 samples. The interpolator
adds no delay of its own, because it evaluates y(base + mu) on the ring's index. Without a detection the
summary carries peak_index = round(x) + 8 and refine = x - round(x), so the same formula holds.

Measured ranging bias over mu
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The noise-free ranging bias was measured through ftr_top by ``make ranging-bias``, which runs the
model case model_rolloff_bias and compares each report with the true offset. The case holds 16 bursts
per roll-off at k = 4, whose peaks lie n/16 sample past the grid (n = 0 to 15), with the loop held
over the preamble and the ranging preamble. The float model's figures come from its receiver on the
same samples. Every profile carries its own detector gain, ranging gain, S and C, written by the
model. The table below gives the mean and the largest error in symbols.

.. list-table:: Noise-free ranging error over mu (make ranging-bias)
   :header-rows: 1

   * - Roll-off
     - RTL mean
     - RTL largest
     - Model mean
     - Model largest
   * - 0.25
     - 0.0008
     - 0.0049
     - 0.0006
     - 0.0044
   * - 0.5
     - -0.0005
     - 0.0049
     - -0.0004
     - 0.0049
   * - 1.0
     - -0.0002
     - 0.0100
     - -0.0001
     - 0.0107

Summary fields
--------------

ted sends one summary per job, after the job's last symbol, through ftr_ted_summary (22 cycles, one
summary per cycle). The fields it computes are listed below. The other fields are copied from the job.

.. list-table:: Summary fields from the demodulator
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - flags
     - Job flags, FOUND, NO_ENERGY, OUT_OF_WINDOW and COLLISION from the detection record, TRUNCATED and
       DEADLINE from the demodulator
   * - correction
     - As defined above, 0 for a skip job
   * - cfo
     - Carrier frequency at the last symbol, 2^-20 cycle per symbol, saturated
   * - power
     - sum(I^2 + Q^2) of the 0.75-scaled on-time points over the counted preamble symbols, shifted
       right by 12, divided by N and by 9 (as x 7,282 >> 16), saturated. This is the mean of the
       unscaled points over 2^16
   * - mer
     - 10 log10(N / E) in 1/256 dB with E the sum of abs(y - c)^2 on the unit constellation, from
       log2 values with a 32-entry mantissa table, saturated to [0, 65,535]

Symbol merge
------------

ftr_sym_merge has a 4-entry FIFO per lane and an output register. When both lanes have a symbol it
alternates between them. tuser is {first, channel, tag}, tlast marks the last symbol of a burst, and
symbols of different channels interleave.

Checkers
--------

The bound checkers assert the properties below.

.. list-table:: Demodulator assertions
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Property
   * - ftr_interp_chk
     - A pick finds its channel active and idle, a write-back finds its channel in flight, the step
       advance is 1 or 2 samples plus a fraction (mu stays in [0, 1)), a job ends with count equal to
       length, the write-back comes within 21 cycles of the issue, ring requests hold until accepted
       and are even, a response has a tag waiting, credits stay in range
   * - ftr_carrier_chk
     - A symbol meets a loaded carrier context whose last phasor update has landed
   * - ftr_ted_chk
     - No push into a full FIFO, symbol and summary streams hold until ready, no start or last symbol
       while the channel's summary is pending

Verification
------------

The detector-loop testbench (dv/unit/ted) runs one lane of ftr_interp, ftr_carrier and ftr_ted with
the checkers bound, a ring model with random retries and a latency of 4 cycles, and random backpressure
on the symbol and summary streams. gen_ted_case.py writes the case from the float model: five QPSK
bursts at roll-off 0.25 and Es/N0 = 30 dB, one per detector, each with a 32-symbol preamble, 64 data
symbols, a random timing offset, phase and frequency offset, and the integer detection record. The
expected estimate is the model's, run from the same start and the refine-corrected gain with the loop
held over the preamble, and rebuilt with S = L - 1 and C = 0.

With +soft_bound set, every soft symbol of a normal burst is compared with the unit constellation point
of the symbol that was sent, and a symbol farther away than the bound is an error. The soft_r25 case
holds 16 bursts at Es/N0 = 30 dB whose peaks sit 0 to 15/16 sample past the ring grid in steps of
1/16, which covers mu in [0, 1) and refine from -0.37 to +0.47 sample. ted_soft runs it with the reset
carrier gains (kc_phase 3, kc_freq 8). The results are given below.

.. list-table:: Detector-loop results
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Result
   * - ted_lock
     - Every detector locks (final loop position within 0.2 sample of the true peak), the estimate is
       within 0.0002 sample of the expected one, 96 symbols per burst with no wrong decision. The
       model's own estimate, with the preamble's own S and C, differs from it by up to 0.022 sample,
       which the profile constants remove
   * - ted_edge
     - A hole of bad ring reads gives zero symbols and TRUNCATED, samples that stop give zero symbols,
       TRUNCATED and DEADLINE at the deadline tick, a burst without a detection runs from x + 8 with
       FOUND clear, skip jobs give a summary with no symbols, a 16-QAM profile holds the loop after
       the preamble and a BPSK profile tracks on the I axis. Every burst has its length in symbols
   * - ted_load
     - Sixteen bursts of 192 symbols at Es/N0 = 20 dB on all channels of the lane at once, every
       detector, each estimate within 0.0003 sample of the expected one. The lane issues 0.706 symbols
       per cycle, against 16 / 22 for 16 channels
   * - ted_soft
     - Fails. Every burst has its estimate within 0.0003 sample of the expected one and no wrong
       decision, but 99 of 1,536 symbols lie more than 0.1 from their point. The worst distance is 0.075
       at mu = 0 and 0.12 to 0.17 for mu from 0.19 to 0.81, with magnitude errors up to 0.14 and angle
       errors up to 0.16 rad. The float model on the same streams, with the corrected gain and its
       cubic interpolant, reaches 0.08 to 0.20. The carrier start from the half sums at the integer
       peak and the preamble timing held at the refined peak (up to 0.09 sample off in this case)
       remain as error sources
   * - sym_merge
     - 4,000 symbols per lane with random gaps and 30 percent output backpressure arrive in lane order
       with their markers

Synthesis of both lanes and the merge at the slow corner (RVT cells) estimated 312,600 cells, 93,600 of
them flops, and the 2.604 ns clock met with 4 ps to spare. The latest paths are single multiplies of
about 16 x 16 bits. That run was made before the soft value path and the gain table were added, and it
has not been repeated. Layout was not run.

The delay variance runs use ftr_ted_ndv_tb, with one lane per roll-off (0.25, 0.5, 1.0) and
DETECTOR_GAIN set for a first-order loop at B_L T = 0.01 (K = 0.04 / 1.02 over each detector's slope).
Each stream of 4,096 symbols runs decision-directed from a start at sample 16, and the timing estimate
t[n] - 2n of every symbol is written to tau_<detector>_r<roll-off x 100>_e<Es/N0>.txt for the model's
comparison.
