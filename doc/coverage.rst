Coverage
========

The simulator of the regression counts no line or branch coverage, so we
run the same testbenches a second time in Verilator, built with
``--coverage-line`` and ``--coverage-user``. ``make coverage`` runs
``dv/scripts/coverage.py``, which reads the test list ``dv/tests.txt``,
builds each bench once for each parameter set that it keeps, runs the
unit, top-level and ``aoa`` groups in parallel over the cores and merges the
data with ``verilator_coverage``. The same runs also count the bins of the
top-level covergroups and the cover properties of the checkers, which the
script reads from the same data files. The baseband and the
angle-of-arrival block are measured apart, and the target for each is 90 %
of its lines and 90 % of its branches. The script exits non-zero when any
of these totals is below that, when a build or a run fails, or when
coverage data is missing or does not parse, because a check that cannot run
must not pass.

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

A run whose file lists lie under ``dv/aoa/`` belongs to the
angle-of-arrival block, whether it is one of the block's top-level runs
(group ``aoa``) or one of its unit runs, and its data is merged only with
the block's other runs. The baseband's figure counts ``rtl/`` outside
``rtl/aoa/``, and the block's figure counts ``rtl/aoa/`` alone. The block
also instantiates baseband modules: the reset synchronizer and the divider
of ``rtl/common/``, DC removal, the timebase and the sine table of
``rtl/fe/``, and the correlator, detector and carrier estimate of
``rtl/acq/``. Their lines and branches in the block's runs are listed after
the block's total and counted in neither figure, because the baseband's own
runs measure them.

The two figures are Verilator's. A line is a source line inside a block
that Verilator instruments, and it is covered when the block ran. A branch
is one arm of an ``if`` or ``else``, a ``case`` item, an arm of the
conditional operator, or the body of a loop. A line of a function counts
where the function is defined, over every call.

Runs that the regression starts from a random state (``RANDOM_INIT=``)
start from zero here. Verilator's random start cannot be limited to one
module, and it would also scramble the benches' own 2-state variables,
which the language starts at zero.

Builds and CPU time
-------------------

Every parameter set of a bench is a build of its own, and the C++
compilation of the builds takes most of the step. A top-level build of the
baseband costs about 3 CPU-minutes, one of the angle-of-arrival block about
2, and a unit bench about 1. So by default the script builds only the sets
that reach a point no other set reaches, and ``--all`` builds every set of
the list. We chose the sets with ``--report-only --gain`` on the data of a
whole ``make coverage`` run.

For the baseband these are three top-level sets (the shipped default,
``FFT_N=256``, which most tests use, and ``FFT_N=256 CTRL_COUNT=1
ACC_WIDTH=16``) and nine unit runs (``SFU_UNIT_RUNS``). The other 28 unit
builds and the top-level sets ``FFT_N=256 CTRL_COUNT=2`` and ``FFT_N=512
CTRL_COUNT=4 ACC_WIDTH=18`` reached no line, branch, bin or cover property
that these do not. Merging only the kept runs gave the same figures to the
point (4,194 of 4,205 lines, 1,271 of 1,275 branches, 493 bins and 16 cover
properties), and the cut saves 43.3 of the baseband's 81.8 CPU-minutes.
The sets of the angle-of-arrival block are listed in its own section
below. Each of its 14 builds reaches points that no other build reaches.

Within the kept baseband builds, 27 runs (``SFU_RUNS_LEFT_OUT``, among them
``random_default``) together reach no point that the other runs miss, by
``--gain`` on a whole ``make coverage`` of the current tree, where they
took 25.5 CPU-minutes. They are made only with ``--all``. The remaining
runs (``--block sfu``) gave the same figures to the point (4,199 of 4,210
lines, 1,273 of 1,277 branches, 493 bins and 16 cover properties) in 29.3
CPU-minutes and 5.5 minutes of wall time on 8 jobs, against 52.1
CPU-minutes before the cut. All of these runs still pass in the
regression.

The two runs built with ``SFU_ASAP7_MACROS`` and the macro models
(``rtl/macro_models.f``), ``fe_unit_macros`` and
``exchange_basic_default_macros``, are made only with ``--all``, so the
figure counts the flop branch of ``sfu_ram_1r1w`` and ``sfu_ram_sp`` and not
their macro branch. Measured alone (``--all --only`` with both runs), they
covered every line and branch of both wrappers that their builds hold (7
lines and 8 branches of ``sfu_ram_1r1w``, 9 and 12 of ``sfu_ram_sp``), and
the builds took 0.9 and 3.4 CPU-minutes. The models under
``rtl/common/macro_models`` stand for the kit's macros and are never
counted.

The measured run was ``make coverage JOBS=2`` before the baseband cut,
with 55 builds and 131 runs. Its figures are below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 15

   * - Block
     - Builds (CPU-min)
     - Runs (CPU-min)
     - Total (CPU-min)
   * - Baseband, as measured
     - 51.0
     - 30.8
     - 81.8
   * - Baseband, kept sets only
     - 16.4
     - 22.1
     - 38.5
   * - Angle-of-arrival block
     - 25.6
     - 8.0
     - 33.6

The whole step took 115.4 CPU-minutes and 92.8 minutes of wall time on
two jobs, on a machine that other jobs kept busy (load average 5 to 23 on
8 cores), so the builds, which run one after another on one compiler job,
took 92 of those minutes. The five builds for the cells of
``aoa.cg_build.x_n_w`` cost 11.0 CPU-minutes of that.

The kept runs of the baseband were then run again on their builds
(``--block sfu``) on a quieter machine. All 55 passed with the same
figures, in 28.9 CPU-minutes and 21.5 minutes of wall time, and
``random_default`` took 14.4 of those CPU-minutes. With the cut the step
therefore comes to 78.9 CPU-minutes (16.4 in the baseband's builds, 28.9
in its runs and 33.6 for the angle-of-arrival block), which is still well
above the 45 CPU-minutes that the CI allows it. ``random_default`` and the
14 builds of the angle-of-arrival block are the largest remaining parts.

Functional coverage
-------------------

The covergroups of the top-level testbench are described in the test
plan. Verilator writes each bin to the run's data file as a point of type
``covergroup``, with zero counts included, and each cover property of the
checkers as a point of type ``user``. The script sums every bin over the
passing runs and names it by covergroup, cover point and bin, for example
``cg_range.cp_status.denom``. The block's bins carry the prefix ``aoa.``,
as in ``aoa.cg_table.cp_span.at_hi``, because both testbenches have a
``cg_code_guard``. A cover property is named by its file, line and name.
The console then shows the bins hit in each covergroup and every bin that
no run hit, with the reason given for it in
``dv/coverage/unhit_bins.txt``. A reason is a line with the bin's name and
the reason after it. A cover property is named there by its file and name
(``rtl/aoa/sfu_aoa_angle_checker.sv:c_cal_waits``), without the line, so
that the entry survives edits of the checker. The covergroups print their own percentages at the
end of a run as well, but Verilator returns zero from ``get_coverage()``,
so those lines are not used.

When every run of a block ran (``make coverage`` or ``make
coverage-aoa``), each of its bins and cover properties must be hit or have
a reason in the list, and the script fails otherwise. A run of a few tests
(``--only`` or ``--group``) leaves most bins unhit, so there the bins are
only reported. The data itself is always gated, and the script fails when:

* a line of a run's data file or of the merged LCOV file does not parse,
* the merged data has no line or no branch figure,
* a covergroup of a block's coverage class (``dv/tb/sfu_coverage.svh`` or
  ``dv/aoa/tb/sfu_aoa_coverage.svh``) has no bins in the data although
  that block's top-level runs were merged,
* the data holds fewer cover properties than the block's checkers
  (``rtl/sfu_checkers.f`` or ``rtl/aoa/checkers.f``) declare, when every
  run of the block ran.

A bin listed with a reason that a run then hits is reported, so that the
list can be kept short.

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
* ``cover_points.txt``, every covergroup bin and every ``cover property``
  of the checkers, marked ``hit`` or ``MISS``, with its count,
* ``builds/`` and ``runs/``, with the log of each build and each run.

The angle-of-arrival block's files have the same names in
``build/coverage/aoa``. At the end the script prints the CPU time of each
block's builds and runs, its own and that of every process it started, and
the wall time. Each build and run log ends with its own CPU time.

``--report-only`` merges the data of the last runs again without building,
which is useful after a change of the exclusions or of the reasons for
unhit bins. ``--only NAME`` selects single runs, as in the regression
script, and ``--block aoa`` (``make coverage-aoa``) or ``--block sfu``
selects the runs of one block. ``--report-only --gain`` lists, for each
build of the last runs, its CPU time and the lines, branches and bins that
only its runs reach, and then the builds that could all be left out
without losing a point. We use it to choose the builds below.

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
   * - ``sfu_aoa_cordic``, default of ``case (i)`` in ``cordic_angle``
     - The CORDIC asks for the angles of stages 0 to 13 only, and each has
       its own row.
   * - ``sfu_aoa_angle_quality``, default of ``case (quality_state)``
     - The 2-bit state has four named states.

Figures
-------

The baseband's figures below were measured by ``coverage.py --block sfu``
on the current selection, with the exclusions above. Each cell gives the
covered count over the total.

.. list-table::
   :header-rows: 1
   :widths: 20 25 25

   * - Unit
     - Lines
     - Branches
   * - acq
     - 849 / 856 (99.2 %)
     - 275 / 276 (99.6 %)
   * - common
     - 95 / 95 (100 %)
     - 60 / 60 (100 %)
   * - fe
     - 534 / 535 (99.8 %)
     - 70 / 70 (100 %)
   * - fft
     - 778 / 778 (100 %)
     - 172 / 172 (100 %)
   * - fpd
     - 608 / 608 (100 %)
     - 175 / 176 (99.4 %)
   * - host
     - 533 / 534 (99.8 %)
     - 169 / 170 (99.4 %)
   * - rng
     - 143 / 143 (100 %)
     - 73 / 73 (100 %)
   * - trk
     - 356 / 356 (100 %)
     - 188 / 188 (100 %)
   * - tsu
     - 301 / 303 (99.3 %)
     - 87 / 88 (98.9 %)
   * - ``sfu_top``
     - 2 / 2 (100 %)
     - 4 / 4 (100 %)
   * - Total
     - 4,199 / 4,210 (99.7 %)
     - 1,273 / 1,277 (99.7 %)

Every one of the 493 covergroup bins and of the 16 cover properties of the
checkers was hit, so ``dv/coverage/unhit_bins.txt`` holds no entry.

.. list-table::
   :header-rows: 1
   :widths: 30 15

   * - Covergroup
     - Bins hit
   * - ``cg_result``
     - 24 / 24
   * - ``cg_launch``
     - 197 / 197
   * - ``cg_tx_request``
     - 11 / 11
   * - ``cg_tx_stamp``
     - 2 / 2
   * - ``cg_rx``
     - 55 / 55
   * - ``cg_range``
     - 43 / 43
   * - ``cg_tracker``
     - 14 / 14
   * - ``cg_aging``
     - 2 / 2
   * - ``cg_prediction``
     - 11 / 11
   * - ``cg_command``
     - 19 / 19
   * - ``cg_fifo_status``
     - 17 / 17
   * - ``cg_fifo_push``
     - 3 / 3
   * - ``cg_fifo_drop``
     - 4 / 4
   * - ``cg_flush``
     - 6 / 6
   * - ``cg_soft_reset``
     - 54 / 54
   * - ``cg_code_guard``
     - 10 / 10
   * - ``cg_code_write``
     - 8 / 8
   * - ``cg_readout``
     - 8 / 8
   * - ``cg_async_reset``
     - 5 / 5

Some cases have no bin, because no run can reach them. Kused cannot be
1,024, because the marker time-out comes 1,024 symbols after detection and
the carrier estimate takes K + 2 of them. Commands in flight stop at eight,
the ranging unit's slot count, and the tracker's slots are not binned
because the ports do not show them. Three results pushed in one cycle are checked by
``fifo_corners``, but the TX push is not visible to the monitor, so only
RX and tracker pushes are counted.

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

One baseband run failed in the measurement. ``random_default`` reached
its wall-clock limit of 1,200 s at item 49 of 80, after 614 CPU-seconds,
because the busy machine gave it only half a core. Its points are all
reached by other runs, so the figures above do not depend on it.

Angle-of-arrival block
----------------------

The block's runs use many small builds: eleven top-level parameter sets,
two system builds beside the baseband and 32 unit-bench sets. The whole
list took 81 CPU-minutes with ``--all``, 65 of them in the builds, and the
other sets added no covered line or branch to the nine below. (The three
sets of the marker unit bench came later and were measured on their own,
with the same result.) So ``make coverage`` builds only these sets
(``AOA_SETS`` in ``dv/scripts/coverage.py``) and runs every run of the list
that uses them. Five more builds serve only the cells of the N × W cross of
``aoa.cg_build``, which a bench samples once at its start, so each of them
runs only ``aoa_regs``, the shortest test (``AOA_CELL_RUNS``). The runs
``aoa_regs_n256_w32``, ``aoa_regs_n512_w16`` and ``aoa_regs_n1024_w16``
were added to the list for this, and the other two cells reuse
``aoa_regs_n512_w32_random_init`` and ``aoa_regs_n1024_w64_d32``. The
regression's simulator runs the three new runs in about 2 s each.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Bench
     - Parameters
     - Why it is built
   * - ``tb_aoa``
     - N = 256, W = 16
     - Most top-level tests run on it.
   * - ``tb_aoa``
     - N = 256, W = 16, FIFO_DEPTH = 4
     - The FIFO test, the only one that drops results.
   * - ``tb_aoa``
     - N = 1,024, W = 32
     - The default build. N = 1,024 is also the only size at which
       ±40 ppm turns the carrier past a quarter turn per symbol.
   * - ``tb_aoa``
     - N = 512, W = 64
     - The only build with three multipliers.
   * - ``tb_aoa_fe``
     - default
     - Saturation of a corrected sample.
   * - ``tb_aoa_acq``
     - N = 256, W = 20
     - A marker decision taken before its period has closed.
   * - ``tb_aoa_xprod``
     - N = 1,024, W = 16
     - The positive clamp of a P sum.
   * - ``tb_aoa_angle``
     - N = 256, W = 16
     - The clamps of the coherence and the ratio, and a ratio shifted right.
   * - ``tb_aoa_cal``
     - N = 256, W = 16
     - An abort with no sequence running, and K = 0.
   * - ``tb_aoa``
     - N = 256, W = 32; N = 512, W = 16; N = 512, W = 32; N = 1,024,
       W = 16; N = 1,024, W = 64 with FIFO_DEPTH = 32
     - The other cells of ``aoa.cg_build.x_n_w``, one ``aoa_regs`` run
       each (``AOA_CELL_RUNS``).

The figures below come from ``make coverage-aoa`` on 8 jobs, in which the
block took 38.0 CPU-minutes (28.7 in its 14 builds and 9.3 in its runs).
The five cell builds take about 11 CPU-minutes of that, and their runs less
than 2 CPU-seconds. The longest run is ``aoa_ppm_n1024_w32`` at about 2.5
CPU-minutes. ``make coverage`` runs the same builds and runs.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25

   * - Part of the block
     - Lines
     - Branches
   * - Front end (``sfu_aoa_fe``)
     - 17 / 17
     - 6 / 6
   * - Acquisition (``sfu_aoa_acq*``)
     - 270 / 270
     - 97 / 97
   * - Tap correlators (``sfu_aoa_taps*``)
     - 94 / 94
     - 42 / 42
   * - Cross products (``sfu_aoa_xprod``)
     - 212 / 212
     - 86 / 86
   * - Angle (``sfu_aoa_angle*``, ``sfu_aoa_cordic``, ``sfu_aoa_add``,
       ``sfu_aoa_factor_mul``)
     - 461 / 461
     - 141 / 141
   * - Calibration (``sfu_aoa_cal``)
     - 91 / 91
     - 35 / 35
   * - Host interface (``sfu_aoa_host_*``)
     - 280 / 280
     - 78 / 78
   * - Total
     - 1,425 / 1,425 (100 %)
     - 485 / 485 (100 %)

The baseband modules in the same runs came to 722 of 879 lines and 213 of
217 branches. Most of the missed lines are the sine table, of which the
block reads only the entries its carrier rounding can ask for.

Every run passed. The two runs that failed in earlier measurements in this
simulator, which draws other frames than the regression's simulator from
the same seed, pass now. ``aoa_two_path_n1024_w32`` failed the old drift
bound, and its check now expects the block's estimate of the frame's
noiseless samples, which holds the multipath term. ``aoa_random_n256_w16``
ended a frame with ``LOST_LOCK`` after a false start, which the scoreboard
now accepts (``doc/aoa_testplan.rst``), and its draws no longer give one.

Of the block's 107 covergroup bins, 104 were hit, and 18 of its 19 cover
properties. The three bins and the property that no run hit are these, and
none of them can be hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - ``aoa.cg_build.x_n_w.n256_x_w64``
     - Elaboration refuses the build, which would need eight multipliers.
   * - ``aoa.cg_drift.x_sign_slips.zero_x_one`` and ``zero_x_several``
     - A drift of zero leaves the residual at zero, so it never slips.
       Verilator ignores ``binsof``, so an ``ignore_bins`` of the cross
       could not hide these cells or the refused build.
   * - ``c_cal_waits`` of ``sfu_aoa_angle_checker``
     - The calibration asks for the CORDIC four cycles after a push, and
       the next frame cannot reach its angle that soon, because its search
       only starts after the push.

Two top-level tests were added for bins and lines that no run reached.
``aoa_edges`` feeds both antennas the same samples, so P is real and the
raw phase is one unit either side of zero, and an ``OFFSET`` of 1 − edge
puts ψ exactly on an edge of the span. It also resets the block from the
pin with the receiver off and while it searches. ``aoa_carrier`` draws
noise-free frames at 0 ppm until one gives a drift of zero, which roughly
one frame in ten does at N = 1,024, and receives frames at ±40 ppm, whose
carrier turns by about 96 degrees per symbol. That takes the marker test
through the second and third quadrants of its rotation, which no other run
reaches.

What is not measured
--------------------

* Toggle, expression and state-machine arc coverage. Verilator can count
  toggles, but the figure is not part of the target.
* Code that no parameter set of the runs elaborates. A generate branch
  that none of the built sets selects has no points, so it adds nothing
  to either side of the figure.
* The accuracy groups of both blocks, which repeat the runs of the
  top-level groups over many seeds and are left out for time.
* The block's system runs beside the baseband (``aoa_system_*``), which
  build the whole baseband and added nothing to ``rtl/aoa/``. ``--all``
  runs them.
* The random start state of the ``RANDOM_INIT=`` runs, which only the
  regression checks.
* Crosses with ``binsof`` selections, which Verilator ignores. The
  crosses of the covergroups are plain, so every cell of a cross is a bin.
* Sequences with ``or``, ``within`` or ``[->N]``, which Verilator accepts
  without checking them. The checkers of both blocks use none of them.
* Functional bins of the unit benches, which have no covergroups.
