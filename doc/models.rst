Outside-device models
=====================

The testbench sees the block's surroundings through a set of C models,
called through DPI-C from the package ``sfu_models_pkg``
(``dv/models``). They stand for the remote controller, the radio channel
between it and the anchor, the anchor's ADC, and the DAC-side pulse
shaper. Every model works on one time base, so a test can compare the
block's timestamps with the true times of the simulated physics.

Time base
---------

Time in the models is the anchor's own continuous clock, called phys,
counted in 1/64-sample units (15.625 ps) as a 64-bit integer that never
wraps. One clock cycle is 128 units, and the two samples of a cycle are
at phys ``t`` and ``t + 64``. The anchor's 40-bit system time is phys plus
an offset set by the host, modulo 2^40. The testbench keeps that offset
and converts between the two.

The remote device has its own clock. At phys ``t`` it reads

   remote(t) = remote_offset + (1 + ppm·10^-6)·t   (modulo 2^40)

in the same units, so a positive ppm means a fast remote clock. Remote
timestamps are rounded to the nearest unit.

Remote device and geometry
--------------------------

The anchor is fixed and the remote moves radially. Its line-of-sight
distance is ``distance_m + velocity_mps·t`` (with ``t`` in seconds of
phys time), so a positive velocity moves it away. The speed of light is
taken as 299,792,458 m/s.

A frame sent by the anchor flies the distance the remote has when the
frame reaches it. ``sfu_model_remote_rx`` takes the phys time at which
the anchor's marker (RMARKER, the first chip of the marker symbol) was at
the DAC port, adds the anchor's TX antenna delay and that flight time,
and returns the remote clock at reception. The remote's own antenna
delays are zero, so its timestamps refer to its antenna.

A frame sent by the remote flies the distance the remote has when it
leaves. ``sfu_model_remote_tx`` takes the remote time of the marker
launch, chooses the first phys time after the current one at which the
remote clock reads that value, and schedules the frame. The current phys
time is the latest of the last ADC sample requested and the last remote
reception, because a reply never precedes the frame it answers. A launch
time that lies more than one second ahead is most likely a late request,
and the model prints a warning.

The frame has ``P`` preamble symbols of the loaded code and one marker
symbol carrying the negated code, with chip ``k`` at remote sample
``4k``. A symbol of an ``N``-point build is ``N/4`` chips (``N``
samples). Nothing follows the marker symbol, because payload
demodulation is outside the block. The anchor's own transmissions
do not appear in its ADC stream. Up to eight frames can be in flight
at once, and their signals add.

``sfu_model_arrival_phys`` returns the true phys time at which the last
scheduled frame's marker reached the ADC port on the line-of-sight path,
including the RX antenna delay. It is a real number, so a test can check
a timestamp to a fraction of a unit. With an RX antenna delay ``d_rx``
the block's ideal RX timestamp is this time minus ``d_rx``, converted to
system time.

For example, with ``ppm = 20``, ``distance_m = 7.25`` and exact model
timestamps, the double-sided two-way ranging formula returns the flight
time of 1,547.7 units to within 0.2 unit, while single-sided ranging is
off by 3,000 units for a reply delay of 3·10^8 units.

Channel
-------

Each chip is sent as a Gaussian pulse with σ = 0.5367 ns (1.26 ns wide
at half amplitude, 900 MHz wide at -10 dB). Pulses are read from a table
at 1/8-unit steps with linear interpolation and are cut off at ±3 ns. The
pulse has some energy beyond ±500 MHz, so the sampled CIR shows a small
aliasing ripple against the sub-sample phase. A detector whose
interpolator assumes a band-limited pulse sees this as a bias of a small
fraction of a sample.

The channel has a line-of-sight path and up to 15 reflections, each with
an extra delay, a gain and a phase. The paths move with the line of sight
and keep their extra delays. The strongest path's pulse peaks at the ADC
amplitude setting, and the others scale with their gains in dB relative
to it. The paths, the code and the amplitude are captured when a frame is
scheduled, so later changes affect only later frames.

The remote's carrier runs at 6.5 GHz·(1 + ppm·10^-6) and the anchor's at
6.5 GHz. Each frame starts at a random carrier phase, and its baseband
rotates at 2π·6.5 GHz·((1 + ppm·10^-6)/(1 + v/c) - 1), which includes the
Doppler shift. At 20 ppm this is 0.836 rad per 1,024-sample symbol.

Noise and ADC
-------------

White complex Gaussian noise is added to every sample, with or without a
frame. Its power follows the per-sample SNR, defined as the mean power of
a frame's noiseless samples over the complex noise power per sample. We
compute the mean power of the last scheduled frame at its own sub-sample
phase, so every frame shows the set SNR within the measurement's
statistics, and the noise level changes by up to 12 % from frame to frame.
Before the first frame the noise uses the power averaged over all
sub-sample phases. An SNR of 150 dB or more turns the noise off.

The ADC adds its DC offsets (in LSB) to I and Q, rounds to the nearest
integer and clips to -128..127, counting every clipped code. Rounding adds 1/6 LSB² of noise per
complex sample on top of the set level, which lowers the measured SNR by
0.3 dB at 20 dB SNR and an amplitude of 30 LSB.

The noise comes from a xoshiro256** generator and the Box-Muller
transform, seeded by ``sfu_model_init``. The same seed and the same calls
give the same sample stream.

Second antenna
--------------

The angle-of-arrival block needs a second antenna, B, half a wavelength of
the 6.5 GHz carrier (23 mm) from antenna A. Every path has an angle θ
against the broadside of the pair, and a positive angle points towards B. A
path at θ reaches B sooner than A by half a wavelength times sin θ, which is
4.92·sin θ units, so B's samples lead A's by that time and by the carrier
phase π·sin θ. The phase of B against A, which is the raw phase the block
reports, therefore grows with θ. For example, a path at 30 degrees gives
B 0.5·π ahead of A, and its raw phase is 16,384 plus the chain offset.

The angle moves like the distance: it is ``angle_rad + rate·t``, with t in
seconds of phys time. The paths capture their angles with the rest of the
frame when it is scheduled. Antenna A is the reference point of the
geometry, so its samples do not depend on the angles at all.

Antenna B's receive chain adds a phase offset and a gain in dB to
everything it receives, then its own DC offsets, and it rounds and clips
like A's ADC. Its noise has A's level before the chain gain and comes from
a second xoshiro256** generator, seeded from the seed through a fixed
mask. Antenna A's generator is drawn exactly as before, so A's stream for a
seed is the same whether B is used or not, and the baseband's tests see no
change. Every call of ``sfu_model_adc_pair_b`` takes two noise draws from
B's generator, so B's stream depends on the calls made for B alone.

Call ``sfu_model_adc_pair_b`` with the same times as ``sfu_model_adc_pair``
and in the same cycle, because a frame is dropped once either stream has
run one chip past its end.

Pulse shaper check
------------------

The testbench reports every DAC pulse to ``sfu_shaper_pulse`` with the
phys time of its cycle, the lane, the sign and the fine-delay code. The
pulse's time is ``t + 64·lane + fine``. ``sfu_shaper_check_frame`` compares
the pulses recorded since the last check with a frame whose chip 0 is at
``first_chip_phys``, then clears the record. A matching frame has one
pulse on every nonzero chip at ``first_chip_phys + 256·k``, with the sign
of code chip ``k mod N/4``, negated in the marker symbol, no other
pulse, and one lane and fine-delay code throughout. The check prints the
first mismatch and returns its code.

====  ==============================================================
Code  Meaning
====  ==============================================================
0     The pulses match the frame.
1     A pulse is off the frame's chip grid or outside the frame.
2     A pulse sits on a zero chip.
3     A pulse has the wrong sign.
4     A nonzero chip has no pulse.
5     A chip has two pulses.
6     The lane or fine-delay code changed within the frame.
7     The preamble length is negative or the record cannot be held.
====  ==============================================================

Functions
---------

The testbench calls these functions. Times are phys units unless stated.

=================================  =====================================================
Function                           Arguments and effect
=================================  =====================================================
``sfu_model_init``                 ``seed, fft_n``. Clears all state and frames, sets
                                   ``N`` and the noise seed, and restores the defaults
                                   below.
``sfu_model_set_chip``             ``k, chip``. Sets code chip ``k`` (below ``N/4``) to
                                   -1, 0 or +1.
``sfu_model_set_link``             ``snr_db, distance_m, velocity_mps, ppm,
                                   remote_offset``. Sets the per-sample SNR, the
                                   distance at phys 0, the radial velocity, the remote
                                   clock offset and the remote clock at phys 0.
``sfu_model_clear_paths``          Leaves one line-of-sight path of 0 dB and phase 0.
``sfu_model_set_los``              ``gain_db, phase_rad``. Sets the line-of-sight path.
``sfu_model_add_path``             ``extra_delay_ns, gain_db, phase_rad``. Adds a
                                   reflection after the line of sight.
``sfu_model_set_adc``              ``dc_i, dc_q, amplitude``. Sets the DC offsets and
                                   the strongest path's pulse peak, in LSB.
``sfu_model_set_anchor_delays``    ``rx_units, tx_units``. Sets the antenna-to-ADC and
                                   DAC-to-antenna delays.
``sfu_model_remote_rx``            ``marker_dac_phys``. Returns the remote's reception
                                   timestamp of an anchor frame, modulo 2^40.
``sfu_model_remote_tx``            ``marker_remote, preamble_symbols``. Schedules a
                                   remote frame whose marker leaves at that remote time.
``sfu_model_arrival_phys``         Marker arrival of the last remote frame at the ADC
                                   port, line of sight.
``sfu_model_frame_start_phys``     Chip 0 arrival of the last remote frame.
``sfu_model_frame_end_phys``       Arrival time one chip after its last chip.
``sfu_model_remote_time``          ``t_phys``. Remote clock at that time, modulo 2^40.
``sfu_model_adc_pair``             ``t_phys``, then outputs ``i0, q0, i1, q1``. ADC
                                   codes of the samples at ``t`` and ``t + 64``.
``sfu_shaper_pulse``               ``t_phys_cycle, lane, neg, fine``. Records one DAC
                                   pulse.
``sfu_shaper_check_frame``         ``first_chip_phys, preamble_symbols``. Checks and
                                   clears the record.
``sfu_shaper_pulse_count``         Pulses recorded since the last check.
``sfu_model_distance_m``           ``t_phys`` (real). True distance at that time.
``sfu_model_flight_units``         ``t_phys`` (real). True one-way flight time then.
``sfu_model_signal_power``         Mean sample power of the last frame, in LSB².
``sfu_model_noise_power``          Complex noise power per sample, in LSB².
``sfu_model_clip_count``           I and Q codes clipped since ``sfu_model_init``.
``sfu_model_signal``               ``t_phys`` (real), then outputs ``re, im``. Noiseless
                                   baseband before the ADC.
``sfu_model_adc_mean``             ``value, sigma``. Mean ADC code of one component of
                                   ``value`` under Gaussian noise of ``sigma``, clipped.
``sfu_model_set_path_angle``       ``path, angle_rad, rate_rad_per_s``. Sets the angle of
                                   path ``path`` (0 is the line of sight) and its rate.
``sfu_model_set_antenna_b``        ``phase_rad, gain_db, dc_i, dc_q``. Sets B's chain
                                   phase and gain and its ADC's DC offsets.
``sfu_model_adc_pair_b``           ``t_phys``, then outputs ``i0, q0, i1, q1``. Antenna
                                   B's ADC codes at ``t`` and ``t + 64``.
``sfu_model_clip_count_b``         B's I and Q codes clipped since ``sfu_model_init``.
``sfu_model_signal_b``             ``t_phys`` (real), then outputs ``re, im``. Noiseless
                                   baseband at B before its ADC.
``sfu_model_path_count``           Paths set now.
``sfu_model_path_angle``           ``path, t_phys`` (real). True angle of the path then.
``sfu_model_path_phase_b``         ``path, t_phys`` (real). Ideal phase of B against A
                                   for the path, π·sin θ in -π to π, chain phase not
                                   included.
``sfu_model_path_delay_b``         ``path, t_phys`` (real). Arrival at B minus arrival
                                   at A, in units.
``sfu_model_marker_end_phys``      End of the last remote frame's marker symbol at A's
                                   ADC port on the line of sight, one chip after its
                                   last chip.
=================================  =====================================================

``sfu_model_init`` restores these defaults.

=================  ===========================
Setting            Default
=================  ===========================
SNR                150 dB (no noise)
distance           3 m
velocity           0 m/s
clock offset       0 ppm, remote offset 0
paths              line of sight, 0 dB, phase 0
ADC                DC 0 and 0, amplitude 40 LSB
antenna delays     0 and 0
code               all chips 0
path angles        0 rad, not moving
antenna B chain    0 rad, 0 dB, DC 0 and 0
=================  ===========================

Self-test
---------

``make -C dv/models/test`` builds and runs a C program that checks the
models against physical facts and prints PASS or FAIL. A clean pulse
peaks within one unit of the reported arrival at eight sub-sample
phases, and its launch matches the remote clock. The measured SNR is
within 0.5 dB of the setting at 0, 10 and 20 dB with three paths. The
carrier turns by the expected angle per symbol at +20, -20 and +7 ppm.
Double-sided ranging on exact timestamps gives the flight time within
half a unit at ±20 ppm, across a remote clock wrap. Reflections appear
at their delay, gain and phase, and a moving remote's flight time grows
with its distance. The shaper check accepts a correct frame and rejects
a one-sample shift, a wrong fine delay, a wrong marker sign, a missing
marker symbol and a stray pulse. The program also times the ADC call,
which takes about 0.4 µs per cycle with one frame and two paths.

For antenna B, a noiseless single path at five angles, chain phases and
gains and at 0, ±20 and 7 ppm gives the phase π·sin θ plus the chain
phase within 10^-4 rad before the ADC and 0.02 rad from the ADC codes,
whose rounding repeats with the code. B's pulse peaks 4.92·sin θ units
early, a turning path and a reflection at its own angle show their own
phases, and B's noise has the set gain over A's and no correlation with
it. A's stream for two seeds matches hashes taken from the models before
B existed, with B's calls interleaved.

The testbench ``dv/models/test/sfu_models_tb.sv`` (file list
``sfu_models_tb.f``) calls the models through the package and repeats
the arrival, ranging and shaper checks in the simulator.

Angle-of-arrival reference model
--------------------------------

``dv/aoa/models/sfu_aoa_ref.c`` predicts the result entries of
``sfu_aoa`` from the block's specification alone. It sees what the block
sees: the testbench reports every clock cycle it drives, with the cycle's
system time, the valid bits and both antennas' ADC codes, either through
``sfu_aoa_ref_drive``, which also runs the channel for both antennas, or
through ``sfu_aoa_ref_record`` for codes of its own. The model keeps the
last 2^20 cycles. A frame with status 0 to 4 is then predicted from the
four frame values of the block's own entry (b_0's time, S, d and s_e).

The model finds the sample whose recorded time is the base time, lays
the periods out from it with the slip rule, corrects the samples of both
antennas, and computes the taps, the 16-bit operands, the saturating sums,
the noise floor, the threshold and leading edge, the normalization, the
CORDIC, the calibrated phase with the span, the table angle, C, R and the
status. Sample n of the record is counted from the first recorded cycle,
so a timebase load in mid-frame does not move the periods. The path time
is the recorded time of sample b_M + k, and the marker base b_M is period
S − 1. A testbench that learns the time of a load a few cycles late can
correct the cycles recorded since with ``sfu_aoa_ref_retime``. Note that the marker period ends at b_S like any other, so it is
one sample short when the slip rule gives −1 at boundary S.

The host-side values are the model's own copies, set through its setup
calls: the DC shift, ``ANGLE_CFG``, ``SPAN``, ``OFFSET``, the table and the
code. The DC shift is stamped on every recorded cycle, so it must be set
when the block's register is written. ``sfu_aoa_ref_check_entry`` compares
all ten words of an entry but the tag and prints the first field that
differs. The words the model gives carry tag 0, and the entries of status
5 to 8, which carry only status and tag, are left to the testbench.

DC removal
~~~~~~~~~~

With ``FE_CFG`` = 0 every field is exact. With DC removal on, the model
runs the front end's estimate cycle by cycle (the pair of cycle c is
corrected by the estimate after cycle c − 3) and must guess where the
block froze it, because detection is not visible at the ports. Its
nominal entry freezes at sample b_0 − N and resumes 300 cycles after the
marker period, or at the push time the testbench gives.

The tolerance is taken over a box of DC estimates. For each of the four
components (A I, A Q, B I and B Q) the model finds the lowest and highest
estimate that a freeze from b_0 − 2N − 32 to b_0 could leave and widens
that range by one quarter step each way. The bounds then hold for every
integer point of the box, so for any freeze in the window. A field of the
block passes when it lies within ``sfu_aoa_ref_field_min`` and
``sfu_aoa_ref_field_max``, the two phases being compared on the circle
around the nominal value, and its status is in
``sfu_aoa_ref_status_mask``.

We never compute the whole frame at every point. An operand depends on
one component only, so the model first computes the operands of every
tap and period for each value of each component. While no corrected
sample can saturate they follow from the raw taps and the code sums,
otherwise they are taken sample by sample. E_A, E_B and the noise floor
are sums of one-component terms, so their extremes over the box are the
sums of each component's own extremes, with the clamp at 2^38 − 1 and the
shift of the floor applied after. Re P is (B I, A I) + (B Q, A Q) and
Im P is (B Q, A I) − (B I, A Q), where each pair stands for the sum over
the periods of the two operands' product. The model computes each pair
for every combination of its two components' values and keeps it.

With these sums, a box of up to 2^20 points in which P cannot saturate is
walked point by point through the threshold, the leading edge, the
normalization, the CORDIC, the span, the table, C, R and the status. This
costs a few additions per tap and point, about 40 ms for a box of 50,000
points at N = 256, and the bounds are then exact for the box.

A larger box, or one where P could saturate, falls back to interval
steps, which are sound but looser. The threshold comes from the ranges of
the floor and the peak, and a tap can lead when its highest E exceeds the
lowest threshold and no earlier tap's lowest E exceeds the highest one.
For each such tap the ranges of Re P and Im P form a rectangle. A small
rectangle is run through the CORDIC at every normalized (x, y) it holds.
A larger one takes the angles of its corners, widened by the CORDIC's
worst error for inputs of that size and by the rounding of the
normalization. The error table (``sfu_aoa_ref_cordic_margin``) comes
from an exhaustive sweep of the CORDIC's inputs, and its worst case for
normalized vectors is 4.93 LSB. C takes the squared magnitude of P from
the rectangle and E_A·E_B from their ranges, and the angle is read from
the table at the ends of every segment that the clamped phase crosses.

The bounds hold when the model's estimate before the frame is the
block's. That needs every frame of status 0 to 4 passed to the model in
order, and at least 16·2^k cycles of valid pairs between one push and the
next frame's b_0 − 2N, because the model does not see where a frame that
ends with an error froze the estimate. A testbench that knows the
detection cycle, for example from ``STATUS`` polled at every other cycle,
can give it with ``sfu_aoa_ref_set_freeze_time`` and narrow the nominal
guess, but the box is found the same way.

How wide the bounds come out depends mostly on the DC shift. In the
self-test's channel frames, with ADC offsets of a few LSB, we see the
widths below, each taken over the field's lowest bound and in LSB for the
phase.

=========================  ==============  ============  ===========  ============
Frame                      Box (A I, A Q,  Raw phase     E            Noise floor
                           B I, B Q)
=========================  ==============  ============  ===========  ============
N = 1,024, k = 10, 10 dB   4, 4, 4, 3      0 LSB         0.003 %      0.06 %
N = 256, k = 6, 20 dB      21, 9, 12, 8    4 LSB         0.03 %       47 %
N = 256, k = 6, 0 dB       12, 22, 13, 14  118 LSB       0.9 %        7.5 %
=========================  ==============  ============  ===========  ============

The noise floor is the widest field, because the noise taps hold little
signal and a step of the estimate times the code sum is a large part of
each of their operands. A single-chip code, whose taps are single
samples, is far more sensitive (±130 LSB of raw phase for a tap of 160).

Calibration
~~~~~~~~~~~

``sfu_aoa_ref_cal_start`` and ``sfu_aoa_ref_cal_abort`` follow the host's
writes of ``CAL_CTRL``. The testbench offers each frame to the sequence
with ``sfu_aoa_ref_cal_frame`` after computing it, in the order the block
pushed them. Frames of status 0, 2 and 3 add their normalized (x, y) to
the two sums. The frame that completes the sequence returns 1, sets the
model's offset to the new value and keeps its own result with the old
one, as the block does. An abort stops a running sequence only.

Truth
~~~~~

The channel gives the true first-path time of the marker at antenna A's
ADC port (``sfu_model_arrival_phys``, RMARKER on the line of sight, which
is the first path), the end of the marker symbol there
(``sfu_model_marker_end_phys``, for the result latency of 600 cycles),
and each path's angle and ideal phase of B against A. The reference model
converts them: ``sfu_aoa_ref_expected_tap`` gives the tap of a marker
time from the entry's frame values, ``sfu_aoa_ref_phase_units`` and
``sfu_aoa_ref_angle_units`` convert radians to the entry's units, and
``sfu_aoa_ref_ideal_table`` gives T_i = round(2^15/π·asin((i − 32)/32)).

Two effects make the entry differ from the ideal geometry even without
noise. B samples another point of the pulse than A, so at the leading
edge R can differ from the chain gain by a quarter or more at large
angles, while the energy over the whole window follows the gain. And in a
noiseless run with no carrier offset, the ADC's rounding error is the
same in every chip and every period, which can move the raw phase by
about 100 LSB. A small carrier offset or some noise removes it.

Functions
~~~~~~~~~

=================================  =====================================================
Function                           Arguments and effect
=================================  =====================================================
``sfu_aoa_ref_init``               ``fft_n, window``. Clears the record and all state and
                                   restores the block's reset values.
``sfu_aoa_ref_set_*``              The model's copies of the DC shift, ``ANGLE_CFG``,
                                   ``SPAN``, ``OFFSET``, a table entry and a code chip.
``sfu_aoa_ref_load_ideal_table``   Loads the ideal table.
``sfu_aoa_ref_record``             One cycle: system time, then valid and codes of A
                                   and of B.
``sfu_aoa_ref_drive``              ``t_phys, sys_time, valid``, then outputs A's and B's
                                   codes from the channel, recorded.
``sfu_aoa_ref_dc_clear``           Clears the DC estimate from the next recorded cycle.
``sfu_aoa_ref_retime``             ``cycles, sys_time``. New times for the last cycles
                                   recorded, sys_time for the oldest.
``sfu_aoa_ref_set_push_time``      Push of the next frame computed (optional).
``sfu_aoa_ref_set_freeze_time``    Detection of the next frame computed (optional).
``sfu_aoa_ref_frame``              ``base_time, symbols, drift, slip_start``. Computes a
                                   frame. 0 when done, 2 when its samples are missing.
``sfu_aoa_ref_word``               Word 0 to 9 of the entry, tag 0.
``sfu_aoa_ref_field``              A field by number, also intermediate values such as
                                   x, y, σ, P, E_A and E_B at the path and T.
``sfu_aoa_ref_field_min``, _max    The DC range of a field.
``sfu_aoa_ref_status_mask``        Statuses within the DC range, one bit each.
``sfu_aoa_ref_dc_box``             ``component, end``. Lowest (0) or highest (1)
                                   estimate of the last frame's box.
``sfu_aoa_ref_try_dc``             Four estimates. The last frame again with them held,
                                   read with ``sfu_aoa_ref_try_field``.
``sfu_aoa_ref_check_entry``        Ten words. 0, or 1 + the first field that differs.
``sfu_aoa_ref_tap``                ``antenna, period, lag, part``. A tap of the frame.
``sfu_aoa_ref_sum``                ``kind, k``. P, E_A, E_B of a window tap, N_A, N_B of
                                   a noise tap.
``sfu_aoa_ref_corrected``          ``sys_time, antenna, part``. A corrected sample.
``sfu_aoa_ref_slip``               ``drift, slip_start, period``. The slip at b_period.
``sfu_aoa_ref_period_base``        Time of b_s from b_0's time, d and s_e.
``sfu_aoa_ref_marker_base``        Time of b_M.
``sfu_aoa_ref_cordic`` and others  Each arithmetic step on its own.
``sfu_aoa_ref_cal_*``              Calibration: start, abort, frame, add, state, count,
                                   new offset and sums.
=================================  =====================================================

Self-test of the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make -C dv/aoa/models/test`` runs the C self-test, and
``make -C dv/aoa/models/test sim`` checks the DPI-C file in the simulator
with a noiseless channel frame. The C test works through hand-traced
cases: the CORDIC at the eight octant edges and at (1, 0), where
−1 >>> i stays −1 and the result is 63,739, and 200,000 vectors against
a second implementation of the α-table arithmetic. The interpolation is
checked at segment edges, on a falling segment and over the full range,
and the ideal table at 0, ±30 and ±90 degrees. C and R are checked at
ε = 25 and ε = −7, at a shift of −1 and at both clamps. A single-chip code
makes every tap one sample, so an energy profile placed by hand gives the
threshold from the peak and from the noise floor, the leading edge with
E equal to T, the span clamp, ``FIRST_TAP``, ``NO_PATH`` and, with a
full-scale stream, saturation in the 66th period. Slip schedules for
three drifts include e = 2^23 exactly. The DC estimate is checked after a
settled offset and frozen in mid-step, the base time is found across a
time wrap, after a load and after a late correction of the recorded
times, and a channel frame gives the tap and the phase of the truth.

With DC removal on, five channel frames check the bounds: N = 256 at
k = 6 with 20 dB and with 0 dB, N = 1,024 at k = 10, a box too large to
walk at k = 3, and a stream near full scale whose corrected samples
saturate. Each frame is computed again sample by sample at every corner
and at random points of its box, and from the same codes with the freeze
placed every 8 samples across the window (every 32 at N = 1,024). Every
result must lie within the bounds. All CORDIC inputs up to 1,023 and
400,000 random larger ones must stay within the error table.

The specified CORDIC misses the atan2 of normalized vectors by up to
4.93 LSB, and by more than 2 LSB for about 9 % of them, because of the
rounded α values and the truncating shifts. The self-test checks 2 LSB
and reports this as its one failure.
