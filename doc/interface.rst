Interface specification
=======================

``sfu_top`` is the ranging baseband of the anchor. It takes two complex ADC
samples per cycle, finds and times incoming frames, launches outgoing frames
at exact times, computes double-sided two-way ranging from timestamps, and
keeps a range and rate filter per controller that it extrapolates to the
host's presentation time. This document specifies everything that can be
seen at its ports and registers. A testbench written from it alone must be
able to predict every result, or the bound within which a result must fall.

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
     - Symbol length N in samples and correlation size. The code has N/4 chips.
   * - ``CTRL_COUNT``
     - 8
     - 1 to 8
     - Number of controllers the tracker keeps.
   * - ``ACC_WIDTH``
     - 20
     - 16 to 20
     - Width of each I and Q component of the coherent accumulator.
   * - ``FIFO_DEPTH``
     - 16
     - 4 to 64
     - Entries of the result FIFO.

Time
----

Everything runs on one clock ``clk`` at 500 MHz, two samples per cycle.
Time is counted in units of 1/64 sample (15.625 ps). The system time is a
40-bit counter that advances by 128 every cycle and wraps every 2^40 units
(17.18 s). Bits 6:0 of the system time are always zero, so a time value
names a cycle (bits 39:7), a sample lane (bit 6) and a fine delay
(bits 5:0).

All time arithmetic is modulo 2^40. An interval is the 40-bit difference of
two times read as a signed number, so a wrap in the middle of an exchange
needs no special handling as long as every interval is shorter than 2^39
units.

A sample present at the ADC port in a cycle whose system time is t has the
time t in lane 0 and t + 64 in lane 1. A pulse presented at the DAC port in
a cycle whose system time is t has the time t + 64 × lane + fine delay.
Timestamps refer to the first chip of the marker symbol at the antenna
(RMARKER). The RX antenna delay is the time from the antenna to the ADC
port and the TX antenna delay the time from the DAC port to the antenna.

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
     - 500 MHz clock of every interface.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released inside through a two-flop synchronizer.
   * - ``adc_valid``
     - in
     - 1
     - The ADC pair is valid. When low the pair counts as two zero samples.
   * - ``adc_i0``, ``adc_q0``
     - in
     - 8
     - Lane 0 (earlier) sample, two's complement.
   * - ``adc_i1``, ``adc_q1``
     - in
     - 8
     - Lane 1 (later) sample, two's complement.
   * - ``dac_pulse_valid``
     - out
     - 1
     - A chip pulse is presented in this cycle.
   * - ``dac_pulse_lane``
     - out
     - 1
     - Sample lane of the pulse, constant for a frame.
   * - ``dac_pulse_neg``
     - out
     - 1
     - The pulse is negative.
   * - ``dac_fine_delay``
     - out
     - 6
     - Fine delay of the pulse in 1/64 sample, constant for a frame.
   * - ``dac_tx_active``
     - out
     - 1
     - A frame is being sent.
   * - ``dac_payload_start``
     - out
     - 1
     - One-cycle strobe to the outside modulator after the marker symbol.
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 completer, 12-bit byte address, 32-bit data, ``pstrb``, ``pprot``, ``pready``, ``pslverr``.
   * - ``m_axis_tvalid`` ... ``m_axis_tuser``
     - 
     - 
     - AXI4-Stream CIR readout, 64-bit ``tdata``, ``tlast``, 2-bit ``tuser``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.

Reset
-----

While ``rst_n`` is low, and until its synchronized release has completed,
no port accepts a transfer. ``pready`` and ``m_axis_tvalid`` are low, the ADC
samples are ignored and every DAC output is zero. The release passes through
a two-flop synchronizer, and ``pready`` rises one cycle after the internal
reset ends, so it is high from the third rising edge of ``clk`` after
``rst_n`` rises. An APB access whose setup phase is in the cycle in which
``rst_n`` rises therefore sees two wait states. The reset clears all
control state and every register to the reset value given in the register
map. The RAM contents are not cleared and nothing relies on them, because
the first accumulated symbol of a frame is written rather than added.

The soft resets act on one part of the block each and are issued by writing
``SOFT_RESET``. Each acts in the cycle after the write.

.. list-table::
   :header-rows: 1

   * - Soft reset
     - Clears
     - Keeps
   * - Receive-path reset
     - Acquisition, accumulation, the engine's frame, the detector and the
       CIR readout. A frame past detection ends with an RX result of status
       ``RX_ABORTED``, and a CIR packet in progress ends truncated. The search
       restarts if ``RX_ENABLE`` is set.
     - Configuration, the code and its spectrum, the system time, TX, the
       timestamp buffers, ranging and the tracker, the FIFO.
   * - TX abort
     - A pending or in-flight transmission, which ends with a TX result of
       status ``TX_ABORTED``. The DAC outputs are idle from the next cycle.
     - Everything else, including the TX timestamp buffer.
   * - Tracker clear (per controller)
     - The state of the controllers whose bits are set. A command already in
       flight for such a controller then reinitializes it.
     - Everything else.
   * - FIFO flush
     - The result FIFO and its overflow flag.
     - Everything else. A result pushed in the flush cycle is kept.

Receive
-------

With ``RX_ENABLE`` set, acquisition correlates the incoming samples with the
code, detects a preamble, aligns to its symbols, estimates and removes the
carrier offset, and then accumulates up to Kacc preamble symbols coherently
until the marker, a symbol carrying the negated code, arrives. The
correlation engine turns the accumulated symbol into the channel impulse
response, the first-path detector finds the leading edge, and the timestamp
unit pushes an RX result.

A frame must carry more preamble symbols than it accumulates, because
acquisition spends preamble symbols on detection, the carrier estimate and
the NCO update before the first accumulated symbol. It spends M + K + 1 of
them (12 with the default M = 3 and K = 8) when the first, partial preamble
symbol counts towards detection, and usually M + K + 2. A frame that starts
close to the edge of a detection window, or whose detection needs more
windows in noise, spends more. A preamble of P symbols therefore gives at
most P − (M + K + 1) accumulated symbols, and a larger Kacc ends on the
marker.
The guard G is at most N/4 samples; a larger setting is taken as N/4.

Every frame that passes detection produces exactly one RX result. Its tag
is the RX tag counter, which then increments. Status values:

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Cause
   * - ``OK``
     - 0
     - Timestamp valid, RX buffer entry written.
   * - ``RX_LOST_LOCK``
     - 1
     - The tracked correlation stayed below the threshold for two symbols before the marker.
   * - ``RX_MARKER_TIMEOUT``
     - 2
     - No marker within 1,024 symbols after detection.
   * - ``RX_SHORT_PREAMBLE``
     - 3
     - The marker came before the minimum number of accumulated symbols. The engine does not run.
   * - ``RX_ABORTED``
     - 4
     - Receive-path reset, ``RX_ENABLE`` cleared, or the receiver suspended for a TX, during the frame.
   * - ``RX_NO_PATH``
     - 5
     - No CIR sample of the search-back window exceeds the detector threshold.

The detector's threshold is the larger of the noise factor times the mean
CIR magnitude of the last quarter of the CIR and the peak fraction times
the peak magnitude. Its search-back window holds the W samples before the
peak and the peak itself, counted circularly, so a window close to N
reaches back round to the peak's trailing edge. A threshold below about a
tenth of the peak lets the correlation sidelobes of the code through, which
then read as an early first path.

The RX timestamp is

   T_rx = T(b0) + jm × N × 64 + S̄64 + p − RX antenna delay (mod 2^40)

where T(b0) is the system time at which grid sample 0 of the first
accumulated symbol was at the ADC port, jm the grid symbol that holds the
start of the marker, S̄64 the mean slip of the accumulated symbols in units
(the slip sum times 64 divided by the accumulated count, rounded half away
from zero) and p the first-path position in units. The result also carries
2D = 2 × jm − (Kused − 1), twice the distance in symbols from the centre of
the accumulated symbols to the marker, which the ranging arithmetic needs.

Because the accumulated symbol represents the centre of the accumulation,
T_rx is offset from the true arrival when the two clocks differ. For a
remote clock faster than the anchor's by the relative offset δ, the
expected value is t_true + D × N × 64 × δ, with D = 2D / 2. At 10 dB
per-sample SNR or better on a single path, T_rx is within 64 units of that
value with the integer first-path position. The ranging arithmetic removes
the offset.

Transmit
--------

A TX request (``TX_REQ``) names the launch time T of the first preamble
chip at the DAC port, the preamble length P in symbols and a tag. The
request is refused with a TX result of status ``TX_BUSY`` while another is
pending or in flight, and with ``TX_LATE`` when T minus the system time of
the request's cycle, read as signed, is below the minimum lead of 1,024
units (8 cycles). A T more than 2^39 units ahead reads as negative and is
therefore late. A refused
request sends nothing.

An accepted request presents chip k, for k from 0 to (P + 1) × N/4 − 1, in
the cycle whose system time is {T[39:7], 7'b0} + 256 × k, on lane T[6]
with fine delay T[5:0]. ``dac_pulse_valid`` is high in that cycle if the
chip is nonzero, and ``dac_pulse_neg`` gives its sign. Chip k is code chip
k mod N/4, negated for the marker symbol (k ≥ P × N/4).
``dac_tx_active`` is high for the (P + 1) × N/2 cycles of the frame, and
``dac_payload_start`` pulses in the cycle after it falls. The payload-start
cycle still counts as in flight: a request in it is refused with
``TX_BUSY``, and STATUS[9] and the code guard are set. Outside a frame
every DAC output is zero.

The TX result follows the payload-start strobe with status ``OK`` and the
timestamp T_tx = T + P × N × 64 + TX antenna delay (mod 2^40), and the TX
timestamp buffer entry of the tag is written. From the cycle whose system
time reaches T minus the turnaround (``TX_CFG``, in cycles) until the
payload-start strobe, the receiver is suspended, and a frame it was
receiving ends with ``RX_ABORTED``.

Ranging
-------

A ranging command (``RNG_CMD``, ``RNG_RX1``, ``RNG_TX2``, ``RNG_RX3``, and
``RNG_HI``, which issues it) names a controller c, the tags of the local
poll TX, reply RX and final TX, and the remote's reception of the poll
(rx1'), transmission of the reply (tx2') and reception of the final (rx3').
The presentation time Tp in force when the command is issued goes with the
command. Commands and prediction requests are served in the order they were
issued, so a prediction sees every update issued before it. The ranging
unit takes at most one command or prediction request every ten cycles, and
a write of ``RNG_HI`` or ``PREDICT_REQ`` that comes sooner is held with
``pready`` low until then. The RANGE result of every command is in the FIFO
at most 200 cycles after the write of ``RNG_HI`` completes.

The local timestamps tx1, rx2 (with its 2D) and tx3 are looked up in the
timestamp buffers, which hold the last 16 tags of each kind. With
s40(x) the 40-bit value x read as signed:

#. A tag whose entry is missing or was overwritten by a later tag ends the
   command with ``RNG_STALE_TAG`` (9).
#. Ra = s40(rx2 − tx1), Da = s40(tx3 − rx2), Rb = s40(rx3' − tx2'),
   Db = s40(tx2' − rx1'). If any of them is negative or at least 2^32, the
   command ends with ``RNG_INTERVAL`` (10).
#. Den = Ra + Rb + Da + Db. If Den is zero the command ends with
   ``RNG_DENOM`` (11).
#. Num = Ra × Rb − Da × Db + 2D × N × 32 × (Ra + Da − Rb − Db), an exact
   signed integer.
#. tof = sign(Num) × floor(abs(Num) × 256 / Den), saturated to 24-bit signed.
   The flight time is in units with 8 fraction bits (Q16.8).

Tracking and prediction
-----------------------

Per controller the tracker keeps a valid flag, the range r (signed 32-bit,
Q24.8 units, a flight time), the rate v (signed 32-bit, one LSB is 2^-40
unit per unit) and the time t of the last update. Below, products and sums
are exact integers, asr(x, k) is floor(x / 2^k), and sat32 saturates to
signed 32 bits. α and β are ``TRK_ALPHA`` and ``TRK_BETA`` (unsigned
Q0.16), and the limit L is ``TRK_DT_LIMIT`` × 128 units.

For a command with status ``OK``, z = tof, tk = rx2 and dt = s40(tk − t).

* If the state is not valid, dt ≤ 0 or dt > L, the filter reinitializes to
  r = z, v = 0, t = tk.
* Otherwise rp = r + asr(v × dt, 32), e = z − rp,
  r = sat32(rp + asr(α × e, 16)),
  g = floor(β × 2^40 / max(dt, 65536)),
  v = sat32(v + asr(g × e, 24)) and t = tk.
* Then pr = sat32(r + asr(v × s40(Tp − t), 32)) with the updated state and
  the command's Tp.

A state is invalidated when its age s40(system time − t) becomes negative
or exceeds L, within CTRL_COUNT + 5 cycles of that moment, so a controller
that was silent for seconds is never filtered across the wrap of the
system time. ``TRK_DT_LIMIT`` must be below 2^31.

A prediction request (``PREDICT_REQ``) gives a controller mask. For each
controller in the mask below CTRL_COUNT, in ascending order, it pushes a
PREDICT result with pr computed as above at the current Tp, or status
``TRK_NO_STATE`` (12) when the controller has no valid state.

Results
-------

Results are 128-bit entries read through ``FIFO_DATA0`` to ``FIFO_DATA3``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Type: 1 RX, 2 TX, 3 RANGE, 4 PREDICT
   * - 7:4
     - Status (0 is OK, error codes as above; 6 ``TX_LATE``, 7 ``TX_BUSY``, 8 ``TX_ABORTED``)
   * - 15:8
     - Tag
   * - 18:16
     - Controller
   * - 19
     - Accumulator saturated (RX entries with status ``OK`` or ``RX_NO_PATH`` only)
   * - 71:32
     - Time
   * - 95:72
     - value24
   * - 127:96
     - value32

.. list-table::
   :header-rows: 1

   * - Type
     - Tag
     - Time
     - value24
     - value32
   * - RX
     - RX tag
     - T_rx (0 on error)
     - first-path position p, unsigned, in units (0 on error)
     - {2D[15:0], Kused[15:0]} (0 on error)
   * - TX
     - TX tag
     - T_tx (the requested T when refused or aborted)
     - 0
     - 0
   * - RANGE
     - reply RX tag
     - tk = rx2 (0 when a tag is stale)
     - tof (0 on error)
     - pr at the command's Tp (0 on error)
   * - PREDICT
     - 0
     - Tp
     - v[31:8] (0 without state)
     - pr (0 without state)

Bit 19 is set when at least one add of the frame's accumulation saturated
an accumulator word. The flag is cleared by the first accumulated symbol of
a frame and sampled at the frame's end, which makes it cover the symbols
behind that frame's CIR. A set bit means that the CIR, and with it the
first path, may be distorted. It is reported only in RX entries whose CIR
was computed (status ``OK`` or ``RX_NO_PATH``) and is 0 in every other RX
entry and in TX, RANGE and PREDICT entries. For example, an RX entry whose
word 0 (``FIFO_DATA0``) reads 0x0008_2301 is an RX result with status
``OK`` and tag 0x23 whose accumulator saturated.

The FIFO never stalls a producer. Up to three results can arrive in one
cycle, and they enter in the order RX, TX, tracker. A result that finds no
free slot is dropped and sets the sticky overflow flag and its interrupt.
A pop in the same cycle frees its slot for that cycle's results.

Registers
---------

All registers are 32 bits wide at byte offsets of ``paddr[11:0]``. RW is read and write, RO read only, WO write only (reads return 0) and W1C write 1 to clear. A value that spans several registers takes effect on the write of its last word. Reset values are in parentheses. Bits outside the listed fields read 0, and writes to them are ignored. The detection symbols M, the carrier-estimate symbols K, the minimum accumulated count, the guard and the search-back window take their reset value when written as zero, and a read returns the 0 that was written. Kacc = 0 means 1,024.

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
     - 0x5346_5501
   * - 0x004
     - ``CONFIG_INFO``
     - RO
     - [7:0] log2 N, [15:8] CTRL_COUNT, [23:16] ACC_WIDTH, [31:24] FIFO_DEPTH
   * - 0x008
     - ``CTRL``
     - RW
     - [0] RX_ENABLE (0), [1] CIR_CAPTURE (0)
   * - 0x00C
     - ``SOFT_RESET``
     - WO
     - each bit written 1 gives a one-cycle pulse: [0] receive-path reset, [1] TX abort, [2] FIFO flush, [8+c] tracker clear of controller c
   * - 0x010
     - ``STATUS``
     - RO
     - [2:0] acquisition state (0 idle, 1 search, 2 detected and estimating, 3 accumulating, 4 waiting for the engine), [3] acquisition busy, [4] engine busy (a frame in the engine, and the cycle after, in which it hands the CIR to the detector), [5] spectrum busy, [6] detector busy, [7] CIR readout busy (with CIR_CAPTURE set, from the detector's run of a frame through its RX result to the last beat of its packet), [8] TX pending, [9] TX active, [10] tracker busy, [11] code guard (code writes refused now)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] RX result pushed, [1] TX result pushed, [2] tracker result pushed (range or predict), [3] a result with nonzero status pushed, [4] a result dropped (FIFO overflow), [5] a CIR packet truncated, [6] code spectrum ready. Set by hardware events; a set and a write-1 clear of the same bit in one cycle leaves it set
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - [6:0] (0); irq = OR of (IRQ_STATUS & IRQ_ENABLE), a level
   * - 0x020
     - ``FE_CFG``
     - RW
     - [3:0] DC time-constant shift (10; 0 bypasses DC removal), [15:8] gain, unsigned Q4.4 (0x40 = 4.0)
   * - 0x024
     - ``ACQ_CFG0``
     - RW
     - [7:0] detection factor Q4.4 (0x40), [11:8] detection symbols M (3), [15:12] carrier-estimate symbols K (8), [31:16] drift ratio fs/fc Q0.16 (10082)
   * - 0x028
     - ``ACQ_CFG1``
     - RW
     - [10:0] accumulated symbols Kacc (64; 0 means 1,024), [26:16] minimum accumulated symbols (1)
   * - 0x02C
     - ``ACQ_CFG2``
     - RW
     - [7:0] marker fraction Q0.8 (0x80), [16+log2N-1:16] guard G in samples (N/8)
   * - 0x030
     - ``FPD_CFG``
     - RW
     - [7:0] noise factor Q4.4 (0x40), [15:8] peak fraction Q0.8 (0x20), [16+log2N-1:16] search-back window in samples (N/8)
   * - 0x034
     - ``ANT_DELAY``
     - RW
     - [15:0] RX antenna delay (0), [31:16] TX antenna delay (0), both in 1/64-sample units
   * - 0x038
     - ``TX_CFG``
     - RW
     - [15:0] receiver turnaround before a launch, in cycles (64)
   * - 0x03C
     - ``RX_TAG``
     - RW
     - [7:0] tag of the next RX result (0); a write loads the counter, a read returns the last value written
   * - 0x040
     - ``CODE_COMMIT``
     - WO
     - any write commits the code and starts the code spectrum; refused under the code guard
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
     - any write loads system time bits 39:7 from TIME_LOAD_HI/LO
   * - 0x05C
     - ``TIME_SNAP_LO``
     - RO
     - a read captures the system time of its access cycle and returns bits 31:0
   * - 0x060
     - ``TIME_SNAP_HI``
     - RO
     - [7:0] bits 39:32 of the last capture (0)
   * - 0x070
     - ``TX_TIME_LO``
     - RW
     - launch time bits 31:0 (0)
   * - 0x074
     - ``TX_TIME_HI``
     - RW
     - [7:0] launch time bits 39:32 (0)
   * - 0x078
     - ``TX_REQ``
     - WO
     - [10:0] preamble symbols P (0 means 1,024), [23:16] TX tag; the write issues the TX request with the launch time in TX_TIME_HI/LO
   * - 0x080
     - ``TRK_ALPHA``
     - RW
     - [15:0] alpha Q0.16 (0x4000)
   * - 0x084
     - ``TRK_BETA``
     - RW
     - [15:0] beta Q0.16 (0x0800)
   * - 0x088
     - ``TRK_DT_LIMIT``
     - RW
     - [31:0] tracker interval limit in cycles (50,000,000 = 100 ms); must stay below 2^31
   * - 0x08C
     - ``PRES_TIME_LO``
     - RW
     - presentation time bits 31:0 (0)
   * - 0x090
     - ``PRES_TIME_HI``
     - RW
     - [7:0] presentation time bits 39:32 (0); the write makes {HI, LO} the current presentation time Tp
   * - 0x094
     - ``PREDICT_REQ``
     - WO
     - [7:0] controller mask; the write issues a prediction request at the current Tp
   * - 0x0A0
     - ``RNG_CMD``
     - RW
     - [2:0] controller (0), [15:8] poll TX tag (0), [23:16] reply RX tag (0), [31:24] final TX tag (0)
   * - 0x0A4
     - ``RNG_RX1``
     - RW
     - remote reception of the poll, bits 31:0 (0)
   * - 0x0A8
     - ``RNG_TX2``
     - RW
     - remote transmission of the reply, bits 31:0 (0)
   * - 0x0AC
     - ``RNG_RX3``
     - RW
     - remote reception of the final, bits 31:0 (0)
   * - 0x0B0
     - ``RNG_HI``
     - RW
     - [7:0] RX1 bits 39:32 (0), [15:8] TX2 bits 39:32 (0), [23:16] RX3 bits 39:32 (0); the write issues the ranging command with the current Tp
   * - 0x0C0
     - ``FIFO_STATUS``
     - RO/W1C
     - [7:0] level (entries), [8] empty, [9] full, [16] overflow, sticky, W1C (also cleared by a FIFO flush)
   * - 0x0C4..0x0D0
     - ``FIFO_DATA0..3``
     - RO
     - words 0..3 of the head entry (bits 31:0 .. 127:96); reading FIFO_DATA3 pops the head; an empty FIFO reads 0 and a read of DATA3 then pops nothing
   * - 0x0E0
     - ``RX_PEAK``
     - RO
     - [15:0] magnitude bits 24:9 of the peak CIR sample of the last frame that reached the detector (0), [16+log2N-1:16] its index (0)
   * - 0x0E4
     - ``RX_CFO``
     - RO
     - the NCO frequency word, sign-extended
   * - 0x400 + 4w
     - ``CODE[w]``
     - RW
     - chips 16w .. 16w+15, chip 16w+i in bits [2i+1:2i]: 2'b00 zero, 2'b01 +1, 2'b11 -1, 2'b10 reads back as written and counts as zero; w < N/64; writes refused under the code guard

APB access
----------

``pready`` is high in every access phase, with one exception: a write of
``RNG_HI`` or ``PREDICT_REQ`` is held with ``pready`` low until the ranging
unit takes the command. ``pslverr`` is raised, and the access changes
nothing, for an unmapped address, a write to a read-only register, and a
write of ``CODE`` or ``CODE_COMMIT`` under the code guard. ``pstrb`` is
honoured per byte for RW registers and the code. A command register
(``SOFT_RESET``, ``CODE_COMMIT``, ``TIME_LOAD``, ``TX_REQ``,
``PREDICT_REQ``, ``RNG_HI``) acts on any write whatever its strobes.
``pprot`` is ignored.

The code guard protects the code and its spectrum from a change in the
middle of a frame. It is set while ``RX_ENABLE`` is set, while a frame is in
acquisition past detection, waits for the engine, is in the engine, the
detector or the CIR readout, while the code spectrum is being computed, and
while a TX is pending or in flight. Each of these uses the code or its
spectrum. The stages of a frame overlap or meet with no cycle between them:
the engine counts as busy in the cycle in which it hands the CIR to the
detector, and when ``CIR_CAPTURE`` is set the CIR readout begins with the
detector's run and covers the RX result's way through the timestamp unit.
So in every cycle in which a frame uses the code or the engine memory, from
its detection to the end of the detector's run and, with ``CIR_CAPTURE``
set, on to the last beat of its packet, some source of the guard is set,
and ``STATUS`` shows which.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - Hardware sets an ``IRQ_STATUS`` bit that the host clears
     - The bit stays set.
   * - FIFO pop and pushes
     - The pop frees its slot for the pushes of that cycle.
   * - FIFO flush and a push
     - The flush acts first and the pushed result is kept.
   * - Several results pushed
     - They enter in the order RX, TX, tracker.
   * - Timestamp buffer write and a ranging lookup of the same entry
     - The lookup sees the old entry.
   * - TX request while a TX is pending or in flight
     - The new request is refused with ``TX_BUSY``. The first is unaffected.
   * - Code write during a frame or a TX
     - Refused with ``pslverr``.
   * - Engine needs the memory during a CIR packet
     - The packet ends early, truncated, and the engine proceeds.
   * - Presentation time written while commands are in flight
     - Commands already issued keep the Tp they were issued with.
   * - Ranging command for a controller whose update is in flight
     - It waits for that update and sees its result.
   * - ``TRK_ALPHA``, ``TRK_BETA`` or ``TRK_DT_LIMIT`` written while ranging
       commands are in flight
     - The order is free for a command whose write of ``RNG_HI`` completed
       less than 97 cycles before the write of the register: it may use the
       old or the new value of each register. A command written 97 cycles or
       more before uses the old value, and one written after the register the
       new. A prediction request uses none of them.

CIR readout
-----------

When ``CIR_CAPTURE`` is set, every RX result whose CIR is in the engine
memory (status ``OK`` or ``RX_NO_PATH``) starts a packet on the
AXI4-Stream port. The first beat is a header, marked by ``tuser[0]``, with
the RX tag in ``tdata[7:0]``, the RX status in ``tdata[11:8]``, the CIR scale
exponent E in ``tdata[20:16]``, the engine saturation flag in ``tdata[24]``,
the accumulator saturation flag in ``tdata[25]`` and N in ``tdata[47:32]``.
Every other bit of the header is 0.
E is a 5-bit two's complement number, and a 16-bit stream sample times
2^(E + 8) is the circular correlation of the accumulator words with the
zero-stuffed code. The accumulator saturation flag is bit 19 of the RX
result that started the packet. N/2 data beats follow. Beat m carries CIR sample 2m
in ``tdata[31:0]`` and sample 2m + 1 in ``tdata[63:32]``, each as
{Q[15:0], I[15:0]}, the 24-bit CIR component rounded to its top 16 bits and
saturated. ``tlast`` marks the last beat. ``tready`` may stall the stream
for any time.

If the engine needs its memory for the next frame before the packet is
complete, the code spectrum is being computed, or a receive-path reset
occurs, the readout stops reading at once and the next beat it sends is the
last one, with ``tlast`` and ``tuser[1]`` set and zero data. The
CIR-truncated interrupt bit is set. The code guard keeps a code commit out
while the readout holds a frame's CIR, so the spectrum can only meet the
packet of a frame that saw ``CIR_CAPTURE`` clear between the end of its
detector run and its RX result.
