Angle-of-arrival block: design
==============================

``sfu_aoa`` has six units on one clock and the synchronized reset. Samples
of both antennas flow from the front end into acquisition, which works on
antenna A, and into the tap correlators, which work on both. The cross
product unit sums the held taps of each judged period, and the angle unit
turns the sums into a result entry for the host interface, which also runs
the registers, the code, the table and the FIFO. The calibration sequence
lives beside the angle unit, because it needs the normalized P and the
CORDIC.

::

   ADC A --> FE --+--> ACQ (correlator, detect, track, drift, marker) ----+
   ADC B --> FE --+         | period start, slips       | judgments     | frame end
                  +--> TAPS (2W + 8 taps) --> XPROD (P, E_A, E_B) --> ANGLE --> HOST
                                                                      (CORDIC, table,
                                                                       divider, cal)
   APB4 <--> HOST (registers, code, table, FIFO, irq)

The block reuses the baseband's modules by instantiation: the DC removal
and timebase of the front end (``sfu_fe_dc``, ``sfu_fe_timebase``), the
sliding correlator, detector and carrier estimate of acquisition
(``sfu_acq_corr``, ``sfu_acq_detect``, ``sfu_acq_cfo``), the divider
``sfu_div`` and the reset synchronizer. Its own file list
``rtl/aoa.f`` holds these with the block's units, and nothing else of the
baseband. Constants are in ``sfu_aoa.vh``. The angle unit and the
calibration are described in ``aoa_angle.rst``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Description
   * - Front end
     - ``sfu_aoa_fe``
     - Below
   * - Acquisition
     - ``sfu_aoa_acq``, ``sfu_aoa_acq_frame``, ``sfu_aoa_acq_marker``
     - Below
   * - Tap correlators
     - ``sfu_aoa_taps``, ``sfu_aoa_taps_cell``
     - Below
   * - Cross products
     - ``sfu_aoa_xprod``
     - Below
   * - Angle and calibration
     - ``sfu_aoa_angle`` and its parts, ``sfu_aoa_cordic``, ``sfu_aoa_cal``
     - :doc:`aoa_angle`
   * - Host interface
     - ``sfu_aoa_host``, ``sfu_aoa_host_apb``, ``sfu_aoa_host_regs``, ``sfu_aoa_host_fifo``
     - :doc:`aoa_host`

Front end
~~~~~~~~~

Each antenna has its own ``sfu_fe_dc``, the baseband's capture register and
DC loop, with one time-constant setting and one freeze for both. The
corrected Q9.2 pairs are saturated to ten bits and come out three cycles
after the ADC port, and ``sfu_fe_timebase`` runs beside them. The port time
of each pair travels down the same pipeline, so ``aoa_fe_time`` stays exact
across a timebase load.

Acquisition
~~~~~~~~~~~

``sfu_acq_corr``, ``sfu_acq_detect`` and ``sfu_acq_cfo`` run on antenna A as
in the ranging receiver, except that nothing is derotated. The frame
control (``sfu_aoa_acq_frame``) takes the detected chip phase, starts period
0 at the first cycle whose pair holds b_0 at least two cycles after the hit,
and from then on follows the period boundaries at the front end's output, so
that the marker decision of each tracked symbol judges the period that holds
it. The lane of b_0 is (3W/4) mod 2 and therefore fixed by the build.

When the carrier estimate is out, ``sfu_aoa_acq_marker`` scales its step
into the drift d and looks up the cosine and sine of the carrier step per
symbol in the baseband's ``sfu_fe_sine_rom``, with the step rounded to
2^-10 turn (at most 0.18 degrees off). Every later pair product of
``sfu_acq_cfo`` is turned back by that step, and the marker test is then
exact arithmetic on the table values. The slip for boundary s + 2 is set in
the cycle after the close of period s. The judgment of period s comes 3W/8
+ 24 to 3W/8 + 29 cycles after the cycle that holds b_{s+1}, which leaves
at least four cycles of margin to ``AOA_JUDGE_DELAY`` at every build. A
receive-path reset after the OK end but before the push sends a second end
with ``ABORTED``, and the angle unit then pushes that instead.

Tap correlators
~~~~~~~~~~~~~~~

The unit counts the samples of each period at the front end's output,
applies the slip at the period's end and hands every sample to the taps of
its lag modulo four, so a tap adds at most one sample a cycle. Each tap reads
its chip from a fixed place of a rotating copy of the code (N/2 flops).
Selecting the chip from ``host_code`` instead would put about 9,000
two-input multiplexers in front of the adders at N = 1,024 and W = 64. The
cycle that adds the last sample of a period copies all 2W + 8 taps into the
holding bank, three cycles after the front end's output held that sample, and
the adders start the next period in the cycle after, with no gap. A sample is
signed by its chip into a register of its tap first, so the chip bits, each
of which reaches all taps of its place in the copy, never drive an adder
directly.

Cross products
~~~~~~~~~~~~~~

Each of the M multipliers owns every M-th tap and works through it in seven
steps (three for P with the three-multiply product, two for each energy),
the noise taps first with four steps each, all multipliers in step. A
multiplier's own sums form a ring whose head is always the tap being
summed, so an update reads the head and writes the tail, and the ring is
back in tap order after every period. The first judged period of a frame
writes the sums and later ones add. ``aoa_xprod_done`` follows the close of
the marker period by ``AOA_JUDGE_DELAY`` + T + 7 cycles, with T the length of
the schedule. Besides the multiplier count, a second elaboration check
refuses a build whose schedule would not fit its budget.

.. list-table::
   :header-rows: 1

   * - N, W
     - M
     - Schedule T (cycles)
     - Close to done (cycles)
   * - 256, 16
     - 2
     - 64
     - 109
   * - 256, 32
     - 4
     - 60
     - 111
   * - 512, 16
     - 1
     - 128
     - 173
   * - 512, 32
     - 2
     - 120
     - 171
   * - 512, 64
     - 3
     - 162
     - 225
   * - 1,024, 16
     - 1
     - 128
     - 173
   * - 1,024, 32
     - 1
     - 240
     - 291
   * - 1,024, 64
     - 2
     - 232
     - 295

The angle unit adds 79 to 127 cycles from ``aoa_xprod_done`` to the push at
W = 16 to 64 when a path is found (the unit tests of the cross products and
the angle unit print these figures).

Code guard
~~~~~~~~~~

The code has no commit and no copy derived from it in the host: a ``CODE``
write changes ``host_code`` at the edge that ends its access cycle. Two
units read it. Acquisition's correlator reads ``host_code`` in every cycle,
and its search, detection, tracking, estimate and marker test work on that
correlation until the frame ends (``aoa_acq_end``). The tap correlators copy
the code once, in the cycle of ``aoa_acq_period_start``, and from then on
only turn their copy, so a period, its close into the holding bank and the
products of the marker period never read ``host_code`` again. The products,
the angle and the push work on the taps alone.

The guard is ``cfg_rx_enable | aoa_acq_busy``, both registers. A detection
is taken only in a cycle in which the receiver is on, so ``cfg_rx_enable``
holds the guard in that cycle, and ``aoa_acq_busy`` is set at its edge and
cleared at the edge after the push cycle, whatever ends the frame: the
marker, lost lock, the time-out, a short preamble, ``RX_ENABLE`` cleared,
``rx_suspend`` or a receive-path reset. All of these end through the result
state, which waits for the push. In the OK case the end comes with the
judgment of the marker period, which follows its close, so the taps' last
close lies inside the frame and not after its end. A frame ended early stops
the taps with the same pulse, and a close still in their pipeline then
belongs to a period that is never judged. A code write is thus refused in
every cycle from detection to the push, the push cycle included, and taken
from the cycle after it when ``RX_ENABLE`` is clear. Since the guard is one
flag from detection to the push, there is no hand-over between the units'
own busy flags in which it could fall.

Before detection, only the first cycles of a search can see the old code.
A correlation leaves the correlator 8 to 10 cycles after the code it was
formed with, so a search started by an ``RX_ENABLE`` write right
after the last ``CODE`` write still receives up to four correlations of the
old code. Detection ignores the window under way at the start and checks the
third window's peak against the floor of the second, so these correlations
count only when the first window ends among them, and then only as a few of
the N/4 magnitudes in the floor that sets the first check's threshold. Every
peak that a check uses, and every later floor, comes from the new code.

``sfu_aoa_acq_checker`` follows each use of the code from the handshakes,
apart from ``aoa_acq_busy``, and asserts the guard's sources in that cycle
and the one before (``a_guard_over_code_use``). ``sfu_aoa_taps_checker``
asserts that ``host_code`` holds while the taps correlate a frame, and
``sfu_aoa_host_checker`` that the code changes only after a cycle without
the guard and that ``STATUS`` shows the guard and the frame in flight.

Unit interfaces
---------------

Every signal below is registered at its source unless the table says
otherwise. A pulse is high for one cycle.

Front end to acquisition and taps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_fe_a_i0``, ``aoa_fe_a_q0``, ``aoa_fe_a_i1``, ``aoa_fe_a_q1``
     - 4 × 10
     - Antenna A pair, corrected and saturated, zero for a pair without
       ``adc_a_valid``.
   * - ``aoa_fe_b_i0`` … ``aoa_fe_b_q1``
     - 4 × 10
     - Antenna B pair, in the same cycle.
   * - ``aoa_fe_time``
     - 40
     - System time of lane 0 of the pair at the ADC port.
   * - ``sys_time``
     - 40
     - The system time now, for the host's snapshot.

Acquisition to taps
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_acq_period_start``
     - 1
     - Pulse in the cycle in which the pair at the front end's output holds
       b_0, the first sample of period 0.
   * - ``aoa_acq_period_lane``
     - 1
     - The lane of b_0, valid with the pulse.
   * - ``aoa_acq_slip``
     - 2
     - Slip at the next boundary (``AOA_SLIP_NONE``, ``_LATER`` = +1,
       ``_EARLIER`` = −1), held from 8 cycles before that boundary until it.
   * - ``aoa_acq_stop``
     - 1
     - Pulse: no further periods. The taps go idle.

The tap unit counts the samples of each period itself and applies the
slip at each boundary. Acquisition updates the slip for the next boundary
in the cycle after ``aoa_taps_close``, which leaves it about N/2 cycles.

Taps to cross products and acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_taps_close``
     - 1
     - Pulse: the holding bank was loaded with period s in this cycle.
   * - ``aoa_taps_period``
     - 11
     - s, valid with the pulse.
   * - ``aoa_taps_hold_a``, ``aoa_taps_hold_b``
     - W × 2 × TAP_W
     - Window tap k of the period as {Q, I} at bits 2·TAP_W·k and up.
       Stable from ``aoa_taps_close`` to the next one.
   * - ``aoa_taps_noise_a``, ``aoa_taps_noise_b``
     - 4 × 2 × TAP_W
     - Noise tap i as {Q, I} at bits 2·TAP_W·i and up.

Acquisition to cross products and angle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_acq_judge``
     - 1
     - Pulse: period ``aoa_acq_judge_period`` is judged. It comes at most
       ``AOA_JUDGE_DELAY`` − 1 cycles after that period's
       ``aoa_taps_close``.
   * - ``aoa_acq_judge_period``
     - 11
     - The period judged.
   * - ``aoa_acq_judge_last``
     - 1
     - The period is the marker period.
   * - ``aoa_acq_end``
     - 1
     - Pulse: the frame ended. For ``AOA_ST_OK`` it comes with or after the
       marker period's judgment, and the angle unit then waits for
       ``aoa_xprod_done``. For an error the angle unit pushes the error
       entry at once, and the product unit drops the frame. A
       receive-path reset drops the angle unit's computation, so a frame
       past its OK end but not yet pushed is ended again, with
       ``AOA_ST_ABORTED``, and that entry is its result.
   * - ``aoa_acq_end_status``
     - 4
     - ``AOA_ST_OK``, ``_LOST_LOCK``, ``_MARKER_TIMEOUT``,
       ``_SHORT_PREAMBLE`` or ``_ABORTED``, with ``aoa_acq_end``.
   * - ``aoa_acq_symbols``
     - 11
     - S, held from ``aoa_acq_end`` until the next frame's period 0.
   * - ``aoa_acq_base_time``, ``aoa_acq_marker_time``
     - 40, 40
     - Time of b_0 and of b_M, held like S.
   * - ``aoa_acq_drift``, ``aoa_acq_slip_start``
     - 24, 8
     - d and s_e, held like S.
   * - ``aoa_acq_busy``
     - 1
     - A frame is in flight, from detection until ``aoa_result_push``.
   * - ``aoa_acq_state``
     - 3
     - ``AOA_ACQ_*`` for ``STATUS``.
   * - ``aoa_acq_dc_freeze``
     - 1
     - To the front end, high while a frame is in flight.

The product unit starts the products of period s ``AOA_JUDGE_DELAY``
cycles after its ``aoa_taps_close`` if the period was judged by then, and
skips the period otherwise. Period 0 writes the sums and later periods add
to them.

Cross products to angle
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_xprod_done``
     - 1
     - Pulse: the marker period's products are in the sums.
   * - ``aoa_xprod_sat``
     - 1
     - The frame's saturation flag, final with ``aoa_xprod_done``.
   * - ``aoa_angle_rd_tap``
     - 6
     - Read address from the angle unit, a window tap.
   * - ``aoa_xprod_rd_p_re``, ``aoa_xprod_rd_p_im``, ``aoa_xprod_rd_e_a``, ``aoa_xprod_rd_e_b``
     - 4 × 38
     - The sums of that tap, one cycle after the address.
   * - ``aoa_xprod_noise``
     - 39
     - The noise floor F, final with ``aoa_xprod_done``.

The sums hold until the next frame's period 0, which cannot start before
the result is pushed.

Angle to host and acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``aoa_result_push``
     - 1
     - Pulse: ``aoa_result_entry`` is the frame's entry. Acquisition ends
       the frame with it.
   * - ``aoa_result_entry``
     - 320
     - The entry, word w at bits 32w and up, tag included. The tag bits are
       ``host_tag`` passed through without a register, so an entry carries
       the counter of its push cycle.
   * - ``aoa_cal_state``, ``aoa_cal_count``
     - 2, 9
     - For ``CAL_STATUS``.
   * - ``aoa_cal_done``
     - 1
     - Pulse: calibration finished, with ``aoa_cal_offset``.
   * - ``aoa_cal_offset``
     - 16
     - The new ``OFFSET``, valid with ``aoa_cal_done``.

Host to the units
~~~~~~~~~~~~~~~~~

The host interface holds the configuration and drives it as ``cfg_*``
registers: ``cfg_rx_enable``, ``cfg_dc_shift``, ``cfg_det_factor``,
``cfg_det_symbols``, ``cfg_cfo_symbols``, ``cfg_drift_ratio``,
``cfg_marker_frac``, ``cfg_min_symbols`` (zeros already replaced by their
reset values), ``cfg_noise_factor``, ``cfg_peak_frac``, ``cfg_span_lo``,
``cfg_span_hi``, ``cfg_offset``, ``cfg_table`` (65 × 16, entry i at bits
16i and up), ``cfg_cal_expect``, ``cfg_cal_frames``, ``host_tag``,
``host_code`` (N/2 bits, chip k at bits 2k+1:2k) and the pulses
``host_rx_reset``, ``host_fifo_flush``, ``host_cal_start``,
``host_cal_abort``, ``host_tb_load`` with ``host_tb_load_value``.
