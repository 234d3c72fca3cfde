Formal proofs
=============

The correlation engine is the one unit whose correctness rests on a static
schedule, so it is the one we prove formally. Sixteen banks are read and
written every cycle in place, each pass reads what the previous pass wrote,
and the sequencer leaves just enough idle cycles between passes for the
butterfly pipeline to drain. A slip in that schedule corrupts the CIR only
at some sizes and only for some points, which is easy to miss in
simulation. The proofs run SymbiYosys on the RTL at N = 64, 128 and 256,
and every property also runs as a concurrent assertion in the simulator at
N = 256, 512 and 1,024.

``make formal`` runs ``dv/formal/run.sh``, which runs every task of every
``.sby`` file in ``dv/formal`` into ``build/formal`` and prints one line per
task. A task passes only when the solver reports a pass. A failure, an
error or an undecided result fails the run, and the log of each task stays
in ``build/formal``.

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

Runs
----

The schedule proofs are bounded, while the bank groups are proved without a
bound. The run times were measured with two tasks at a time
(``JOBS=2 make formal``) on shared cores, and the whole run took about
6 minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 10 16 26 26

   * - Task
     - N
     - Engine
     - Bound
     - Time
   * - ``fft_seq_n64``
     - 64
     - abc pdr
     - unbounded
     - 40 s
   * - ``fft_seq_n128``
     - 128
     - abc pdr
     - unbounded
     - 98 s
   * - ``fft_seq_n256``
     - 256
     - abc pdr
     - unbounded
     - 115 s
   * - ``fft_sched_n64``
     - 64
     - abc bmc3
     - 606 cycles, scripted
     - 6 s
   * - ``fft_sched_n128``
     - 128
     - abc bmc3
     - 818 cycles, scripted
     - 6 s
   * - ``fft_sched_n256``
     - 256
     - abc bmc3
     - 1,196 cycles, scripted
     - 7 s
   * - ``fft_sched_free_n64``
     - 64
     - abc bmc3
     - 115 cycles, free inputs
     - 197 s
   * - ``fft_sched_free_n128``
     - 128
     - abc bmc3
     - 78 cycles, free inputs
     - 197 s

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
