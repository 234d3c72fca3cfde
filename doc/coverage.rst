Coverage
========

The simulator of the regression counts no line or branch coverage, so we
run the same testbenches a second time in Verilator, built with
``--coverage-line`` and ``--coverage-user``. ``make coverage`` runs
``dv/scripts/coverage.py``, which reads the test list ``dv/tests.txt``,
builds each bench once for every parameter set that its runs use, runs the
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

A top-level build takes two minutes or more, so by default only five
top-level parameter sets are built. These are the three sets that
lint sweeps (the default, ``FFT_N=256 CTRL_COUNT=1 ACC_WIDTH=16`` and
``FFT_N=512 CTRL_COUNT=4 ACC_WIDTH=18``) and the two that most tests use
(``FFT_N=256`` and ``FFT_N=256 CTRL_COUNT=2``). When every run of the list
was measured, the runs of the other sets added no covered point. The
option ``--all`` builds every set and runs the whole list, which took 17
minutes on 8 cores. Every unit run is always included.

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
the reason after it. The covergroups print their own percentages at the
end of a run as well, but Verilator returns zero from ``get_coverage()``,
so those lines are not used.

The bins are reported and not gated, because a run of a few tests leaves
most of them unhit. The data itself is gated, and the script fails when:

* a line of a run's data file or of the merged LCOV file does not parse,
* the merged data has no line or no branch figure,
* a covergroup of a block's coverage class (``dv/tb/sfu_coverage.svh`` or
  ``dv/aoa/tb/sfu_aoa_coverage.svh``) has no bins in the data although
  that block's top-level runs were merged,
* the data holds fewer cover properties than the block's checkers
  (``rtl/sfu_checkers.f`` or ``rtl/aoa/checkers.f``) declare, when the
  whole list ran.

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
the wall time.

``--report-only`` merges the data of the last runs again without building,
which is useful after a change of the exclusions or of the reasons for
unhit bins. ``--only NAME`` selects single runs, as in the regression
script, and ``--block aoa`` (``make coverage-aoa``) or ``--block sfu``
selects the runs of one block.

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

The baseband's figures below were measured by ``make coverage`` within
``make check`` on 8 cores, with the exclusions above. Each cell gives the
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
     - 776 / 776 (100 %)
     - 172 / 172 (100 %)
   * - fpd
     - 608 / 608 (100 %)
     - 175 / 176 (99.4 %)
   * - host
     - 528 / 529 (99.8 %)
     - 167 / 168 (99.4 %)
   * - rng
     - 143 / 143 (100 %)
     - 73 / 73 (100 %)
   * - trk
     - 357 / 357 (100 %)
     - 188 / 188 (100 %)
   * - tsu
     - 301 / 303 (99.3 %)
     - 87 / 88 (98.9 %)
   * - ``sfu_top``
     - 2 / 2 (100 %)
     - 4 / 4 (100 %)
   * - Total
     - 4,193 / 4,204 (99.7 %)
     - 1,271 / 1,275 (99.7 %)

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

The measured run took 17 minutes of wall time on two cores of a machine
that other jobs kept busy (load average 10 to 25 on 8 cores). The builds
took 1,012 s of wall time one after another, each on three compiler jobs,
and the runs 969 s, two at a time. The runs added with the functional
cover points take 93 s of that. Before they were added, the script took 9
minutes on 8 cores, most of it the C++ compilation, and a machine with
fewer cores takes proportionally longer.

Angle-of-arrival block
----------------------

The block's runs use many small builds: eleven top-level parameter sets,
two system builds beside the baseband and 32 unit-bench sets. The whole
list took 81 CPU-minutes with ``--all``, 65 of them in the builds, and the
other sets added no covered line or branch to the nine below. (The three
sets of the marker unit bench came later and were measured on their own,
with the same result.) So ``make coverage`` builds only these sets
(``AOA_SETS`` in ``dv/scripts/coverage.py``) and runs every run of the list
that uses them.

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

These were measured with ``python3 dv/scripts/coverage.py --block aoa
--jobs 1``, which runs one build and one run at a time. It took 22.2
CPU-minutes (13.9 in the builds and 8.3 in the runs) and 14.2 minutes of
wall time on a machine that other jobs kept busy (load average about 14 on
8 cores). Before, ``make coverage`` built every unit-bench set of the
block and none of its top-level sets, and those unit builds alone had taken
37 minutes with one compiler job in the full measurement. The longest run
is ``aoa_ppm_n1024_w32`` at 2.6 CPU-minutes.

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
     - 418 / 418
     - 139 / 139
   * - Calibration (``sfu_aoa_cal``)
     - 69 / 69
     - 33 / 33
   * - Host interface (``sfu_aoa_host_*``)
     - 280 / 280
     - 78 / 78
   * - Total
     - 1,360 / 1,360 (100 %)
     - 481 / 481 (100 %)

The baseband modules in the same runs came to 708 of 879 lines and 213 of
217 branches. Most of the missed lines are the sine table, of which the
block reads only the entries its carrier rounding can ask for.

Two runs of the nine builds failed in that measurement, so the script
reported ``FAIL`` although both figures are met without them.
``aoa_two_path_n1024_w32`` stops on its drift check (−335,581 against an
ideal −343,597, bound 5,927) for a frame whose reflection is 6 dB above
the first path, and ``aoa_random_n256_w16`` gets ``LOST_LOCK`` for a clean
line-of-sight frame of 19 symbols at −20 ppm and 20 dB. Verilator draws
other frames than the regression's simulator from the same seed, which is
why these runs pass in ``make test``.

Of the block's 107 covergroup bins, 99 were hit, and 18 of its 19 cover
properties. The eight bins and the property that no run hit are these.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - ``aoa.cg_build.x_n_w.n256_x_w64``
     - Elaboration refuses the build, which would need eight multipliers.
   * - The other five cells of ``aoa.cg_build.x_n_w`` outside the sets above
     - The build is made only with ``--all``.
   * - ``aoa.cg_drift.x_sign_slips.zero_x_one`` and ``zero_x_several``
     - A drift of zero leaves the residual at zero, so it never slips.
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
