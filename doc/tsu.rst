Timestamp and transmit scheduler
================================

``sfu_tsu`` launches delayed transmissions at exact times and turns the
receive path's marker position and first path into RX timestamps. It also
keeps the last 16 TX and 16 RX timestamps for the ranging unit. All its
state is in flops, and the only wide arithmetic is a handful of 40-bit adds,
each split into two 20-bit halves over two cycles.

Time is counted in units of 1/64 sample (15.625 ps). ``sys_time`` advances
by 128 units per cycle and its bits 6:0 are always zero, so a launch time T
splits into the launch cycle T[39:7], the lane T[6] and the fine-delay code
T[5:0]. Every sum is modulo 2^40, and an interval is the 40-bit difference
read as signed.

Transmit
--------

A request (``host_tx_req``) carries T, the preamble length P (0 means
1,024 symbols) and a tag. We look at the state in the request cycle:

* If a TX is pending or in flight, the request gets a TX result with
  status ``TX_BUSY`` and nothing else changes. Pending includes the three
  check cycles after an accepted request, so a second request within
  three cycles of the first is also refused as busy.
* Otherwise the request is taken and checked over the next three cycles.
  If T minus the system time of the request cycle, read as signed, is below
  the minimum lead, the result is ``TX_LATE`` and nothing is sent.
* Otherwise the request is pending until its launch cycle.

The minimum lead covers the check and the chip pipeline:

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - ``TX_MIN_LEAD``
     - 1,024 units (8 cycles, 16 ns)
   * - Check cycles after the request
     - 3

The launch is a 33-bit compare of ``sys_time[39:7]`` with T[39:7] in the
current cycle, so chip 0 leaves in exactly the cycle whose system time is
{T[39:7], 7'b0}. From then on the frame runs on its own cycle count. Chip
k sits in frame cycle 2k, chip values come from ``host_code`` (bits
[2k+1:2k] of chip k mod N/4, 01 for +1, 11 for -1, anything else 0) and
are negated in the marker symbol (k ≥ P × N/4). In a chip cycle
``dac_pulse_valid`` is high for a nonzero chip, and ``dac_pulse_neg`` for
a chip of -1. ``dac_pulse_lane`` is T[6] and ``dac_fine_delay`` is T[5:0]
while ``dac_tx_active`` is high, which is (P + 1) × N/2 cycles.
``dac_payload_start`` pulses in the next cycle, and outside a frame every
DAC output is zero.

For example, at N = 256 with T = 0x00_0000_4A4D and P = 1 the frame
starts in the cycle whose system time is 0x4A00, on lane 1 with fine code
13. It sends 128 chip slots over 256 cycles, the last 64 negated, and the
payload strobe comes in the cycle of system time 0x4A00 + 256 × 128.

The chip generator fetches chip k + 1 two cycles ahead: a group of 16 chips
is selected in the first stage and the chip and its marker sign in the
second. Chip 0 is read straight from ``host_code[1:0]``, which is why the
host must not change the code while a TX is pending or in flight.

In the cycle after ``dac_payload_start`` the TX result is pushed with
status ``OK`` and T_tx = T + P × N × 64 + TX antenna delay, and the TX
buffer entry of the tag is written. ``cfg_ant_delay_tx`` and
``cfg_turnaround`` are sampled in the request cycle.

Receiver suspension
~~~~~~~~~~~~~~~~~~~

``tsu_rx_suspend`` rises in the cycle whose ``sys_time[39:7]`` equals
T[39:7] minus ``cfg_turnaround`` (a count of cycles) and stays high through
the ``dac_payload_start`` cycle. If that cycle has already passed when the
check ends, it rises in the fourth cycle after the request. It is always
high from the launch cycle on.

Abort and timebase loads
~~~~~~~~~~~~~~~~~~~~~~~~

``host_tx_abort`` ends a TX in its check cycles, while pending or while
active. The DAC outputs are idle from the next cycle, a TX result with
status ``TX_ABORTED`` is pushed, and no buffer entry is written. An abort
in the ``dac_payload_start`` cycle, or with no TX, has no effect.

A timebase load cannot make a launch early or late:

* A load onto the launch cycle launches in that cycle.
* A load that moves the time back delays the launch until the time comes
  round again.
* A load that moves the time past the launch cycle without hitting it ends
  the TX with a ``TX_LATE`` result within three cycles. Nothing is sent.
* A load during a frame does not disturb it, because the frame runs on its
  own count after the launch.

If a load skips the turnaround point but not the launch cycle, the receiver
is suspended from the launch cycle.

TX results
~~~~~~~~~~

The result time is T_tx for ``OK`` and the requested T otherwise. Results
are pushed one cycle after their cause. A busy refusal that meets a frame
outcome in the same cycle waits one more cycle in a hold register, which is
enough because requests are at least two cycles apart.

Receive timestamp
-----------------

Each ``acq_frame_done`` takes the current RX tag and increments the tag
counter, so tags follow the order of the frames. ``host_rx_tag_load`` wins
over an increment in the same cycle.

A frame with an error status gets an RX result with that status, time 0
and the frame's tag in the next cycle. A frame with status ``OK`` waits for
the detector. We keep b0 (``acq_b0_time``), the marker symbol jm, the
accumulated count Kused, the slip sum S and ``cfg_ant_delay_rx``, all
sampled with ``acq_frame_done``, and compute

   T_rx = b0 + jm × N × 64 + S̄64 + p − RX antenna delay (mod 2^40)

with p the detector's ``fpd_first_path`` (unsigned, in units) and
S̄64 = round(S × 64 / Kused), rounded half away from zero. A restoring
divider gives one quotient bit per cycle, decides the rounding in the next
and adds it with the sign in the cycle after, so S̄64 is ready 25 cycles after
``acq_frame_done``. For example, S = −3 and Kused = 128 give
−192 / 128 = −1.5 and S̄64 = −2. A count of zero gives S̄64 = 0.

The result also carries 2D = 2 × jm − (Kused − 1) as a 16-bit signed value.

We also sample ``acq_acc_sat`` with ``acq_frame_done``. Acquisition clears
it with the first accumulated symbol of a frame and sets it on any
saturating add of that frame, so it tells whether the CIR behind this
result was built from a saturated accumulator. It goes into bit 19 of the
``OK`` and ``RX_NO_PATH`` results (``ENTRY_ACC_SAT_BIT``), the two whose
CIR was computed. Every other RX result has bit 19 at 0, and so has every
TX result.

.. list-table::
   :header-rows: 1

   * - Detector outcome
     - RX result
     - ``tsu_rx_result_cir``
   * - ``fpd_done`` with ``fpd_found``
     - ``OK``, time T_rx, value24 = p, value32 = {2D, Kused}, RX buffer entry written
     - 1
   * - ``fpd_done`` without ``fpd_found``
     - ``RX_NO_PATH``, time 0
     - 1
   * - ``host_rx_reset`` before ``fpd_done``
     - ``RX_ABORTED``, time 0
     - 0

The result is valid 4 cycles after ``fpd_done``, or 30 cycles after
``acq_frame_done`` if that is later, because of the divider. A
``host_rx_reset`` in the cycle of an ``OK`` frame's ``acq_frame_done``
turns it into ``RX_ABORTED`` at once. An error frame that arrives while an
earlier frame waits for the detector is reported first, with its own later
tag. Only one frame with status ``OK`` can wait at a time, which the
engine's run time guarantees. The checker asserts it and recomputes T_rx,
2D and Kused from the captured inputs for every ``OK`` result.

Timestamp buffers
-----------------

The TX and RX buffers hold 16 entries each, indexed by tag[3:0]. An entry
holds a valid bit, the full 8-bit tag and the timestamp, and an RX entry
also 2D. Each buffer is written in the cycle its ``OK`` result is valid, so
the entry is visible to lookups from the next cycle. Reset clears the valid
bits, and neither ``host_rx_reset`` nor ``host_tx_abort`` touches the
buffers.

A lookup (``rng_lookup_valid``) reads the TX buffer twice (tx1 and tx3)
and the RX buffer once (rx2). The outputs are valid exactly one cycle later
(``TS_LOOKUP_LAT``) and hold until the next lookup. ``hit`` is the valid
bit and a match of the stored tag with the requested one, so a tag that was
overwritten by a tag 16 later misses. A lookup in the cycle of a write to
the same entry sees the old entry.

Verification
------------

The unit testbench (``dv/unit/tsu``) drives the system time itself, with
loads, and compares every DAC output in every cycle against a model written
from the rules above. It covers a launch on every lane and fine-delay code,
the late boundary at exactly the minimum lead and one unit below it, busy
refusal while pending and in flight, abort, the suspension window
(including a turnaround already passed), timebase loads onto and past the
launch cycle, a 1,024-symbol frame across the 2^40 wrap, the RX timestamp
with random and extreme slip sums (exact halves included) and b0 near the
wrap, every RX error path, tag loads, stale lookups and a lookup in the
cycle of a buffer write. ``acq_acc_sat`` is drawn at random for every
frame, and bit 19 of every RX result is checked against the flag of the
frame the model took. The test fails unless both values of the flag were
checked. The bound checker ``sfu_tsu_checker`` adds the
DAC, result and hold-register assertions.
