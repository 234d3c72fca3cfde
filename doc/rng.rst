Ranging arithmetic
==================

``sfu_rng`` turns a host ranging command into a time of flight with the
asymmetric double-sided two-way ranging formula, corrected for the drift of
the anchor's RX timestamp. It looks up the three local timestamps in the
timestamp unit, forms the four intervals, the denominator and the numerator
in a fixed pipeline, and hands the division to a pool of three dividers.
The tracker has a pool of its own for its gain division, built from the same
module. Prediction requests
travel through the same slots without any arithmetic, so the tracker sees
every command in acceptance order.

Operation
---------

A command is taken when ``host_cmd_valid`` and ``rng_cmd_ready`` are both
high. It is given the next of ``RNG_SLOTS`` = 8 slots in rotation and keeps
that slot until the tracker takes its result. After every transfer
``rng_cmd_ready`` is low for nine cycles (``RNG_CMD_SPACING`` = 10), so at
most one command is taken every ten cycles, and a prediction request counts
as a command. At that rate a slot is held for about 45 cycles, so ready is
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
     - Status decided, division handed to the pool for a range command with status OK
   * - s16 to s43
     - Division in the pool, the quotient returned to the slot at s43
   * - s44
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
the first adds each 16-bit chunk for both carry-ins and the second selects.
So a multiply-add of any size has a latency of four cycles, and no carry
chain is longer than 16 bits. Synthesis builds a chunk as a ripple chain
where it can, and 24-bit chains missed the clock in the tracker loop.

The products Ra·Rb and Da·Db take their operands straight from the interval
adders' output registers, and a 13-bit digit product behind that fan-out
missed the clock. These two products therefore take 8-bit digits
(``RNG_PRODUCT_DIGIT_W``), four per 33-bit operand. The interval adders also
keep two more copies of their sum (``RNG_INTERVAL_COPIES`` = 3 in all), and
each copy serves two of the other operand's digits, so no register drives
more than half of a product. The third product had the same problem with
its drift operand, so it takes 8-bit digits too, and the drift register
and the spread adder keep ``RNG_DRIFT_COPIES`` = 3 copies, each serving a
third of the other operand's digits.

The factor N × 32 is a power of two and is placed as low zero bits of the
drift operand, so the third product is 2D (16 bits, signed) times the
spread Ra + Da − Rb − Db (35 bits, signed). Num is exact in
``RNG_NUM_W`` = ``DRIFT2_W`` + log2(N) + 42 bits (68 at N = 1,024).

The division computes floor(\|Num\| × 256 / Den). When the quotient does
not fit in 23 bits the result saturates to 0x7FFFFF, or to 0x800000 for a
negative Num. Otherwise the sign is applied to the quotient. The division is
truncated toward zero, so Num = −1 with a large Den gives 0.

Divider pool
------------

Both units divide in ``sfu_div_pool`` (``rtl/common``), a rotation of
``sfu_div`` dividers with parameterized widths. A divider is a radix-4
restoring divider. It gets 3 × Den from an adder that the pool shares
between its dividers, then produces two quotient bits every two cycles.
The first cycle subtracts Den, 2 × Den and 3 × Den from the low 24 bits of
the shifted partial remainder, and the second finishes the high bits and
picks the largest multiple that fits. We run one digit more than the
quotient needs, so a quotient that does not fit shows up in its top bits and
raises the overflow flag, with no separate check.

A start is taken while ``pool_ready`` is high, that is while the next
divider in rotation is idle. It reaches that divider a cycle later, and the
result comes back after a fixed latency with the tag given at the start
(here the slot number). Because every divider has the same latency and
starts go round in order, results return in start order and at most one
per cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - Ranging unit
     - Tracker
   * - Dividend, divisor and quotient widths
     - ``RNG_DIVIDEND_W`` (76 at N = 1,024), 35, 23
     - 81, 40, 40
   * - Latency from start to result (``*_DIV_LATENCY``)
     - 28 cycles
     - 46 cycles
   * - Dividers (``*_DIVIDERS``)
     - 3
     - 5

The number of dividers is the latency divided by the ten-cycle command
spacing, rounded up. In the ranging unit every division starts at s15 of a
command, so divisions are at least ten cycles apart and the pool is never
full when one arrives. The checker asserts this.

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
offered 44 cycles after its transfer, and any other command 16 cycles after
it. The three dividers together would sustain one division every 9.3
cycles.

The tracker keeps a range update in its loop for ten cycles, which sets the
rate for the whole ranging path. We take commands no faster than that, so
results never queue behind each other and each one keeps the latency of a
lone command. A host that writes ``RNG_HI`` or ``PREDICT_REQ`` more often is
held in wait states until the command is taken, and every RANGE result then
reaches the FIFO within 200 cycles of the completion of its write. The worst
case measured by ``make test`` (``predict_latency_*``) is 128 cycles.

The bound checker ``sfu_rng_checker`` asserts the two handshakes, the
nine low cycles of ready after every transfer, in-order delivery against its
own record of accepted commands, and that every division starts in an idle
slot. On the pool it asserts that the pool is ready at every start, that
every division returns exactly once, ``RNG_DIV_LATENCY`` cycles after its
start, to the slot that started it, and that the slot is still waiting for
it.

The divider pool also has a bench of its own, ``dv/unit/rngtrk/sfu_div_tb.sv``
(``div_pool_rng`` and ``div_pool_trk``). It starts 4,000 divisions at each
size, back to back and with random gaps, with divisors of 1, all ones and
powers of two, and dividends at zero, all ones and on both sides of the
overflow boundary. Every result is compared with the simulator's own
128-bit division.
