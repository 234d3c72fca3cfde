Angle-of-arrival block: interface specification
===============================================

``sfu_aoa`` measures the direction of a controller from the carrier phase
difference between two antennas of the anchor. It finds the preamble on
antenna A, correlates every preamble symbol of both antennas against the code
in a window of channel taps around the strongest path, sums the cross
products of the two antennas over the preamble, and at the end of the frame
maps the calibrated phase difference at the first path to an angle through a
host-loaded table. It is a block of its own, with its own registers and
result FIFO, so a chip can carry it with the ranging baseband ``sfu_top`` or
without it. This document specifies what is seen at its ports and registers.
A testbench written from it alone must be able to predict every result
field, or the bound within which it must fall.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``FFT_N``
     - 1024
     - 256, 512, 1024
     - Symbol length N in samples. The code has N/4 chips.
   * - ``WINDOW``
     - 32
     - 16 to 64, a multiple of 4
     - Window taps W per antenna, at one-sample spacing.
   * - ``FIFO_DEPTH``
     - 8
     - 2 to 32
     - Entries of the result FIFO.

The products of one symbol are shared among M multipliers, with M the least
count that fits them into the time a symbol allows (``sfu_aoa.vh``). A build
that would need more than four is refused at elaboration, and
``CONFIG_INFO`` reports M.

.. list-table::
   :header-rows: 1

   * - N
     - M at W = 16
     - M at W = 32
     - M at W = 64
   * - 256
     - 2
     - 4
     - refused (8)
   * - 512
     - 1
     - 2
     - 3
   * - 1,024
     - 1
     - 1
     - 2

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 500 MHz clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released through a synchronizer.
   * - ``adc_a_valid``, ``adc_a_i0``, ``adc_a_q0``, ``adc_a_i1``, ``adc_a_q1``
     - in
     - 1, 4 × 8
     - Antenna A, two complex samples per cycle in two's complement, lane 0
       earlier. A pair without ``adc_a_valid`` counts as zero.
   * - ``adc_b_valid``, ``adc_b_i0``, ``adc_b_q0``, ``adc_b_i1``, ``adc_b_q1``
     - in
     - 1, 4 × 8
     - Antenna B, in the same format and sampled in the same cycles.
   * - ``rx_suspend``
     - in
     - 1
     - Suspends the receiver, for example during the anchor's own
       transmissions.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 requester side.
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 completer side.
   * - ``irq``
     - out
     - 1
     - Interrupt, a level: the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

Time
----

Time is that of the ranging baseband. It is counted in units of 1/64 sample
(15.625 ps) by a 40-bit system time that advances by 128 every cycle and
wraps every 2^40 units. A sample present at the ADC port in a cycle whose
system time is t has the time t in lane 0 and t + 64 in lane 1. The host can
load bits 39:7 of the system time and take a snapshot of it, with the
registers and rules of the baseband, so the two blocks of one chip can run
on the same time. All time arithmetic is modulo 2^40.

Reset
-----

While ``rst_n`` is low, and until its synchronized release has completed,
no port accepts a transfer. ``pready`` is low and the ADC samples are
ignored. ``pready`` rises one cycle after the internal reset ends, so it is
high from the third rising edge of ``clk`` after ``rst_n`` rises. An APB
access whose setup phase is in the cycle in which ``rst_n`` rises therefore
sees two wait states. The reset clears all state and every register to its reset value. The block has one
clock domain, so this is its only hardware reset.

The soft resets act on one part of the block each, in the cycle after the
write of ``SOFT_RESET``.

.. list-table::
   :header-rows: 1

   * - Soft reset
     - Clears
     - Keeps
   * - Receive-path reset
     - Acquisition, the tap correlators, the sums and a result being
       computed. A frame past detection ends with a result of status
       ``ABORTED``. The search restarts if ``RX_ENABLE`` is set.
     - Configuration, the code, the table, the offset, a running
       calibration, the system time and the FIFO.
   * - FIFO flush
     - The result FIFO and the drop count.
     - Everything else. A result pushed in the flush cycle is kept.

Receive path
------------

Samples
~~~~~~~

Each antenna's samples pass a DC removal of the baseband's kind, one
estimate per antenna and component, with the time-constant shift of
``FE_CFG`` (0 bypasses it). The estimate is frozen from detection until the
frame's result is pushed. The corrected sample, in units of a quarter ADC
step, is saturated to 10 bits (−512 to 511). This is the sample that the
baseband hands to its acquisition at its default gain of 4.0. Sample n of a
stream is lane n mod 2 of the n/2-th cycle, and x_A(n) and x_B(n) denote the
corrected samples. Everything below is defined on them.

Acquisition
~~~~~~~~~~~

Acquisition works on antenna A alone with the baseband's rules
(``ACQ_CFG0`` and ``ACQ_CFG1`` have the baseband's meaning). A chip-rate
sliding correlator is compared with the noise floor, and the frame is
detected after M symbols in a row above the threshold at the same chip
phase, within one chip. Detection fixes the aligned position A, the sample
at which a symbol starts for the strongest chip phase. A lies on the chip
grid of the receiver's own symbol count, as in the baseband, so the sample
nearest the peak of a single path is 0 to 3 samples after A (plus the drift
before the slips start). The window moves in whole samples and lags a
drifting path by up to half a sample between slips, so the path lies
between 3W/4 − 1 and 3W/4 + 4 in the window, plus that drift. The leading
edge of E at the default peak fraction lies up to about 1.5 samples before
the peak of a 500 MHz pulse, so the first-path tap at the marker period
lies between 3W/4 − 2 and 3W/4 + 4 (3W/4 − 1 and up with the testbench's
Gaussian pulse, whose edge lies less than a sample before its peak). The
chip phase is then tracked within one chip per symbol, and a tracked
magnitude at or below the threshold in two symbols in a row ends the frame
with ``LOST_LOCK``.

The window base of the first period is b_0 = A − 3W/4 + jN for the
smallest j that leaves time to start it after detection. Period s then
covers the samples from b_s up to b_{s+1} (at most N of them), and the base
of the next period is

   b_{s+1} = b_s + N + slip(s+1), with slip(s+1) in {−1, 0, +1}.

Over the first K tracked symbols after detection (``ACQ_CFG0``), acquisition
sums c(j)·conj(c(j−1)) of the tracked correlation, and a CORDIC turns the
sum into the carrier phase step per symbol. As in the baseband, this gives
the drift d per symbol in units of 2^-24 sample, d = (step·R) >> (20 −
log2 N), with the NCO step ``step`` in turns per sample times 2^28 and R the
drift ratio. A positive d means that the remote clock is fast, so its
symbols arrive early. The slips start with period s_e, the first period
that begins after the estimate is done. The residual e is 0 at b_{s_e}, and
at every later boundary

* e becomes e − d,
* if e > 2^23, the slip is +1 and e drops by 2^24,
* if e < −2^23, the slip is −1 and e grows by 2^24,
* otherwise the slip is 0.

Before s_e every slip is 0. A slip of +1 leaves the sample b_s + N in no
period, and a slip of −1 makes period s one sample short, because its last
sample is the first of period s + 1. The window moves with the paths, so a
path stays on its tap, and the sums are never moved.

The marker carries the negated code. Once the estimate is done, acquisition
tests every tracked symbol with

   Re(c(j)·conj(c(j−1))·e^(−iφ)) + f·(\|c(j−1)\|² >> 8) < 0,

with φ the mean carrier phase step of the estimate and f the marker fraction
(``ACQ_CFG1``, unsigned Q0.8). It must not exceed 0xC0 (0.75). No marker is
looked for during the estimate. The period whose symbol holds the marker is
the marker period, the last one summed. A frame without a marker within
1,024 tracked symbols after detection ends with ``MARKER_TIMEOUT``, and a
marker with fewer than the minimum summed symbols (``ACQ_CFG1``) ends it
with ``SHORT_PREAMBLE``. A marker that arrives during the estimate is not
seen, so such a frame ends with ``LOST_LOCK`` once the preamble has
stopped. A frame that
``RX_ENABLE`` cleared, ``rx_suspend`` or a receive-path reset cuts short
after detection ends with ``ABORTED``. Every frame that passes detection
produces exactly one result. A search that is stopped before detection
produces none. The next search starts in the cycle after the result is
pushed.

The receiver is idle while ``RX_ENABLE`` is clear or while ``rx_suspend``,
taken through a register, is high. It is idle from the cycle after
``rx_suspend`` rises to the cycle after it falls.

Tap correlators
~~~~~~~~~~~~~~~

Let c(m) be chip m of the code, in {−1, 0, +1}, and let u mod N be taken in
0 to N − 1. For each antenna X, period s and lag k, the tap is

   h_X(s, k) = Σ x_X(n)·c(((n − b_s − k) mod N) / 4),

summed over the samples n of period s with n − b_s − k a multiple of four.
The window taps are k = 0 to W − 1, and the four noise taps are the lags
k = W/2 + N/2 + i for i = 0 to 3. A tap is exact and 10 + log2(N/4) bits
wide. It can leave that range in one case only, a code whose nonzero chips
are all −1 met by samples that all sit at −512, where the tap wraps to
−2^(9 + log2(N/4)). No usable code gives this.

Cross products and sums
~~~~~~~~~~~~~~~~~~~~~~~

The product operands are the taps shifted right arithmetically by
log2(N/4) − 6 bits (0 at N = 256, 1 at 512, 2 at 1,024), which leaves 16
bits: a_X(s, k) = h_X(s, k) >>> (log2 N − 8). Every period from period 0
through the marker period is summed, S periods in all. For each window tap
k, with saturating adds taken in period order,

* P(k) = Σ a_B(s, k)·conj(a_A(s, k)), each component a signed 38-bit sum,
* E_A(k) = Σ \|a_A(s, k)\|² and E_B(k) = Σ \|a_B(s, k)\|², unsigned 38-bit sums,

and for each noise tap i the unsigned 38-bit sums N_A(i) and N_B(i) in the
same way. A per-period product is exact. An add that leaves the range of
its sum clamps it to the nearest limit (P components −2^37 to 2^37 − 1,
energies 0 to 2^38 − 1) and sets the frame's saturation flag.

Angle
~~~~~

When the marker period's products are in, the result is computed from the
sums. With E(k) = E_A(k) + E_B(k) and the noise floor

   F = (N_A(0) + N_B(0) + … + N_A(3) + N_B(3)) >> 2,

the threshold is T = max((q_n·F) >> 4, (q_p·max_k E(k)) >> 8), with the noise
factor q_n (unsigned Q4.4) and the peak fraction q_p (unsigned Q0.8) of
``ANGLE_CFG``. The first path is the smallest k with E(k) > T, the leading
edge. Without such a tap the frame has no path.

P at the path is normalized for the CORDIC and the quality figures. With m
the larger of \|Re P\| and \|Im P\|, and bitlen(v) the number of bits of v
(0 for 0),

   σ = max(0, bitlen(m) − 15), x = Re P >>> σ, y = Im P >>> σ.

The raw phase comes from a CORDIC in vectoring mode on (x, y), in units of
2^-16 turn:

1. If x < 0, then x, y become −x, −y and z = 32,768, else z = 0.
2. For i = 0 to 13: if y ≥ 0, then x, y, z become x + (y >>> i),
   y − (x >>> i), z + α_i, else x − (y >>> i), y + (x >>> i), z − α_i,
   all at once, with α = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20,
   10, 5, 3, 1.
3. The raw phase is z mod 2^16.

The raw phase is the phase of antenna B against antenna A. The calibrated
phase is ψ = (raw − ``OFFSET``) mod 2^16, read as a signed number, so −2^15
is −π. The span ``SPAN`` gives the lowest and highest valid calibrated
phase, lo and hi (signed). A ψ below lo is replaced by lo, and one above hi
by hi, and the frame is flagged outside the span. The test against lo comes
first, so with lo above hi a ψ below lo takes lo. The angle is the table's
linear interpolation at the clamped ψ. With u = ψ + 2^15 (0 to 65,535),
i = u >> 10 and f = u mod 1,024,

   angle = T_i + (((T_{i+1} − T_i)·f) >>> 10),

in signed 16-bit units of 2^-15 half turn (16,384 is 90 degrees). The
table entries T_0 to T_64 lie at ψ = −2^15 + 1,024·i.

The quality figures use normalized energies. With σ_A = max(0,
bitlen(E_A) − 16), e_A = E_A >> σ_A, and the same for B at the path,

* the squared coherence is C = min(65,535, floor(((x² + y²)·2^ε) / (e_A·e_B)))
  with ε = 2σ − σ_A − σ_B + 15, in unsigned Q1.15, and 0 when e_A·e_B is 0,
* the power ratio is R = min(65,535, floor((e_B·2^(σ_B − σ_A + 8)) / e_A))
  in unsigned Q8.8, and 65,535 when e_A is 0.

A floor with a negative power of two is that of the exact quotient, so for
example ε = −3 gives floor((x² + y²) / (8·e_A·e_B)). C is near 32,768 for a
clean single path. The figures come from one divider of the block's own, once
per frame.

Results
-------

Every frame that passes detection pushes one entry of ten 32-bit words into
the result FIFO. The status is one code:

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - ``OK``
     - A good angle.
   * - 1
     - ``NO_PATH``
     - No window tap above the threshold.
   * - 2
     - ``FIRST_TAP``
     - The first path is tap 0, so the window may have started too late.
   * - 3
     - ``OUTSIDE_SPAN``
     - ψ was outside the span, and the angle is clamped.
   * - 4
     - ``SATURATED``
     - A sum saturated. The fields are computed as usual.
   * - 5
     - ``LOST_LOCK``
     - Lock lost before the marker.
   * - 6
     - ``MARKER_TIMEOUT``
     - No marker within 1,024 tracked symbols.
   * - 7
     - ``SHORT_PREAMBLE``
     - Fewer symbols summed than the minimum.
   * - 8
     - ``ABORTED``
     - Cut short by ``RX_ENABLE``, ``rx_suspend`` or a receive-path reset.

Codes 2 and 3 flag a usable angle, and the others are frame errors. Of several conditions the
highest in the order 4, 1, 2, 3 is reported. Codes 5 to 8 end the frame
before the sums are complete, and their entries carry only the status and
the tag, with every other field 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - Status
   * - 0
     - 15:8
     - Tag
   * - 0
     - 26:16
     - S, the periods summed
   * - 1
     - 15:0
     - Angle, signed
   * - 1
     - 31:16
     - Calibrated phase ψ before clamping, signed
   * - 2
     - 15:0
     - Raw phase
   * - 2
     - 21:16
     - First-path tap k
   * - 2
     - 31:24
     - Path time bits 39:32
   * - 3
     - 31:0
     - Path time bits 31:0
   * - 4
     - 15:0
     - Squared coherence C
   * - 4
     - 31:16
     - Power ratio R
   * - 5
     - 31:0
     - E(k) at the path, bits 31:0
   * - 6
     - 31:0
     - Noise floor F, bits 31:0
   * - 7
     - 7:0
     - E(k) bits 39:32
   * - 7
     - 15:8
     - F bits 39:32
   * - 7
     - 23:16
     - s_e, the first period with slips
   * - 8
     - 31:0
     - Base time bits 31:0
   * - 9
     - 7:0
     - Base time bits 39:32
   * - 9
     - 31:8
     - Drift d, signed

The path time is the time of sample b_M + k, with b_M the base of the marker
period, which is where the marker's first chip arrives on the first path.
The base time is the time of sample b_0. Unused bits are 0. An entry
without a path (``NO_PATH``, or ``SATURATED`` without a path) has the angle,
both phases, the tap, the path time, E, C and R at 0, and the other fields
as usual. For example, word 0 reading 0x0040_1700 is an ``OK`` result with
tag 0x17 over 64 periods.

The tag is that of ``TAG``, a counter that the host loads and that advances
by one after every push, whether the FIFO keeps the result or drops it, so a
gap in the tags read shows where results were dropped. Writing the same
value into the baseband's ``RX_TAG`` and into ``TAG`` before the first frame
makes the results of one frame carry the same tag in both blocks, because
each block reports every frame that passes its detection. The path time
pairs them as well: it lies within a few samples of the baseband's T_rx plus
its RX antenna delay.

The result is in the FIFO at most 600 cycles after the end of the marker
symbol.

Result FIFO
-----------

The FIFO never stalls the receive path. A push into a full FIFO is dropped,
counts in the drop count (``FIFO_STATUS``, saturating at 65,535) and sets
its interrupt, but not the two interrupts of a pushed result, which only a
result that enters the FIFO sets. A pop in the same cycle as a push frees
its slot for that push, so a push into a full FIFO in the cycle of a pop is
kept. Reading ``FIFO_DATA9`` pops the head. An empty FIFO reads 0, and a
read of ``FIFO_DATA9`` then pops nothing.

Calibration
-----------

The two receive chains differ by a constant phase offset, which ``OFFSET``
removes. The calibration sequence measures it. The host places a
transmitter at a known angle, writes the calibrated phase that the table
expects for that angle and the number of frames K (``CAL_CFG``), and writes
start to ``CAL_CTRL``. ``CAL_CFG`` is taken at the start, so a later write
acts from the next start. The sequence then adds (x, y), the normalized raw P
at the path defined above, of each of the next K frames whose status is
``OK``, ``FIRST_TAP`` or ``OUTSIDE_SPAN``, into two signed sums. Frames
with any other status are not counted, while a frame outside the span is,
because calibration works on the raw P. After the K-th counted frame, the
sums are normalized with the rule of P (σ from the larger magnitude, 15
bits kept), their raw phase is taken with the CORDIC above, and
``OFFSET`` becomes (phase − expected) mod 2^16. The state goes to done and
the calibration interrupt is set. The frame that completes the sequence
reports its result with the old offset.

Writing abort stops a running sequence and leaves ``OFFSET`` unchanged. An
abort while no sequence runs changes nothing. Writing start while a sequence
runs starts it again from zero. The sequence runs until ``OFFSET`` is
written, about 21 cycles after the push of the K-th counted frame, so a
start or an abort in that time still acts on it. The host may
write ``OFFSET`` during a sequence, and the sequence overwrites it at its
end.

Registers
---------

All registers are 32 bits wide at byte offsets of ``paddr[11:0]``. RW is read
and write, RO read only, WO write only (reads return 0) and W1C write 1 to
clear. Reset values are in parentheses. A value that spans several registers
takes effect on the write of its last word. M, K and the minimum summed
symbols take their reset value when written as zero, and a read then
returns that value (3, 8 or 1).

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5346_4101
   * - 0x004
     - ``CONFIG_INFO``
     - RO
     - [7:0] log2 N, [15:8] W, [23:16] FIFO_DEPTH, [27:24] multipliers M
   * - 0x008
     - ``CTRL``
     - RW
     - [0] RX_ENABLE (0)
   * - 0x00C
     - ``SOFT_RESET``
     - WO
     - each bit written 1 gives a one-cycle pulse: [0] receive-path reset, [1] FIFO flush
   * - 0x010
     - ``STATUS``
     - RO
     - [2:0] receive state (0 idle, 1 search, 2 estimate, 3 summing, 4 result), [3] frame in flight, [4] code guard (code writes refused now), [6:5] calibration state
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] result pushed, [1] a result with nonzero status pushed, [2] a result dropped, [3] calibration done. Set by hardware events; a set and a write-1 clear of the same bit in one cycle leaves it set
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - [3:0] (0)
   * - 0x020
     - ``FE_CFG``
     - RW
     - [3:0] DC time-constant shift (10; 0 bypasses DC removal)
   * - 0x024
     - ``ACQ_CFG0``
     - RW
     - [7:0] detection factor Q4.4 (0x40), [11:8] detection symbols M (3), [15:12] estimate symbols K (8), [31:16] drift ratio fs/fc Q0.16 (10082)
   * - 0x028
     - ``ACQ_CFG1``
     - RW
     - [7:0] marker fraction Q0.8 (0x80), [26:16] minimum summed symbols (1)
   * - 0x02C
     - ``ANGLE_CFG``
     - RW
     - [7:0] noise factor q_n Q4.4 (0x40), [15:8] peak fraction q_p Q0.8 (0x20)
   * - 0x030
     - ``SPAN``
     - RW
     - [15:0] lowest calibrated phase lo (0x8000), [31:16] highest hi (0x7FFF), both signed
   * - 0x034
     - ``OFFSET``
     - RW
     - [15:0] calibration offset (0); also written by calibration
   * - 0x038
     - ``TAG``
     - RW
     - [7:0] tag of the next result (0); a write loads the counter, a read returns the counter
   * - 0x040
     - ``CAL_CFG``
     - RW
     - [15:0] expected calibrated phase (0), [23:16] frames K (0 means 256) (0)
   * - 0x044
     - ``CAL_CTRL``
     - WO
     - [0] start, [1] abort; both at once abort
   * - 0x048
     - ``CAL_STATUS``
     - RO
     - [1:0] state (0 idle, 1 running, 2 done, 3 aborted), [16:8] frames counted
   * - 0x050
     - ``TIME_LOAD_LO``
     - RW
     - [31:7] time bits 31:7 (0); bits 6:0 read 0
   * - 0x054
     - ``TIME_LOAD_HI``
     - RW
     - [7:0] time bits 39:32 (0)
   * - 0x058
     - ``TIME_LOAD``
     - WO
     - any write loads system time bits 39:7 from ``TIME_LOAD_HI`` and ``TIME_LOAD_LO``
   * - 0x05C
     - ``TIME_SNAP_LO``
     - RO
     - a read captures the system time of its access cycle and returns bits 31:0
   * - 0x060
     - ``TIME_SNAP_HI``
     - RO
     - [7:0] bits 39:32 of the last capture
   * - 0x0C0
     - ``FIFO_STATUS``
     - RO
     - [7:0] level (entries), [8] empty, [9] full, [31:16] drop count (cleared by a FIFO flush)
   * - 0x0D0..0x0F4
     - ``FIFO_DATA0..9``
     - RO
     - words 0 to 9 of the head entry; reading ``FIFO_DATA9`` pops the head
   * - 0x100 + 4i
     - ``TABLE[i]``
     - RW
     - [15:0] T_i, signed (0), i = 0 to 64
   * - 0x400 + 4w
     - ``CODE[w]``
     - RW
     - chips 16w to 16w + 15, chip 16w + i in bits [2i+1:2i]: 2'b00 zero, 2'b01 +1, 2'b11 −1, 2'b10 reads back as written and counts as zero; w < N/64; writes refused under the code guard

The table and the code reset to 0, so the host loads both before it enables
the receiver. For two antennas half a wavelength apart, the ideal table is
T_i = round(2^15/π · asin((i − 32)/32)), with entries 0 and 64 at ∓90
degrees.

APB access
----------

``pready`` is high in every access phase once the reset has been released,
so every access completes without a wait state. An access phase in the
first cycle after the internal reset ends waits one cycle. The decode uses
``paddr[11:2]``. A read returns the register as it is in its access cycle,
and a write takes effect at the clock edge that completes its access. The
pulse of a command register is high in the cycle after that edge, so a
write of ``CAL_CTRL`` whose access completes in cycle C starts the
calibration in cycle C + 1.

``pslverr`` is raised, and the access changes nothing, for an unmapped
address, a write to a read-only register, and a write of ``CODE`` under the
code guard. A refused read returns 0. The guard is set while ``RX_ENABLE``
is set and while a frame is in flight, from detection until its result is
pushed, the push cycle included, because the frame's acquisition and its
sums depend on the code. It is taken in the access cycle of the write, so
with ``RX_ENABLE`` clear a write in the cycle after the push is taken.
``STATUS`` shows the guard of its own access cycle.

``pstrb`` is honoured per byte for RW registers, the table and the code,
and a write-1-to-clear bit of ``IRQ_STATUS`` is cleared only with the
strobe of its byte. A ``TAG`` write without the strobe of byte 0 leaves the
counter as it is, so a push in its cycle still advances it. A command
register (``SOFT_RESET``, ``TIME_LOAD``, ``CAL_CTRL``) acts on any write
whatever its strobes. ``pprot`` is ignored.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - Hardware sets an ``IRQ_STATUS`` bit that the host clears
     - The bit stays set.
   * - FIFO pop and push
     - The pop frees its slot for the push.
   * - FIFO flush and a push
     - The flush acts first and the pushed result is kept.
   * - Host write of ``OFFSET`` and the end of a calibration
     - The calibration's value is kept.
   * - Host write of ``TAG`` and a push
     - The pushed entry carries the old tag, and the counter takes the
       written value.
   * - Calibration start and the push of a frame that would be counted
     - The frame is not counted.
   * - Calibration abort and the push of a frame that would be counted
     - The sequence stops and the frame is not counted.
   * - Code write while the receiver is enabled or a frame is in flight
     - Refused with ``pslverr``.
   * - ``ANGLE_CFG``, ``SPAN``, ``OFFSET`` or the table written in the
       600 cycles before a push
     - The order is free: the result may use the old or the new value of
       each register.
   * - ``ACQ_CFG0``, ``ACQ_CFG1`` or ``FE_CFG`` written during a frame
     - The order is free. These settings must change only between frames.
   * - ``rx_suspend`` rises or ``RX_ENABLE`` is cleared between the marker
       decision and the push of that frame's result
     - The order is free: the result has the status the sums give, or
       ``ABORTED``. A receive-path reset in that time always gives
       ``ABORTED``.

Limits
------

* The marker fraction must be at most 0xC0.
* The search, the tracking and the marker test are those of the baseband on
  antenna A, so its detection limits hold here too.
* Period 0 starts within two symbols of detection, so a preamble of P
  symbols gives between P − M − 3 and P − M + 1 summed periods, the marker
  period included. The marker can be found only after the estimate, so P
  must exceed M + K + 3.
* A path more than 3W/4 − 1 samples before the strongest path can fall
  outside the window, and one more than 3W/4 + 4 samples before always does,
  give or take the drift before the slips start, because the strongest path
  lies between 3W/4 − 1 and 3W/4 + 4 in the window.
* The first path is the leading edge of E. With a first path 6 dB below a
  reflection 2 samples later, E often rises through the first path, and the
  phase at the leading edge then mixes both paths. The error this leaves
  depends on the angles and phases of the two paths, and the two-path
  runs report it.
