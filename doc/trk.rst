Tracker and predictor
=====================

``sfu_trk`` keeps a range and rate filter per controller and extrapolates
the range to the host's presentation time. We split the work in three
parts. A front stage decides on reinitialization and queues the rate-gain
division for the divider pool as soon as a command arrives, from its own
copy of each controller's last measurement time. The command then waits in
a slot until its gain is back and issues in order into the filter loop,
which reads the controller's state, runs three multiply-adds and writes the
state back ten cycles later. A shared tail extrapolates to Tp and formats
the result.

Filter
------

Per controller the tracker keeps a valid flag, the range r (signed 32-bit,
Q24.8 in 1/64-sample units), the rate v (signed 32-bit, one LSB is 2^-40
unit per unit) and the time t of the last update. For a range command with
status OK, z is the time of flight, tk = rx2 and dt = s40(tk − t). The
filter reinitializes to r = z, v = 0 when the state is not valid, dt ≤ 0 or
dt > L, where L = ``cfg_trk_dt_limit`` × 128. Otherwise it updates

* rp = r + asr(v × dt, 32) and e = z − rp,
* r = sat32(rp + asr(α × e, 16)),
* g = floor(β × 2^40 / max(dt, 65536)) and v = sat32(v + asr(g × e, 24)),

and in both cases t = tk. The prediction is
pr = sat32(r + asr(v × s40(Tp − t), 32)) with the updated state. α and β
are unsigned Q0.16. Every product and sum is exact, and only r, v and pr
are saturated.

Pipeline
--------

The front stage works on the command in the cycles after the tracker takes
it (cycle 0 is the transfer from the ranging unit).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Slot assigned, the front copy of t and valid read and, for a range command with status OK, replaced by tk
   * - 1 to 3
     - dt = tk − t and Tp − tk
   * - 3 to 5
     - L − dt, reinitialization decided
   * - 6
     - Gain division handed to the pool for an update that does not reinitialize
   * - 6 to 52
     - Division of β × 2^40 by max(dt, 65536) in the pool, the gain back in the slot at 52
   * - 53
     - Earliest issue into the loop

The slot (``TRK_SLOTS`` = 8) is held from the transfer until the command
issues, about 53 cycles for an update, so eight slots cover one command
every ten cycles with room for waits on the interlock. A prediction request
or an error result needs no division and is ready at cycle 6, but it still
issues only after every earlier command.

Divisions go to ``sfu_div_pool`` (see :doc:`rng`) with five dividers and a
latency of 46 cycles (``TRK_DIVIDERS``, ``TRK_DIV_LATENCY``). A pointer
walks the slots in order behind the front stage. It passes a slot that needs
no division at once, and hands a slot's division to the pool when the pool
is ready. At one command every ten cycles the pool is always ready, so a
division waits only when commands arrive back to back, which the input
handshake allows after a stall. The slot number goes to the pool as the tag
and the quotient is written into that slot when it comes back.

The loop is numbered from the issue cycle, in which the state of the
controller is read.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - L1 to L5
     - e = ceil((z × 2^32 − r × 2^32 − v × dt) / 2^32) in one multiply-add, with −v × dt formed as ~v × dt + dt
   * - L5 to L9
     - r from z + asr((α − 2^16) × e, 16) and v from v + asr(g × e, 24), each one multiply-add
   * - L9
     - Saturation and write-back of r, v and t, valid set
   * - L10 to L14
     - pr = sat32(r + asr(v × dtp, 32)), where dtp is Tp − tk for an update and Tp − t for a prediction
   * - L15
     - ``trk_result_valid`` with the entry

The term z + asr((α − 2^16) × e, 16) equals rp + asr(α × e, 16) because
rp = z − e, so the second multiply needs only e. The operand α − 2^16 is
the 17-bit value {1, α}.

Every operand of the four products comes from three registered copies,
each serving a third of the digit products, and e leaves the innovation
adder in five copies, two for the range product and three for the rate
product. The products take 8-bit digits (``TRK_PRODUCT_DIGIT_W``). With one
register per operand and 12-bit digits the products missed the clock by up
to 105 ps, and a pipeline stage is not an option inside the ten-cycle loop.

A command for a controller with an update in L1 to L9 waits in the issue
stage. An update issued in cycle i writes back at the end of cycle i + 9,
so the next command for that controller issues at i + 10 at the earliest.
A prediction request issues one operation per requested controller, in
ascending order, one per cycle, and each of them waits on the same
interlock.

Results
-------

.. list-table::
   :header-rows: 1

   * - Operation
     - Type
     - Status
     - Tag
     - Time
     - value24
     - value32
   * - Range update
     - RANGE
     - OK
     - reply tag
     - tk
     - tof
     - pr
   * - Range command with an error status
     - RANGE
     - that status
     - reply tag
     - tk (0 when stale)
     - 0
     - 0
   * - Prediction, valid state
     - PREDICT
     - OK
     - 0
     - Tp
     - v[31:8]
     - pr
   * - Prediction, no state
     - PREDICT
     - ``TRK_NO_STATE``
     - 0
     - Tp
     - 0
     - 0

The controller goes in bits 18:16 of the entry. A range command with status
OK for a controller at or above CTRL_COUNT leaves the state alone and gives
a RANGE result with status ``TRK_NO_STATE`` and zero values. Results come
one per cycle at most and never wait.

The per-controller tables hold CTRL_COUNT entries and are read through a
multiplexer over the entries in use, so a build with three or five
controllers carries no spare state. A controller number is checked against
CTRL_COUNT as it arrives, before it selects an entry.

Clear and aging
---------------

``host_trk_clear[c]`` invalidates the state of controller c in the cycle it
is high. Every update for c that the tracker holds at that moment
reinitializes when it writes back, and so does the next one to arrive if
none is held. The tracker counts the updates in flight per controller and,
because they write back in order, marks that many of the following
write-backs to reinitialize. A prediction that read the state before the
clear still reports it.

The aging logic (``sfu_trk_age``) reads one controller per cycle in
rotation. When the age s40(sys_time − t) of a valid state is negative or
over L, the state and the front copy are invalidated at most
CTRL_COUNT + 5 cycles after the age crossed the limit. A controller with an
update in flight is skipped in that round, since its state is about to be
replaced. The host must keep ``cfg_trk_dt_limit`` below 2^31 cycles (4.3 s),
a quarter of the 17.18 s period of the system time, so that an age is never
read across the wrap.

Configuration
-------------

``cfg_trk_dt_limit`` is used by the front stage in cycles 3 to 5 after the
transfer, ``cfg_trk_beta`` when the division is handed to the pool and
``cfg_trk_alpha`` in the issue cycle. For a range update that is 47, 50 and
97 cycles after the host's write of ``RNG_HI`` completes, whatever commands
wait ahead of it: the ranging unit hands an OK command over 44 cycles after
the write, and because it takes at most one command every ten cycles,
neither the pool nor the commands ahead delay the division or the issue of
an update. A prediction request uses none of the three. The host therefore
changes them at least 97 cycles after its last write of ``RNG_HI``
completes, for example once the RANGE result of that command is in the
FIFO. ``trk_busy`` is high while any command is in the front stage, a slot,
the loop or the tail, and does not cover a command still in the ranging
unit.

Latency
-------

A range update is offered to the FIFO 68 cycles after the tracker takes
it, and 112 cycles after the host's transfer to the ranging unit, when the
command does not wait on the interlock. A reinitialization or an error
result takes 21 cycles in the tracker. At one command every ten cycles the
interlock never delays a range update, because an update stays in the loop
for exactly ten cycles. It can delay a prediction request that follows an
update of the same controller by up to nine cycles, for example a
``PREDICT_REQ`` taken ten cycles after a range command of controller 0,
whose controller-0 step waits for that update's write-back. That costs the
next range command nothing, because the prediction's last step is done
before the next update is ready. The unit testbench measures the latency of every range
result against the 190-cycle budget, including bursts of eight commands ten
cycles apart for one controller and with prediction requests between them.

Verification
------------

The unit testbench is ``dv/unit/rngtrk/sfu_rngtrk_tb.sv``. It drives both
units with a behavioral lookup stand-in and compares every result entry
bit for bit with its own model, a class using 128-bit signed arithmetic
written from the formulas above. It covers random exchanges for one, two
and eight controllers, every error status, the dt cases (first measurement,
dt ≤ 0, dt below 65536, dt at and just over the limit), saturation of tof,
r, v and pr, prediction masks (empty, full, random), bursts, clears in
both units, aging with positive and negative ages, and a reset in
mid-traffic followed by a command in the first cycle after it. The
regression runs it with eight controllers (``rngtrk_unit_8``), one
controller at N = 256 (``rngtrk_unit_1``) and five controllers from a random
initial state (``rngtrk_unit_random``). A clear while more than one update for the
same controller is in flight is not compared with the model, because the
model applies a clear at a command boundary. The bound checkers
``sfu_rng_checker`` and ``sfu_trk_checker`` are listed in ``rtl/rng/checkers.f``
and ``rtl/trk/checkers.f``. The tracker checker asserts the interlock, one
result per issued operation at the fixed latency, slot use in order and
the in-flight counts. On the divider pool it asserts that a division starts
only from a waiting slot while the pool is ready, that every division
returns exactly once, ``TRK_DIV_LATENCY`` cycles after its start, to the
slot that started it, and that no slot is marked done while it still
waits for its gain.
