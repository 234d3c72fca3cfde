Formal proofs
=============

In the baseband, the correlation engine is the one unit whose correctness
rests on a static schedule, so it is the one we prove formally. Sixteen banks are read and
written every cycle in place, each pass reads what the previous pass wrote,
and the sequencer leaves just enough idle cycles between passes for the
butterfly pipeline to drain. A slip in that schedule corrupts the CIR only
at some sizes and only for some points, which is easy to miss in
simulation. The proofs run SymbiYosys on the RTL at N = 64, 128 and 256,
and every property also runs as a concurrent assertion in the simulator at
N = 256, 512 and 1,024. The angle-of-arrival block adds proofs of four of
its units, described after the engine's.

``make formal`` runs ``dv/formal/run.sh``, which runs every task of every
``.sby`` file in ``dv/formal`` into ``build/formal`` and prints one line per
task. A task passes only when the solver reports a pass. A failure, an
error or an undecided result fails the run, and the log of each task stays
in ``build/formal``. A task named ``*_unbounded`` repeats a bounded task
without its bound and runs only with ``FORMAL_ALL=1 make formal``, because
it costs several CPU-minutes more.

Bank groups of the sequencer
----------------------------

``fft_seq.sby`` runs the pass sequencer ``sfu_fft_seq`` alone, with free
start, spectrum and abort inputs after one reset cycle. The harness
``sfu_fft_seq_props.sv`` maps the 16 read addresses and the 16 write addresses
of every cycle back to point indices and asserts that the enabled banks hold
distinct points that differ only in the 4-bit window of the pass. This is
the no-conflict property. With all 16 banks enabled it means the cycle
touches exactly one window group, and in the multiply pass it covers the
eight enabled banks. abc pdr proves it without a depth bound.

Pass schedule of the engine
---------------------------

``fft_sched.sby`` runs the whole ``sfu_fft`` with its real pipeline, so the
write side is the bank write port itself (``fft_bank_wr_en_s10``), ten
cycles (``FFT_LAT``) after the read issue, and the idle cycles between
passes are the RTL's own. The datapath has no path to the assertions and
drops out of the model. The harness ``sfu_fft_sched_props.sv`` is bound into
``sfu_fft``, and ``sfu_fft_sched_formal.sv`` is the top that drives its
inputs.

Instead of tracking all N points, the harness watches one point that the
solver picks freely at the start and keeps fixed. For that point it records
the last event of the run, a read or a write, with its pass, and the cycles
since its last read. A read is a bank read while the sequencer is busy, or
in pass 0 the accumulator read of a frame or the code group of a spectrum
run. The assertions then say that the point sees exactly the sequence read
of pass 0, write of pass 0, read of pass 1 and so on, and that every write
comes exactly ``FFT_LAT`` cycles after the point's own read. Because the
watched point is arbitrary, a passing proof holds for every point.

A read in the same cycle as the write it depends on counts as too early,
because the register-file macro returns an undefined word then. This is why
the sequencer inserts max(0, FFT_LAT + 1 - N/32) idle cycles between passes
(9 at N = 64, 7 at 128, 3 at 256 and none from 512 up) rather than
FFT_LAT - N/32.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Property
     - Meaning
     - Simulation assertion
   * - Read order (``a_read_order``)
     - A pass reads a point only after the previous pass wrote it, in an
       earlier cycle, and only once. Pass 0 reads only the accumulator or
       the code, later passes only the banks.
     - ``sfu_fft_sched_checker``: ``a_read_order``. Also
       ``sfu_fft_checker``: ``a_read_after_write``.
   * - Write order (``a_write_order``)
     - A pass writes a point exactly once, after its own read of the point,
       and exactly ``FFT_LAT`` cycles after that read, which is the
       pipeline depth of an in-place update.
     - ``sfu_fft_sched_checker``: ``a_write_order``. Also
       ``sfu_fft_checker``: ``a_write_once``.
   * - Run complete (``a_run_complete``)
     - When the sequencer signals done, the point was last written by the
       last pass of the run, and the run took exactly its fixed length.
     - ``sfu_fft_sched_checker``: ``a_run_complete``. Also
       ``sfu_fft_checker``: ``a_run_complete``.
   * - Run length (``a_run_length``)
     - A run never outlasts its fixed length.
     - ``sfu_fft_sched_checker``: ``a_run_length``
   * - Multiply pass (``a_mult_read_half``, ``a_mult_write_half``)
     - The multiply pass reads and writes exactly eight banks per cycle.
       Together with the bank groups, the eight points are distinct and lie
       in distinct banks.
     - ``sfu_fft_sched_checker``: both. Also ``sfu_fft_checker``:
       ``a_mult_half``.
   * - Bank groups (``fft_seq.sby``)
     - The enabled banks of every read and write cycle hold distinct points
       of one window group.
     - ``sfu_fft_checker``: ``a_read_group``, ``a_write_group``

The simulation checker ``sfu_fft_sched_checker`` states the same properties
for all N points at once and is bound to ``sfu_fft`` in every run that
includes ``rtl/fft/checkers.f``, so it runs in the engine's testbench at
N = 256, 512 and 1,024.

The fixed run lengths, from the start cycle to the cycle of
``fft_seq_done``, are these:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - N
     - Idle cycles between passes
     - Spectrum run
     - Frame
     - Frame in the engine's testbench
   * - 64
     - 9
     - 81
     - 176
     - not run
   * - 128
     - 7
     - 110
     - 238
     - not run
   * - 256
     - 3
     - 161
     - 348
     - 348
   * - 512
     - 0
     - 300
     - 652
     - 652
   * - 1,024
     - 0
     - 652
     - 1,420
     - 1,420

A frame takes (2 log2 N + 2) N/16 issue cycles, the multiply pass counting
twice, plus the idle cycles and FFT_LAT + 2 cycles to drain. The lengths up
to N = 256 are asserted by ``a_run_complete`` in ``make formal``, and those
from 256 up by the same assertion of the simulation checker in ``make test``
(``fft_unit_256``, ``fft_unit_512`` and ``fft_unit_1024``), whose testbench
also prints the frame column.

Angle-of-arrival block
----------------------

In ``sfu_aoa`` we prove the parts where a simulation run is least likely to
reach the case that breaks them: the result FIFO under arbitrary host
traffic, the period counting of the tap unit under slips, the ring of sums
in the cross products, and the latency from the marker period to the result
push. Each unit runs alone at the smallest build, N = 256 and W = 16, under
a formal top in ``dv/formal`` that drives its inputs freely within the rules
of ``aoa_design.rst``. Where we can, the properties compare the unit with a
reference kept by the top, not with the unit's own counters.

Result FIFO
~~~~~~~~~~~

``aoa_fifo.sby`` runs ``sfu_aoa_host_fifo`` at depths 2 and 4 with push, pop
and flush free in every cycle, together or alone, and entries of any
content. The entry width is a constant of the block, not a parameter, so the
entries stay 320 bits wide and the solver drops the bits that reach no
assertion. The harness ``sfu_aoa_fifo_props.sv`` is bound into the FIFO and
counts the entries and drops itself, with the flush first, then the pop,
then the push, which is kept when a slot is free.

One push, picked by the solver, carries a set top bit, and every other push
a clear one. The harness notes how many entries are ahead of it when it is
kept and counts them down with the pops. The head must show the tracked
entry exactly when none is ahead of it, with word 0 (status, tag and S) as
pushed, and never again after its pop or a flush. Because the tracked push
is arbitrary, every kept entry comes out in push order and once.

The drop count is part of the same property. A push that finds no room
must raise ``aoa_host_fifo_drop`` instead of the accept, and the drop count
must equal the harness's count in every cycle, saturation included. A push
is therefore either delivered once, in order, or counted, and a flush
clears both the entries and the count. abc pdr proves both depths without
a bound.

Periods and tap sums
~~~~~~~~~~~~~~~~~~~~

``aoa_taps.sby`` runs ``sfu_aoa_taps`` with free samples, a free code that
stays fixed (the code guard keeps it so during a frame), and free period
starts, start lanes, stops and slips. The slip keeps to the contract of
acquisition: a legal code, held in the last eight cycles before the
boundary and in the boundary's own cycle. The top ``sfu_aoa_taps_formal.sv``
places the bases itself. The sample at offset N + slip from the base of
period s is the base of period s + 1, so a slip of +1 leaves one sample in no
period and a slip of -1 ends the period one sample early, at N - 2.

The ``period`` task asserts that the unit takes exactly the samples of
these reference periods, at their offsets (``a_take``, ``a_offset0``,
``a_offset1``). This is the first half of the slip rule: a slip moves the
next base by exactly one sample, later or earlier, and a boundary without a
slip moves it by none. For example, with a slip of -1 at the end of period
3, the unit must take offset 0 of period 4 one sample after offset 254 of
period 3, and any other offset in that cycle fails ``a_offset0`` or
``a_offset1``.

From these bases the top predicts which lag class each sample reaches and
when. A sample is sorted to its class in the next cycle, and a lane-1 sample
at a multiple of four waits one cycle more. Each tap signs it with the chip
of that cycle and adds it in the cycle after. The ``terms`` task asserts
that every one of the 2W + 8 adders of each antenna adds, in every cycle,
exactly the reference sample of its class times the chip of that sample's
distance from the base, or nothing (``a_term``). With the close three cycles
after a period's last sample and the restart of the adders in the cycle
after a close, each held tap is exactly h_X(s, k) of the specification.
This is the second half of the slip rule inside the tap unit: a slip moves
the base, and with it the chip that each sample meets, but no sample ever
reaches the sum of another lag.

The ``period`` and ``terms`` tasks are proved without a bound by k-induction
(yosys-smtbmc with yices at depth 4, and with bitwuzla at depth 2, which
closes in under two minutes where yices had not finished in 20). Induction
needs helper assertions, named ``h_*``, that tie the unit's offset, slip,
period count, waiting sample and code copy to the reference. They are
asserted like the properties, so a wrong helper fails the task. A fault in
the unit then usually shows as a failed induction, reported as ``UNKNOWN``,
whose trace starts from an unreachable state. The same harness in mode bmc
to about 270 cycles gives a real trace.

The ``runs`` task shows that a run of the adders, from a restart to a
close, holds samples of one period only and all of them (``a_one_period``,
``a_close_whole``). It is bounded to 262 cycles from a start in the first
cycle after the reset, with a free lane and free slips. Period 0 takes
N/2 = 128 cycles, period 1 at most one sample more, and each close comes
three cycles after the last sample, so the bound reaches the close of
period 1 in every case. The two periods are the two ways a run begins,
after a restart and after a close, and each ends with any of the three
slips. A later period begins like period 1, from a close with its base on
either lane, and both lanes occur there because the start lane and the slip
are free. The task ``runs_unbounded`` proves the same properties with abc
pdr without a bound, still from the one start. It takes about 10
CPU-minutes, against about 3.5 for the bounded task, so ``run.sh`` runs it
only with ``FORMAL_ALL=1`` and ``make formal`` keeps the bounded form. A
start in any later cycle or a second start is covered only by the bound.

Cross products
~~~~~~~~~~~~~~

``aoa_xprod.sby`` runs ``sfu_aoa_xprod`` with the taps side free within its
contract. Closes come at least N/2 - 1 cycles apart (a period of N - 1
samples), and the holding bank and the period number are loaded with the
close and held until the next one. Judgments of any period, ends of any
status and the read address are free in every cycle. One window tap, picked
once by the solver, is watched. JD is 38 and the schedule T is 64 cycles.

The ``done`` task asserts that ``aoa_xprod_done`` comes exactly JD + T + 7 =
109 cycles after the close of a period that was judged as the marker period
within JD - 1 cycles, in a frame that no error has ended, and at no other
time. It also follows the watched tap through its multiplier's ring of sums.
Only an update of the watched tap may rewrite its slot, and the ring is back
in tap order at every close and at done, whatever the spacing of the
closes.

The ``sums`` task checks the data. Closes come every N/2 - 1 cycles from
cycle 1, and every tap of every period holds values of its own, so a
product that lands on the wrong tap or in the wrong period changes a sum.
The top adds the watched tap's P = a_B·conj(a_A), E_A and E_B of each summed
period with saturation, writing at the first judged period of a frame, and
the read port must return these sums after each close and at done. The
unit keeps its real multipliers and adders. With free operand values the
solver had not closed the first comparison within ten minutes, even with a
stand-in for the multiplier, which is why the values are fixed.

This is the half of the slip rule that lives in the cross products. A slip
changes nothing here but the time between two closes, and the ring proof
holds for every spacing, so each product lands in the sums of its own tap
whatever the slips were. The ``sums`` task adds that the values summed are
the tap's own products, at the shortest spacing only.

Both tasks are bounded to 240 cycles. With closes in cycle 1 and cycle 128,
the first period's done comes in cycle 110 and the second's in cycle 237,
so the bound holds two whole periods with their products: a frame's first
period, which writes the sums, and a later one, which adds to them and runs
its schedule up to the next close. A third period starts from the state of
the second, because the ring is back in tap order at every close. abc pdr
did not prove the ``done`` task without a bound within 20 minutes, and
k-induction would need a helper for each of the seven stages of the
multiplier pipeline and its tags.

Angle unit
~~~~~~~~~~

``aoa_angle.sby`` runs ``sfu_aoa_angle`` with free sums on the read port,
noise floor, saturation flag, configuration, tag, receive-path resets,
calibration requests and ends. As in the block, a frame's OK end comes
before its done, because it comes with the marker judgment, and the next
done comes at least N/2 + JD cycles after the previous push or abort. The
entry must then be pushed exactly W + 63 cycles after done when a path is
found and W + 11 cycles after it when none is (79 and 27 at W = 16), and a
frame never waits longer (``a_push_time``, ``a_push_bound``). An entry is
only ever pushed for a frame that has ended (``a_push_owed``).

The bound of 100 cycles holds one frame whose done comes in the first 21
cycles, with its push at most 79 cycles later. A push or an abort returns
the unit to the same idle state, apart from the calibration, so we take
one frame as representative, but the proof does not show it. abc pdr did
not prove the task without a bound within 20 minutes. The unit holds the
CORDIC, the search and the calibration, and an induction would need their
state tied to the time since done.

From the marker period to the result
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The result follows the marker period by a fixed time, which we prove in
three links. Each link is proved on its own unit, and what one proof
asserts about its outputs is what the next proof assumes about its inputs.

.. list-table::
   :header-rows: 1
   :widths: 34 18 18 30

   * - Link
     - Cycles
     - Task
     - Bound
   * - Last sample of the marker period to its close
     - 3
     - ``aoa_taps_period``
     - unbounded
   * - Close to ``aoa_xprod_done``
     - 109
     - ``aoa_xprod_done``
     - 240 cycles
   * - Done to the push, with a path
     - 79
     - ``aoa_angle``
     - 100 cycles
   * - Done to the push, without a path
     - 27
     - ``aoa_angle``
     - 100 cycles

The push therefore comes 188 cycles after the marker period's close with a
path and 136 without, or 191 and 139 cycles after the cycle that holds the
period's last sample. At 500 MHz that is under 0.4 µs.

The links join as follows. The tap unit's proof shows each close three
cycles after the last sample of its period, and because a period holds at
least N - 1 samples at two a cycle, closes come at least N/2 - 1 cycles
apart, which is what the cross-product proof assumes. That the holding bank
stays put between closes is checked only in simulation
(``a_hold_stable``). The cross-product proof shows done exactly 109 cycles
after a judged marker period's close, and at no other time. The angle
proof assumes that the frame's OK end came before done, which holds
because acquisition gives the OK end with the marker judgment, at most
JD - 1 cycles after the close. It also assumes that done comes at least
N/2 + JD cycles after the previous push or abort. The cross products alone
only keep two dones N/2 - 1 cycles apart, so this part rests on
acquisition, which must find the next frame and run its periods before the
next done. In simulation the checker asserts only that no done comes
before the previous frame's push (``a_one_frame``).

Properties and their simulation assertions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property also runs as a concurrent assertion in the bound
checkers, for every build the testbenches run.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Property
     - Task
     - Simulation assertion
   * - FIFO order and single delivery (``a_track_head``, ``a_track_word``,
       ``a_track_place``, ``a_empty_head``)
     - ``aoa_fifo``
     - ``sfu_aoa_host_checker``: ``a_fifo_order`` against a shadow FIFO
   * - FIFO level, flags, acceptance and counted drops (``a_level``,
       ``a_flags``, ``a_accept``, ``a_drop_count``)
     - ``aoa_fifo``
     - ``sfu_aoa_host_checker``: ``a_fifo_count``, ``a_fifo_flags``,
       ``a_no_push_lost``, ``a_drops_flushed``
   * - Samples taken at the reference offsets, so a slip moves the base by
       one sample (``a_take``, ``a_offset0``, ``a_offset1``)
     - ``aoa_taps_period``
     - ``sfu_aoa_taps_checker``: ``a_base_step``, ``a_period_samples``
   * - Close three cycles after a period's last sample, with its number
       (``a_close_time``, ``a_close_period``), restart after a close
       (``a_fresh``)
     - ``aoa_taps_period``
     - ``sfu_aoa_taps_checker``: ``a_close_after_end``,
       ``a_close_from_end``, ``a_period_order``, ``a_fresh_at_boundary``
   * - Adder terms, sample and chip (``a_term``)
     - ``aoa_taps_terms``
     - ``sfu_aoa_taps_checker``: ``a_chip_copy``
   * - One period per run of the adders (``a_one_period``,
       ``a_close_whole``)
     - ``aoa_taps_runs``
     - ``sfu_aoa_taps_checker``: ``a_hold_stable``, ``a_fresh_at_boundary``
   * - Close to done (``a_done_time``, ``a_done_bound``)
     - ``aoa_xprod_done``
     - ``sfu_aoa_xprod_checker``: ``a_done_latency``, ``a_done_after_last``
   * - Ring of sums (``a_ring_owner``, ``a_ring_order``)
     - ``aoa_xprod_done``
     - ``sfu_aoa_xprod_checker``: ``a_ring_head``, ``a_ring_home``
   * - Sums of a tap (``a_sums``)
     - ``aoa_xprod_sums``
     - ``sfu_aoa_xprod_checker``: ``a_sums``, for every tap against a copy
       of the sums kept by the checker
   * - Done to push (``a_push_time``, ``a_push_bound``)
     - ``aoa_angle``
     - ``sfu_aoa_angle_checker``: ``a_push_time``, ``a_push_time_bound``,
       ``a_push_bound``
   * - Push only for an ended frame (``a_push_owed``)
     - ``aoa_angle``
     - ``sfu_aoa_angle_checker``: ``a_push_owed``

The checkers run in the unit testbenches of the taps and cross products at
every accepted build (``aoa_xprod_*`` and ``aoa_taps_*``), of the angle
unit at W = 16, 32 and 64 (``aoa_angle_unit*``, ``aoa_cal_unit*``), of the
host (``aoa_host_unit*``) and in every top-level run of the block.

The proofs were seen to fail on faulty copies of the units. With the next
read pointer left on the write pointer after a flush, ``a_track_head`` fails
in cycle 5, and with the head loaded only on a taken pop, ``a_empty_head``
fails. With the short last offset taken for a slip of +1 instead of -1, with
the slip taken at offset N - 2 instead of N - 9, or with the sample after a
+1 slip kept, the ``period`` task fails, and in mode bmc the first of these
fails ``a_offset1`` and ``a_take`` in cycle 129. With every tap reading the
code entry after its own, ``a_term`` fails in the ``terms`` task. With the
products started one cycle early, ``a_done_time`` fails in cycle 110. With
the ring's head read from its tail, which adds each tap to its neighbour's
sum, ``a_sums`` fails in cycle 239 while the ring properties still hold.
With the normalization one stage shorter, the angle task fails in cycle 81.
A drop count that wraps instead of saturating was not found by abc pdr
within 15 minutes, because it needs 65,536 drops. The checker's ``a_sums``
was seen to fire in ``aoa_xprod_n256_w16`` with the sign of its own P
imaginary part swapped.

Runs
----

The schedule proofs are bounded, while the bank groups are proved without a
bound. The times below come from one whole run of ``JOBS=2 make formal``
on shared cores that were heavily loaded (a load of about 20 on 8 cores),
so the wall times are two to four times those of a quieter run. The CPU
times are those the solvers report. The run took 26 minutes of wall time
and 33 CPU-minutes, of which the engine's tasks took 16 and the angle
block's 17. The ``runs_unbounded`` task was run once outside ``make
formal``, from the same harness, under the same load.

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 28 12 12

   * - Task
     - N
     - Engine
     - Bound
     - Wall
     - CPU
   * - ``fft_seq_n64``
     - 64
     - abc pdr
     - unbounded
     - 55 s
     - 48 s
   * - ``fft_seq_n128``
     - 128
     - abc pdr
     - unbounded
     - 134 s
     - 108 s
   * - ``fft_seq_n256``
     - 256
     - abc pdr
     - unbounded
     - 139 s
     - 135 s
   * - ``fft_sched_n64``
     - 64
     - abc bmc3
     - 606 cycles, scripted
     - 23 s
     - 11 s
   * - ``fft_sched_n128``
     - 128
     - abc bmc3
     - 818 cycles, scripted
     - 24 s
     - 13 s
   * - ``fft_sched_n256``
     - 256
     - abc bmc3
     - 1,196 cycles, scripted
     - 20 s
     - 15 s
   * - ``fft_sched_free_n64``
     - 64
     - abc bmc3
     - 115 cycles, free inputs
     - 385 s
     - 319 s
   * - ``fft_sched_free_n128``
     - 128
     - abc bmc3
     - 78 cycles, free inputs
     - 358 s
     - 303 s
   * - ``aoa_fifo_d2``
     - 256
     - abc pdr
     - unbounded, FIFO_DEPTH = 2
     - 46 s
     - 11 s
   * - ``aoa_fifo_d4``
     - 256
     - abc pdr
     - unbounded, FIFO_DEPTH = 4
     - 165 s
     - 58 s
   * - ``aoa_taps_period``
     - 256
     - smtbmc yices
     - unbounded, k-induction at depth 4
     - 4 s
     - 1 s
   * - ``aoa_taps_terms``
     - 256
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 2
     - 135 s
     - 67 s
   * - ``aoa_taps_runs``
     - 256
     - abc bmc3
     - 262 cycles, one start
     - 371 s
     - 208 s
   * - ``aoa_taps_runs_unbounded``
     - 256
     - abc pdr
     - unbounded, one start, only with FORMAL_ALL=1
     - 1,259 s
     - 613 s
   * - ``aoa_xprod_done``
     - 256
     - abc bmc3
     - 240 cycles, free inputs
     - 470 s
     - 256 s
   * - ``aoa_xprod_sums``
     - 256
     - abc bmc3
     - 240 cycles, fixed closes and tap values
     - 544 s
     - 371 s
   * - ``aoa_angle``
     - 256
     - abc bmc3
     - 100 cycles, one frame
     - 191 s
     - 70 s

The angle block's share is above the 15 CPU-minutes we aim for. Three
tasks cost most: the cross-product sums (6.2 CPU-minutes), close to done
(4.3) and the bounded adder runs (3.5). Each has a cheaper form, which we
ran once under the same load. The sums task bounded to 130 cycles checks
one summed period in 111 CPU-seconds and leaves a period that adds to
earlier sums to the checker's ``a_sums``. The done task bounded to 115
cycles holds one period and its done in 11 CPU-seconds, and leaves the ring
across a second close to ``a_ring_home``. The runs task bounded to 135
cycles reaches the close of period 0 in 36 CPU-seconds and leaves a run
that begins after a close to the simulation. With all three, the block's
tasks would take about 6 CPU-minutes.

The scripted tasks commit a code in cycle 1 and offer frames back to back
from cycle 3, with no memory hold and no CIR read. The spectrum run starts
in cycle 2. A receive reset in the middle of the first frame's multiply pass
(cycles 167, 227 and 333) aborts it with writes in flight, and two whole
frames follow. The top asserts that the abort finds the engine busy and that
two frames have completed by cycle 604, 816 and 1,194, so the bound covers a
whole spectrum run, an aborted frame and two complete frames, and the
properties cannot pass vacuously. With every input fixed except
the watched point, these tasks take seconds. The free tasks leave every
input free, including the memory holds, the CIR reads and the receive
reset. At N = 64 their 115 cycles reach through the forward passes and the
multiply pass to the writes of the first inverse pass of a first frame, and
at N = 128 their 78 cycles reach the writes of the fifth forward pass.

The proofs were seen to fail on faulty copies of the sequencer. With one
idle cycle fewer between passes, ``a_read_order`` fails at N = 64 in the
second pass. With the pass number of the write side taken one stage early,
``a_write_order`` fails. With the multiply pass reading its two bank halves
in swapped order, only the write latency in ``a_write_order`` fails, at
N = 256, because every point is still read and written once (below 256 the
swap changes nothing). With the check cycle of the top moved before the end
of the second frame, the progress assertion fails. The first, second and
last of these faults were run again at N = 64 with the ten-cycle pipeline,
and their proofs still fail.

What the proofs leave out
-------------------------

The schedule proofs are bounded. They cover the scripted sequence in full
and arbitrary input timing only for the first 115 or 78 cycles. We take
that as enough because a start clears the sequencer's counters and finds the pipeline
empty, so every run from a start is the same sequence of cycles, but the
proofs do not show it. An unbounded proof of the read and write order needs
an invariant that ties the watched point's history to the sequencer's
counters, which abc pdr had not found alone after eight minutes at N = 64.

The proofs say nothing about data. The crossbar settings, the pairing of
points inside a butterfly, the twiddle exponents, the spectrum table and the
scaling are held by the engine's testbench, which compares the CIR with a
NumPy reference at 45 dB SQNR. The write latency property ties each point's
write to its own read, but it does not follow the word through the
crossbars and lanes. The CIR read port between runs, the accumulator
handshake and the frame control states are checked only by
``sfu_fft_checker`` in simulation. Sizes above 256 are checked only by the
simulation assertions.

In the angle-of-arrival block, the proofs of the FIFO and of the tap unit's
periods and adder terms hold without a bound, and the others are bounded:
the runs of the adders to 262 cycles from one start (without a bound from
that start only with ``FORMAL_ALL=1``), the cross products to two periods
and the angle unit to one frame. Everything runs at N = 256 and
W = 16, and the other builds are checked only by the simulation assertions.
The FIFO proof compares only the tracked entry's top bit and word 0, and
the other bits travel through the same registers.

The sums proof follows fixed tap values through closes at the shortest
spacing. It shows that each tap's sums are built from its own products in
every summed period, but not the arithmetic for every value or spacing, no
sum saturates, and the noise sums and the floor are not followed. The ring
proof covers every spacing, and the checker's ``a_sums`` compares every
tap, saturated sums included, in every simulation run. The latency from
the marker period to the push is proved in three links, and the angle
link assumes a gap between frames that only acquisition keeps. The angle
proof checks the time of the push, not the entry, whose fields the angle
unit's testbench compares. When it fails, abc reports the failing cycle,
but ``yosys-witness`` could not convert that trace for this model, so the
task ends as ``ERROR`` rather than ``FAIL``, with the cycle in its log.
