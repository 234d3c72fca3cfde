Code coverage
=============

The simulator of the regression counts no line or branch coverage, so we
run the same testbenches a second time in Verilator, built with
``--coverage-line`` and ``--coverage-user``. ``make coverage`` runs
``dv/scripts/coverage.py``, which reads the test list ``dv/tests.txt``,
builds each bench once for every parameter set that its runs use, runs the
unit and top-level groups in parallel over the cores and merges the data
with ``verilator_coverage``. The target is 90 % of the RTL's lines and
90 % of its branches. The script exits non-zero when either total is below
that, when a build fails or when a run fails, because a check that cannot
run must not pass.

How it is measured
------------------

Every run starts the bench with its seed (``+verilator+seed+N``) and its
plusargs, and passes on the same rule as the regression: the bench exits
cleanly, prints ``PASS`` and prints no ``FAIL``. Only passing runs are
merged. A run of a listed known issue (``known=1``) that fails is reported
and left out, as in the regression.

A coverage point is counted once for its place in the source. Instances,
parameter sets and benches are merged, so a branch of ``sfu_fft_seq`` taken
only in the unit bench at N = 512 still counts. Only the synthesizable RTL
under ``rtl/`` is counted. The bound checkers, the testbenches, the C
models and Verilator's own library are left out.

The two figures are Verilator's. A line is a source line inside a block
that Verilator instruments, and it is covered when the block ran. A branch
is one arm of an ``if`` or ``else``, a ``case`` item, an arm of the
conditional operator, or the body of a loop. A line of a function counts
where the function is defined, over every call.

Runs that the regression starts from a random state (``RANDOM_INIT=``)
start from zero here. Verilator's random start cannot be limited to one
module, and it would also scramble the benches' own 2-state variables,
which the language starts at zero.

A top-level build takes two minutes or more, so by default only five
top-level parameter sets are built. These are the three sets that
lint sweeps (the default, ``FFT_N=256 CTRL_COUNT=1 ACC_WIDTH=16`` and
``FFT_N=512 CTRL_COUNT=4 ACC_WIDTH=18``) and the two that most tests use
(``FFT_N=256`` and ``FFT_N=256 CTRL_COUNT=2``). When every run of the list
was measured, the runs of the other sets added no covered point. The
option ``--all`` builds every set and runs the whole list, which took 17
minutes on 8 cores. Every unit run is always included.

Outputs
-------

The script writes into ``build/coverage``:

* ``summary.txt``, the lines and branches of every RTL file, of every
  unit and in total,
* ``annotated/``, every RTL file with the count of each line, where a
  line that never ran starts with ``%000000``,
* ``uncovered.txt``, the missed lines and branches grouped into ranges of
  file and line, largest first,
* ``rtl.info``, the same data in the LCOV format, for ``genhtml``,
* ``cover_points.txt``, the count of every covergroup bin and every
  ``cover property`` of the checkers,
* ``builds/`` and ``runs/``, with the log of each build and each run.

``--report-only`` merges the data of the last runs again without building,
which is useful after a change of the exclusions. ``--only NAME`` selects
single runs, as in the regression script.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt`` and never as pragmas
in the RTL. An entry names a file, a line range, a function or the default
arm of a ``case``, and the reason follows on the same line. Functions and
defaults are found in the source by name, so the entries survive edits of
the file. An entry without a reason stops the script, and an entry that
matches no coverage point is reported so that it can be removed.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``sfu_rng_mac``, functions ``rows_after`` and ``tree_levels``
     - They size the compressor tree for a localparam, so they run in
       elaboration and never in simulation.
   * - ``sfu_fe_sine_rom``, default of ``case (addr)``
     - The derotator only asks for addresses 0 to 256 of the quarter wave.
   * - ``sfu_fpd_interp_coef``, default of ``case (fpd_interp_coef_point)``
     - All 32 values of the 5-bit phase have their own row.
   * - ``sfu_fft``, default of ``case (fft_state)``
     - The 2-bit state has four named states.
   * - ``sfu_fpd``, default of ``case (fpd_state)``
     - The 3-bit state has eight named states.
   * - ``sfu_acq_ctrl``, default of ``case (fsm)``, and ``sfu_tsu``,
       default of ``case (tsu_tx_state)``
     - No path from reset assigns states 5 to 7, and the arm is only a
       safe return to idle.

Figures
-------

The figures below were measured by ``make coverage``, which runs the
script with its defaults, on 69 runs in 27 builds and with the exclusions
above. Each cell gives the covered count over the total.

.. list-table::
   :header-rows: 1
   :widths: 20 25 25

   * - Unit
     - Lines
     - Branches
   * - acq
     - 673 / 680 (99.0 %)
     - 227 / 228 (99.6 %)
   * - common
     - 13 / 13 (100 %)
     - 10 / 10 (100 %)
   * - fe
     - 434 / 435 (99.8 %)
     - 54 / 54 (100 %)
   * - fft
     - 661 / 664 (99.5 %)
     - 169 / 171 (98.8 %)
   * - fpd
     - 464 / 464 (100 %)
     - 159 / 160 (99.4 %)
   * - host
     - 421 / 422 (99.8 %)
     - 136 / 137 (99.3 %)
   * - rng
     - 179 / 179 (100 %)
     - 87 / 87 (100 %)
   * - trk
     - 329 / 329 (100 %)
     - 172 / 172 (100 %)
   * - tsu
     - 290 / 292 (99.3 %)
     - 82 / 82 (100 %)
   * - ``sfu_top``
     - 2 / 2 (100 %)
     - 4 / 4 (100 %)
   * - Total
     - 3,466 / 3,480 (99.6 %)
     - 1,100 / 1,105 (99.5 %)

Of the cover points, 219 of 221 covergroup bins and all 16 cover
properties of the checkers were hit. The launch with a long preamble (64
symbols or more) and the range result with a zero denominator (``0x3B``)
were not.

The places that no test reaches yet are these, largest first:

* ``sfu_acq_cfo``, the CORDIC start for a vector in the left half-plane,
  which needs a carrier phase beyond 90 degrees at the start of the
  estimate.
* ``sfu_acq_ctrl``, a marker time-out and a loss of lock during the
  carrier estimate (``FSM_ESTIMATE``).
* ``sfu_fft_bfly`` and ``sfu_fft``, the saturation of a butterfly output
  and the sticky saturation flag of the frame.
* ``sfu_fft_seq``, the gap count between passes while nothing issues.
* ``sfu_host_readout``, the cut of the next CIR packet.
* ``sfu_tsu_div``, the zero symbol count.
* ``sfu_fe_derotator``, the positive saturation of a derotated sample.
* ``sfu_fpd``, the wait in ``FPD_WINDOW`` while the interpolation core
  finishes a run cut short by a receive reset.

The measured run took 9 minutes of wall time on 8 cores, while other jobs
shared the machine, and 51 minutes of CPU time. Most of it is the C++
compilation of the 27 builds, so a machine with fewer cores takes
proportionally longer.

What is not measured
--------------------

* Toggle, expression and state-machine arc coverage. Verilator can count
  toggles, but the figure is not part of the target.
* Code that no parameter set of the runs elaborates. A generate branch
  that none of the built sets selects has no points, so it adds nothing
  to either side of the figure.
* The accuracy group, which repeats the exchanges of the top-level group
  over many seeds and is left out for time.
* The random start state of the ``RANDOM_INIT=`` runs, which only the
  regression checks.
* The covergroup percentages that the benches print at the end of a run
  read zero in Verilator, because ``get_coverage()`` returns zero there.
  ``cover_points.txt`` has the real bin counts. Verilator also ignores
  ``binsof`` in crosses. The cover points are reported and not gated.
