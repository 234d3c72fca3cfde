First-path detector
===================

``sfu_fpd`` finds the first path in the CIR that the correlation engine
leaves in its memory and reports its position to 1/64 sample. It reads the
CIR through the engine's group port, 16 samples per read and one read per
cycle, with the data two cycles after the read (``CIR_RD_LAT``). Two passes
over the magnitudes find the leading edge at the sample rate. A third read
fetches the complex samples around the edge, and the interpolation core
``sfu_fpd_interp_core`` turns them into the sub-sample position.

Operation
---------

``fft_cir_done`` starts a run and raises ``fpd_busy``. The settings
``cfg_noise_factor``, ``cfg_peak_frac`` and ``cfg_search_back`` are sampled
in that cycle.

#. The first pass reads all N/16 groups. The magnitude of every sample is
   max(abs(re), abs(im)) + floor(min(abs(re), abs(im)) / 2), a 25-bit
   value. We keep the peak magnitude and its index, the lowest index
   winning a tie, and sum the magnitudes of the noise window, the last quarter of the CIR
   (indices 3N/4 to N−1). The noise mean is that sum shifted right by
   log2(N/4).
#. The threshold is the larger of floor(noise factor × noise mean / 16)
   and floor(peak fraction × peak / 256). The noise factor is unsigned
   Q4.4 and the peak fraction Q0.8.
#. The search-back window holds the W + 1 samples from peak − W to the
   peak, taken circularly, with W = ``cfg_search_back`` (0 means N/8). The
   second pass re-reads the groups of the window in time order. The leading
   edge is the earliest sample of the window whose magnitude is strictly
   above the threshold, found with a 16-wide priority encoder per read.
#. The third read fetches the two groups that hold samples e − 1 to e + 4
   around the edge e. The six samples, e − 1 first, go to the
   interpolation core with e, and its result is the first path.

If no sample of the window is above the threshold, ``fpd_found`` is 0 and
there is no third read. The timestamp unit then reports ``RX_NO_PATH``.

For example, with a noise mean of 1,000, a noise factor of 0x50 (5.0), a
peak of 3,000,000 and a peak fraction of 0x04 (1/64), the threshold is
max(5,000, 46,875) = 46,875. A path 20 dB below the peak and 30 samples
before it is then found, while a peak fraction of 0x40 (1/4) would put the
threshold at 750,000 and hide it.

Interpolation
-------------

The core upsamples the six samples to a 1/8-sample grid, takes the first
local maximum of power and refines it to 1/64 sample with a parabola. Its
grid runs from e − 1 to e − 1 + 31/8, so the position always lies within
that span and 4 units either side. The core takes one start at a time and
has no abort. After a receive reset in mid-run it finishes on its own, its
done is ignored, and the third read of the next run waits until it is free.

A pulse whose sidelobes reach the threshold can make the fine grid take a
sidelobe, because a sidelobe is a local maximum on the grid although it is
none at the sample rate. The peak fraction must therefore stay above the
sidelobe level of the CIR. With the windowed-sinc pulse of the detector's
unit testbench, which is its own and not the Gaussian chip pulse of the
channel model behind the accuracy target, the first sidelobe is about
13 dB below the main lobe, but against a peak sample half a sample off the
main lobe it sits near a quarter of the peak, so it takes a fraction of
0x50 (5/16) to keep it out.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``fpd_done``
     - One-cycle pulse at the end of a run. ``fpd_busy`` is already low in that cycle.
   * - ``fpd_found``
     - A sample of the window is above the threshold.
   * - ``fpd_first_path``
     - First-path position in units of 1/64 sample, unsigned, ``POS_W`` bits.
   * - ``fpd_peak_mag``
     - Peak magnitude bits 24:9 (the magnitude divided by 512).
   * - ``fpd_peak_index``
     - Index of the peak.

The outputs hold their values until the next ``fpd_done``.

Timing
------

``fpd_done`` comes N/16 + R + 35 + L cycles after ``fft_cir_done`` when a
path is found and N/16 + R + 29 cycles after it when none is. R is the
number of groups that the window touches (R ≤ N/16 + 1) and L the
interpolation core's latency from its start to its done
(``INTERP_LATENCY``). At N = 1,024 the default window always touches 9
groups, so with L = 100 a run takes 208 cycles.

The magnitude takes four stages: the absolute values, then the larger and
the smaller component, then the low 12 bits of their sum with its carry,
and then the top bits. The peak goes through a 16-to-1 tree with one level
per stage. The noise sum runs through two such trees, one on the low 16
bits of the magnitudes and one on the remaining 9, so that no add of the
tree is wider than 20 bits. The low root is added into a 16-bit running
sum, whose carries go into the upper half one cycle later together with
the high root.

The threshold takes five cycles. The noise mean and the peak are each cut
at bit 13 and each 8-bit factor into four 2-bit slices, and the products of
every slice with every half are registered first. In the second cycle the
slices are summed into 4-bit partial products and in the third into 8-bit
products of each half. The fourth joins the halves and scales them, and the
larger level becomes the threshold in the fifth. No add of this chain is
wider than 21 bits, because wider ripple adds in these cycles were left
with less than 150 ps of slack by synthesis.

``host_rx_reset`` aborts a run at once. ``fpd_busy`` falls in the next
cycle and no ``fpd_done`` is given. A new ``fft_cir_done`` is taken from the
following cycle.

Verification
------------

The unit testbench (``dv/unit/fpd``) holds a model of the engine's CIR
memory with its two-cycle read and a model of the rules above. It checks
``fpd_found``, the peak and its index exactly, and that the first path lies
on the interpolation grid of the model's edge. The core's own testbench
(``dv/unit/interp``) checks the interpolation bit for bit. The cases are
single paths in noise at random positions and phases, a first path 6 dB
below an echo 2 samples later at 32 sub-sample offsets and phases, a single
path over 32 sub-sample offsets, a weak first path found against the noise
with a low peak fraction and hidden by a high one, windows that wrap through
index 0, the full window, a one-sample window, an edge exactly W samples
before the peak, a plateau, a narrow pulse one sample after the edge with
silence before it, equal peaks, a CIR with nothing above the threshold,
full-scale components, random multipath channels and settings, and a receive
reset in mid-run. The regression runs it as ``fpd_unit_1024`` (N = 1,024,
seed 1) and ``fpd_unit_512`` (N = 512, seed 3), and from a random initial
state of ``sfu_fpd`` as ``fpd_unit_256`` (N = 256, seed 2) and
``fpd_unit_1024_random_init`` (N = 1,024, seed 4). The bound checker
``sfu_fpd_checker`` asserts the read ownership, the done and busy handshake,
a bounded run time and a first path near the window.

The testbench also prints the position error against the true path, with
its own windowed-sinc pulse rather than the channel model of the top-level
tests. With seed 1 at N = 1,024 the 6 dB two-path case gives 0.16 samples
RMS (0.34 for the edge sample alone) and no error over one sample. A single
path over 32 offsets gives 0.06 samples RMS with a peak fraction of 0x50,
but 1.24 samples RMS with 0x20, where most offsets take the first
sidelobe.
