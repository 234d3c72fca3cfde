Top-level test plan
===================

The top-level testbench drives ``sfu_top`` through its own ports only. A
host agent issues APB4 transfers, an ADC agent feeds two samples per cycle
from the channel model, a DAC monitor passes every pulse to the pulse-shaper
model and reports each launch, and an AXI4-Stream sink collects CIR packets
under random backpressure. Every result popped from the FIFO is compared, in
order, with what the transaction-level model expects. Two top-level nets are
watched as well: the system time, to cross-check the snapshot registers, and
the tracker's result strobe, to measure the latency of ranging commands.

The model is written from the interface specification. It keeps the
timestamp buffers, the ranging arithmetic, the tracker and the FIFO
occupancy, so TX, RANGE and PREDICT results are checked bit for bit. RX
results are checked against the channel model's truth within the bound the
specification gives for a single path (64 units at 10 dB SNR or better,
after the D × N × 64 × δ offset of the accumulation centre). Tags, status,
Kused and the parity of 2D are checked exactly.

The model also predicts the accumulator saturation flag, bit 19 of an RX
entry and ``tdata[25]`` of its CIR header, from its own view of the frame.
A sample component at the accumulator lies in −512 to 511, so a frame of at
most 2^(ACC_WIDTH − 10) accumulated symbols can never clip (64 at 16 bits,
1,024 at 20 bits). A test can narrow the sample bound from the ADC amplitude
and can give a lower bound of the peak component that each symbol adds
coherently. The frame is then called clipped when Kused times that bound
exceeds the accumulator range by half. A frame that is neither clearly
clean nor clearly clipped leaves the flag unchecked, and entries other
than ``OK`` and ``RX_NO_PATH`` must carry 0. The AXI4-Stream sink checks
every header beat against the prediction for its RX tag.

Running a test
--------------

A test is chosen with ``+TEST=<name>``. The ``tb`` module takes the
parameters ``FFT_N``, ``CTRL_COUNT``, ``ACC_WIDTH`` and ``FIFO_DEPTH`` and
passes them to the block. For example::

   dv/scripts/run_test.sh exchange_basic 1 FFT_N=256
   dv/scripts/run_test.sh tx_launch 7 FFT_N=512 RANDOM_INIT=sfu_top

The script exits non-zero unless the log holds ``TEST <name> PASS``.
``RANDOM_INIT=sfu_top`` starts the block from a random state. The runs of
the regression are listed in ``dv/tests.txt``, the regular ones in the group
``top`` and the accuracy target in the group ``accuracy``. Most runs use N = 256 for
speed, with short preambles (16 symbols for a poll or final, 40 for a reply
with Kacc = 16). A cycle watchdog (``+MAX_CYCLES``, 4,000,000 by default)
ends a hung run with a fatal error.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it checks
   * - ``reg_access``
     - An APB read started in the first cycle after the reset release waits
       for ``pready`` and returns the ID. Reset values of every register,
       write and read back of every RW field with its mask, read-only
       registers refusing writes with ``pslverr`` and no change, unmapped
       addresses, ``pstrb`` on RW registers and the code, a command register
       written with no strobes, ``IRQ_STATUS`` set and cleared with
       write-1, the ``irq`` level against ``IRQ_ENABLE``, ``FIFO_STATUS``
       level and empty reads, and the code guard with ``RX_ENABLE`` set and
       with a TX pending.
   * - ``tx_launch``
     - Random launches on both lanes and over the fine codes, each checked
       pulse by pulse by the shaper model, with the frame length, the
       payload-start strobe and the TX result T + P × N × 64 + TX antenna
       delay. Late requests (in the past and at the request cycle) give
       ``TX_LATE`` and no pulse at all, and the next request works. A launch
       one cycle under the minimum lead is refused and one exactly at it is
       sent, timed against the request pulse seen at the top level. A
       second request while one is pending gives ``TX_BUSY`` and leaves the
       first alone. A TX abort in flight idles the DAC at once and gives
       ``TX_ABORTED``.
   * - ``timebase``
     - ``TIME_LOAD`` with bits 6:0 written as nonzero, which must not take
       effect, snapshot reads against the watched system time, an exact
       launch after a load, a launch across the wrap of 2^40, a TX
       timestamp that wraps, and a load that moves the time past a pending
       launch, which must send nothing and end the request with a TX result
       for its tag and time.
   * - ``fifo_overflow``
     - More results than the FIFO holds: level, full, sticky overflow and
       its interrupt, write-1 clear of the overflow, flush of a full FIFO,
       and the order of the entries kept.
   * - ``exchange_basic``
     - One double-sided two-way ranging exchange at 0 ppm, 20 dB SNR and a
       single path. The poll and final launches are checked exactly, the
       RX result of the reply against the truth, the RANGE result bit for
       bit and its flight time within 64 units of the true distance, the
       RX, TX and tracker interrupt bits, and two prediction requests bit
       for bit. The antenna delays are nonzero.
   * - ``exchange_ppm``
     - Several exchanges in a row at +20 ppm with nonzero antenna delays and
       host-set gains, so the tracker filters across them, then two
       controllers interleaved on back-to-back frames with opposite and
       then equal offsets, a prediction after each update, a tracker clear,
       and a final exchange with a wrap of the system time between the poll
       and the final. The test also issues a prediction with an empty mask,
       which must push nothing, and lets a controller's state age past a
       lowered ``TRK_DT_LIMIT``. With ``+REPLY_SYMBOLS`` and
       ``+ACC_SYMBOLS`` the same test runs long accumulations (256 symbols,
       and a 1,024-symbol preamble accumulated until its marker).
   * - ``rx_errors``
     - RX tags counted on from a loaded ``RX_TAG`` across their wrap, a TX
       and a cleared ``RX_ENABLE`` in the accumulation (``RX_ABORTED``), a
       marker before the minimum accumulated count (``RX_SHORT_PREAMBLE``),
       an ADC that goes quiet in the accumulation (``RX_LOST_LOCK``), a
       preamble longer than the marker time-out
       (``RX_MARKER_TIMEOUT``), a receive-path reset in the accumulation
       (``RX_ABORTED``) and the asynchronous reset in the accumulation with
       an APB read in the first cycle after it. Each is followed by a
       correct frame.
   * - ``ranging_burst``
     - Eight ranging commands issued back to back on reused exchange
       timestamps, two in a row for one controller and others repeated,
       with presentation-time changes and prediction requests between them.
       Every RANGE result is checked bit for bit and must be in the FIFO
       within 200 cycles of the write of its ``RNG_HI``. A remote reception
       of the final before its reply gives ``RNG_INTERVAL``, a tracker
       clear while a command for that controller is in flight makes the
       command reinitialize it, and a stale reply tag gives
       ``RNG_STALE_TAG``.
   * - ``cir_readout``
     - With ``CIR_CAPTURE`` set, a packet under random ``tready``: header
       fields against the RX result, N/2 data beats and ``tlast`` on the
       last, the strongest CIR sample within two samples of the first
       path, and the index in ``RX_PEAK`` equal to that sample. A packet
       stalled until the next frame needs the memory ends with a zero beat
       carrying ``tlast`` and ``tuser[1]``, and the truncation interrupt is
       set. A receive-path reset cuts a stalled packet short in the same
       way.
   * - ``accuracy``
     - Exchanges at 10 dB SNR with 64 accumulated symbols, alternating
       +20 and −20 ppm, with a first path 6 dB below an echo 2 ns later at
       random phases (``+MULTIPATH=0`` leaves a single path). Every RANGE
       result is checked bit for bit and the range error against the true
       distance is printed with its sum of squares. With
       ``+TARGET_RMS_CM=5`` a run fails when its RMS error exceeds 5 cm.
       An exchange without an OK RX or RANGE result is an error, and so is
       a run in which no exchange gave a range, so no exchange is left out
       of the figure. The ten ``accuracy`` runs of 100 exchanges each make
       up the 1,000-exchange target. ``make accuracy`` pools them with
       ``dv/scripts/accuracy.py``, which fails unless every run passed,
       dropped nothing and the pool holds exactly 1,000 exchanges.
   * - ``soft_resets``
     - Each soft reset alone with an APB access right after it, then in
       mid-traffic: the receive-path reset during accumulation, in the
       engine and in the detector (``RX_ABORTED``, with configuration, code,
       time, a pending TX and the FIFO unchanged, and the next frame
       received), a TX abort pending and in flight (DAC idle, the next
       launch exact), a tracker clear in a burst (the controller
       reinitializes and reports ``TRK_NO_STATE`` until then, the others
       stay exact), and a FIFO flush with results waiting, with an overflow
       and with a result pushed in the flush cycle. A ranging command on the
       oldest tags shows the timestamp buffers kept through every reset.
   * - ``async_reset``
     - ``rst_n`` during a TX frame, during acquisition, during a ranging
       burst and during a CIR packet stalled by ``tready``: no DAC pulse,
       stream beat or ``pready`` in reset, the wait states of an access in
       the release cycle, every register at its reset value afterwards, and
       a full exchange.
   * - ``code_guard``
     - A ``CODE`` write and a ``CODE_COMMIT`` in each guard state (receiver
       enabled, frame in acquisition, in the engine, in the detector, in a
       stalled CIR packet, spectrum being computed, TX pending, TX in
       flight) get ``pslverr`` and leave the code unchanged, and the next
       frame and TX use the old code. Both succeed once the guard clears.
   * - ``code_guard_handover``
     - The guard across the hand-overs of a captured frame with ``RX_ENABLE``
       cleared in the engine (``CTRL`` = 2, Kacc = 2, a single path at
       40 dB with DC removal off). One write per frame, a ``CODE_COMMIT`` in
       some frames and a ``CODE`` word write in others, with its access phase
       in each cycle (its setup phase in the cycle before) from four cycles
       before to four after the engine's hand-over to the detector, from four
       cycles before the detector's end to four after the packet's first
       beat, and in the last three cycles of the packet up to its last beat.
       Each must get ``pslverr``. The packet must be whole and match the
       model's CIR as in ``cir_model``, the code must read back as loaded, no
       spectrum may start (``STATUS[5]`` and the spectrum-ready interrupt
       stay clear), and every later frame must match again. ``STATUS[11]``
       must be set in every cycle from the engine to the readout's end. Both
       writes succeed once the guard clears.

       The window is found once per run from the ports. A is the cycle in
       which the marker reaches the ADC port (from the channel model) and V
       the cycle in which the header beat is first offered on the stream.
       One frame polls ``STATUS`` back to back from A to find the engine.
       Every later frame clears ``RX_ENABLE`` at a fixed cycle after that.
       Frames that poll ``STATUS`` back to back on alternate cycles then give
       ``STATUS`` in every cycle counted from V: the engine's end E (the
       first cycle after ``STATUS[4]`` with it low), the detector's end D
       (the same for ``STATUS[6]``) and the readout (``STATUS[7]``). The
       last beat L comes from a frame with ``tready`` held high. The
       acquisition's alignment moves the hand-overs by a cycle with the
       frame's phase against the cycle count modulo one symbol, so each
       frame starts at the same phase (``+FRAME_PERIOD``, N/2 cycles by
       default). A placement is aimed from A and then counted from its own
       frame's V. One that lands elsewhere counts where it landed and is
       repeated, up to eight frames, until every cycle has both writes.
       ``+WINDOW_MARGIN`` sets the four cycles either side.
   * - ``fifo_corners``
     - RX, TX and tracker results pushed in one cycle, kept in that order,
       and with one free slot the RX result kept. A pop and a push in one
       cycle on a full FIFO, overflow with its sticky flag and interrupt,
       and every ``IRQ_STATUS`` bit set, masked and cleared as seen on
       ``irq``, with a set and a clear in the same cycle.
   * - ``rx_latency``
     - Frames whose accumulation ends on the marker, at 0, ±20 and 7 ppm:
       the RX result's interrupt is within 3,000 cycles of the end of the
       last preamble symbol at the ADC port, at N = 256, 512 and 1,024.
   * - ``predict_latency``
     - A burst of eight commands, two for one controller, with the
       presentation time changed before each and prediction requests
       between them, measured at the ports from the completion of each
       ``RNG_HI`` write to the RANGE result in the FIFO (200 cycles), and a
       burst of ``RNG_HI`` writes alone (``+HI_GAP`` sets their spacing).
   * - ``tx_exact``
     - All 128 lane and fine-delay combinations at N = 1,024 with random
       leads, launches across a wrap of the system time, and late requests
       (one cycle in the past, across the wrap, 2^39 ahead) with no pulse
       and a working next request.
   * - ``first_path_weak``
     - A line-of-sight path 6 to 12 dB below an echo 2 to 5 ns later,
       found by the search-back with the noise term setting the threshold,
       a control in which a high peak fraction takes the echo, and
       ``RX_NO_PATH``.
   * - ``sweep``
     - Exchanges on the first and last controller at controller counts 1,
       2, 3, 5 and 8, accumulator widths 16, 18 and 20 (two of them
       saturating) and N = 512.
   * - ``wrap_exchange``
     - The wrap of the system time between the poll request and its
       launch, inside the poll, before the reply, inside the reply's
       accumulation and between the reply and the final, and the remote
       clock wrapping, each RANGE exact.
   * - ``interleaved``
     - Polls, replies and finals of two controllers interleaved on
       back-to-back frames, with opposite and with equal clock offsets.
   * - ``acc_saturation``
     - Five frames at 0 ppm with DC removal bypassed, alternating loud and
       quiet: a loud frame long enough to clip, a quiet one of the same
       length, a loud short one within 2^(ACC_WIDTH − 10) symbols, and the
       first two again, so a clean frame follows a clipped one. The sample
       bound comes from the amplitude and noise, the coherent peak from the
       channel model's noiseless samples. The RX result and the CIR header
       must both carry the predicted flag. At 20 bits no frame can clip, and
       the loud frames of 1,000 symbols must read clean.
   * - ``random``
     - Mixed constrained-random traffic (``+ITEMS``, 40 by default) of the
       transactions listed below, on every controller of the build. Every
       result is checked against the model and every launch by the shaper
       model. On a single path the RX timestamp must be within 64 units of
       the truth and the flight time within 128. With two paths the bound
       is the search-back window, because the detector may rightly take a
       sidelobe of the stronger path, and the edge it reports is checked
       instead against the threshold rule applied to the streamed CIR
       (``RX_PEAK`` against its strongest sample). Each RANGE result must
       be in the FIFO within 200 cycles of its ``RNG_HI`` write. After
       each piece of traffic ``IRQ_STATUS`` bits 4:0 must match the
       results it pushed, and are then cleared. ``+PROFILE=n`` holds every
       exchange to one path profile.
   * - ``cir_model``
     - At 0 ppm with DC removal off, a single-path frame and a two-path
       frame are read back on the stream under random ``tready``. The
       expected CIR is built from the channel model's mean ADC codes over
       one symbol at T(b0), which the RX result gives through T_rx, p, 2D
       and Kused, times Kused and the front-end gain, correlated with the
       zero-stuffed code. The streamed samples times 2^(E + 8) must match it
       after one complex gain within 1 % of unity and with at least 30 dB
       SQNR (bit for bit with the noise off), with the peak at p.
   * - ``tx_long``
     - Launches of 64 symbols, of 65 to 300 symbols and of P = 0, which
       sends 1,024 symbols, each checked pulse by pulse with its TX result.
       A request about four cycles ahead, under the minimum lead, gives
       ``TX_LATE`` and no frame, and the next launch is exact.
   * - ``ranging_limits``
     - Two replies received just after a wrap of the system time, then
       local launches placed by time loads so that their TX timestamps
       give chosen intervals. Commands with four zero intervals
       (``RNG_DENOM``), intervals of 1 to 150 units, intervals of
       2^32 − 1 and 2^32, each interval negative, a remote clock wrapping
       inside the exchange together with the local time, stale poll and
       final tags, equal intervals (tof of zero), and predictions before, at
       and after the last update. Two bursts of back-to-back commands
       follow. One of ``FIFO_DEPTH`` commands over every controller fills
       the FIFO and is flushed. One of two more on controller 0 alone keeps
       eight commands in flight, overflows the FIFO and drops RANGE
       results, which are read out with ``FIFO_STATUS`` after each pop. A
       second controller is then
       updated across a lowered ``TRK_DT_LIMIT`` by a reply stamped ahead
       of the system time, so its state is reinitialized by dt and not by
       aging. Every result is checked bit for bit against the model.
   * - ``reset_states``
     - Each soft reset in each receive state (idle, search, estimate,
       accumulation, engine, detector and a readout held by ``tready``),
       each reached by polling ``STATUS``, with the CIR streamed under 3 %
       random stalls. A receive-path reset past
       detection gives ``RX_ABORTED`` and cuts a held packet, the other
       resets leave the frame and the packet alone. The receive-path reset,
       the FIFO flush and the tracker clear are also issued with a TX
       pending and in flight, and the launch stays exact.
   * - ``rx_mix``
     - Single-path frames with Kacc of 1 and of 2 to 15 at −12, 0 and
       +12 ppm, at +3 and −30 ppm, and 256 accumulated symbols at 0 ppm,
       all at 20 dB. Then a first path with an echo 6 dB under it 4 ns
       later at 10 and 20 dB, and a first path 6 dB under an echo 2 ns
       later at 20 dB, 30 dB and without noise. Single-path frames are
       checked within 64 units and two-path frames within 128. The channel
       changes with the receiver off, so that the search takes its noise
       floor at the new SNR.

Random traffic
--------------

The random test draws each piece of traffic from a class with ``rand``
fields and named constraints, with exchanges, commands, TX requests,
register accesses and resets weighted 4, 3, 2, 2 and 1. Arrays are sized
and filled in ``post_randomize``, never by a constraint. Signed values are
drawn as offsets and no constraint ties two weighted fields, because the
solver of the coverage simulator handles neither.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Fields and cases
   * - ``sfu_exchange_item``
     - Controller, distance 0.3 to 30 m, velocity up to ±5 m/s, SNR 10 to
       30 dB (15 dB with two paths), clock offset up to ±20 ppm with the
       limits and zero weighted up, a single path, an echo 3 to 6 dB below
       the line of sight or a first path 3 to 6 dB below its echo, 2 to 5 ns
       apart. Kacc 16 to 128 (96 at N = 512, 64 at N = 1,024), the reply
       preamble 20 to 40 symbols longer or ending the accumulation on the
       marker (one in five), poll and final of 8 to 32 symbols, remote reply
       delay, launch leads and tags. One reply in four runs a command burst
       while it is in the air. One exchange in eight has a loud reply
       (110 LSB, 0 ppm, a still single path at 25 dB or more) long enough
       to clip the accumulator where the width allows it, with the
       coherent peak bounded from the model's noiseless samples as in
       ``acc_saturation``. A reply can be missing, shorter than the
       minimum count, cut by ``RX_ENABLE`` or by a TX that suspends the
       receiver (one in four in all).
   * - ``sfu_command_burst``, ``sfu_command_item``
     - One to eight commands, a RANGE on a past exchange with valid tags,
       with a stale poll, reply or final tag, or with the remote's
       reception of the final before its reply, or a prediction with a
       random controller mask. A third of them write a new presentation
       time while they are in flight, one in six of those up to 2^39 units
       away. A burst stops short of filling the FIFO.
   * - ``sfu_tx_item``
     - A request on time, late (in the past or more than 2^39 units ahead),
       a second one while the first is pending or in flight, or an abort
       while pending or at a random point of the frame. A third of the
       requests on time try a code write under the guard.
   * - ``sfu_reg_item``
     - Write and read back of RW registers with random strobes, writes to
       read-only and unmapped addresses, code writes refused with the
       receiver enabled, ``CONFIG_INFO``, a reload of the code with a new
       rotation and sign, new tracker gains, and a time load, mostly to a
       point shortly before the wrap of 2^40 so the next exchanges straddle
       it.
   * - ``sfu_settings_item``
     - Drawn once per run and written again after every ``rst_n``: front-end
       gain 0x30 to 0x60, M of 2 to 4, K of 6 to 10, guard N/16 to N/4,
       noise factor 0x30 to 0x80, peak fraction 0x20 to 0x50, search-back
       window N/16 to N/4 and a turnaround of 16 to 200 cycles. M + K + 3
       stays within the 20 spare symbols of a reply, and the peak fraction
       above the code's sidelobes.
   * - ``sfu_reset_item``
     - Receive-path reset when idle, in the accumulation or in the engine,
       TX abort, FIFO flush of an empty FIFO or of waiting results, tracker
       clear alone or while a command for that controller is in flight, and
       ``rst_n`` in the accumulation, in a TX frame or in a command burst.

A time load or ``rst_n`` can leave the timestamp buffers with entries that
lie outside the tracker's age window. A command on such an exchange writes
a state the tracker drops within CTRL_COUNT + 4 cycles. The model drops it
at once, and the test waits out that time before it issues anything else,
because a command in that window could land on either side of the drop.
The model also ages every state at a time load, since a load can make an
age negative for a while only.

Interface checks
----------------

The interfaces carry concurrent assertions that hold in every test:

* APB: a setup phase is followed by an access phase, the request is stable
  through wait states, ``penable`` falls after the completed access,
  ``pready`` is low in reset and the response is known.
* AXI4-Stream: ``tvalid`` is held and ``tdata``, ``tlast`` and ``tuser``
  are stable until ``tready``, and ``tvalid`` is low in reset. The sink
  checks that the first beat of a packet carries ``tuser[0]`` and no other
  does.
* DAC: pulses only while ``dac_tx_active``, never in two consecutive
  cycles, idle outputs outside a frame and in reset, lane and fine delay
  constant for a frame, and ``dac_payload_start`` only in the cycle after
  a frame.

Cover points
------------

The cover points live in ``dv/tb/sfu_coverage.svh``. They are sampled
from the results that the scoreboard pops, from the model as it predicts
each command, from the channel model's settings, and from a passive
monitor of the APB, DAC and stream ports and the probe nets. The bins are
plain and the crosses have no ``binsof``, because Verilator, which counts
them in ``make coverage``, ignores ``binsof``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Covergroup
     - Bins
     - Sampled from
   * - ``cg_result``
     - Every result type with each status it can carry (16 bins) and the
       controller field 0 to 7.
     - popped results
   * - ``cg_launch``
     - Lane × fine code (128 cells) and the preamble length: 1 to 15, 16
       to 63, 64 and more.
     - DAC monitor
   * - ``cg_tx_request``
     - Lead of T over the request's system time: in the past, under 7
       cycles, within a cycle of the 1,024-unit minimum, ahead, and 2^39
       or more ahead (more than 2^24 units negative). A wrap of the system
       time before the launch. P of 1 to 15, 16 to 63, 64 to 1,023 and 0.
     - APB monitor, system time
   * - ``cg_tx_stamp``
     - A TX timestamp that wraps past 2^40.
     - model
   * - ``cg_rx``
     - Status (6 bins). Kused of 1, 2 to 15, 16 to 63, 64 to 255 and 256
       to 1,023 (1,024 cannot be reached, because the marker time-out comes
       1,024 symbols after detection and the carrier estimate takes K + 2
       of them). Clock offset negative, zero or positive, and 0, up
       to 5, up to 20 and over 20 ppm. SNR under 12 dB, 12 to 25 dB, 25 to
       100 dB and noise off. Single path, first path strongest, first path
       weaker than an echo. Samples of drift over the accumulation, which
       the delay buffer takes as slips: none, 1 to 3, 4 or more. Crosses of
       Kused × offset sign and path profile × SNR.
     - popped results, channel model
   * - ``cg_range``
     - Status (4 bins), which tag is stale (poll, reply, final, several).
       Ra, Da, Rb and Db each negative, zero, 1 to 65,535, normal, within
       2^24 under 2^32, and 2^32 or more. A wrap of the local or the remote
       time between the first and last timestamp. 2D of 1 to 63, 64 to 511
       and 512 or more, and tof negative, zero, positive or saturated.
     - model
   * - ``cg_tracker``
     - An update that reinitializes a state never set, cleared or aged
       out, one that reinitializes because dt ≤ 0 or dt > L, and a filter
       step. The controller 0 to 7.
     - model
   * - ``cg_aging``
     - A state invalidated by a negative age or by an age over L.
     - model
   * - ``cg_prediction``
     - Range or predict result × Tp before, at or after the last update.
     - model
   * - ``cg_command``
     - Range command or prediction request × taken at once or held with
       ``pready`` low. A command for a controller whose last command is
       still in flight. Commands in flight when one is issued: 0, 1, 2 to
       7, and 8 or more, which fills the ranging unit's slots.
       Prediction mask empty, one, several, all controllers, or with bits
       at or over ``CTRL_COUNT``.
     - APB monitor, tracker strobe
   * - ``cg_fifo_status``
     - Level empty, one, partial, one free, full × the overflow flag.
     - ``FIFO_STATUS`` reads
   * - ``cg_fifo_push``
     - An RX result, a tracker result, and both in one cycle.
     - probe nets
   * - ``cg_fifo_drop``
     - A dropped RX, TX, RANGE and PREDICT result.
     - model
   * - ``cg_flush``
     - A flush of an empty, partial, full and overflowed FIFO, and a push
       in the cycle the flush acts.
     - APB monitor, model, probe nets
   * - ``cg_soft_reset``
     - Each soft reset × receive state (idle, search, estimate,
       accumulation, engine, detector, readout) and × TX state (idle,
       pending, in flight).
     - APB monitor, ``STATUS`` reads, DAC port
   * - ``cg_code_guard``, ``cg_code_write``
     - A refused ``CODE`` or ``CODE_COMMIT`` write by guard source
       (``RX_ENABLE``, acquisition, engine, detector, readout, spectrum,
       TX pending, TX in flight), and accepted or refused × code or commit.
     - APB monitor, ``STATUS`` reads, DAC port
   * - ``cg_readout``
     - A packet complete, cut by the engine or cut by a receive-path
       reset, its stall cycles (none, 1 to 15, 16 or more), and a stalled
       header.
     - stream port
   * - ``cg_async_reset``
     - ``rst_n`` asserted while idle, with the receiver enabled, in a TX
       frame, with commands in flight and in a packet, taken from the cycle
       before the reset.
     - ports, APB monitor

The receive state of a soft reset and the source of a refused code write
come from the last ``STATUS`` read, if the test read it within 64 cycles
before the write, and otherwise fall in no bin. A push of the TX result is
not visible on the probe nets, so three pushes in a cycle are checked by
``fifo_corners`` and not counted here. ``make coverage`` reports every bin,
and ``doc/coverage.rst`` lists those that no run hits with the reason.
