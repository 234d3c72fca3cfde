Angle-of-arrival block: test plan
=================================

The top-level testbench of ``sfu_aoa`` (``dv/aoa/tb``, top ``tb_aoa``) drives
the block through its ports only. Each cycle an ADC driver asks the C
reference model (``dv/aoa/models``) for both antennas' samples, which the model
takes from the two-antenna channel model and records with the cycle's system
time. The host side reuses the baseband's APB driver and interfaces. A push
monitor watches ``irq`` with the result-pushed and result-dropped interrupts
enabled, reads ``IRQ_STATUS`` at every rising edge, matches the push to its
frame and clears the bits, so every push gives an edge of its own. A reader
pops the ten-word entries through ``FIFO_DATA0`` to ``FIFO_DATA9``, and the
scoreboard checks each one.

Checks
------

The reference model recomputes a frame from the four fields that acquisition
chooses: the base time, S, d and s_e. With DC removal bypassed every word of
the entry must equal the model's, tag aside. With DC removal on, each field
must lie within the model's bounds and the status within its status mask.
The bounds cover every DC estimate that a freeze from b_0 − 2N − 32 to b_0
could leave, as ``doc/models.rst`` describes. The tag is counted by the
testbench from the last ``TAG`` write, one per push, dropped pushes
included. Entries of status 5 to 8 must carry nothing but their status and
tag.

The fields acquisition chooses, and the angle, are checked against the
channel's truth for frames that the test marks:

.. list-table::
   :header-rows: 1

   * - Field
     - Bound
   * - S
     - P − M − 3 to P − M + 1 for a preamble of P symbols, lowered by
       1,200/N + 1 symbols for a frame that follows another without a gap,
       and after a false start by the symbols from the frame's start to that
       push, plus one
   * - s_e
     - K − 2 to K + 3
   * - d
     - the estimate of the frame's noiseless samples, ± (6σ_d + T + 64), as
       derived under Drift below, plus a DC term with DC removal on
   * - Path time
     - within 2 samples of the marker's arrival on the line of sight, plus the
       second path's delay when there are two paths
   * - First-path tap
     - single path: −1 to +1 of the model's path position at the marker period,
       and down to −1.5 when the drift sweeps the path across half a sample
   * - Window placement
     - single path: the tap between 3W/4 − 1 and 3W/4 + 4, and in ``aoa_los``
       and ``aoa_ppm`` the path between 3W/4 − 1.25 − D and 3W/4 + 4.25 + D,
       with D = (s_e + 2)·\|d\|/2^24 the drift before the slips start, because A
       lies on the chip grid
   * - Latency
     - ``irq`` high at most 600 cycles after the cycle that holds the last
       sample of the marker symbol

Detection can fire on noise, or on a sidelobe of the preamble's first
partial symbol, at a chip phase away from the path. Lock is lost within two
symbols and the search then finds the frame again. So the scoreboard accepts
one ``LOST_LOCK`` entry ahead of a frame that must end without an error,
when it is pushed before the frame's marker ends and within M + 4 symbols of
the frame's start. That entry is checked like any other, counted as a false
start in the run's summary and left out of the count a test waits for.

The angle bound follows from the SNR and S. The leading-edge tap keeps at
least 9 % of the pulse's peak energy, so its SNR per symbol is at least

   γ = N · (P_s / (P_n + 1/6)) · 0.09 / 0.951 · 0.9

with P_s the frame's mean sample power, P_n the channel noise per sample, 1/6
LSB² of ADC rounding, 0.951 the sampled Gaussian pulse's energy and 0.9 for the
carrier turning within a symbol at 20 ppm. The phase of P then has

   σ² = (1 / (S·γ)) · (1 + 1 / (2γ))

and ψ must lie within 5σ + 3 units of the true phase π·sin θ minus the
offset that was written. The angle must lie within 2 units of the table's
values at the two ends of that phase interval. The bound holds only while the
channel noise dithers the ADC (0.5 LSB rms per component or more), because
undithered rounding repeats with the code and can reach 0.02 rad. Frames with
less noise, saturated frames and two-path frames are compared with the model
alone, and the two-path runs report their tap and angle errors. For example,
at N = 256, 20 dB and S = 48 a path at 60 degrees is held to about 0.6 degrees.

Drift
~~~~~

The block does not promise how close d comes to the true clock offset, so we
work out what its estimate gives for each frame. Acquisition takes the phase
of Z = Σ c(j)·conj(c(j−1)) over K products at the tracked chip phase and
scales it by R·2^24/2π, with R = 10,082/2^16. Both the expected value and
the noise around it follow from the same sum.

For the expected value we repeat the sum on the frame's noiseless antenna A
samples (the channel model's in ``tb_aoa``, the generator's in
``tb_aoa_acq``). The testbench forms the chip sums on the correlator's grid
and correlates them with the code at the aligned position A = b_0 + 3W/4 and
at the two chip phases either side. The estimate ends with symbol s_e − 2 or
s_e − 3, depending on its latency, so we take the K products ending at each
and keep both results as the expected range. For a single path the result
lies within about 120 units of the ideal drift, because the tap holds one
pulse, whose share of the tap changes but whose phase does not. With two
paths the tap at the strongest chip phase holds both, and as the pulses
drift across a chip boundary their shares of the tap change, which turns its
phase from symbol to symbol. This is the multipath term. For example, a
reflector frame that the coverage simulator draws in
``aoa_two_path_n1024_w32`` at −20 ppm has an ideal drift of −343,597 and an
expected d of −335,691 to −335,401, and the block gave −335,581. On the
two-path channel of the accuracy runs the term reaches about 13,000.

A chip phase takes part when its magnitude (max + min/2, as the tracker
computes it) lies within 6 · 1.58 σ_c of the strongest, since the noise
moves that magnitude by at most 1.118 σ_c. Where two phases take part, the
tracked pick may move between them, and the expected range then spans the
phases of the single products, which holds any weighted mean of them.

For the noise, a correlation c = S + n has a noise n of variance

   σ_c² = 4 · N_nz · σ_s²

per component, with N_nz the code's nonzero chips and σ_s² the noise per
component of a sample (the channel noise plus 1/12 step² of rounding). The
SNR is ρ = \|S\|² / (2σ_c²). To first order the phase of a product is the
true step plus ν(j) − ν(j−1), with var ν = 1/(2ρ), so on one chip phase the
sum telescopes to (ν(K) − ν(0)) / K. The noise-by-noise terms
n(j)·conj(n(j−1)) are uncorrelated from one product to the next and add
1/(2Kρ²). This gives

   σ_Δ² = r / (ρK²) + 1 / (2Kρ²),   σ_d = σ_Δ · R · 2^24 / 2π

with r the number of runs on one chip phase (1 unless the pick can move) and
\|S\| the weakest correlation in the products.

Two smaller terms are added. Only the top 15 bits of a correlation enter the
products, which leaves an offset below one LSB (2^(log2 N − 5) sample units)
per component, worth at most T = 2√2 · LSB · r / (K · \|S\|) rad, scaled to
d as σ_Δ is. With DC removal on, the estimate frozen at detection leaves a
residual δ that adds the fixed offset 4δ·Σc(m) to every correlation. We
bound δ by the largest mean of the noiseless samples over one symbol, which
the DC loop follows, plus 6 deviations of the noise averaged over 2^(k+1)
samples, and add its effect in the same way as T. The CORDIC's 20
micro-rotations, the shift of the step and the floor of d take at most 64
units. A regression makes about 3,000 of these checks, and the
noise-by-noise part has a heavier tail than a Gaussian's, so we allow 6σ_d.
With a Gaussian tail that fails a correct design once in about 170,000
regressions, where 5σ_d would fail it once in 600.

For example, the acquisition bench's noisy frames at N = 256 and 25 per
component (about 0 dB per sample) have N_nz = 48 and an amplitude of 100,
and the whole pulse falls into one chip sum, so
ρ = 100² · 48 / (8 · 25²) = 96 and σ_d = 5,360. Its +20 ppm frame gave
80,304 against 85,898, 1.04σ_d off and well inside the bound of 32,466. The
fixed bound of 4,096 used before was below one σ_d there. Over the 117
frames of ``aoa_accuracy_two_path_s1`` the distance of d from the expected
range has an RMS of 0.94σ_d and a largest value of 3.2σ_d.

Running
-------

A test is chosen with ``+TEST=<name>``, and ``tb_aoa`` takes the parameters
``FFT_N``, ``WINDOW`` and ``FIFO_DEPTH``. The runs are the group ``aoa`` of
``dv/tests.txt``::

   python3 dv/scripts/regress.py --group aoa --jobs 2

The accuracy runs are the groups ``accuracy_aoa`` and
``accuracy_aoa_two_path``. ``make accuracy-aoa`` runs the first and pools
its ten runs of 100 frames with ``dv/scripts/accuracy_aoa.py``, which fails
unless every run passed and the pool holds exactly 1,000 angles with an RMS
error of at most 2 degrees. ``make accuracy-aoa-two-path`` reports the second
without a target.

``+DC_SHIFT=k`` turns DC removal on, and ``+ADC_DC=x`` gives both ADCs an
offset of x LSB. ``aoa_system`` has a top of its own, ``tb_aoa_system``, and
the file list ``dv/aoa/system.f``, which holds ``rtl/sfu.f`` and the files of
``rtl/aoa.f`` that it lacks.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``aoa_los``
     - A single path at angles spread evenly over ±60 degrees, on every build
       that elaboration accepts, with random clock offsets and chain phases
       removed by ``OFFSET``.
   * - ``aoa_two_path``
     - A first path 6 dB below a reflection 2 ns later and 40 degrees away.
   * - ``aoa_ppm``
     - 0 and ±20 ppm over 64 and 1,024 symbols from one geometry, each frame
       starting a whole number of symbols after the first so that it meets
       the same phase of the receiver's chip grid: the first-path tap within
       one of the 0-ppm tap, and no wider E profile (taps at or above half the
       peak, from the model's sums).
   * - ``aoa_marker``
     - Marker detection at the largest marker fraction, 0xC0, at ±20 and
       0 ppm.
   * - ``aoa_latency``
     - Frames at 0 and ±20 ppm, each with its latency.
   * - ``aoa_time_wrap``
     - ``TIME_LOAD`` so that the system time wraps inside the preamble, and in
       a second frame shortly before the marker.
   * - ``aoa_calibration``
     - A sequence of four frames, ``OFFSET`` against the model and against the
       chain phase, the interrupt and ``CAL_STATUS``; frames of status
       ``SHORT_PREAMBLE`` and ``ABORTED`` left uncounted, and a host write of
       ``OFFSET`` overwritten by the sequence; abort, restart, start with
       abort; a start from an offset that puts the boresight phase outside
       the span.
   * - ``aoa_status``
     - ψ beyond each edge of a narrowed span, near ±π, and at a span edge set
       from the last frame's ψ; ``ANGLE_CFG = 0`` (``FIRST_TAP``); the largest
       noise factor over a weak signal (``NO_PATH``); a loud 600-symbol frame
       at N = 256 (``SATURATED``); a preamble past the marker time-out.
   * - ``aoa_fifo``
     - Two more frames than the FIFO holds: level, full, drop count and its
       interrupt; a flush; a ``FIFO_DATA9`` read timed at a push into the full
       FIFO, and a flush timed at a push, each judged by the push cycle that
       ``irq`` shows and tried until the coincidence is hit.
   * - ``aoa_code_guard``
     - ``CODE`` writes with the receiver enabled and in a frame refused and
       without effect; after ``RX_ENABLE`` is cleared in the summing, refused
       until the ``ABORTED`` result is pushed.
   * - ``aoa_guard_handover``
     - ``RX_ENABLE`` cleared in a chosen cycle, walked over the end of
       acquisition on clean and on ``SHORT_PREAMBLE`` frames (``ABORTED``
       before it, the frame's own status after it), and once more followed by
       a receive-path reset in the result computation. From the cycle after
       the clear, ``CODE`` is written, or ``STATUS`` read, in every access
       slot, each place tried with the first access one cycle apart: every
       access up to the push cycle that ``irq`` shows is refused, with
       ``STATUS`` showing the guard and the frame in flight, and the first one
       after it is taken. Each entry is checked against the model with the
       old code, and the run fails unless a write was refused in a push cycle
       and taken in the cycle after one, and ``STATUS`` read in both.
   * - ``aoa_resets``
     - ``rx_suspend``, the receive-path reset and ``rst_n`` in the summing,
       each with the access right after it; every soft reset and the
       suspension in the idle, search, estimate, summing and result states.
   * - ``aoa_regs``
     - Reset values, masks, read-only and unmapped addresses, strobes, a
       command with no strobes, snapshots and the ``irq`` level.
   * - ``aoa_back_to_back``
     - Frames that follow one another without a gap.
   * - ``aoa_random``
     - Constrained-random frames, bursts, register accesses, soft resets,
       calibrations and ``rst_n`` on fixed seeds, with DC removal on in one
       run. A draw that fails stops the test with an error. No draw has an
       inline constraint, because the coverage simulator cannot meet one on
       a weighted field, so a calibration frame is set to a single path
       without a fault after its draw.
   * - ``aoa_edges``
     - ``rst_n`` with the receiver off and while it searches, each followed
       by the reset values and a frame. Then noise-free frames at boresight
       with both antennas fed the same samples, so that P is real and the
       raw phase is 1 or −1. ``OFFSET`` is set to the raw phase less the
       edge, taken from the frame before, until ψ lies exactly on each edge
       of a span of ±11,111. The status there must be ``OK`` and the angle
       the table's value, and eight frames without a hit are an error.
   * - ``aoa_carrier``
     - Noise-free frames at 0 ppm until one gives d = 0 (at N = 1,024 about
       one frame in ten), then frames at ±40 ppm, whose carrier turns by
       about 96 degrees per symbol, so that the marker test rotates back from
       the second and third quadrants.
   * - ``aoa_system``
     - ``sfu_top`` and ``sfu_aoa`` on antenna A's samples, one time loaded
       into both, both tags loaded alike: every angle paired with the RX
       result of its tag, its path time within 3 samples of T_rx plus the RX
       antenna delay.
   * - ``aoa_accuracy``
     - The block's calibration over 16 line-of-sight frames at 0 degrees
       with the run's chain phase (``OFFSET`` against the model and the
       chain phase, and the calibrated phase of one more frame there), then
       ``+FRAMES`` frames at 10 dB with a 70-symbol preamble, a clock offset
       drawn over ±20 ppm and an angle drawn over ±60 degrees. Each angle is
       compared with the channel's true angle. ``+TWO_PATH`` puts the first
       path 6 dB below a reflection 2 ns later and 40 degrees away. A frame
       without status ``OK`` (on the two-path channel, without an angle), a
       missing entry or a drop is an error. The run prints its sum of
       squares, worst error and counts.

Cover points
------------

The covergroups in ``dv/aoa/tb/sfu_aoa_coverage.svh`` sample N and W, each
status, the drift's sign against its slips, the table segment of the clamped
ψ and where ψ lies against the span, the calibration states and commands, the
FIFO level against drops, pushes into a full FIFO with and without a pop and
at a flush, the source of a refused code write, and each reset against the
receive state read just before it. That makes 107 bins.

Every run ends by listing each bin as hit or missed, under the name that
the coverage simulator gives it, for example::

   coverage: 25 of 107 bins hit
   coverage hit: aoa.cg_table.cp_span.at_lo
   coverage miss: aoa.cg_table.cp_segment.last

The testbench keeps this list itself, and it matches the covergroups' own
data in the coverage simulator bin for bin. The percentages above it come
from ``get_coverage()`` and read 0 there. A regression is pooled from its
logs with::

   awk '/^coverage (hit|miss):/ {seen[$3]; if ($2 == "hit:") hit[$3]}
        END {for (b in seen) print ((b in hit) ? "hit " : "MISS"), b}' \
       build/regress/aoa_*/sim.log | sort -k2

Over the group ``aoa`` every bin is hit except the three below, which no
run can hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - ``aoa.cg_build.x_n_w.n256_x_w64``
     - Elaboration refuses this build, which would need eight multipliers.
   * - ``aoa.cg_drift.x_sign_slips.zero_x_one`` and ``zero_x_several``
     - With d = 0 the residual stays at 0, so the window never slips.

The cover property ``c_cal_waits`` of the angle unit's checker, where the
calibration waits for the CORDIC because a frame's angle has it, cannot be
reached from the ports either. The calibration asks for the CORDIC four
cycles after the push of its last frame. The next search starts only in
the cycle after that push, and the next frame reaches its angle after at
least M detection symbols, K estimate symbols and its marker symbol, which
is 3N/2 cycles or more (384 at N = 256).
