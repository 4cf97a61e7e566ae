Coverage
========

Line and branch coverage of the RTL is measured in Verilator over every unit bench and
every top-level test of ``make test``, and merged by module and by unit. Functional
coverage comes from the covergroups listed under Cover points in the test plan. The
requirement is 90% of the lines and 90% of the branches in every unit, with a written
reason for every exclusion, and every cover bin hit. ``make coverage`` runs
``python3 dv/coverage/run.py``, which runs the benches, merges their data and fails unless
all of this holds. It is not part of CI because every bench is built again with coverage.

Measurement
-----------

Each bench is run through its own pytest file, so it keeps its sources, parameters, seeds
and result checks. The pytest plugin ``dv/coverage/coverage_plugin.py`` adds
``--coverage-line`` and ``--coverage-user`` to every Verilator build, adds the unit
covergroup files to every build that compiles their unit, moves the bench's build and test
folders from ``build/`` to ``build/coverage/benches/``, and gives every simulation its own
data file in ``build/coverage/data/``. The benches run on ``JOBS`` pytest workers (every
core by default). The top level starts first, so its long build overlaps the unit
benches, and its tests spread over the workers once it is built. Unit benches compile on
one job each and the top level on ``JOBS``. The model's fast path is compiled at ``-O1``
instead of Verilator's ``-Os``, which builds the full-width top several times faster. When
ccache is installed, it shares the Verilator runtime between the builds.

The data files are merged by ``verilator_coverage``. Verilator records one count per point
for every module type, with instances of one module in one build folded together. The
script then folds the same point of different builds, so a point counts as hit when any
instance of its module in any run hit it. The measured files are those of
``rtl/bt_top.f`` and any other file under ``rtl/`` that a bench compiles, less the
packages and the generated tables (every ``*_pkg.sv``, among them ``bt_bg_pkg.sv`` and
``bt_order_pkg.sv``), which hold types, constants and small helper functions. The report
lists these files under Files not measured. Testbench files are not measured.

================ ==========================================================================
Figure           Definition
================ ==========================================================================
line             a source line inside a statement block, a case arm or an if arm, covered
                 when a point that spans it was hit
branch           each arm of an if, the implied else included, and each side of a ``?:``
cover bin        one bin of a covergroup coverpoint or cross, hit when its count summed
                 over all runs is not zero
================ ==========================================================================

Case arms count as lines, because Verilator records them as line points. Code in a
generate branch that no build elaborates has no points, so the figures speak only for the
parameter sets that the benches and the top level build. Assertions add no points.

The run fails when a bench fails, when a simulation writes no data file, when a bench
folder or an RTL file with procedural code has no data, when a file of ``rtl/bt_top.f`` is
missing, when an exclusion no longer matches its source text or any point, when an
excluded point was reached, when a covergroup of the test plan is missing or one of its
bins was not hit, or when a unit is below 90% of its lines or its branches. It stops after
two hours as a failure.

================================= =========================================================
Output                            Content
================================= =========================================================
``build/coverage/report.txt``     runs, totals, units, modules, files not measured,
                                  exclusions, cover bins, uncovered lines and branches,
                                  problems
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
add about five minutes. All top-level tests of ``make test`` run. The long top-level runs
``test_large_blocks`` and ``test_throughput`` are left out, as in ``make test``.

``--only`` takes a bench folder, such as ``dv/top``, and runs that folder alone, for
example to see the cover bins of the top level without the unit benches. It can be given
more than once. Such a run measures and reports everything as above but always fails,
because its unit figures leave out the other benches.

Results
-------

The figures below come from ``make coverage`` (``python3 dv/coverage/run.py --jobs 3``),
run once in full with every unit bench and all 14 top-level tests of ``make test``. All
67 bench tests passed and every simulation wrote its data. The run took 47 minutes
on three workers while the machine was shared with other builds (load average about 25
on eight cores). Every unit is above 90% of its lines and of its branches.

========== ============== ======== ============== ========
Unit       Lines          %        Branches       %
========== ============== ======== ============== ========
common     155 of 155     100.0    64 of 64       100.0
core       379 of 380     99.7     114 of 114     100.0
csr        236 of 236     100.0    101 of 102     99.0
dec        750 of 758     98.9     279 of 284     98.2
disp       55 of 55       100.0    22 of 22       100.0
harq       513 of 517     99.2     203 of 208     97.6
ingest     113 of 113     100.0    46 of 46       100.0
jobq       555 of 562     98.8     186 of 190     97.9
out        334 of 336     99.4     117 of 118     99.2
rrec       351 of 355     98.9     135 of 138     97.8
top        0 of 0                  0 of 0
**total**  3441 of 3467   **99.3** 1267 of 1286   **98.5**
========== ============== ======== ============== ========

``bt_top`` holds only instances and continuous assignments, so it has no points of its
own. The least covered files are ``bt_harq_haz.sv`` (83.3% of branches),
``bt_jobq_emit.sv`` (92.6% of lines, 87.5% of branches), ``bt_out_rob.sv`` (92.9% of
lines and branches) and ``bt_dpath_cnu.sv`` (93.3% of lines and branches).

Exclusions
----------

Each exclusion in ``dv/coverage/exclusions`` names a folder, a line, a line range or one
arm of a branch, together with the text on its first line and the reason. A line or range
excludes the lines themselves and every point anchored on them. An exclusion of code that
is claimed unreachable fails the run if any of its points was reached.

============================== ============================================================
Excluded                       Reason
============================== ============================================================
``bt_crc.sv`` ``masks``        constant function, evaluated by the compiler at elaboration
                               and never at run time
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

Uncovered code
--------------

Every line and branch that no run reached is listed below with the case that would reach
it. Two of them cannot be reached by construction, and an assertion in the unit would
state it. The others are reachable, and none is excluded.

============================ ================ =============================================
File                         Line (arm)       Case not reached
============================ ================ =============================================
``bt_dpath.sv``              480 (else)       unreachable at the built widths: ``LANES``
                                              (16 and 384) is a multiple of the group of 8
``bt_jobq_segment.sv``       325 (if)         no lifting size found, unreachable while the
                                              block count keeps K' at or below Kcb (8448
                                              and 3840), which Zc = 384 always covers
``bt_jobq_segment.sv``       441 (else)       a finished result held by ``i_ready`` low
``bt_harq_comb.sv``          136 (if)         a stored HARQ value of -128
``bt_harq_haz.sv``           76, 77 (else)    an allocation without a write
``bt_harq_slot.sv``          135 (if)         a job end that forces the slot INVALID
``bt_harq.sv``               294 (else)       the pass stage held without a pop
``bt_rrec_tile.sv``          123 (if)         a soft bit of -128 at the rate recovery input
``bt_rrec_place.sv``         95, 96 (if)      a placement step that wraps the circular
                                              buffer once or twice
``bt_dpath_cnu.sv``          57, 60 (if)      a posterior value beyond the APP limit
``bt_dpath.sv``              537 (if)         a load write to the column being counted
``bt_dsched_ctrl.sv``        110 (if)         an abort for a block offered but not yet
                                              taken
``bt_col_unpack.sv``         201              an issue cycle that neither advances nor
                                              emits
``bt_jobq_fetch.sv``         171 (if)         a ring reset with a descriptor read in flight
``bt_jobq_emit.sv``          37 (if)          the block length of a descriptor in error
``bt_out_rob.sv``            100 (if)         flags and allocation of one slot in one cycle
``bt_out_drain.sv``          268              an issue while idle
``bt_csr.sv``                261 (else)       an abort write without the ring byte strobe
============================ ================ =============================================

Cover points
------------

The covergroups are described under Cover points in the test plan. The counts below come
from the same run of ``make coverage``, which reported 147 bins. Each covergroup is given
with its least bin count, and ``build/coverage/report.txt`` lists every bin.

===================== ======================================================= ==========
Covergroup            Bins                                                    Least hits
===================== ======================================================= ==========
``cg_job``            base graph, Qm, layers, RV, limited buffer, HARQ use,    2
                      normalization, early termination, base graph by RV, RV
                      by limited buffer
``cg_block``          base graph by lifting-size set, base graph by C,          0
                      smallest Zc, limited buffer at RV 3 wrapping (2 hits)
``cg_outcome``        early pass, pass and failure at the limit, by             1
                      normalization, aborted (3 hits)
``cg_status``         pass and fail by plain, combined and restarted            0
``cg_error``          every error kind                                          0
``cg_abort``          found (3 hits) and missed (2 hits)                        2
``cg_retx_behind_wb`` retransmission read behind a write-back in flight         5
``cg_abort_invalid``  slot INVALID after an abort in a core                     0
``cg_repetition``     one, two and three cycles apart                           296
``cg_shift_modulo``   Zc = 2, 3 to 7 and above, on each base graph              150
===================== ======================================================= ==========

The run failed on the bins that were not hit:

================================== =========================================================
Bin                                Reason, and the test that would reach it
================================== =========================================================
``cg_block`` smallest Zc on base   no top-level test sent a base graph 1 job of A = 24,
graph 1 (Zc = 2)                   the only one that segments to Zc = 2, and
                                   ``test_bg1_smallest_lifting`` now does
``cg_block`` base graph 1 by set 7 no base graph 1 block of Zc 15, 30, 60, 120 or 240 at the
                                   top level; a fixed job of A = 2600 on base graph 1
                                   (Zc = 120) would reach it
``cg_error`` HARQ read             no top-level test answered a HARQ read with an error
                                   (the HARQ unit bench does), and ``test_harq_read_error``
                                   now does
``cg_error`` head write-back       no top-level test answered a ring head write with an
                                   error, and ``test_head_write_error`` now does
``cg_status`` combined and         the status word from dispatch does not carry the front
restarted, ``cg_error`` soft-bit   end's flags, so these were sampled at the wrong place;
read                               the covergroup now takes them from ``flags`` (HARQ
                                   flags by reorder slot), which this run did not include
``cg_abort_invalid``               the slot is invalidated before the core reports the
                                   aborted block, and the covergroup only looked the other
                                   way round; it now takes both orders, which this run did
                                   not include
``cg_job`` Qm 1 by four layers     a cross that is not required and that no test drives;
                                   it was removed
================================== =========================================================

Top-level run
-------------

The three tests named above were added after that run, and ``python3 dv/coverage/run.py
--jobs 2 --only dv/top`` then ran the 27 top-level tests of ``make test`` alone. All 27
passed and each wrote its data, in 59 minutes with the build on two workers while other
builds loaded the machine (load average about 40 on eight cores). Its line and branch
figures do not count towards the requirement, because no unit bench ran, and the run failed
on that restriction and on the three bins given at the end of this section. It reported
127 bins.

=================================== ====== ===============================
Bin                                 Hits   Test
=================================== ====== ===============================
``cg_block`` smallest Zc on base    4      ``test_bg1_smallest_lifting``
graph 1 (Zc = 2)
``cg_error`` HARQ read              2      ``test_harq_read_error``
``cg_error`` head write-back        2      ``test_head_write_error``
=================================== ====== ===============================

A = 24 is the smallest transport block the block accepts, and with its 16-bit CRC it gives
K' = 40. Base graph 1 takes Kb = 22 at every size, so Zc = 2 (K = 44) already holds it,
which py3gpp's segmentation gives as well. The bin is therefore reachable as defined. The
head write-back bin counts two because the second job's head write goes to the same
address, which still answers with an error.

Every other bin of ``tb_cover.sv`` was hit in this run, among them base graph 1 by set 7
(2 hits), the combined and restarted bins of ``cg_status`` (2 hits or more) and
``cg_abort_invalid`` (13 hits). Three bins of the covergroups bound into units were not,
which the top level alone does not reach: ``cg_repetition`` two and three cycles apart,
which the rate recovery bench drives, and ``cg_shift_modulo`` Zc = 2 on base graph 2, which
segmentation never gives (the smallest lifting size on base graph 2 is 7) and only the
decoder bench drives. ``make coverage`` has not been run again since the tests were added,
so the full figures above are still those of the earlier run.

Not measured
------------

Toggle, expression and state-machine coverage are not measured. The full-width decoder
bench and the long top-level runs are left out as described under Runs. The figures hold
for the seeds that the benches fix, and code that only another parameter set elaborates
is not counted.
