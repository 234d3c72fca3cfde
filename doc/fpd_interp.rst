First-path interpolation core
=============================

``sfu_fpd_interp_core`` places the first path of a frame to 1/64 sample.
The detector calls it once per frame with the leading edge e (the first
CIR sample above the threshold) and the six complex samples x[e − 1] to
x[e + 4]. The core interpolates them to a 1/8-sample grid, takes the first
local maximum of the squared magnitude on that grid that is at least as
strong as the edge, and refines it with a parabola. All of it is integer
arithmetic, so a model can repeat it bit for bit from the rules below.

At the sample rate a weak first path often shows no peak of its own. With
a first path 6 dB below a reflection 2 ns later, in phase and half a sample
off the grid, the samples read 0.25, 0.25, 0.50, 0.50 and a parabola on
the raw samples takes the reflection. On the grid of 1/8 sample the first
path shows its own maximum.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Block clock, 500 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``fpd_interp_start``
     - in
     - 1
     - One-cycle request. Samples and edge are taken in this cycle.
   * - ``fpd_interp_edge_index``
     - in
     - LOG2N
     - Index of the edge sample e, 0 to N − 1.
   * - ``fpd_interp_samples``
     - in
     - 6 × 48
     - x[e − 1 + k] in bits [48k + 47 : 48k], each {imag[23:0], real[23:0]},
       two's complement. x[e − 1] is in the low 48 bits.
   * - ``fpd_interp_busy``
     - out
     - 1
     - High from the cycle after the start up to and including the done
       cycle.
   * - ``fpd_interp_done``
     - out
     - 1
     - One-cycle pulse with the result.
   * - ``fpd_interp_first_path``
     - out
     - LOG2N + 6
     - First-path position in 1/64 sample, modulo 64N. Held until the
       next done.

The parameter ``FFT_N`` sets N. A start must not come while ``fpd_interp_busy``
is high, and it may come in the cycle after done. ``fpd_interp_done`` is
asserted exactly 100 cycles after the start cycle, whatever the data. A
reset drops a request in flight, and no done follows it.

Algorithm
---------

Sample k of the window (k = 0 to 5) is x[e − 1 + k]. Fine point j
(j = 0 to 31) lies at e − 1 + j/8, so point 8 is the edge sample and the
grid ends at e + 2.875.

#. **Scale.** Let S be the OR of the absolute values of all twelve
   components (24 bits) and p the position of its highest set bit. The
   shift is s = 22 − p for p below 22, 0 for p of 22 or 23, and 22 when S
   is zero. Each component becomes v = floor(x × 2^s / 256), 16 bits. The
   largest component then lies between 2^14 and 2^15.
#. **Interpolate.** With coefficients c[j][k] from the table (integers,
   Q2.14), each component of point j is
   y = Σ floor(v[k] × c[j][k] / 2^14) over k = 0 to 5, and
   w = floor(y / 4). The same coefficients serve real and imaginary parts.
#. **Magnitude.** m[j] = floor((w_re² + w_im²) / 128).
#. **Search.** The candidates are j = 4 to 30, from half a sample before
   the edge on. The first path is the first candidate with m[j] > m[j − 1],
   m[j] ≥ m[j + 1] and m[j] ≥ m[8]. A maximum weaker than the edge point is
   passed over wherever it lies, because the edge is above the detector
   threshold and a first path is never weaker than the first sample above
   it.
#. **Refine.** With a = m[j − 1], b = m[j], c = m[j + 1],
   n = c − a and d = 2b − a − c (never zero at a maximum), the fraction is
   q = floor((8 abs(n) + d) / (2d)) with the sign of n. This is 4n/d rounded
   half away from zero, and it lies from −4 to 4 because abs(n) ≤ d.
#. **No maximum.** If no candidate qualifies, the magnitude climbs or falls
   through the whole range, or every maximum in it is weaker than the edge
   point. We then take the candidate with the largest m (the earliest of
   equals) and q = 0. Point 8 is a candidate, so this m is never below m[8]
   either.
#. **Position.** first_path = ((e − 1) × 64 + 8j + q) mod 64N, so e = 0
   refers back to sample N − 1.

The result always lies from 28 to 244 units after (e − 1) × 64, which the
bound checker asserts.

For example, a clean path at e − 1 + 1.3 samples gives its largest fine
magnitude at j = 10 (1.25 samples). If m[9], m[10] and m[11] are 1,000,000,
1,016,000 and 1,010,000, then n = 10,000, d = 22,000 and
q = floor(102,000 / 44,000) = 2, so the result is (e − 1) × 64 + 82, which
is 1.281 samples after e − 1.

The edge rule matters for a narrow pulse, as the correlation engine gives
for a single path. With e = 33 and the samples x[32] to x[37] equal to
−3,458 + 903i, 150,639 + 63,918i, 898,526 + 359,540i, 161,100 + 65,641i,
335 + 388i and −7,781 − 2,339i, the FIR rings ahead of the edge and forms a
small maximum at j = 4. It is weaker than m[8], so it is passed over, and
the result is 2,177 (34.02 samples) instead of 2,077 (32.45 samples).

FIR design
----------

The six samples are all the window holds, so every fine point gets its own
six-tap filter over the whole window (a polyphase FIR with 32 phases).
``rtl/fpd/gen_interp_coef.py`` designs it and writes the table
``sfu_fpd_interp_coef``.

The pulse of the channel model (:doc:`models`) is a Gaussian with
σ = 0.5367 ns. Its spectrum is still at a quarter of its peak amplitude at
500 MHz, so the sampled CIR aliases and an ideal band-limited interpolator
leaves a bias that depends on the sub-sample phase. Instead we fit each
phase by least squares to the pulse family itself. For fine point t, the
coefficients minimize the weighted mean square of g(t − τ) − Σ c[k] g(k − τ)
over pulse positions τ from 0.3 to 5.5 samples after e − 1, where g is the
pulse. Positions within 0.375
sample of t weigh 31 times more, because there the filter must place a
peak, and elsewhere it only has to keep a reflection's tail out. A ridge
term of 10^-4 keeps the noise gain near one. Pulses earlier than 0.3 are
left out, because they would have moved the edge a sample earlier.

The taps are rounded to Q2.14. The largest row has an absolute sum of 2.45,
and the generator refuses a table above 3, which the datapath widths rely
on.

The design was compared in floating point on the test families below
(errors in 1/64 sample, RMS).

.. list-table::
   :header-rows: 1

   * - Interpolator
     - Single path
     - Two paths
   * - Parabola on the raw samples
     - 11.0
     - 64.8, reflection often taken
   * - Hann-windowed sinc over the six samples
     - 5.0
     - 20.0, reflection sometimes taken
   * - Least squares, unweighted
     - 4.8
     - 6.1
   * - Least squares, weighted (the table)
     - 1.0
     - 6.0

The remaining two-path error comes from the reflection's pulse, which six
samples cannot fully separate from the first path.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Value
     - Format
     - Bits
   * - Input component x
     - signed integer
     - 24
   * - Shift s
     - unsigned, 0 to 22
     - 5
   * - Scaled component v
     - signed integer
     - 16
   * - Coefficient c
     - signed Q2.14
     - 16
   * - Term floor(v × c / 2^14)
     - signed integer
     - 18
   * - Sum y of six terms
     - signed integer, below 3 × 2^15 in magnitude
     - 18
   * - Fine value w
     - signed integer
     - 16
   * - Power w_re² + w_im²
     - unsigned integer
     - 31
   * - Magnitude m
     - unsigned integer
     - 24
   * - n and d
     - signed and unsigned integers
     - 25 and 26
   * - Fraction q
     - signed, −4 to 4
     - 4

Sixteen bits after scaling are plenty. The CIR path is specified at 45 dB
SQNR, while the scaled samples carry quantization noise about 90 dB below
the largest sample, so even the edge sample, 12 to 18 dB below it, keeps
a margin of more than 25 dB. Twelve bits would bring that margin down to
about 5 dB and save little, because every multiply is split over three
stages anyway. The row sums bound abs(y) below 3 × 2^15, so w
fits 16 bits without saturation. The power keeps its top 24 bits. For a
path 6 dB below the largest sample, m is still near 2^15 and d near 2^12,
far more than the fraction needs.

Pipeline and latency
--------------------

The core is used once per frame, so it trades time for area. A fine point
takes two cycles. Taps 0 to 2 pass through three multipliers per component
in the first cycle and taps 3 to 5 through the same multipliers in the
second, and one squarer takes the real part and then the imaginary part.

.. list-table::
   :header-rows: 1

   * - Cycles after start
     - Step
   * - 1 to 4
     - Capture, OR of the magnitudes, shift, scaled samples
   * - 4 to 67
     - Sweep, one fine point every two cycles, point 8 first
   * - 10 stages
     - Table, seven multiply stages, three-term sum, sum of both halves
   * - 11 stages
     - Seven squarer stages for each component, the power in two halves, then the magnitude
   * - 88
     - Last point searched
   * - 89 to 99
     - Parabola in four stages, divider set-up, three quotient bits of two cycles each, position
   * - 100
     - ``fpd_interp_done``

The sweep runs point 8 first and then points 0 to 31 without it, so the
search holds m[8] before it meets any candidate. It replays the held m[8]
in the free cycle after point 7, which keeps the search in grid order. The
replayed power is loaded into the magnitude register itself, so the search
compares registers only. The rise from one point to the next and the test
against the edge point are registered with each point, which leaves one
compare between the candidate and its right neighbour in the cycle that
decides.

The table is read with the next point, a cycle ahead of the lanes, so that
the three taps and the six sample components of a half are chosen in front
of a register and no mux sits before the multipliers. The imaginary
multipliers take their own copy of the taps, which halves the load on each
tap register. The latency is the same as with the select behind the table.

Every multiply takes seven stages. The first registers a copy of the
operands for each part, so that no operand bit drives more than about
eight gates. The second forms byte products, the first operand cut into two
bytes and the second into three unsigned 4-bit parts and one 3-bit part of
its low 15 bits. The third joins the bytes of each part, and the fourth adds
the parts in pairs. The fifth adds the sign row, the inverted first operand
selected by the sign bit of the second plus a carry, which stands for
−2^15 times the first operand. The last two add the pairs, the low 16 bits
first and the top bits with the carry a cycle later. Signed 4-bit parts,
and unsigned parts without their own operand copies, were left with less
than 50 ps of slack by synthesis of the whole block, because of the
operand fan-out. In a synthesis of one multiplier alone, the copies and
the extra stages added 365 flops, and the core has seven. The core has six
16 × 16 multipliers for the taps and one squarer. The squarer's operand is
a register that takes the real part and then the imaginary part, so no
select sits in front of it. The power is the sum of both squares, which is
likewise added in two halves a cycle apart.

The parabola keeps every add within 16 bits. The low 12 bits of
n = r − l and of l + r come first and their top bits with the carries a
cycle later. Then come the magnitude of n and the low 13 bits of
d = 2m − l − r, then the top bits of d with the low half of the dividend
8|n| + d, and the dividend's top bits at the divider's set-up. The divider
is a restoring divider with one quotient bit every two cycles. The divisor
register starts at 8d and halves every step. In the first cycle of a step
the low 15 bits of the trial difference and their borrow are registered,
and in the second the top bits are subtracted and the difference is kept
or dropped by its sign. The position is summed a cycle after the last
quotient bit.

In ``make synth`` of the whole block, the worst endpoint of the core keeps
306 ps of setup slack before repair, and no path of the detector, the
timestamp unit or the host comes within 200 ps of the clock. Synthesis
results move by 50 to 200 ps from one build to the next, so we pipeline
every path of the detector for more than 200 ps. Folding the FIR halves
the number of tap multipliers against one point per cycle. Place and
route were not run on the core alone.

Verification
------------

The unit testbench ``dv/unit/interp/tb_sfu_fpd_interp.sv`` runs with the
checker bound, for example through ``tools/sim.sh build/interp
tb_sfu_fpd_interp 1 dv/unit/interp/tb.f``. It builds each CIR from the
pulse of the channel model, finds the edge as the detector does (the first
sample at or above a fraction of the largest magnitude) and takes the truth
from the path positions it placed. Every request is also compared bit for
bit with a reference model in the testbench, written from the rules above,
and its latency is checked. Random words at random scales and edges,
including e = 0 and e = N − 1, all-zero and full-scale windows, and ramps
with no maximum complete the exact comparison. The narrow pulse above runs
as a directed case and must land within 8 units of 34.0 samples. The test
also fails if no random window has a maximum passed over for being weaker
than the edge, and the checker asserts that neither the maximum taken nor
the largest candidate is below m[8]. A reset in mid-request checks that no
done follows and that the next request runs.

Each family runs every sub-sample offset from 0 to 63/64 with random
amplitudes from 2^16 to 2^22. The two-path families put the first path
6 dB below a reflection 2 ns later. Errors are in 1/64 sample, from seed 1.
The edge rule changes none of these results on seed 1, because in these
families the first maximum is not weaker than the edge point.

.. list-table::
   :header-rows: 1

   * - Family
     - Runs
     - Bias
     - RMS
     - Largest
     - Limits (bias, RMS, largest)
   * - Single path, random phase, threshold 1/4
     - 256
     - 0.73
     - 1.02
     - 2
     - 2, 3, 8
   * - Two paths, relative phase 0, π/2, π, 3π/2 and random
     - 320
     - 0.89
     - 6.02
     - 16
     - 3, 8, 24
   * - Two paths, random relative phase
     - 320
     - 0.83
     - 5.98
     - 16
     - 3, 8, 24
   * - Two paths, threshold from 0.1 to 0.3
     - 320
     - 0.99
     - 5.86
     - 16
     - 3, 8, 24
   * - Two paths, complex noise 40 dB below the reflection
     - 320
     - 0.72
     - 6.15
     - 17
     - 3, 9, 32

The limits follow from the range target. The anchor's RX timestamp enters
the double-sided ranging formula with a weight of about one half, so an
error of 8 units RMS (125 ps) costs about 1.9 cm of range RMS and leaves
most of the 5 cm for noise and the other timestamps. The single-path limits
are about three times the design's error, so a wrong table or rounding
shows. A largest error of 24 units stays far below the 128 units of a
reflection taken for the first path.