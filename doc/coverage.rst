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

Every folder under ``dv/unit`` with a pytest file runs, except ``dv/unit/model``,
``dv/unit/bg_pkg``, ``dv/unit/order`` and ``dv/unit/regs``, which simulate no RTL. A new unit bench joins without a change here.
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
run once in full on the release RTL with every unit bench and all 29 top-level tests of
``make test``. All 107 bench tests passed and every simulation wrote its data. The run
passed. It took 27 minutes on three workers of a shared machine, and its tests used 3,496
CPU seconds. Every unit is above 90% of its lines and of its branches.

========== ============== ======== ============== ========
Unit       Lines          %        Branches       %
========== ============== ======== ============== ========
common     192 of 192     100.0    74 of 74       100.0
core       415 of 416     99.8     118 of 118     100.0
csr        253 of 253     100.0    111 of 112     99.1
dec        804 of 812     99.0     290 of 296     98.0
disp       58 of 58       100.0    22 of 22       100.0
harq       526 of 527     99.8     212 of 216     98.1
ingest     113 of 113     100.0    46 of 46       100.0
jobq       595 of 602     98.8     208 of 212     98.1
macros     17 of 17       100.0    6 of 6         100.0
out        341 of 343     99.4     119 of 120     99.2
rrec       410 of 414     99.0     147 of 150     98.0
top        0 of 0                  0 of 0
**total**  3724 of 3747   **99.4** 1353 of 1372   **98.6**
========== ============== ======== ============== ========

``bt_top`` holds only instances and continuous assignments, so it has no points of its
own. The least covered files are ``bt_harq_haz.sv`` (87.5% of branches),
``bt_jobq_emit.sv`` (93.8% of lines, 90.0% of branches), ``bt_out_rob.sv`` (92.9% of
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
it, with the line numbers of the run above. Two of them cannot be reached by construction,
although no assertion in the unit states it. The others are reachable, and none is excluded.

============================ ================ =============================================
File                         Line (arm)       Case not reached
============================ ================ =============================================
``bt_dpath.sv``              485 (else)       unreachable at the built widths, because
                                              ``LANES`` (16 and 384) is a multiple of the
                                              group of 8
``bt_jobq_segment.sv``       325 (if)         no lifting size found, unreachable while the
                                              block count keeps K' at or below Kcb (8448
                                              and 3840), which Zc = 384 always covers
``bt_jobq_segment.sv``       441 (else)       a finished result held by ``i_ready`` low
``bt_harq_comb.sv``          136 (if)         a stored HARQ value of -128
``bt_harq_haz.sv``           77, 78 (else)    an allocation without a write
``bt_harq.sv``               296 (else)       the pass stage held without a pop
``bt_rrec_tile.sv``          138 (if)         a soft bit of -128 at the rate recovery input
``bt_rrec_place.sv``         98, 99 (if)      a placement step that wraps the circular
                                              buffer once or twice
``bt_dpath_cnu.sv``          57, 60 (if)      a posterior value beyond the APP limit
``bt_dpath.sv``              543 (if)         a load write to the column being counted
``bt_dsched_ctrl.sv``        116 (if)         an abort for a block offered but not yet
                                              taken
``bt_dsched_issue.sv``       306 (else)       a write-back head position one past the
                                              widest row
``bt_col_unpack.sv``         201              an issue cycle that neither advances nor
                                              emits
``bt_jobq_fetch.sv``         172 (if)         a ring reset with a descriptor read in flight
``bt_jobq_emit.sv``          37 (if)          the block length of a descriptor in error
``bt_out_rob.sv``            100 (if)         flags and allocation of one slot in one cycle
``bt_out_drain.sv``          268              an issue while idle
``bt_csr.sv``                306 (else)       an abort write without the ring byte strobe
============================ ================ =============================================

Cover points
------------

The covergroups are described under Cover points in the test plan. The counts below come
from the same run of ``make coverage``, which reported 127 bins and hit every one. Each
covergroup is given with its least bin count, and ``build/coverage/report.txt`` lists
every bin.

===================== ======================================================= ==========
Covergroup            Bins                                                    Least hits
===================== ======================================================= ==========
``cg_job``            base graph, Qm, layers, RV, limited buffer, HARQ use,    4
                      normalization, early termination, base graph by RV, RV
                      by limited buffer
``cg_block``          base graph by lifting-size set, base graph by C,          1
                      smallest Zc on each base graph, limited buffer at RV 3
                      wrapping (4 hits)
``cg_outcome``        early pass, pass and failure at the limit, by             6
                      normalization, aborted
``cg_status``         pass and fail by plain, combined and restarted            2
``cg_error``          every error kind                                          1
``cg_abort``          found (32 hits) and missed (12 hits)                      12
``cg_retx_behind_wb`` retransmission read behind a write-back in flight         20
``cg_abort_invalid``  slot INVALID after an abort in a core                     13
``cg_repetition``     one, two and three cycles apart                           296
``cg_shift_modulo``   Zc = 2, 3 to 7 and above, on each base graph              150
===================== ======================================================= ==========

An earlier run failed on bins that were not hit, each mended as follows.

================================== =========================================================
Bin                                Reason, and what reaches it now
================================== =========================================================
``cg_block`` smallest Zc on base   no top-level test sent a base graph 1 job of A = 24,
graph 1 (Zc = 2)                   the only one that segments to Zc = 2, and
                                   ``test_bg1_smallest_lifting`` now does (4 hits)
``cg_error`` HARQ read             no top-level test answered a HARQ read with an error
                                   (the HARQ unit bench does), and ``test_harq_read_error``
                                   now does
``cg_error`` head write-back       no top-level test answered a ring head write with an
                                   error, and ``test_head_write_error`` now does
``cg_status`` combined and         the status word from dispatch does not carry the front
restarted, ``cg_error`` soft-bit   end's flags, so these were sampled at the wrong place.
read                               The covergroup now takes them from ``flags`` (HARQ
                                   flags by reorder slot)
``cg_abort_invalid``               the slot is invalidated before the core reports the
                                   aborted block, and the covergroup only looked the other
                                   way round. It now takes both orders
``cg_job`` Qm 1 by four layers     a cross that is not required and that no test drives,
                                   which was removed
================================== =========================================================

Smallest lifting size
---------------------

A = 24 is the smallest transport block the block accepts, and with its 16-bit CRC it gives
K' = 40. Base graph 1 takes Kb = 22 at every size, so Zc = 2 (K = 44) already holds it,
which py3gpp's segmentation gives as well. The bin is therefore reachable as defined. On
base graph 2 segmentation never gives Zc = 2 (its smallest lifting size is 7), so
``cg_shift_modulo`` Zc = 2 on base graph 2 is reached only by the decoder bench.

Not measured
------------

Toggle, expression and state-machine coverage are not measured. The full-width decoder
bench and the long top-level runs are left out as described under Runs. The figures hold
for the seeds that the benches fix, and code that only another parameter set elaborates
is not counted.
