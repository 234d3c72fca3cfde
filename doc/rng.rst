Ranging arithmetic
==================

``sfu_rng`` turns a host ranging command into a time of flight with the
asymmetric double-sided two-way ranging formula, corrected for the drift of
the anchor's RX timestamp. It looks up the three local timestamps in the
timestamp unit, forms the four intervals, the denominator and the numerator
in a fixed pipeline, and divides in one of eight multi-cycle dividers taken
in turn. Prediction requests travel through the same slots without any
arithmetic, so the tracker sees every command in acceptance order.

Operation
---------

A command is taken when ``host_cmd_valid`` and ``rng_cmd_ready`` are both
high. It is given the next of ``RNG_SLOTS`` = 8 slots in rotation and keeps
that slot until the tracker takes its result. After every transfer
``rng_cmd_ready`` is low for nine cycles (``RNG_CMD_SPACING`` = 10), so at
most one command is taken every ten cycles, and a prediction request counts
as a command. At that rate a slot is held for about 66 cycles, so ready is
not lowered for want of a slot while the tracker keeps up. The slot holds the
type, controller, mask, reply tag and Tp from the transfer cycle, which is
why a later change of the presentation time never reaches a command already
taken.

The pipeline stages are numbered from the transfer cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1
     - Lookup request: ``rng_lookup_valid`` with the poll, reply and final tags (range commands only)
   * - s3
     - Lookup results registered, TS_LOOKUP_LAT = 1 cycle after the request
   * - s3 to s5
     - Ra, Da, Rb and Db as 40-bit differences in two-stage carry-select adders
   * - s5 to s9
     - Ra × Rb and Da × Db, and the pair sums Ra + Da and Rb + Db followed by their difference and Den
   * - s9 to s13
     - Num = Ra × Rb − Da × Db + 2D × N × 32 × (Ra + Da − Rb − Db) in one multiply-add
   * - s13 to s15
     - \|Num\| and its sign
   * - s15
     - Status decided, divider started for a range command with status OK
   * - s15 to s64
     - Division, one quotient bit every two cycles
   * - s65
     - ``rng_out_valid`` with the saturated, signed time of flight

An interval is valid only when bits 39:32 of its 40-bit difference are all
zero, which covers a negative value as well as one of 2^32 or more. The
status is the first that applies of ``RNG_STALE_TAG`` (any lookup missed),
``RNG_INTERVAL`` and ``RNG_DENOM`` (Den = 0). A command with an error status
or a prediction request skips the divider, and its slot is ready at s16.

Arithmetic
----------

Every multiply goes through ``sfu_rng_mac``. It cuts both operands into
digits of ``DIGIT_W`` bits (12 by default), with a signed top digit one bit
wider, registers all digit products, reduces them and any addend rows to two rows in a carry-save tree
and adds those in ``sfu_rng_add``. The adder takes two cycles for any width:
the first adds each 24-bit chunk for both carry-ins and the second selects.
So a multiply-add of any size has a latency of four cycles, and no carry
chain is longer than 24 bits.

The products Ra·Rb and Da·Db take their operands straight from the interval
adders' output registers, and a 13-bit digit product behind that fan-out
missed the clock. These two products therefore take 8-bit digits
(``RNG_PRODUCT_DIGIT_W``), four per 33-bit operand. The interval adders also
keep two more copies of their sum (``RNG_INTERVAL_COPIES`` = 3 in all), and
each copy serves two of the other operand's digits, so no register drives
more than half of a product.

The factor N × 32 is a power of two and is placed as low zero bits of the
drift operand, so the third product is 2D (16 bits, signed) times the
spread Ra + Da − Rb − Db (35 bits, signed). Num is exact in
``RNG_NUM_W`` = ``DRIFT2_W`` + log2(N) + 42 bits (68 at N = 1,024).

The division computes floor(\|Num\| × 256 / Den). ``sfu_rng_div`` first
checks whether \|Num\| / 2^15 ≥ Den. If so the quotient does not fit in 23
bits and the result saturates to 0x7FFFFF, or to 0x800000 for a negative
Num. Otherwise it runs 23 restoring steps, each a compare-subtract of the
36-bit partial remainder split over two cycles, and the sign is applied to
the quotient. The division is truncated toward zero, so Num = −1 with a
large Den gives 0.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``host_cmd_valid``, ``rng_cmd_ready``
     - in, out
     - 1
     - Command handshake. The host holds a command while ready is low
   * - ``host_cmd_type``
     - in
     - 1
     - ``CMD_RANGE`` (0) or ``CMD_PREDICT`` (1)
   * - ``host_cmd_ctrl``, ``host_cmd_mask``
     - in
     - 3, CTRL_COUNT
     - Controller of a range command, controller mask of a prediction
   * - ``host_cmd_poll_tag``, ``host_cmd_reply_tag``, ``host_cmd_final_tag``
     - in
     - 8
     - Local poll TX, reply RX and final TX tags
   * - ``host_cmd_rx1``, ``host_cmd_tx2``, ``host_cmd_rx3``
     - in
     - 40
     - Remote timestamps
   * - ``host_cmd_tp``
     - in
     - 40
     - Presentation time captured at the transfer
   * - ``rng_lookup_valid`` and tags
     - out
     - 1, 8
     - Timestamp lookup, answered one cycle later
   * - ``rng_out_valid``, ``trk_in_ready``
     - out, in
     - 1
     - Handshake to the tracker
   * - ``rng_out_*``
     - out
     - as in ``sfu_top``
     - Type, status, controller, mask, reply tag, tof, tk = rx2 (0 when a lookup missed) and Tp

A prediction request leaves with status OK, tag 0, tof 0 and tk 0.

Latency and throughput
----------------------

With the tracker ready, the result of a range command with status OK is
offered 65 cycles after its transfer, and any other command 16 cycles after
it. Each slot's divider takes a new division 49 cycles after the last, so
the dividers alone would sustain one command every 8.1 cycles.

The tracker keeps a range update in its loop for ten cycles, which sets the
rate for the whole ranging path. We take commands no faster than that, so
results never queue behind each other and each one keeps the latency of a
lone command. A host that writes ``RNG_HI`` or ``PREDICT_REQ`` more often is
held in wait states until the command is taken, and every RANGE result then
reaches the FIFO within 200 cycles of the completion of its write. Without
the spacing, a burst of eight writes four cycles apart would be taken at
once, and its last result would arrive 212 cycles after its write.

The bound checker ``sfu_rng_checker`` asserts the two handshakes, the
nine low cycles of ready after every transfer, in-order delivery against its
own record of accepted commands, and that every division starts in an idle
slot.
