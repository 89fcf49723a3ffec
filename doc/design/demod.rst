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
     - Job accept, channel context, issue scheduler, read and align, loop write-back
   * - ftr_interp_fetch
     - Ring requests, tag FIFO, and the read and receive words and sample buffer of each channel
   * - ftr_interp_pick
     - Round-robin pick over the channels of a lane, for the ring requests and the issue
   * - ftr_interp_farrow
     - Cubic Farrow for the on-time and mid-symbol points, quintic soft value and quintic
       interpolation of the derivative
   * - ftr_carrier
     - Carrier context, derotation and gain, held symbol phasor, second estimate phasor
   * - ftr_carrier_sums
     - Start pass and second estimate sums, launch of each estimate
   * - ftr_carrier_track
     - Decision-directed phase tracking of the data, block tracking of the held preamble, the next
       phasor
   * - ftr_carrier_start
     - Phase, frequency and gain from two half sums of preamble terms
   * - ftr_cordic
     - Pipelined CORDIC, vectoring or rotation
   * - ftr_ted
     - Detector context, loop filter, symbol and summary FIFOs
   * - ftr_ted_error
     - ZCD, MZCD, ELD, MELD and MMD errors
   * - ftr_ted_range
     - Preamble sums, ranging load, start offset, the slopes of a grant shorter than its preamble
       and the inverses 1 / S and 1 / S0
   * - ftr_ted_summary
     - Ranging correction with the load of a grant shorter than its preamble, power and MER of a
       burst
   * - ftr_sym_merge
     - One FIFO per lane and a round-robin merge to the symbol port

Lane interfaces
---------------

Three interfaces close the ring. ftr_farrow_if carries the interpolants and, separately, the job start
to the carrier, and brings back the carrier's notice that a second estimate has landed. ftr_derot_if
carries the derotated values and the job to ted. ftr_loop_if carries the step back to interp together
with the credits of ted's output FIFOs. The signals are listed below.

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
     - start_pass, start_last
     - A start-pass symbol, and the last one of its pass
   * -
     - held, free
     - A held preamble symbol (phasor from the issue phase), and one whose step is taken at issue
   * -
     - held_valid, held_channel
     - Held symbol picked, seven cycles ahead of its interpolants
   * -
     - pre_symbol
     - Symbol n of the job's pre_reference for n < 32, cfg.preamble[pre_offset + n] above
   * -
     - on_time, mid, derivative
     - 0.75 y(t), 0.75 y(t - 1) and 0.9375 y'(t), in sample units per sample
   * -
     - soft_symbol
     - 0.75 y(t) from the six quintic nodes, for the symbol output
   * -
     - second, second_last
     - A held symbol that enters the second carrier estimate, and the tracked symbol that launches it
   * -
     - start_valid, start_ready, start_job
     - Job start, accepted when start_ready is high
   * -
     - resume_valid, resume_channel
     - From the carrier: the second estimate of that channel has landed, and its first loop symbol
       may issue
   * - ftr_derot_if
     - valid ... pre_symbol, free
     - As in ftr_farrow_if, four cycles later, for output symbols only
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
   * -
     - started_valid, started_channel, started_range
     - Carrier estimate loaded, with the start pass ranging sum
   * - ftr_loop_if
     - valid, channel, step, free
     - Step to the next symbol in samples, unsigned Q8.24, within [1, 3), dropped when free is set
   * -
     - start_valid, start_channel, start_offset
     - Start offset e0, signed Q8.24 sample. The output symbols may issue
   * -
     - symbol_credit, summary_credit
     - One entry left the symbol or summary FIFO

Jobs and the start point
------------------------

interp accepts a job when the channel has no active job and no other start is waiting for the carrier.
A skip job, or a job of length 0, goes to the carrier and ted as a start with skip set. It produces a
summary at once and no symbols. Any other job loads the channel context and runs its start pass
(section `Start pass and held preamble`_). Its output symbols issue only after ted has returned its
start offset.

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
     - One request per lane per cycle, round robin over channels, held while req_ready is low. The
       read word advances when the request is made, and a channel with a request pending is masked
   * - Responses
     - Matched to requests through an 8-entry tag FIFO, so any fixed latency below 7 cycles works. A
       response of an ended job is dropped by its generation bit
   * - Issue
     - Channel active, in its start pass or started, no symbol in flight, not within its hold-off
       after its previous pick, every word up to sample b + 5 received for a symbol that enters the
       ranging sums (index below pre_length - 1), up to sample b + 3 for any other, a free symbol
       credit for an output symbol, and a free summary credit for the last symbol
   * - First word
     - At job start and after the start pass, the word of sample b - 6, one word before the first
       symbol's span, because the start offset can move the base back by a sample
   * - Overwrite safety
     - Word w replaces word w - 8, which ends at sample b - 7 or below, under every span still to be
       read

Words are taken whole, so the last symbol of a burst needs ring samples up to b + 3 for an even base and
up to b + 4 for an odd one. With the MF delay this is 11 or 12 raw samples after the last symbol's
instant. A symbol whose needed words include a response with resp_ok low is issued with zero samples and
zero set, and the job's TRUNCATED flag is set. A channel that waits after its deadline tick for a word
that has not been written to the ring yet (2w + 2 > write_index) enters zero mode: every remaining
symbol issues at once with zero set, and TRUNCATED and DEADLINE are set. A channel that waits only for
the prefetch of written words keeps waiting, however late it is, because a long stall of the output
ports can hold a job back until well after its deadline while its words are still in the ring. Job
deadlines arrive in the grant unit's deadline time, so interp takes deadline_now from its own
instance of the same module (ftr_deadline_time), which registers the timestamp at the unit's input
and sums the jumps, and a jump moves no active job's deadline off its samples. Either way the burst gives exactly its length in symbols. The symbol and
summary FIFOs in ted hold 512 and 4 entries, and interp issues against those credits, so ted never
stalls. The symbol FIFO
(ftr_ted_fifo) keeps its body in a one-read one-write RAM behind the project's wrapper and its head
in four flops. It is this deep because the symbol port, one symbol per cycle for both lanes, is the
narrowest point at full load: with it the lanes finish their bursts, and send their reports, while
the port drains the symbols. Backpressure on the
symbol or report port therefore stops issue and never drops a symbol.

The request rule, the ring port, the responses and the first word of the table above are placed in
ftr_interp_fetch, which holds the read and receive words and the sample buffer of every channel.
ftr_interp tells it when a job starts and when a start pass ends, and reads the buffer and the receive
words for the issue rule and the read stage. The ring requests and both issue picks use
ftr_interp_pick. The modules replaced a single ftr_interp with the same registers and stages, so the
ports behave as before, cycle for cycle. The equivalence checker proved the synthesized netlist of the
split unit (CHANNELS = 32, LANE = 0) equal to the split RTL. Its check against the former RTL gave no
answer within 1,800 s, and both versions synthesize to the same cell, flop and area figures.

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

The phase of symbol 0, the frequency and the gain of a burst come from its start pass, and the phase
of the first loop symbol, the frequency and the gain used after the preamble come from a second
estimate on the held preamble (section `Start pass and held preamble`_). Every derotated value is
(y x P) >> shift, with P the stored phasor, or for a held symbol the phasor turned for that symbol.
One estimate can enter ftr_carrier_start every cycle. A start pass takes 48 cycles there and a second
estimate 24.

ftr_carrier keeps the carrier context of every channel and the derotation stages. Two submodules work
beside the stages. ftr_carrier_sums forms the preamble sums from the interpolants after the context
read (C2 and C3) and launches each estimate into ftr_carrier_start. ftr_carrier_track takes the
derotated on-time point (C4) and returns the phase and frequency update, the held block corrections
and the next phasor. Every context write is made in ftr_carrier, so writes of one channel that meet in
a cycle keep a fixed order: a second estimate's load over a phase update, a phase update over a start
pass load, and a start pass load over a block add or a held pick.

The three modules replaced a single ftr_carrier, and the ports of ftr_carrier behave as before, cycle for
cycle. An equivalence check at full size (CHANNELS = 32, LANE = 0) proved the synthesized netlist of the
split RTL equal to the former RTL and to the split RTL, and the netlist of the former RTL equal to both
as well. For the checks across the two versions the flip-flops of a netlist were renamed to the register
names of the other version. The names only guide the matching of registers and do not enter the proof.

Each symbol is derotated in four stages: context read, sixteen 16 x 16 products, complex sums, and the
shift with saturation to Q2.13. On QPSK data outside the preamble the phase error
e = Im(y conj(d)) of the hard decision d updates phase and frequency:
theta += f + (e << 15) >>> kc_phase and f += (e << 15) >>> kc_freq, in 2^-32 turn, with GAIN_OFF
switching a term off. A rotation CORDIC of 14 iterations, two per stage, makes the next phasor. It is
written 11 cycles after the symbol leaves the carrier, well before the channel's next symbol arrives 22
cycles after the last one. BPSK data and modulations above QPSK keep the preamble frequency. Held
preamble symbols are tracked against their known symbols instead (section `Held preamble tracking`_).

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
reads in 2^-24 sample of timing error. The gain is the profile's DETECTOR_GAIN (PROF_GAINS in
doc/registers.rst), which software computes for the profile's detector and pulse and which the grant
takes with the rest of its profile. The table below gives the values for roll-off 0.25 and the slopes
they were taken from. The reset value is the ZCD gain.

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

With a detection and a preamble of two symbols or more, the loop holds its start t0 + e0 over the
preamble (every step is 2 and the integral does not move), and the step after the last preamble symbol
carries the ranging load defined below, so the data loop starts from the ranging estimate. kp_pre and
ki_pre act only on a one-symbol preamble.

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
channels keep a lane issuing on 16 of every 22 cycles. The start-pass sums (cycles 11 and 12), the
rotation of a held symbol's phasor (cycles 2 to 9) and the split preamble sums in ted (cycles 17 to 19)
run beside these stages and add none to the round trip.

Start pass and held preamble
----------------------------

A burst's carrier estimate and its starting timing come from a start pass over its own preamble,
interpolated at the refined start t0. The symbols that need no loop write-back, the start pass and the
preamble of a held loop, issue without waiting for the round trip. The notation below is used
throughout: L is the profile's PRE_LENGTH, N the grant length in symbols, L' = min(L, N) the preamble
symbols the burst holds, c[n] the known preamble symbol (+-1 +-j), s[n] the soft value of symbol n
(the six-point interpolant, 0.75 scale) and d[n] its derivative.

c[0] to c[31] are taken from the job's pre_reference, the 32 store symbols from PRE_OFFSET that the
grant unit copied when the grant reached the head of the window queue. They are the correlator's
reference of the same grant, so a preamble store write after that point does not change the start
pass or the held preamble. interp keeps the copy in its channel context (64 bits per channel). A
longer preamble reads c[32] and up from the live store at PRE_OFFSET + n when the symbol issues.

Start pass
~~~~~~~~~~

Every job other than a skip job starts with a start pass. interp sets t0 = base + mu from the detection
record (the refined peak, or x + 8 without a detection) and issues the first M preamble symbols at
t0 + 2n with mu unchanged. The half length is h = min(floor(L' / 2), 16) and M = 2h. A burst with
L' = 1 takes M = 1 and h = 1, and symbol 0 is added to both halves. A job with L' = 0, which the grant
path reports as invalid and which only the delay variance testbench uses, issues one start symbol that
adds nothing and takes the detection record's half sums as S1 and S2.

Start-pass symbols run through the Farrow, reach the carrier and stop there. They are not derotated,
never reach ted, produce no output symbol and take no credit. A start symbol of the ranging set
(n < L - 1) waits for samples up to b + 5 like an output symbol of that set, and the others for samples
up to b + 3. The carrier forms conj(c[n]) s[n] and conj(c[n]) d[n] and adds them, in one read, add and
write stage, to the channel's sums: S1 and B1 over n < h, S2 and B2 over h <= n < 2h, with B only over
the ranging set. All sums are 22 bits per axis and are cleared when the carrier takes the job. A half
into which only missing (zero) symbols fell is marked absent. With the last start symbol the sums go
to ftr_carrier_start, which computes the following:

1. Two vectoring CORDICs (18 iterations) give phi1 = arg S1, phi2 = arg S2 and K abs(S1), K abs(S2).
2. delta = phi2 - phi1 wrapped to a half turn, and G = K (abs(S1) + abs(S2)). If a half is absent the
   other one gives the phase and delta is 0.
3. The frequency f = delta / h per symbol, as delta times a 16-entry table of 2^16 / h.
4. The phase of symbol 0, theta0 = phi1 - f (h - 1) / 2.
5. The gain. The pipelined divider gives q = floor(NG[h] / (G << z)), with z the leading zeros of G
   in 24 bits and NG[h] = 8192 sqrt(2) x 2^23 x 2h / 2^e(h), e(h) = ceil(log2(2h)). q lies between
   2,896 and 11,585, so the phasor stays below 2^15. The derotation shift is 23 - e(h) - z, limited
   to 0 to 31. A zero G, which only a pass without signal gives, saturates the divider, and q is then
   0.
6. A rotation CORDIC turns (q, 0) by -theta0 into the phasor P0.
7. Two rotation CORDICs turn B1 by -phi1 and B2 by -phi2. The sum R of their real parts, times q and
   shifted like a symbol, is the start pass ranging sum, the sum of Re(conj(c[n]) D[n]) over the
   ranging set with D the derotated derivative.

The carrier loads theta0, f, q, the shift and P0 into its context and passes the ranging sum to ted,
which forms the start offset e0 = (C0 - E0) / S0 from it with the arithmetic of the ranging load
(E0 = -(sum) x range gain / 16). S0 and C0 are the sums S and C taken over the start pass's ranging
set n < min(L - 1, 32) alone. Up to L = 33 that set is the whole ranging set, and ted takes
RANGE_SLOPE and RANGE_OFFSET. From L = 34 on it takes START_SLOPE and START_OFFSET (PROF_START). A
grant shorter than its preamble (N < L) takes S0 and C0 of its own symbols instead (section `Grants
shorter than the preamble`_). One pipelined divider serves both inverses. It takes S six cycles
after the job's start, which leaves room to form the slope of a short grant, and S0 in the cycle
after, which is free because jobs start two cycles apart or more. Up to L = 33, and for a grant
shorter than its preamble, the first quotient is written as both inverses. Both are written within
26 cycles of the start, long before the start pass ends, and the checker asserts the order. ted
returns e0 on ftr_loop_if, and interp moves the channel to t0 + e0 and lets its output symbols
issue. e0 is 0 for a burst without a detection or with L < 2, and is
limited to plus or minus one sample. ted starts drift at e0, so D0, and with it the ranging estimate,
carries the offset. By the stage count, the first output pick can follow the last start pick by about
75 cycles.

At t0 the interpolants sample the combined pulse close to the symbol instants, so conj(c[n]) s[n] is
free of the integer-peak bias of the correlator sums whatever the position of t0 on the sample grid.
What remains is the refinement error of t0 (up to 0.1 sample), which leaves a small intersymbol
interference term in the sums, and the interpolation error of the soft value. The start-pass phase and
gain errors measured over mu are given under Verification. The gain uses abs(S1) + abs(S2), which keeps
the loss from a frequency offset at (pi f h)^2 / 6 instead of (2 pi f h)^2 / 6. The detection record
still gives the peak index, the refinement, the window energy and the flags. Its correlation and half
sums are read only for L' = 0.

Second carrier estimate
~~~~~~~~~~~~~~~~~~~~~~~

The refinement error of t0 leaves an intersymbol term in every start-pass term that follows the
preamble pattern and differs between the two halves, so the start pass's frequency carries a bias. The
held preamble runs at t0 + e0, much closer to the true start, so the carrier takes its estimate a second
time from the held symbols. The start pass's estimate, with the corrections of section `Held preamble
tracking`_, derotates the held symbols, and the second one derotates every symbol after them.

The second estimate sums conj(c[n]) s[n] of the last 2h held symbols, F - 2h <= n < F, before
derotation, in the read, add and write stage of the start pass. Its first h symbols form S1 and the
next h form S2, and no derivative sums are formed. The hand-off of the start pass clears S1, S2, both
present marks and the term count, so the held symbols start from zero. The tracked symbol F - 1 adds
the last term and launches the estimate. ftr_carrier_start runs steps 1 to 3 of the start pass and in
step 4 places the phase on symbol F instead of symbol 0:

    thetaF = phi1 + f (3h + 1) / 2

Both forms are computed as phi1 - f w / 2, with w = h - 1 for the start pass and w = -(3h + 1) for the
second estimate, a signed 7-bit constant. The product f w is 39 bits wide and bits 32 to 1 are kept,
which is the phase modulo one turn. Taking the last 2h held symbols bounds the extrapolation to symbol
F at 24.5 symbols for every preamble length.

The second estimate keeps the start pass's gain q and shift. A build that formed the gain again from
the held symbols gave gains within 0.1 percent of the start pass's over mu (ted_start), because the
gain error comes from the soft value's interpolation loss rather than from the timing, and skipping the
divider saves 17 cycles on every burst with data after its preamble. ftr_carrier_start therefore passes
thetaF and f out after step 4, and the carrier turns (q, 0) by -thetaF in a rotation CORDIC of its own
(14 iterations, two per stage). The second estimate leaves ftr_carrier_start 24 cycles after its launch
and is loaded 8 cycles later. A start pass and a second estimate are launched from the same carrier
stage, one symbol per cycle, each lane has its own ftr_carrier_start, and the two kinds leave it on
separate outputs, so they never wait for each other.

Because its sums end at the tracked symbol, the estimate is loaded 32 cycles after the tracked symbol
leaves the carrier, after that symbol's own phase update (11 cycles), and no held symbol comes
after it. The load writes theta and f and the phasor, and it is the last write of that context before
symbol F reads it.

When the estimate leaves ftr_carrier_start the carrier raises resume_valid with its channel, whether or
not the estimate was loaded. interp sets the channel's wait bit when it issues the tracked symbol and
picks no further symbol of the channel until resume_valid clears it, in zero mode as well. A job
therefore cannot end, and the next job of the channel cannot start, while its second estimate is in
flight. The first loop symbol follows the tracked symbol by 47 cycles instead of the 22-cycle
round trip.

interp decides once, when it accepts the job, whether the job takes a second estimate: it must be
found, hold F >= 2 symbols and have at least one symbol after them (N > F). A burst without a
detection has e0 = 0, so its held symbols would repeat the interpolants of its start pass, and it keeps
the first estimate. A second estimate in which a half is absent is not loaded, so the start pass's
estimate carries on into the data. In zero mode the estimate is formed from whatever symbols were
present and may be loaded, which changes nothing at the output because every remaining symbol is zero.

Held preamble and free issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel's job goes through three phases. In START it issues its start-pass symbols. In WAIT it waits
for the start offset while its prefetch restarts. In OUTPUT it issues its N symbols. A job with a second
estimate also waits between its tracked symbol and its first loop symbol, as described above.

A found burst with L >= 2 holds its loop over the preamble whatever KP_PRE says, and a burst without a
detection never runs its loop. In both the first F = L' output symbols are held: they sit at
t0 + e0 + 2n and take their phasor from the per-symbol formula below. Symbols 0 to F - 2 are free: interp
adds 2 to the base at issue and sets no in_flight, and ted returns their step marked free, which is
exactly 2 and which interp drops. Symbol F - 1 (the last preamble symbol, or the burst's last symbol
when N <= L) is the tracked symbol: it sets in_flight and takes its step at write-back, which carries
the ranging load. Symbols from F on are loop symbols with one in flight. The integral does not move on
held symbols. KP_PRE and KI_PRE therefore act only on a burst whose preamble is one symbol long.

Start-pass symbols are free in the same way. When the last one has issued, interp sets the base back to
t0, clears the count and restarts the prefetch at t0 - 6, with the read and receive words reset and the
generation toggled so that responses still in flight for the pass are dropped.

A free or start symbol issues under the same conditions as a loop symbol without the in_flight term.
Start symbols need no credit. Output symbols are picked first, round robin over the ready channels,
because the symbol port is the narrowest point at full load. Start symbols fill the other cycles, one
channel's pass at a time in round-robin turn, so that estimates land one by one. count and base are
updated in the cycle after a pick and the ready vector is registered from them, so a channel is masked
for the two cycles after its pick and issues free symbols at most every third cycle. The tracked symbol
waits at least six cycles after the channel's previous free symbol, for the ranging sum (see below).
Ring words are requested at the pick of the request rather than at its acceptance, so one channel can
ask for a word every second cycle.

Held preamble tracking
~~~~~~~~~~~~~~~~~~~~~~

The start pass's frequency comes from the first 2h preamble symbols at most, so over a long preamble its
error grows into a phase error of the per-symbol formula. The carrier therefore tracks the held
preamble against its known symbols. Every held symbol n >= 2h gives the phase error
e = Im(z conj(c[n])) of its derotated on-time point z in stage U1, as a QPSK data symbol does with its
decision. With the unit point at 8192 in Q2.13, e is 11,585 sin(phase error), so e << 15, read as a
phase in 2^-32 turn, is 0.555 times the phase error. Symbols below 2h give no block error. A preamble
of 33 symbols or less is therefore derotated as before, and so is the ranging of such bursts. A zero
symbol gives no error. interp zeroes a symbol when any ring word of its span is missing, so no symbol
with part of its samples feeds the loop.

The start pass's frequency carries the bias that the refinement error of t0 leaves in its sums, up to
1.4 x 10^-3 rad per symbol at roll-off 0.25 (ted_start). The blocks alone start at 2h and act ten
symbols late, so on a 64-symbol preamble that bias would put symbols 28 to 63 up to 0.095 from their
points. A preamble longer than 33 symbols (L' >= 34, so h = 16) therefore first takes a line
correction from its own held symbols, which run at t0 + e0. The errors of held symbols 0 to 11 form the
half sum H1 and those of symbols 12 to 23 the half sum H2, taken on every symbol whether or not it is
below 2h. With e / 11,585 read as the phase error in radians, the line through the two half means gives
the phase error of symbol 29 and the frequency error:

    dtheta = (47 H2 - 23 H1) / 288 and df = (H2 - H1) / 144

Both are added at full weight, dtheta to theta_i and df to f, by the adder of the block corrections
after the pick of symbol 28, so held symbols 29 and up take them whatever the load of the lane.
Symbols 0 to 28 keep the start pass's estimate. The carrier weights each error as it is summed, in the
cycle after U1, by -4,712 or 9,629 for the phase and by -410 or 410 for the frequency, in 2^-32 turn per
unit of e. The sums are read in A1 of the pick of symbol 28, at least five picks (15 cycles) after the
pick of symbol 23, and the checker asserts that every term has landed by then. A zero symbol among
symbols 0 to 23 leaves the line out, and KC_PHASE = GAIN_OFF turns it off with the blocks. The line
sums and the line flag of a channel are cleared when the carrier takes its next job, so sums built by a
job that does not read them never reach a later one. The block
tracking below is unchanged and starts at symbol 2h, so symbols 29 to 31 give no error.

The errors are applied in blocks of five held symbols, block k being symbols 5k to 5k + 4. The carrier
sums the errors of each channel's blocks in two banks of 20 bits, chosen by the parity of the block.
After the pick of symbol 5k + 9, the last of block k + 1, it reads and clears the sum E_k of block k
and shifts it (stage A1, cycle 3), and adds it in the next cycle (A2):

    theta_i += (E_k << 15) >>> kc_phase_h and f += (E_k << 15) >>> kc_freq_h, in 2^-32 turn

The correction of block k therefore reaches symbol 5k + 10 and every later held symbol, whatever the
load of the lane. The error of a symbol is summed in its cycle 14. Five picks of a channel span at
least 15 cycles, so the last error of block k is summed at least four cycles before its bank is read.
The pick of a held symbol reads theta_i and adds f to it in cycle 2, so a pick of symbol 5k + 10 in
the cycle after the add uses the corrected phase and frequency.

The held gains follow the profile's KC_PHASE and KC_FREQ within the range in which the block loop is
stable at twice the nominal detector gain. The rules are given below.

.. list-table:: Held preamble tracking gains
   :header-rows: 1
   :widths: 30 70

   * - Profile setting
     - Held gains
   * - KC_PHASE = GAIN_OFF
     - Both terms off, no tracking
   * - KC_PHASE below 3, or 5 and above
     - kc_phase_h = 3 or 4, whichever is nearer
   * - Any other KC_PHASE
     - kc_phase_h = KC_PHASE
   * - KC_FREQ, GAIN_OFF included
     - kc_freq_h = KC_FREQ limited to 2 kc_phase_h + 1 to 2 kc_phase_h + 3

The reset gains (3 and 8) are used unchanged. The loop symbols take theta_i and f as they stand when
the tracked symbol leaves the carrier. Blocks that have not been applied by then are dropped, in phase
and frequency alike, so that the two stay consistent. A line correction is never dropped, because the
tracked symbol of a preamble longer than 33 symbols is picked after symbol 28. A loaded second
estimate replaces both as before. Its sums take the raw Farrow output, so the tracking does not enter
them. Bursts without a
detection and bursts with N <= L track in the same way. A held preamble of 2h symbols or fewer gives no
error.

With the block sums, the line sums, counters and gains, ftr_carrier alone (with ftr_carrier_sums,
ftr_carrier_track and ftr_carrier_start) synthesizes to 86,599 cells, 21,965 of them flip-flops, in
13,454 um^2, and meets the clock at the slow corner by 21.8 ps (make synth-unit-ftr_carrier). Its
worst path runs from the ranging sum's rotation into the range product in ftr_carrier_start.
Synthesis gives up spare time for area on this unit, and a build for speed would leave about 1.1 ns.
The line correction adds 5,385 cells and 1,199 flip-flops, 1,024 of which hold the line sums of the
16 channels of a lane.

Back-to-back hazards
~~~~~~~~~~~~~~~~~~~~

Each piece of context that a free symbol reads and a later symbol of the same channel needs is listed
below, with its handling. Cycle numbers count from the pick as cycle 1, so ted's stages T1 to T6 are
cycles 14 to 19.

.. list-table:: Context hazards of held symbols
   :header-rows: 1
   :widths: 24 76

   * - Context
     - Handling
   * - interp base, count
     - Updated at issue for free symbols, so the write-back of a free symbol changes nothing
   * - Carrier phasor
     - Per-symbol formula. In the cycle after a held symbol's pick (cycle 2) interp signals its
       channel. The carrier reads the channel's issue phase theta_i (loaded with theta0), adds f to it
       in the same cycle, and starts a 14-iteration rotation CORDIC on (q, 0) by -theta_n. The phasor
       leaves the CORDIC in the cycle the symbol leaves the Farrow and replaces the context phasor in
       the first carrier stage. Every held symbol, the tracked one included, takes this path
   * - Carrier theta
     - The phase update of a held symbol writes theta from the issue phase theta_i, read in the
       symbol's last derotation stage (cycle 13). Writes land in symbol order, so after the tracked
       symbol theta is theta0 + F f plus the line and block corrections applied so far, and the
       context phasor is its rotation, written 11 cycles after the symbol leaves the carrier and before
       the first loop symbol reads it. With a second estimate, its load 32 cycles after the tracked symbol leaves the
       carrier replaces both, and the first loop symbol waits for it. The checker asserts that no loop
       symbol of such a job reaches the carrier before the load, and that the load finds no phase
       update of the channel pending
   * - Carrier start sums
     - Read, added and written in one stage, so any spacing is safe. The held symbols of the second
       estimate use the same stage
   * - Carrier block sums
     - Read, added and written in one stage (cycle 14). The bank of block k is read and cleared only
       after every error of the block is summed, and an error of block k + 2 is summed only after the
       read. The checker asserts both
   * - Carrier line sums
     - Read, added and written in one stage (cycle 15). They are read after the pick of symbol 28,
       which never reads a block, so the line and the blocks share one add. The checker asserts that
       every term of symbols 0 to 23 has landed when they are read
   * - Carrier issue phase and frequency
     - A held pick writes theta_i of its channel in cycle 2 and a block or line add writes theta_i and
       f in cycle 4 of the pick that triggers it. Each has its own adder, so a pick and an add of two
       channels in one cycle both land, which the checker asserts. A pick and an add of one channel
       never meet, because the channel's next pick is at least three cycles later
   * - ted detector history and integral
     - Read and written in one stage, so any spacing is safe
   * - ted preamble sums (ranging, drift, slope, power, miss and the counts)
     - Read in cycle 17. The 40-bit sums add their low 24 bits and write them in cycle 18, and add
       their high 16 bits with the carry and write them in cycle 19, so no stage adds more than 24
       bits. The 30-bit slope sum adds and writes whole in cycle 18. A symbol three cycles later
       reads in the cycle after the high write, which is safe. The checker asserts that no read meets
       a pending write of its channel
   * - ted known-symbol history
     - Shifted in cycle 13 by every held symbol and read by the next symbol of the channel in its
       cycle 13, at least three cycles later
   * - ted ranging load
     - The tracked symbol reads the ranging sum in cycle 15. The high part of the symbol before it is
       written in that symbol's cycle 19, so the tracked symbol must follow by five cycles or more. It
       follows by six, and the checker asserts the order
   * - ted drift
     - drift starts at e0 and every free symbol adds a correction of 0, so drift[n] = e0 over the
       ranging sums. The checker asserts that the step of every free symbol is exactly 2
   * - Ring prefetch
     - A free symbol moves the base by exactly 2, one ring word. The prefetch reach (b + 8) stays ahead
       of the next symbol's last sample, and word w replaces word w - 8 only when that word is below the
       next symbol's first word

Lane work at full load
~~~~~~~~~~~~~~~~~~~~~~

The table below gives one lane's work per grant period at full load (16 channels at k = 1, aligned
64-symbol grants, 32-symbol preambles, 8-symbol guards and windows of plus or minus 4 symbols). Windows
close about 2,925 cycles into the burst, the last sample arrives at 4,763, and a grant period is 5,400
cycles.

.. list-table:: Lane work per grant period at full load
   :header-rows: 1

   * - Item
     - Issues
     - Ring words
   * - Start passes, 16 x 32 symbols
     - 512
     - 560
   * - Held preamble symbols, 16 x 32
     - 512
     - 576
   * - Loop symbols, 16 x 32
     - 512
     - 512
   * - Total
     - 1,536 (28 percent of the period)
     - 1,648 (31 percent)

The second estimate reads no ring word, because it is taken from the held symbols. ftr_carrier_start
takes 32 estimates per lane per grant period.

The average load is low, but all of it comes after the windows close, and the symbol port, one
symbol per cycle for both lanes, has to carry all 2,048 symbols of a grant period from then on. No
output symbol leaves during the first start passes, and each lane also refills its prefetch buffers
after every pass (128 words). With a 32-entry symbol FIFO the lanes waited on the port, and
load_aligned reported 406 of 480 reports up to 374 cycles late. With the 512-entry FIFO the lanes run
ahead of the port, and load_aligned (make test) reports every burst within 378 cycles of its last
sample, 134 cycles inside the limit (352 before the second carrier estimate, 296 before the start
pass).

Report latency
~~~~~~~~~~~~~~

The latency statement of doc/interface.rst follows from the job's phases. With n channels of the lane
in progress and every sample of the burst in the ring at its window's close, its report leaves by the
close plus

    T_close = 120 + r (M + max(F - 1, 0)) + 22 (N - max(F - 1, 0)) + W + 170 cycles, r = max(3, 1.15 n)

The 120 cycles are the job accept with the first prefetch (about 16), the estimate with the start
offset (about 75) and the prefetch after the start pass (about 12), with room for ring retries. The
first budget took 80 cycles, and the one-channel latency tests of 33- and 40-symbol grants (make test)
came out 31 cycles over it. r is the spacing of the job's free symbols under round robin and ring
retries, 22 cycles is the loop round trip, and 170 covers the datapath, the summary, the ranging
arithmetic and up to 31 reports queued ahead. W is 30 cycles for a job with a second carrier estimate
and 0 otherwise. Its first loop symbol is picked 47 cycles after the tracked symbol (latency_one_40_w4,
make test), 25 more than the round trip, and the rest covers the round-robin turn of the pick. Without
W the one-channel tests of 33- and 40-symbol grants (make test) came out 18 cycles over the bound. A
probe run of latency_one_40_w4 shows one channel alone issuing its free symbols 3 and 7 cycles apart in
turn, 5 on average rather than the r = 3 of the formula, because the ring word of every second symbol
is still in flight when the hold-off ends. The other terms cover the difference, and the one-channel
tests keep 12 cycles to spare. A
burst still arriving is bounded by its last sample instead: the last symbol needs ring samples up to
four samples past the burst's last received sample, which is 150 cycles at k = 1 and 150 x 2^(k-1)
cycles at rate k, followed by the 170.

Special cases
~~~~~~~~~~~~~

The cases below involve a start pass in progress.

.. list-table:: Start pass in special cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Window closes while another channel of the lane is in its start pass
     - The new job is accepted when its channel is free and the lane's start handshake is idle. The
       passes share the start slots in turn, each with its own sums, and reach ftr_carrier_start in
       different cycles
   * - Ring words missing during the start pass (overrun)
     - The start symbol issues with zero samples and adds nothing. TRUNCATED is set. A half with no
       symbol left is absent, so the frequency is taken as 0. The gain reads high by the missing share,
       and the output symbols of those words are zero as well
   * - Deadline reached during the start pass
     - The channel enters zero mode. The remaining start symbols issue at once with zero samples. The
       output symbols still wait for the job's own start offset, then issue at once as zero, so a
       queued job of the same channel never meets this job's estimate. TRUNCATED and DEADLINE are set
       and the burst gives exactly N symbols
   * - clk reset during the start pass or the estimate
     - Every valid bit of interp, the carrier, ftr_carrier_start, the CORDICs, the divider and ted is
       reset, so no estimate or offset lands after the reset. The job is cleared without a report, as
       every queued grant is. The start sums have no reset and are cleared when the next job starts
   * - Skip job or length 0
     - No start pass. The summary goes out at once with no symbols
   * - No detection
     - The start pass runs at x + 8, the loop never runs, the whole preamble is held, e0 is 0, and
       there is no second estimate
   * - Ring words missing in the last 2h held symbols
     - The missing symbols add nothing to the second estimate. If a half is absent the second estimate
       is not loaded and the start pass's estimate derotates the data. resume_valid is given either way
   * - Deadline reached during the held preamble
     - The remaining held symbols issue at once as zero. The tracked symbol still launches the second
       estimate, and the first loop symbol waits for resume_valid like any other, so the job ends with
       exactly N symbols and a queued job of the channel never meets this job's estimate
   * - clk reset during the second estimate
     - The valid bits of ftr_carrier_start, the second estimate's rotation and resume_valid, and every
       wait bit of interp, are reset. The sums and present marks are cleared at the next start pass's
       hand-off


Ranging estimator
-----------------

The ranging estimator is fixed and does not depend on the profile's detector. It is built from the
data-aided maximum-likelihood errors of the preamble symbols, started from the refined detector position
t0. For each preamble symbol n < L - 1 with its samples present (the last preamble symbol is left out,
because the unknown data after it adds self-noise), with c[n] the known symbol and D[n] the derotated
derivative:

* s[n] = sum over both axes of sign(c[n]) D[n], in Q2.13 per sample
* late[n] = -s[n] x RANGE_GAIN / 16 in 2^-24 sample, which is Re(conj(c[n]) y'(t[n])) / p''(0).
  RANGE_GAIN is the profile's ranging gain (PROF_GAINS), 2048 x 16 / (1.25 sqrt(2) abs(p''(0) / p(0)))
  for its combined pulse, and its reset value 21,791 holds for roll-off 0.25
* drift[n] = the sum of the loop corrections (step - 2) of symbols 0 to n - 1, in 2^-24 sample
* E = sum of late[n], D0 = mean of drift[n], over the same symbols

The estimate less t0 is D0 + (C - E) / S, where S is the sum of the preamble's slope weights
w[n] = sum over m of Re(conj(c[n]) c[m]) p''(2(n - m)) / p''(0) and C the sum of its pattern offsets
with p' in place of p'', both over n < L - 1. With the loop held over the preamble D0 is the start
offset e0 of the start pass, and (C - E) / S, measured at t0 + e0, is the load of the step after the
last preamble symbol. The estimate is thus two steps of the same estimator, the first on the start
pass at t0 and the second on the held preamble at t0 + e0. S and C are the profile's RANGE_SLOPE and
RANGE_OFFSET (PROF_RANGING in doc/registers.rst), which software computes for the profile's preamble
and pulse, and the divider computes 1 / S when the job starts. Their reset values are those of the reset
preamble at PRE_OFFSET 0 with PRE_LENGTH 32, not the nominal S = L - 1 and C = 0. The first step sums
at most 32 symbols, so from L = 34 on it takes its own S0 and C0 (PROF_START), the same sums over
n < min(L - 1, 32). Below that they would equal S and C, and the block reads PROF_START only from
L = 34 on, so a profile of a short preamble needs no PROF_START of its own. These constants serve
grants of L symbols or more. A shorter grant takes constants of its own symbols, as described next.

The summary correction is the estimate less t0 in 1/8192 sample, saturated to +-32,767. The burst's
ranged position in the ring is peak_index + (refine + correction) / 8192 samples, and the arrival is

    a = peak_index x 8192 + refine + correction - 65,536 (1/8192 sample)

The pipeline constant is therefore exactly 65,536, the MF group delay of 8 samples. The interpolator
adds no delay of its own, because it evaluates y(base + mu) on the ring's index. Without a detection the
summary carries peak_index = round(x) + 8 and refine = x - round(x), so the same formula holds.

Grants shorter than the preamble
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grant of N < L symbols holds only the preamble symbols c[0] to c[N - 1], and nothing follows its last
symbol. S and C of the profile count the intersymbol terms of symbols that such a burst does not send,
so ted forms the constants of both steps from the grant's own symbols and from the lag table LAG_1 to
LAG_8 of the profile's coefficient set (doc/registers.rst, Coefficients). With
r(n, m) = Re(conj(c[n]) c[m]), which is -1, 0 or 1 for the unit QPSK points, the slope sum of the first
c symbols is

    T(c) = 16384 c + 2 x sum over k = 1 to 8 of LAG_k x sum over n = k to c - 1 of r(n, n - k)

in 2^-14. It is 16,384 times the sum of the slope weights over n, m < c, with the pulse's terms past a
lag of 8 symbols left out. The pattern offset over such a square set is exactly 0, because the terms
of p' cancel in pairs. The two steps use the rules below.

.. list-table:: Ranging of a grant shorter than the preamble (N < L)
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Rule
   * - Start offset
     - The start pass sums E0 over its own M symbols as for any grant (M = 2h, or 1 for N = 1, always 32
       or less, so c[n] comes from pre_reference). S0 = floor((T(M) + 128) / 256) in 1/64, the unit
       of START_SLOPE, and C0 = 0. ted computes S0 in six stages after the job starts (the axis
       differences at each lag in four groups of eight symbols, r_k, the products, their pairs and
       the sum), and e0 = (C0 - E0) / S0 follows with the arithmetic of the start offset.
       PROF_START and PROF_RANGING are not read
   * - Ranging load
     - Every held symbol n < N whose samples are present adds late[n] to E, the last one included,
       because no data follows it. The same symbols add v[n] to the slope sum V, with
       v[n] = 16384 + 2 x sum over k = 1 to min(8, n) of LAG_k r(n, n - k), so V = T(N) when every
       symbol is present. ted keeps the last eight known symbols of each channel for v[n] and
       forms it beside the ranging sums (cycles 14 to 16). ftr_ted_summary divides E by V in the
       divider of the correction, in place of the drift sum by its count. With E in 2^-24 sample
       and D = min(floor((V + 128) / 256), 65535) the load in 1/8192 sample is
       -sgn(E) min(floor(floor(abs(E) / 32) / D), 8191), or 0 when D is 0 or less
   * - Correction
     - e0 + load. D0 is e0, because the loop holds over every held symbol, so ted passes e0 to the
       summary in place of the loop's load. The tracked symbol N - 1 carries no load in the loop,
       because no symbol follows it

The estimate is thus the same two steps as for a full preamble, the start pass at t0 and the held
symbols at t0 + e0, and each divides the errors of the symbols sent by the slope of those symbols. A
grant of N >= L symbols is ranged as described above. top_short_ranging (make test) sends 256
grants of 16 to 31 symbols with the reset preamble at Es/N0 = 40 dB and carrier offsets up to 0.008
cycle per symbol, and every report lies within 0.05 symbol of the offset sent, with an RMS error of
0.0018 symbol.

Measured ranging bias over mu
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The noise-free ranging bias was measured through ftr_top by ``make ranging-bias``, which runs the model
case model_rolloff_bias and compares each report with the true offset. The case holds 16 bursts per
roll-off at k = 4, whose peaks lie n/16 sample past the grid (n = 0 to 15), with the ranging preamble.
The preamble runs at t0 + e0 with the loop held, and the estimate follows from it. The float model's
figures come from its receiver on the same samples. Every profile carries its own detector gain,
ranging gain, S and C, written by the model. The table below gives the mean and the largest error in
symbols.

.. list-table:: Noise-free ranging error over mu (make ranging-bias)
   :header-rows: 1

   * - Roll-off
     - RTL mean
     - RTL largest
     - Model mean
     - Model largest
   * - 0.25
     - 0.0004
     - 0.0071
     - 0.0006
     - 0.0073
   * - 0.5
     - -0.0002
     - 0.0034
     - 0.0000
     - 0.0034
   * - 1.0
     - 0.0001
     - 0.0029
     - 0.0002
     - 0.0032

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
     - A pick finds its channel active and idle and not waiting for a second estimate, resume_valid
       finds its channel waiting, a write-back that is not free finds its channel in
       flight, a free write-back steps exactly 2 samples, the step
       advance is 1 or 2 samples plus a fraction (mu stays in [0, 1)), a job ends with count equal to
       length, the write-back comes within 21 cycles of the issue, ring requests hold until accepted
       and are even, a response has a tag waiting, credits stay in range, and a channel enters zero
       mode only while sample b + 7 has not been written to the ring
   * - ftr_carrier_chk
     - An output symbol meets a loaded carrier context, one that reads the context phasor finds its
       last update landed, and a held symbol's phasor leaves its rotation in the cycle the symbol
       leaves the Farrow. No symbol after the held ones of a job with a second estimate reaches the
       carrier before that estimate, a second estimate finds no phase update of its channel pending,
       and a job starts only when no second estimate of its channel is due. A block add writes only a
       loaded context, never in or after the cycle of the job's second estimate and never in the cycle
       of a held pick of its channel, and a block add and a pick of two channels in one cycle both land
   * - ftr_carrier_track_chk
     - A block of held errors is read only when all its errors are summed, and no error lands in the
       block in the cycle of its read. The line sums are read only when the terms of held symbols 0 to
       23 have all landed, none lands in the cycle of the read, and no pick reads the line and a block
   * - ftr_ted_chk
     - No push into a full FIFO, symbol and summary streams hold until ready, no start or last symbol
       while the channel's summary is pending, no read of a channel's preamble sums or ranging sum
       while a write of that channel is pending, no job start in the cycle after a job start, and
       1 / S and 1 / S0 of a job written before the ranging load and the start offset read them

Verification
------------

The detector-loop testbench (dv/unit/ted) runs one lane of ftr_interp, ftr_carrier and ftr_ted with
the checkers bound, a ring model with random retries and a latency of 4 cycles, and random backpressure
on the symbol and summary streams. gen_ted_case.py writes the case from the float model: five QPSK
bursts at roll-off 0.25 and Es/N0 = 30 dB, one per detector, each with a 32-symbol preamble, 64 data
symbols, a random timing offset, phase and frequency offset, and the integer detection record. The
generator computes its own start pass (six-point interpolant, halves of 16 symbols) and start offset
on the float samples. It writes S0 and C0 of the preamble into the job as START_SLOPE and
START_OFFSET, and its start offset uses them from L = 34 on and the testbench's RANGE_SLOPE and
RANGE_OFFSET below that, as the block does. The expected estimate is the model's, run from t0 plus that
offset with the loop held over the preamble, and rebuilt with S = L - 1 and C = 0, which the testbench
writes as RANGE_SLOPE and RANGE_OFFSET into the profile of every job. Because START_SLOPE differs from
RANGE_SLOPE for the 32-symbol cases, every test of these cases also checks that the block takes the
start offset from RANGE_SLOPE and RANGE_OFFSET up to 33 symbols. start.txt gives each burst's true
phase at symbol 0 and at the first data symbol, its frequency and the filtered amplitude of a unit
symbol, taken from the waveform's parameters and the matched filter's taps.

With +soft_bound set, every soft symbol of a normal burst is compared with the unit constellation point
of the symbol that was sent, and a symbol farther away than the bound is an error. The soft_r25 case
holds 16 bursts at Es/N0 = 30 dB whose peaks sit 0 to 15/16 sample past the ring grid in steps of
1/16, which covers mu in [0, 1) and refine from -0.37 to +0.47 sample. ted_soft runs it with the reset
carrier gains (kc_phase 3, kc_freq 8). The start_r25, start_r50 and start_r100 cases hold the same 16
peak positions without noise at roll-offs 0.25, 0.5 and 1.0. The ted_start tests check the start
pass's estimate of every burst at symbol 0 and its second estimate at the first data symbol against
start.txt. Their bounds, 0.05 rad and 5 percent, are half of the 0.1 soft-symbol bound each. The
long_r25 case holds the same 16 peak positions without noise with a 64-symbol preamble. The pre256_r25
case holds five bursts at Es/N0 = 30 dB, one per detector, with a 256-symbol preamble, 64 data symbols
and carrier offsets up to 1.25 x 10^-3 cycle per sample. Its expected estimates are the float model's
with the held preamble tracked. The pre64_store_r25 case (dv/tests/cases/ted, with a 60 dB copy) holds
three bursts, ZCD, MZCD and MMD, of 64, 68 and 72 symbols with a 64-symbol preamble taken from store
symbol 401, each peaking 0.61 sample past the grid, without noise or carrier offset and at the reset
gains. With +rms_bound each burst's RMS error is held to B(N) of case.txt at any Es/N0. The results are
given below (make test).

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
       detector, each estimate within 0.0002 sample of the expected one. The lane issues 0.727 output and
       start-pass symbols per cycle
   * - ted_soft
     - Fails. Every burst has its estimate within 0.0002 sample of the expected one and no wrong
       decision, and every preamble symbol is within the bound, but 4 of 1,536 data symbols lie between
       0.100 and 0.153 from their point (the worst soft RMS error of a burst is 0.048 at mu = 0.5,
       against 0.032 for the noise alone). The float model with the same loop gains and the same
       second estimate misses these 4 symbols and one more on the same samples (gen_ted_case.py
       --soft-check), so the misses are left to the timing loop's self-noise and the noise
   * - ted_long
     - Every burst's estimate within 0.0002 sample of the expected one, every soft symbol within
       0.0996 of its point. The second estimate's phase error at symbol 64 is at most 0.0024 rad and
       its frequency error at most 1.8 x 10^-4 rad per symbol, against 0.021 rad at symbol 0 and
       9.8 x 10^-4 rad per symbol for the start pass
   * - ted_stop_held
     - The long_r25 case with the samples of one burst stopping at held symbol 46 and the deadline
       after the start pass. The rest of the held preamble and the data issue as zero, the first loop
       symbol still waits for the second estimate, and the burst gives its 128 symbols with TRUNCATED
       and DEADLINE
   * - ted_late_hole
     - The hole_r25 case (noise-free, carrier offsets up to 10^-3 cycle per sample) with the ring words
       of held symbols 0 to 15 of one burst turning bad when its start pass ends. The second estimate
       finds its first half absent and is not loaded, and the data symbols keep the start pass's
       estimate, within 0.042 of their points with a carrier offset of 1.2 x 10^-3 cycle per symbol.
       In a probe run with the load forced, outside make test, they lie up to 0.107 away
   * - ted_bound_high, ted_bound_next, ted_bound_low
     - Upper limit pending and installed during the burst, upper limit installed before the job is
       taken, and a lower limit under the first symbols. Every symbol is checked against the band of
       its limit, the zeroed ones with truncated and boundary, and out of window where a preamble or
       start-pass symbol is zeroed
   * - ted_bound_lag, ted_bound_catch, ted_bound_carry, ted_bound_jump
     - Two more installs while a burst lags behind its upper limit, an install in the cycle in which
       a crossing symbol is read, a pending index moved by a slip in the install cycle, and pending
       indices that show a floor for a few cycles after each of 40 jumps. The job keeps its own
       limits, none of the crossing symbols escapes, and no symbol is zeroed after a jump
   * - ted_serial
     - The ted_lock case with each burst sent only after the summary of the one before, so every burst
       runs alone in its lane with its free symbols three cycles apart and its tracked symbol six
       cycles behind. The results of ted_lock hold
   * - ted_start_r25, ted_start_r50, ted_start_r100
     - Over mu in [0, 1) in steps of 1/16 at roll-offs 0.25, 0.5 and 1.0: start phase error at most
       0.026, 0.014 and 0.004 rad, start gain error at most -1.4, -1.9 and -4.0 percent, start
       frequency error at most 1.4, 0.8 and 0.3 x 10^-3 rad per symbol. The errors follow the
       refinement error of t0. The second estimate's phase error at the first data symbol is at most
       0.0020, 0.0029 and 0.0033 rad and its frequency error at most 2.0 x 10^-4 rad per symbol, and
       its gain, that of the start pass, is off by at most -1.4, -1.9 and -4.0 percent. Noise-free soft
       symbols within 0.096, 0.058 and 0.038 of their points
   * - ted_pre256
     - Fails. Every held symbol from 2h on lies within 0.1 of its point, the worst phase error of a
       burst is 0.0996 rad, and every estimate is within 0.0003 sample of the expected one. Held
       symbol 26 of the MELD burst, which the tracking does not touch, lies 0.106 from its point, 9.9
       percent long, and the float model puts it 0.109 away. Data symbols 290 and 314 lie 0.100 and
       0.101 away, as in ted_soft. Without the tracking, 365 of the 1,600 soft symbols lay past the
       bound, by up to 0.281 (make sim TEST=ted_pre256 on the carrier before the change)
   * - ted_pre256_wide
     - Fails. The pre256_r25 case with KC_PHASE 0, which the held preamble takes as 3. Every tracked
       held symbol lies within 0.1 of its point. Symbol 26 misses as in ted_pre256, and data symbol
       290 of the MELD burst lies 0.104 away under the wide data loop. A probe build without the
       clamp put 972 of the 1,600 soft symbols past the bound, with phase errors up to a half turn
       (make sim TEST=ted_pre256_wide)
   * - ted_pre64_held, ted_pre64_held_60db
     - Every soft symbol within 0.065 of its point and each burst's RMS error at most 0.0244 without
       noise and 0.0243 at 60 dB, against B(N) of 0.030 and 0.0313. Without the line correction the
       RMS errors were 0.044 to 0.047 (make sim TEST=ted_pre64_held on the carrier before the change)
   * - sym_merge
     - 4,000 symbols per lane with random gaps and 30 percent output backpressure arrive in lane order
       with their markers

The noise-free floor of the data symbols is set by the data loop's timing wander, not by the
interpolant or the carrier. gen_ted_case.py --soft-check runs the float model on a case with the
testbench's loop gains (KP_DATA 4, KI_DATA 9) and the block's carrier estimates, and measures each
burst's data symbols three ways: the soft value at the true instants with the true carrier, at the
loop's instants with the true carrier, and as the block derotates them. The largest distances over the
start cases are listed below, with the largest timing error of the loop.

.. list-table:: Noise-free data symbol floor of the float model (gen_ted_case.py --soft-check)
   :header-rows: 1

   * - Roll-off
     - True instants
     - Loop instants
     - As the block
     - Loop timing error (sample)
     - RTL (ted_start)
   * - 0.25
     - 0.032
     - 0.109
     - 0.099
     - 0.103
     - 0.096
   * - 0.5
     - 0.045
     - 0.067
     - 0.057
     - 0.070
     - 0.058
   * - 1.0
     - 0.069
     - 0.071
     - 0.037
     - 0.060
     - 0.038

At the true instants the six-point soft value misses most near mu = 0.5, and at roll-off 1.0 that miss
is mostly a gain loss, which the carrier's gain removes. The decision-directed ZCD, MZCD, ELD and MELD
loops wander up to 0.10 sample on the data pattern at these gains, while MMD stays within 0.01 sample
at roll-offs 0.25 and 0.5, and the soft error follows the wander. With the carrier taken twice, the
block's data symbols lie within 0.005 of the float model's worst at every roll-off.

Each lane unit was synthesized alone at the slow corner against the 2.604 ns clock with the start
pass, the held preamble, the second carrier estimate and the RAM symbol FIFO in place
(make synth-unit-ftr_interp,
make synth-unit-ftr_carrier, make synth-unit-ftr_ted). The ftr_interp figures include the preamble
reference of every channel (1,024 flops per lane), and the ftr_carrier figures the held preamble
tracking with its line correction. The results are listed below.

.. list-table:: Lane units alone at the slow corner
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM macros
     - Slack (ps)
   * - ftr_interp
     - 100,735
     - 21,314
     - 0
     - 14.7
   * - ftr_carrier
     - 86,599
     - 21,965
     - 0
     - 21.8
   * - ftr_ted
     - 63,425
     - 18,991
     - 4
     - 1.9

The slack is that of the synthesis estimate of the layout. The latest paths are the start offset into
the base in ftr_interp, the range product of the start pass ranging sum in ftr_carrier_start, and
in ftr_ted the channel select of the previous symbol's points from the input into the detector error.
The full block has not been synthesized with these units, and layout was not run.

The delay variance runs use ftr_ted_ndv_tb, with one lane per roll-off (0.25, 0.5, 1.0) and each
job's DETECTOR_GAIN set for a first-order loop at B_L T = 0.01 (K = 0.04 / 1.02 over each detector's
slope).
Each stream of 4,096 symbols runs decision-directed from a start at sample 16, and the timing estimate
t[n] - 2n of every symbol is written to tau_<detector>_r<roll-off x 100>_e<Es/N0>.txt for the model's
comparison.
