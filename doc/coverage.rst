Coverage
========

Line and branch coverage of the RTL is measured in Verilator over every unit bench and the
top-level tests, and merged by module. The requirement is 90% of the lines and 90% of the
branches of the RTL in total, with every exclusion justified, and every cover point of the
test plan hit. ``make coverage`` runs ``python3 dv/coverage/run.py``, which runs the
benches, merges their data and fails unless all of this holds.

Measurement
-----------

Each bench is run through its own pytest file, so it keeps its sources, parameters, seeds
and result checks. The pytest plugin ``dv/coverage/coverage_plugin.py`` adds
``--coverage-line`` and ``--coverage-user`` to every Verilator build, moves the bench's
build and test folders from ``build/`` to ``build/coverage/benches/``, and gives every
simulation its own data file in ``build/coverage/data/``. The top level and the unit
benches run as two pytest workers, each compiling on one job, so the top-level build
overlaps the unit benches. The model's fast path is compiled at ``-O1`` instead of
Verilator's ``-Os``, which builds the full-width top several times faster. When ccache is
installed, it shares the Verilator runtime between the builds, which saves about 15 seconds
a build.

The data files are merged by ``verilator_coverage``. Verilator records one count per point
for every module type, with instances of one module in one build folded together. The
script then folds the same point of different builds, so a point counts as hit when any
instance of its module in any run hit it. The measured files are those of
``rtl/bt_top.f`` and any other file under ``rtl/`` that a bench compiles. Testbench files
are not measured.

================ ==========================================================================
Figure           Definition
================ ==========================================================================
line             a source line inside a statement block, a case arm or an if arm, covered
                 when a point that spans it was hit
branch           each arm of an if, the implied else included, and each side of a ``?:``
cover point      a labelled ``cover property`` or a covergroup named in the test plan
================ ==========================================================================

Case arms count as lines, because Verilator records them as line points. Code in a
generate branch that no build elaborates has no points, so the figures speak only for the
parameter sets that the benches and the top level build. Assertions add no points.

The run fails when a bench fails, when a simulation writes no data file, when a bench
folder or an RTL file with procedural code has no data, when a file of ``rtl/bt_top.f`` is
missing, when an exclusion no longer matches its source text or any point, when an
excluded point was reached, when a cover point of the test plan is missing or not hit, or
when either total is below 90%. It stops after 45 minutes as a failure.

================================= =========================================================
Output                            Content
================================= =========================================================
``build/coverage/report.txt``     runs, totals, units, modules, exclusions, cover points,
                                  uncovered lines and branches, problems
``build/coverage/merged.dat``     merged data
``build/coverage/merged.info``    the same in lcov form
``build/coverage/annotated/``     sources annotated with counts
================================= =========================================================

``python3 dv/coverage/run.py --report-only`` measures the data of the last run again, for
example after an exclusion is changed, and always fails because it ran no bench.

Runs
----

Every folder under ``dv/unit`` with a pytest file runs, except ``dv/unit/model`` and
``dv/unit/bg_pkg``, which simulate no RTL. A new unit bench joins without a change here.
``dv/unit/dec/test_dec.py::test_full_size`` is deselected because the full-width decoder
is already built by the top level and by ``dv/unit/chk/test_core.py``, and its build would
add about five minutes. The long top-level runs ``test_large_blocks`` and
``test_throughput`` are left out, as in ``make test``.

Results
-------

The figures below come from ``python3 dv/coverage/run.py``, the command of
``make coverage``, with every unit bench and the two default top-level tests. All 55 bench
tests passed and every simulation wrote its data. The run took 11 minutes on two cores
with an empty compiler cache, of which the top-level build took about 10 minutes on one
of them. It failed only because the test plan names no cover points.

========== ============== ======== ============== ========
Unit       Lines          %        Branches       %
========== ============== ======== ============== ========
common     155 of 155     100.0    64 of 64       100.0
core       379 of 380     99.7     114 of 114     100.0
csr        244 of 244     100.0    101 of 102     99.0
dec        779 of 787     99.0     283 of 292     96.9
disp       55 of 55       100.0    22 of 22       100.0
harq       523 of 529     98.9     205 of 212     96.7
ingest     113 of 113     100.0    46 of 46       100.0
jobq       555 of 562     98.8     186 of 190     97.9
out        339 of 341     99.4     117 of 118     99.2
pkg        2 of 6         33.3     2 of 4         50.0
rrec       351 of 355     98.9     135 of 138     97.8
top        0 of 0                  0 of 0
**total**  3495 of 3527   **99.1** 1275 of 1302   **97.9**
========== ============== ======== ============== ========

``bt_top`` holds only instances and continuous assignments, so it has no points of its
own. The least covered files are ``bt_pkg.sv`` (the clamping arms of ``sat_llr``),
``bt_harq_pkg.sv`` (83.3% of lines), ``bt_harq_haz.sv`` (83.3% of branches),
``bt_jobq_emit.sv`` (92.6% of lines) and ``bt_out_rob.sv`` (92.9% of lines and branches).

In a run of all 14 top-level tests (``--all-top``), the top level reached 16 line and
branch points that no unit bench reached, and ``test_random_jobs`` alone reached all of
them, so the other twelve tests are left out of the default run. They add about 25
minutes of simulation.

Exclusions
----------

Each exclusion in ``dv/coverage/exclusions`` names a folder, a line, a line range or one
arm of a branch, together with the text on its first line and the reason. A line or range
excludes the lines themselves and every point anchored on them. An exclusion of code that
is claimed unreachable fails the run if any of its points was reached.

============================== ============================================================
Excluded                       Reason
============================== ============================================================
``rtl/macros/``                simulation models of the PDK's RAM and register-file macros,
                               which layout replaces by the macros themselves
``bt_crc.sv`` ``masks``        constant function, evaluated by the compiler at elaboration
                               and never at run time
``bt_ram_1r1w.sv``,            constant function ``best_shape``, evaluated at elaboration
``bt_ram_1rw.sv``              and never at run time
``bt_chk.sv`` default arm of   the four named states fill the two-bit encoding and each has
the state case                 its own arm
``bt_dsched_ctrl.sv`` default  the four named states fill the two-bit encoding and each has
arm of the state case          an arm
``bt_jobq_segment.sv``,        every named state has its own arm and reset loads a named
``bt_rrec_setup.sv`` default   state, so the default arm cannot be reached after reset
arm of the state case
============================== ============================================================

The default arms of the state cases in ``bt_divider``, ``bt_load`` and ``bt_jobq_sched``
are not excluded, because the top-level runs reach them before reset, while the state
registers still hold random initial values.

Cover points
------------

The test plan names no cover points yet, and neither the RTL nor the testbenches hold a
``cover property`` or a covergroup, so this part of the requirement is unmet and the run
fails on it. The script reads cover points from a section titled ``Cover points`` in
``doc/test_plan.rst``. Each row of its table begins with the label of a ``cover property``
or the name of a covergroup, set as a literal (for example ``cp_retx_waits_wb``). Each such
point must be present in the data and hit by at least one run.

Uncovered code
--------------

Every line and branch that no run reached is listed below with the case that would reach
it. None of them is excluded, because no argument was found that it cannot be reached.

============================ ================ =============================================
File                         Line (arm)       Case not reached
============================ ================ =============================================
``bt_pkg.sv``                258, 261 (if)    a HARQ sum beyond the soft-bit limit, so
                                              ``sat_llr`` never clamps
``bt_harq_comb.sv``          136 (if)         a stored HARQ value of -128
``bt_harq_pkg.sv``           126, 127 (if)    ``lanes_below`` clamping at either end
``bt_harq_haz.sv``           76, 77 (else)    an allocation without a write
``bt_harq_slot.sv``          135 (if)         a job end that forces the slot INVALID
``bt_harq.sv``               294 (else)       the pass stage held without a pop
``bt_rrec_tile.sv``          123 (if)         a soft bit of -128 at the rate recovery input
``bt_rrec_place.sv``         95, 96 (if)      a placement step that wraps the circular
                                              buffer once or twice
``bt_dpath_cnu.sv``          57, 60 (if)      a posterior value beyond the APP limit
``bt_dpath.sv``              537 (if), 480    a load write to the column being counted,
                             (else)           and a lane group past ``LANES`` at the
                                              built widths
``bt_dsched_ctrl.sv``        110 (if)         an abort for a block offered but not yet
                                              taken
``bt_dec_pkg.sv``            106, 112, 126,   an order-table index past the table
                             131 (else)
``bt_col_unpack.sv``         201              an issue cycle that neither advances nor
                                              emits
``bt_jobq_segment.sv``       325 (if),        no lifting size found, and a finished
                             441 (else)       result held by ``i_ready`` low
``bt_jobq_fetch.sv``         171 (if)         a ring reset with a descriptor read in flight
``bt_jobq_emit.sv``          37 (if)          the block length of a descriptor in error
``bt_out_rob.sv``            100 (if)         flags and allocation of one slot in one cycle
``bt_out_drain.sv``          268              an issue while idle
``bt_csr.sv``                261 (else)       an abort write without the ring byte strobe
============================ ================ =============================================

Not measured
------------

Toggle, expression and state-machine coverage are not measured. The full-width decoder bench and the long top-level runs are
left out as described under Runs. The figures hold for the seeds that the benches fix, and
code that only another parameter set elaborates is not counted.
