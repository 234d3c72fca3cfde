Acquisition
===========

Acquisition finds the preamble in the front-end stream, aligns to its
symbols, estimates the carrier offset and folds the preamble symbols into one
coherent N-sample symbol for the correlation engine. It also finds the start
marker and reports where the accumulated grid sits in system time, which the
timestamp unit needs.

The samples go two ways. A sliding correlator works on the live stream and
drives detection, chip-phase tracking, the carrier estimate and the marker
test. The accumulator is fed from a delay buffer, so that when the marker is
recognized the accumulator is still inside the last preamble symbol and can
stop cleanly on a grid boundary.

::

   fe_* --> input stage --+--> chip sums --> correlator --> detect/track --> carrier, marker
                          |                                      |               |
                          +--> delay buffer --> sample queue --> accumulator     v
                               (one-port RAM)   (slips)          (16 banks)   frame control

The unit is split into ``sfu_acq`` (top), ``sfu_acq_corr`` (chip sums and
correlator, with ``sfu_acq_tree``), ``sfu_acq_detect``, ``sfu_acq_cfo``,
``sfu_acq_delay``, ``sfu_acq_grid``, ``sfu_acq_accum``, ``sfu_acq_ctrl``, the
four-stage multiplier ``sfu_acq_mul`` and the prefix adder ``sfu_acq_add``.
Constants are in ``sfu_acq.vh``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``fe_valid``, ``fe_i0``, ``fe_q0``, ``fe_i1``, ``fe_q1``
     - in
     - 1, 4 × 10
     - Sample pair, lane 0 earlier. A pair without ``fe_valid`` counts as zero.
   * - ``fe_time``
     - in
     - 40
     - System time of lane 0 of the pair.
   * - ``cfg_rx_enable``
     - in
     - 1
     - The unit searches while high.
   * - ``cfg_det_factor``
     - in
     - 8
     - Detection threshold over the noise floor, unsigned Q4.4.
   * - ``cfg_det_symbols``
     - in
     - 4
     - Symbols M in a row for detection, 0 means 3.
   * - ``cfg_cfo_symbols``
     - in
     - 4
     - Products K in the carrier estimate, 0 means 8.
   * - ``cfg_drift_ratio``
     - in
     - 16
     - fs/fc in Q0.16 (10082 for 1 GS/s at 6.5 GHz).
   * - ``cfg_acc_symbols``
     - in
     - 11
     - Symbols Kacc to accumulate, 0 or more than 1,024 means 1,024.
   * - ``cfg_min_acc``
     - in
     - 11
     - Fewest accumulated symbols for an OK frame, 0 means 1.
   * - ``cfg_marker_frac``
     - in
     - 8
     - Marker fraction, unsigned Q0.8.
   * - ``cfg_guard``
     - in
     - log2 N
     - Guard G in samples, 0 means N/8, values above N/4 act as N/4.
   * - ``host_code``
     - in
     - N/2
     - Chip k in bits 2k+1:2k, 01 is +1, 11 is −1, 00 and 10 are 0.
   * - ``host_rx_reset``
     - in
     - 1
     - Receive-path reset pulse.
   * - ``tsu_rx_suspend``
     - in
     - 1
     - The unit is idle from the cycle after it rises to the cycle after it falls.
   * - ``acq_dc_freeze``
     - out
     - 1
     - High from b0 until the frame ends.
   * - ``acq_nco_clear``
     - out
     - 1
     - Pulses when a new search starts.
   * - ``acq_nco_add``, ``acq_nco_step``
     - out
     - 1, 28
     - Adds the signed step to the NCO word.
   * - ``acq_state``
     - out
     - 3
     - 0 idle, 1 search, 2 detected and estimating, 3 accumulating, 4 waiting for the engine.
   * - ``acq_busy``
     - out
     - 1
     - High from detection until an error frame_done, or until release of an OK frame.
   * - ``acq_frame_done``
     - out
     - 1
     - One-cycle pulse, the frame outputs below are valid with it.
   * - ``acq_frame_status``
     - out
     - 4
     - ``ST_OK`` or an error code.
   * - ``acq_b0_time``
     - out
     - 40
     - System time of grid sample 0 of grid symbol 0.
   * - ``acq_marker_symbol``
     - out
     - 11
     - jm, the grid symbol that holds the start of the marker.
   * - ``acq_slip_sum``
     - out
     - 16
     - Signed sum of S(j) over the accumulated symbols.
   * - ``acq_acc_ready``
     - out
     - 1
     - The engine owns the banks.
   * - ``acq_acc_count``
     - out
     - 11
     - Kused, held while ``acq_acc_ready`` is high.
   * - ``acq_acc_sat``
     - out
     - 1
     - A component saturated in the accumulation of the last frame, final with ``acq_frame_done``.
   * - ``fft_acc_rd_en``, ``fft_acc_rd_addr``
     - in
     - 1, 16 × (log2 N − 4)
     - Engine read, bank b address in bits b·BANK_AW and up.
   * - ``acq_acc_rd_data``
     - out
     - 16 × 2 × ACC_WIDTH
     - Bank b word in bits b·ACC_WORD_W and up, one cycle after the read.
   * - ``fft_acc_release``
     - in
     - 1
     - Returns the banks to acquisition.

The unit takes ``cfg_det_factor``, ``cfg_drift_ratio`` and
``cfg_marker_frac`` through registers of its own, which keeps the host's
registers off the paths into our multipliers, and the correlator counts the
−1 chips of ``host_code`` two cycles late. These settings and the code must
therefore change only between frames.

Normal operation
----------------

Sample numbering
~~~~~~~~~~~~~~~~

The unit registers each pair together with ``fe_time``, and all timing below
counts from that register. A free-running cycle counter modulo N/2 gives
each pair its place in a symbol. Sample 2c + l of the stream is lane l of
cycle c, and chip c/2 is the sum of samples 4(c/2) to 4(c/2) + 3, so chip
boundaries always fall on lane 0.

Correlator
~~~~~~~~~~

Every two cycles a chip sum (12 bits per component) enters a line of the
last N/4 chips. Since the line moves only once per chip, we correlate the
older half of the taps in the first cycle and the newer half in the second,
each through one 128-input ternary adder tree per component at N = 1,024.
The trees register every two adder levels, so a tree has four stages. The
halves are added and the magnitude is taken as max + min/2 of \|I\| and \|Q\|.
A −1 tap enters its tree as the complement of the chip, which is one less
than its negation, so the count of −1 chips in ``host_code`` is added where
the halves join. This keeps the half select, which drives every tap, clear
of a negation.
An output belongs to chip phase p, the index modulo N/4 of the newest chip
in its window, and a window that lines up with a symbol starts at sample
4(p + 1) modulo N.

Detection and tracking
~~~~~~~~~~~~~~~~~~~~~~

We sum the magnitudes over each window of N/4 chip phases. The mean of one
window is the floor for the next, and the threshold is ``cfg_det_factor``
times that floor. Each window keeps its peak phase. A peak above the
threshold whose phase is within one chip of the previous window's peak adds
one to a count, and when the count reaches M the frame is detected at that
phase. Detection is only allowed once two full windows have passed since the
search started, and never while the engine owns the banks, so a new frame
that arrives then simply waits in search.

After detection we look at the tracked phase p and its neighbours p − 1 and
p + 1 once per symbol. The largest of the three becomes the new p (the centre
wins ties), so p moves by at most one chip per symbol. When the picked
magnitude is at or below the threshold in two symbols in a row before the
marker, the frame ends with ``ST_RX_LOST_LOCK``.

The carrier and marker logic gets two correlations per symbol j: the pick
itself, and the correlation at p as it stood during symbol j, which is the
phase picked in symbol j − 1. Every product c(j)·conj(c(j−1)) below takes
c(j) from the second and c(j−1) from the pick of symbol j − 1, so both
factors come from one chip phase. This matters with two paths of similar
strength half a chip apart (a first path 6 dB below an echo 2 ns later, for
example). They fall into neighbouring chip phases with unrelated carrier
phases, and the pick can move between them from one symbol to the next. A
product across the move then turns by up to half a turn, which can hide the
marker (the frame then ends in lost lock once the preamble stops), raise a
false one, or throw the carrier loop off.

Carrier estimate and tracking loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We keep the top 15 bits of both tracked correlations and form
c(j)·conj(c(j−1)) with four-stage multipliers. The first K products, each
shifted right by 4, are summed, and an iterative CORDIC gives the angle a in
turns scaled by 2^20 in 40 cycles (one micro-rotation every two cycles, the
shift and the add of the low byte in the first and the rest of the add in
the second). The step a·2^8/N (an
arithmetic shift) is added to the NCO word with ``acq_nco_add``. The step is in turns per sample
scaled by 2^28, so a remote clock 20 ppm fast at 6.5 GHz gives a step near
+34,900.

A single estimate over K symbols leaves a residual of a few milliradians per
symbol, which spoils a long accumulation. So during accumulation we run the
same CORDIC on every symbol's own product and add a quarter of its step
(a·2^8/N/4) to the NCO, a first-order frequency loop. A product with a
negative real part (the marker, or a noise hit) is skipped. The loop leaves
the slip prediction alone, which follows the first estimate only. In the unit test
at N = 1,024, ±20 ppm, 1,011 symbols and a noise deviation of 25 per
component, the loop raised the phase coherence of the accumulated pulse
from 0.56 to about 0.92.

Grid and b0
~~~~~~~~~~~

Once the first step is out we wait 16 cycles, which covers the front-end
latency from ``acq_nco_add`` to the derotated output (8 cycles to the
unit's input register), and then b0 is the next cycle whose place in the
symbol is

   (4(p + 1) − G') / 2 modulo N/2, with G' = G rounded up to even.

Sample b0 is therefore lane 0 and lies G' samples ahead of the aligned
symbol boundary, and ``acq_b0_time`` is the ``fe_time`` of that cycle, a
multiple of 128. The symbol boundary is only known to a chip, so the true
symbol start lies 0 to 3 samples after b0 + G' when there is no drift.

Delay buffer and slips
~~~~~~~~~~~~~~~~~~~~~~

The delay buffer stores eight samples per word in one ``sfu_ram_sp`` of
N/4 words. A word is written every fourth cycle and the other cycles read
words into a queue of 20 samples. The queue hands the accumulator two
samples per cycle for grid indices (2m, 2m + 1), so lane 0 always lands on
an even index. The delay is

   D = 8·floor((N + G + 115) / 8) + 4 samples,

which is N + G plus room for the marker decision (64 samples), a margin of
48 samples and the rounding to words. The read side is restarted with the
guard at every search start.

The sample clock and the carrier come from one crystal, so the carrier step
also gives the timing drift. With step s and ratio R = ``cfg_drift_ratio``
the drift per symbol is d = (s·R) >> (20 − log2 N) in units of 2^-24 sample,
which is the angle in turns times fs/fc. The grid keeps a residual e, zero at
b0, and at each later boundary j

* e becomes e − d,
* if e > 2^23, S(j) = S(j−1) + 1 and e drops by 2^24,
* if e < −2^23, S(j) = S(j−1) − 1 and e grows by 2^24,
* otherwise S(j) = S(j−1).

A rise of S is a drop, so the queue consumes three samples in the last cycle
of symbol j − 1, and a fall is a repeat, so it consumes one. A positive
carrier step (a remote clock fast against ours) makes symbols arrive early,
so it gives repeats and a negative S. A negative step gives drops. Grid
index n of grid symbol j then receives the sample b0 + j·N + S(j) + n. The
buffer has room for a net slip of at least 64 samples beyond the delay at
any N from 256 on.

Accumulator
~~~~~~~~~~~

Index n lives in bank n[3:0] ⊕ n[7:4] ⊕ n[9:8] (the XOR of the 4-bit digits
of n) at address n >> 4, in 16 ``sfu_ram_1r1w`` banks of N/16 words. A word is
{Q, I} with ACC_WIDTH bits each, I in the low half. The pair of a cycle
differs only in bit 0, so its two reads always hit two different banks. The
reads are issued in the cycle after the pair leaves the queue. The selected
words are registered, the sums formed one bit wider in the next cycle and
saturated in the one after, and the words are written four cycles after the
read. The same index comes back only after N/2 cycles, so a read never
meets a write still in flight. Grid symbol 0 writes the samples
sign-extended without reading, and later symbols add to what is stored. Symbols after Kacc are not written, but the grid
keeps counting and slipping so that jm stays exact.

Saturation flag
~~~~~~~~~~~~~~~

``acq_acc_sat`` tells the host that the accumulated symbol was clipped. The
first symbol of a frame only writes, so it clears the flag, and every later
add of the frame that saturates a component sets it. The flag then holds until
the first symbol of the next frame. It is set in the saturation stage, ahead
of the write, so the drain covers it and it is final when ``acq_frame_done``
pulses. The timestamp unit samples it in that cycle and carries it into the RX
result and the CIR header.

As an example, take ACC_WIDTH = 14, where a component ends at 8,191, and a
pulse amplitude of 480. A frame of 16 symbols stays below the limit and keeps
the flag clear, while a frame of 37 symbols clips and sets it.

Marker and the end of a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The marker test is

   Re(c(j)·conj(c(j−1))) + ``cfg_marker_frac`` · (\|c(j−1)\|² >> 8) < 0

on the 15-bit values, with \|c(j−1)\|² of the pick of symbol j − 1 computed
one symbol ahead. After the
marker the grid runs on to the next boundary, and jm is the index of the
grid symbol that would start there. The last accumulated symbol is jm − 1
unless Kacc was reached earlier, so Kused = min(jm, Kacc). The accumulator
drains for six cycles (``ACQ_ACC_DRAIN``), which covers its five-stage write
pipeline, then ``acq_frame_done`` pulses. With Kused at least
``cfg_min_acc`` the status is ``ST_OK`` and ``acq_acc_ready`` rises in the
same cycle as ``acq_frame_done``. It stays high until ``fft_acc_release`` or
``host_rx_reset``, and no accumulator read or write happens meanwhile.
Otherwise the status is ``ST_RX_SHORT_PREAMBLE`` and the banks stay with
acquisition. Every ``acq_frame_done`` comes with ``acq_nco_clear`` and a new
search.

Frame results
-------------

For an ``ST_OK`` frame the outputs mean the following.

* b0 (``acq_b0_time``) is the system time at the ADC port of grid sample 0
  of grid symbol 0. It is exact, because it is the ``fe_time`` of that
  sample.
* jm (``acq_marker_symbol``) counts grid symbols from 0 at b0. Grid symbol
  jm starts at sample b0 + jm·N + S(jm), G' samples (0 to 3 more with the
  chip rounding) before the marker starts.
* The slip sum (``acq_slip_sum``) is the sum of S(j) for j = 0 to Kused − 1.
  The accumulated symbol sits on average S̄ = sum/Kused samples after the
  fixed grid.

So the marker starts at b0 + jm·N + S(jm) + G' + f samples, with the chip
rounding f from 0 to 3, and the first path that the detector finds at index
p of the CIR includes G' + f. In the unit test b0 + G' + jm·N + S(jm) was
within 0 to −3.2 samples of the true marker start at all tested offsets.

Error exits
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - Other outputs
   * - Tracked magnitude at or below the threshold in two symbols in a row before the marker
     - ``ST_RX_LOST_LOCK``
     - zero
   * - No marker in the 1,024 tracked symbols after detection
     - ``ST_RX_MARKER_TIMEOUT``
     - zero
   * - Marker before b0, during the carrier estimate
     - ``ST_RX_SHORT_PREAMBLE``
     - zero
   * - Marker after b0 with Kused below ``cfg_min_acc``
     - ``ST_RX_SHORT_PREAMBLE``
     - jm, Kused and the slip sum as for OK
   * - ``cfg_rx_enable`` low, ``tsu_rx_suspend`` high or ``host_rx_reset`` after detection
     - ``ST_RX_ABORTED``
     - zero

A search that is stopped produces no ``acq_frame_done``. The unit is idle
while ``cfg_rx_enable`` is low or while ``tsu_rx_suspend``, taken through a
register, is high, and
``acq_nco_clear`` pulses with the new search in the cycle after both allow
it. ``host_rx_reset`` also drops ``acq_acc_ready`` and clears ``acq_acc_count``,
``acq_b0_time``, ``acq_marker_symbol`` and ``acq_slip_sum``. The bank contents are kept, which does no harm because
the first symbol of the next frame writes rather than adds.

Latencies and overhead
----------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Engine read to ``acq_acc_rd_data``
     - 1 cycle
   * - ``acq_nco_add`` to b0
     - at least 16 cycles, then up to one symbol to the next boundary
   * - Marker decision before the grid boundary of jm, no drift
     - 37 cycles at N = 256 without drift, less half the drift since b0 in samples when the marker is late
   * - Marker start to ``acq_frame_done`` of an OK frame
     - D/2 − G'/2 + 8 cycles (578 at N = 1,024 and 194 at N = 256 with the default guard)
   * - Preamble symbols spent before grid symbol 0
     - at least M + K + 1 (12 with the defaults), usually M + K + 2 (13)

The count is M + K + 1 when the first, partial preamble symbol counts
towards detection. A clean frame that starts a few samples from the edge of
a detection window spends M + K + 3, and detection in noise can take longer
still. So a frame must carry at least 12 more preamble symbols than it
accumulates, and usually 13. With the specification's longest preamble of
1,024 symbols, at most 1,012 symbols are accumulated, so a Kacc of 1,024
ends on the marker.

Limits
------

* N must be 256 or more, because the NCO step must fit 20 bits for the drift
  multiplier.
* The front end must apply an NCO step within 16 cycles.
* The correlation enters the carrier and marker products through its top
  15 bits, so a very weak signal gives a coarse estimate.

Verification
------------

The unit testbench (``dv/unit/acq``) generates frames from a random code
(the best of 64 draws by periodic sidelobes), with a one-sample triangular
pulse per chip, a carrier and sample-clock offset, Gaussian noise and a
front-end model with the NCO. It checks the status of every frame, b0 on a
cycle, the marker placement, Kused, the slip sum against its own slip model
from the observed step, and every accumulator word against its own
saturating sum of the recorded samples. The saturation flag taken with
``acq_frame_done`` must match that sum, and the saturating run must see the
flag both set and clear. The bound checker ``sfu_acq_checker`` asserts bank
pairs, no accumulator access while the engine owns it, the ownership
handshake, single-cycle frame_done with a valid status, a saturation flag
that moves only with accumulator work in flight and no work left at the
frame_done of a drained frame, the queue fill, and a tracked phase that moves
by at most one chip per step. These runs passed:

* ``acq_n256``, ``acq_n512`` and ``acq_n1024`` (N = 256, 512 and 1,024,
  seeds 1 to 3): clean, marker-ended, ±20 ppm, 10 ppm, short preamble
  during the estimate and below the minimum, lost
  lock, receive-path reset, suspend and disable in mid-accumulation, a block
  reset (``rst_n``) in mid-accumulation followed at once by a new frame, one
  accumulated symbol, a frame arriving while the banks are held, the
  marker timeout, and two-path frames at ±20 ppm and a noise deviation of 14
  or 21 per component (equal paths 135 degrees apart, and a first path 6 dB
  below its echo, 2 samples apart, at each of the four sample placements in
  a chip). The equal-path frames ended with a false marker or in lost lock
  when the product paired two different chip phases.
* The same frames from a random initial state of ``sfu_acq``:
  ``acq_n256_random_init`` (N = 256, seed 4) and ``acq_n1024_random_init``
  (N = 1,024, seed 7).
* ``+LONG``, 1,011 accumulated symbols at +20 and −20 ppm:
  ``acq_n256_long`` (N = 256, seed 6, the default noise deviation of 1.5
  per component, slip sums −2,600 and +2,605) and ``acq_n1024_long``
  (N = 1,024, seed 3, ``+NOISE=25``, slip sums −10,496 and +10,452). At
  N = 256, with a quarter of the chips per symbol, ``+NOISE=25`` ended one
  of ten long frames in lost lock (``+SEED=1`` to 5), so that run keeps
  the default noise.
* ``acq_n256_saturate``: N = 256 with ACC_WIDTH = 14 and a pulse amplitude
  of 480, where the accumulator saturates (flag set in 14 OK frames and
  clear in 3).
* The same testbench built with Verilator at N = 256.

The file list is ``dv/unit/acq/tb_acq.f`` with top ``tb_acq``, and the
simulator commands are in ``tools/``. The parameter ``FFT_N`` and the plusargs
``+LONG`` and ``+NOISE=sigma`` select the other cases. The testbench prints
PASS or FAIL and ends with an error on any failed check or assertion.
