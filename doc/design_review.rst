Design review
=============

The architecture was reviewed before the RTL was written, by reviewers who
saw only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second review of the plan
added six cases. A third review covered the changes made later for timing
and area: the pooled dividers of the ranging unit and the tracker, the
deeper accumulator pipeline and the ten-cycle butterfly. It showed no fault
in the accumulator or the engine and three in the documents of the pools
(18 to 20). The table keeps each failing case, its severity, the fix that
went into the design and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Back-to-back FFT passes at N = 256. A pass needs groups up to N/32
       positions ahead of the group it writes, so with a butterfly pipeline
       of 9 to 20 cycles the second pass reads points the first has not
       written yet.
     - high
     - The sequencer inserts max(0, L − N/32 + 1) idle cycles between
       passes, with L the real pipeline depth.
     - ``fft_unit_256``, ``fft_unit_512`` and ``fft_unit_1024`` with the
       read-order checkers, and ``make formal`` (bank groups unbounded,
       read order bounded, at N = 64, 128 and 256).
   * - 2
     - The carrier estimate is measured after the derotator but was loaded
       as the absolute NCO word, so a second frame from the same controller
       cleared the correction.
     - high
     - The NCO is cleared at each new search and the estimate is added to
       the word.
     - ``exchange_ppm_n256`` and ``exchange_ppm_n512``: two controllers on
       back-to-back frames with equal and with opposite offsets.
   * - 3
     - Accumulating on a fixed grid smears a path by N·δ samples per
       symbol, 21 samples over 1,024 symbols at 20 ppm, and the leading
       edge of the smear biases the timestamp by about 10 samples.
     - high
     - The accumulator follows the predicted drift with one-sample slips,
       and the timestamp adds the mean slip.
     - ``exchange_ppm_n256_acc256``, ``exchange_ppm_n256_acc1024`` and
       ``acq_n1024_long`` (1,011 symbols at +20 and −20 ppm).
   * - 4
     - RX antenna delay added instead of subtracted.
     - low
     - The timestamp subtracts the RX antenna delay.
     - ``tsu_unit_1024`` and ``exchange_basic_default`` with nonzero
       antenna delays.
   * - 5
     - A timebase load with nonzero bits 6:0 made every launch a sample late
       while the TX timestamp stayed at T.
     - low
     - The load sets bits 39:7 only.
     - ``fe_unit`` and ``timebase_n256``.
   * - 6
     - A marker before any accumulated symbol ran the engine on the
       previous frame's accumulator.
     - high
     - A marker before the minimum accumulated count ends the frame with
       ``RX_SHORT_PREAMBLE``, and a lost lock ends it too.
     - ``acq_n256`` and ``rx_errors_n256`` (marker during the carrier
       estimate, marker below the minimum count, preamble that stops).
   * - 7
     - The 200-cycle prediction limit failed for bursts of commands.
     - high
     - The ranging and tracking path takes a command every ten cycles, with
       a pipelined multiplier and divider and an interlock per controller.
     - ``rngtrk_unit_8`` and ``ranging_burst_n256``.
   * - 8
     - The code-write guard covered only an enabled receiver, so a code
       write during the engine's frame or during a TX changed the spectrum
       or the transmitted code.
     - medium
     - Code writes and commits are refused under the full code guard.
     - ``host_unit`` (each guard source).
   * - 9
     - A three-point parabola on raw samples takes the reflection when a
       first path 6 dB below it arrives 2 ns earlier, in 13 to 38 % of
       exchanges.
     - high
     - The detector interpolates the complex CIR to 1/8 sample before it
       looks for the first local maximum.
     - ``fpd_interp_unit`` (sub-sample offsets and phases of one and two
       paths), ``fpd_unit_1024`` and the ``make accuracy`` run.
   * - 10
     - Halving on all 20 FFT passes leaves 12 to 18 dB SQNR.
     - medium
     - A fixed scaling schedule: the input is left-justified by the
       accumulated count, forward passes halve, inverse passes halve only
       where growth requires it, and saturation is flagged.
     - ``fft_unit_256``, ``fft_unit_512`` and ``fft_unit_1024``, SQNR
       against a floating-point correlation for 1 to 1,024 accumulated
       symbols.
   * - 11
     - Acquisition spends about 13 symbols before the first accumulated
       symbol, so a 64-symbol preamble cannot give 64 accumulated symbols.
     - low
     - The specification states the overhead.
     - The accuracy runs accumulate 64 symbols from an 84-symbol preamble,
       and ``exchange_ppm_n256_acc1024`` checks the count of a
       1,024-symbol preamble.
   * - 12
     - With a remote 20 ppm fast, the second repeated sample of a long
       accumulation overflows a one-sample hold register, and every later
       symbol is misaligned.
     - high
     - Slips are applied on the read side of the delay buffer, which hands
       the accumulator two samples per cycle on even indices whatever the
       net slip, so no sample waits outside the buffer.
     - ``acq_n1024_long`` at both offset signs and
       ``exchange_ppm_n256_acc1024``.
   * - 13
     - The tracker keeps only the 40-bit time of its last update, so a
       controller silent for 17.2 s aliases and is filtered as if 20 ms had
       passed.
     - medium
     - The tracker ages each controller in rotation and invalidates a state
       older than the interval limit.
     - ``rngtrk_unit_8`` (aging) and ``exchange_ppm_n256`` (a state aged
       past a lowered limit).
   * - 14
     - A single 8-symbol carrier estimate leaves a few mrad per symbol of
       frequency error, which cancels a 1,024-symbol accumulation at low SNR.
     - high
     - Acquisition keeps measuring the phase of the tracked correlation
       during accumulation and adds a quarter of each symbol's angle to the
       NCO word.
     - ``acq_n1024_long`` (1,011 symbols in noise).
   * - 15
     - A marker decision exactly on a grid boundary can come before the
       last preamble symbol is complete, making jm one low (154 m).
     - high
     - The delay buffer carries a margin, accumulation ends at the next grid
       boundary after the decision, and jm is taken from that boundary.
     - ``acq_n256`` and ``acq_n1024_long`` check jm against the true
       marker start across slips.
   * - 16
     - Three commands for one controller ten cycles apart miss the 200-cycle
       limit when the update loop takes 60 cycles.
     - high
     - The interval, reinitialization decision and rate gain are computed
       in a front stage from the measurement times, so the state loop holds
       only the multiply-adds.
     - ``rngtrk_unit_8`` (a burst for one controller) and
       ``ranging_burst_n256``.
   * - 17
     - A presentation time written between two commands changed the result
       of the first, which was still in flight.
     - medium
     - The presentation time is captured with each command.
     - ``ranging_burst_n256``.
   * - 18
     - The ranging document said the tracker divides in the ranging unit's
       pool of three. Read that way, a tracker division handed over 50
       cycles after a command finds all three dividers busy with the
       commands taken at 10, 20 and 30, and the command taken at 40 reaches
       its start with no free divider and no way to wait.
     - low
     - The tracker has a pool of five of its own, built from the same
       module, and the document says so.
     - ``div_pool_rng``, ``div_pool_trk`` and ``rngtrk_unit_8``, with the
       checkers asserting that the pool is ready at every start.
   * - 19
     - The tracker document said the interlock never adds a wait. A
       prediction request taken ten cycles after a range update of
       controller 0 waits up to nine cycles for that update's write-back.
     - low
     - The document states the wait, which delays no range update.
     - ``rngtrk_unit_8`` (bursts for one controller with prediction
       requests between) and ``predict_latency_n256``.
   * - 20
     - The interface bounded the invalidation of an aged state at
       CTRL_COUNT + 4 cycles and the tracker document at CTRL_COUNT + 5.
       With one controller the tracker takes six cycles, so a check written
       to the interface fails.
     - low
     - The interface states CTRL_COUNT + 5 cycles, the rotation plus the
       five stages of the age pipeline.
     - ``rngtrk_unit_8`` and ``rngtrk_unit_1`` (aging, checked against
       CTRL_COUNT + 5).
   * - 21
     - RX_ENABLE cleared while a frame with CIR capture is in the engine.
       While its RX result passes the timestamp unit, the detector is idle
       and the packet has not started, so no source of the code guard is
       high, and the same holds in the one cycle in which the engine hands
       the CIR to the detector. A ``CODE_COMMIT`` there is accepted, the
       spectrum run computes in the CIR banks while the packet reads them,
       and the packet arrives whole with wrong samples and no flag.
     - high
     - The readout's hand-over claim, held from the detector's run to the
       RX result that carries the CIR, is part of ``STATUS[7]`` and the
       guard, and only that result, a receive-path reset or capture
       cleared ends it. The engine busy bit of the guard and ``STATUS[4]``
       holds one cycle longer, from a register. A spectrum computation cuts
       or refuses a packet, as a memory request does.
     - ``code_guard_handover`` (a commit swept across the hand-over), and
       the guard properties of ``sfu_host_checker``.

Angle-of-arrival block
----------------------

The plan of the angle-of-arrival block was reviewed once in the same way,
by a reviewer who saw only the requirements and the plans. The findings
below were folded into the plan before its interfaces were fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Window slips corrected the drift twice. The base slip already keeps
       each path on its tap, so moving P and E as well spread a
       1,024-symbol preamble at 20 ppm over 21 taps. The first path came out
       about 21 samples early, and with the opposite drift most of the sums
       fell off the window's edge.
     - high
     - Only the window base slips, and the sums stay where they are.
     - ``aoa_ppm_n1024_w32`` and ``aoa_ppm_n256_w16`` (1,024 and 64
       symbols at +20, −20 and 0 ppm, the same first-path tap within one and
       the same E profile width), and the taps' unit test, whose checker
       asserts that a slip moves the base by one sample and no sum.
   * - A2
     - Four multipliers at eight real products per tap need 2W + 8 cycles a
       symbol, 136 at W = 64, more than the 128 cycles of a symbol at
       N = 256, so the holding bank was overwritten before it was read. The
       angle search also started on the marker report while the marker
       period's products were half done.
     - high
     - A three-multiply complex product, energies only for the noise taps,
       a multiplier count derived from N and W with an elaboration check,
       products started only for judged periods, and the search started on
       the product unit's done strobe.
     - ``make elab`` and ``make lint`` on the accepted builds and the
       refused build N = 256, W = 64, the product unit's tests at every
       accepted N and W, and ``aoa_los_*`` compared with the model.
   * - A3
     - With P taken at the first local maximum of E, a first path 6 dB below
       an antiphase reflection 2 ns later is passed over, because E rises
       straight through it, and the reflection's direction is reported.
     - medium
     - P is taken at the leading edge, the first tap above the threshold,
       and the specification states the error this leaves.
     - ``aoa_two_path_n1024_w32`` and ``aoa_two_path_n256_w16`` (reflector
       40 degrees from the line of sight, first-path tap and angle error
       reported).
   * - A4
     - The baseband's marker test on samples that are not derotated turns
       by 0.84 rad a symbol at 20 ppm and N = 1,024, so it sees ±0.67 instead
       of ±1, and a marker fraction of 0.75 misses every marker.
     - medium
     - The symbol product is rotated back by the estimate's mean phase step
       before the test, and the marker is looked for only after the
       estimate.
     - ``aoa_marker_n1024_w32`` and ``aoa_marker_n1024_w64_10db`` (±20 ppm
       and 0 ppm, marker fraction 0xC0), and the acquisition unit test.
   * - A5
     - The quality figures used the ranging baseband's divider, which a chip
       that carries the angle block alone does not have.
     - medium
     - The block holds its own divider instance.
     - ``make lint`` and ``make elab`` of the block from ``rtl/aoa.f``,
       which holds no baseband module other than the shared ones, and every
       ``aoa_*`` top-level run, which builds from that list alone.
   * - A6
     - Calibration judged on the calibrated phase rejects every frame while
       a wrong old offset pushes the phase outside the table's span.
     - low
     - Calibration counts every frame without a frame error, whatever its
       phase, and works on the raw P.
     - ``aoa_calibration_n256_w16`` and ``aoa_calibration_n1024_w32`` (a
       start from an offset that puts the boresight phase outside the
       span), and the calibration unit test.
