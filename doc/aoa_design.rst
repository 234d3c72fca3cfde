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
