Coverage
========

Line and branch coverage of the RTL is measured in Verilator over every unit bench and
every top-level test of ``make test``, of the decoder and of the encoder, and merged by
module and by unit. Functional coverage comes from the covergroups and cover properties
listed under Cover points in the test plan and in the encoder test plan. The requirement
is 90% of the lines and 90% of the branches in every unit, with a written reason for every
exclusion, and every cover bin and cover property hit. ``make test`` builds every model with
coverage and leaves one data file per simulation, and ``make coverage`` runs
``python3 dv/coverage/run.py``, which merges those files and fails unless all of this
holds. CI runs both, so the coverage comes from the same builds and runs as the tests.

Measurement
-----------

``make test`` loads the pytest plugin ``dv/coverage/coverage_plugin.py``, which adds
``--coverage-line`` and ``--coverage-user`` to every Verilator build, adds the cover files of
``dv/coverage`` to every build that compiles the module they are bound into, and gives every
simulation its own data file in ``build/coverage/data/``. Each bench keeps its sources,
parameters, seeds, build folder and result checks. An instrumented model is compiled with
gcc at ``-O1`` instead of Verilator's ``-Os``, which compiles it about twice as fast and
simulates about as fast. The 384-lane decoder bench (``test_full_size``) is built without
coverage, because its logic is measured in the top level and the core bench, and its
instrumented build took three times as long as the plain one. At the end of the run the
plugin writes every test's outcome and a digest of the sources under ``rtl/`` and ``dv/``
to ``build/coverage/tests.json``. ``make coverage`` fails when that file is missing, when the
sources have changed since, or when any test failed. It measures nothing that ``make test``
did not run, so it needs no time of its own beyond the merge.

With every model instrumented and compiled at ``-Os``, ``make test`` took 3,743 CPU seconds
against 2,199 without coverage, on three workers. Nearly two thirds of the difference was
the instrumented 384-lane build, and the top-level tests ran about 40% longer. With the
384-lane bench left plain and ``-O1``, it took 2,237 CPU seconds in CI's run on two cores.

``python3 dv/coverage/run.py --run`` is a second pass of its own. It runs the benches again
in ``build/coverage/benches/``, on ``--jobs`` pytest workers, with the unit benches on one
compile job each and the two top levels on all of them, and leaves out the 384-lane bench
and the encoder's round trip. ``--only`` takes a bench folder, such as ``dv/top`` or
``dv/enc``, runs that folder alone and can be given more than once. Such a run measures and
reports everything as above but always fails, because its unit figures leave out the other
benches. The second pass stops after two hours as a failure.

The data files are merged by ``verilator_coverage``. Verilator records one count per point
for every module type, with instances of one module in one build folded together. The
script then folds the same point of different builds, so a point counts as hit when any
instance of its module in any run hit it. The measured files are those of
``rtl/bt_top.f`` and ``rtl/bt_enc_top.f`` and any other file under ``rtl/`` that a bench
compiles, less the packages (every ``*_pkg.sv``, among them the base-graph tables in
``bt_bg_pkg.sv`` and the generated order table in ``bt_order_pkg.sv``), which hold types,
constants and small helper functions. The report lists these files under Files not
measured. Testbench files are not measured.

A unit is a folder under ``rtl/``, except ``rtl/enc``, where every file belongs to the
encoder unit in its name (``bt_enc_seg_pack.sv`` to ``enc_seg``). A file that both blocks
compile, such as ``bt_ingest.sv`` or ``bt_jobq_segment.sv``, counts once, in the unit of its
folder, with the runs of both blocks merged.

================ ==========================================================================
Figure           Definition
================ ==========================================================================
line             a source line inside a statement block, a case arm or an if arm, covered
                 when a point that spans it was hit
branch           each arm of an if, the implied else included, and each side of a ``?:``
cover bin        one bin of a covergroup coverpoint or cross, hit when its count summed
                 over all runs is not zero
cover property   one ``cover property`` of a cover file, hit the same way
================ ==========================================================================

Case arms count as lines, because Verilator records them as line points. Code in a
generate branch that no build elaborates has no points, so the figures speak only for the
parameter sets that the benches and the top level build. Assertions add no points.

The run fails when a test failed or its outcome is missing, when the sources changed after
the run, when a simulation writes no data file, when a bench folder or an RTL file with
procedural code has no data, when a file of ``rtl/bt_top.f`` or ``rtl/bt_enc_top.f`` is
missing, when an exclusion no longer matches its source text or any point, when an excluded
point was reached, when either test plan has no Cover points section, when a covergroup or
cover property that it names is missing or a bin or cover property was not hit, or when a
unit is below 90% of its lines or its branches.

================================= =========================================================
Output                            Content
================================= =========================================================
``build/coverage/report.txt``     runs, totals, units, modules, files not measured,
                                  exclusions, cover bins and properties, uncovered lines
                                  and branches, problems
``build/coverage/merged.dat``     merged data
``build/coverage/merged.info``    the same in lcov form
``build/coverage/annotated/``     sources annotated with counts
================================= =========================================================

Runs
----

Every folder under ``dv/unit`` with a pytest file is a bench, except ``dv/unit/model``,
``dv/unit/bg_pkg``, ``dv/unit/order`` and ``dv/unit/regs``, which simulate no RTL. A new unit
bench joins without a change here. All tests of ``make test`` run, the top-level tests in
``dv/top`` and ``dv/enc`` and the encoder's round trip among them. The long runs of
``make perf`` (``test_large_blocks``, ``test_throughput`` and the others marked ``perf``) are
left out, as in ``make test``.

Results
-------

``make coverage`` measured the data of ``make test`` on the present RTL and passed. All 264
bench tests passed, none was skipped, and every simulation of an instrumented model wrote
its data. Over both blocks 5,812 of 5,840 lines (99.5%) and 2,105 of 2,122 branches (99.2%)
were hit, every unit is at 97.6% or more of its lines and of its branches (``enc_ldpc``
lowest), and all 314 cover bins and cover properties were hit.

========== ============== ======== ============== ========
Unit       Lines          %        Branches       %
========== ============== ======== ============== ========
common     286 of 286     100.0    89 of 90       98.9
core       586 of 591     99.2     155 of 156     99.4
csr        326 of 326     100.0    133 of 134     99.3
dec        969 of 975     99.4     342 of 346     98.8
disp       255 of 255     100.0    86 of 86       100.0
enc_csr    7 of 7         100.0    6 of 6         100.0
enc_hand   17 of 17       100.0    14 of 14       100.0
enc_jobq   30 of 30       100.0    18 of 18       100.0
enc_ldpc   204 of 209     97.6     80 of 82       97.6
enc_out    134 of 134     100.0    50 of 50       100.0
enc_rm     315 of 315     100.0    110 of 110     100.0
enc_seg    231 of 231     100.0    126 of 126     100.0
enc_top    0 of 0                  0 of 0
harq       814 of 815     99.9     327 of 328     99.7
ingest     113 of 113     100.0    46 of 46       100.0
jobq       655 of 660     99.2     233 of 236     98.7
macros     17 of 17       100.0    6 of 6         100.0
out        385 of 387     99.5     133 of 134     99.3
rrec       410 of 414     99.0     147 of 150     98.0
top        58 of 58       100.0    4 of 4         100.0
**total**  5812 of 5840   **99.5** 2105 of 2122   **99.2**
========== ============== ======== ============== ========

The least covered files are ``bt_shift_mod.sv`` (87.5% of branches), ``bt_jobq_emit.sv``
(93.8% of lines, 90.0% of branches), ``bt_dpath_cnu.sv`` (93.3% of lines and branches) and
``bt_enc_ldpc.sv`` (95.7% of lines, 96.0% of branches).

The cost of the second pass comes from earlier runs. Over the decoder's benches alone
(``python3 dv/coverage/run.py --run --jobs 3``), with every unit bench and the 29 top-level
tests of that time, its 107 bench tests took 27 minutes on three workers of a shared machine
and used 3,496 CPU seconds. Over both blocks, with 185 bench tests on two workers, it took
57 minutes on a shared machine under a load of about 25.

Exclusions
----------

Each exclusion in ``dv/coverage/exclusions`` names a folder, a line, a line range or one
arm of a branch, together with the text on its first line and the reason. A line or range
excludes the lines themselves and every point anchored on them. An exclusion of code that
is claimed unreachable fails the run if any of its points was reached.

============================== ============================================================
Excluded                       Reason
============================== ============================================================
``bt_crc.sv`` ``masks``,       constant functions, evaluated by the compiler at elaboration
``bt_ram_1r1w.sv`` and         and never at run time
``bt_ram_1rw.sv``
``best_shape``
``bt_dsched_ctrl.sv``,         every named state has its own arm and reset loads a named
``bt_jobq_segment.sv``,        state, so the default arm cannot be reached after reset
``bt_rrec_setup.sv`` default
arm of the state case
``bt_top.sv``                  property declaration of the port checks, which Verilator
``held_until_ready``           counts as lines although an assertion adds no points
============================== ============================================================

The default arms of the state cases in ``bt_divider``, ``bt_load`` and ``bt_jobq_sched``
are not excluded, because the top-level runs reach them before reset, while the state
registers still hold random initial values.

Uncovered code
--------------

The 28 lines and 17 branches that no run reached are listed below with the case that would
reach them, with the line numbers of the run above. A branch arm is given with the lines of
its body. Five entries cannot be reached by construction, although no assertion in the unit
states it, and two others only from a register's initial value. The others are reachable,
and none is excluded.

============================ ================ =============================================
File                         Line (arm)       Case not reached
============================ ================ =============================================
``bt_shift_mod.sv``          40 (else)        a stage step past the last step, unreachable
                                              at the built width
``bt_chk.sv``                266 (if), lines  an abort of a job in the cycle in which its
                             266 to 268       end is queued
``bt_chk.sv``                325              the unused fourth state encoding, which reset
                                              never loads and no arm enters, so only an
                                              initial value before reset can hold it
``bt_col_unpack.sv``         202              an issue cycle that neither advances nor
                                              emits, unreachable
``bt_csr_regs.sv``           240 (cond_else)  an abort write without the ring byte strobe
``bt_dpath.sv``              636 (if), lines  a load write to the column being counted
                             636 and 637
``bt_dpath_cnu.sv``          58 (if), lines   a posterior value beyond the APP limit
                             58 and 59
``bt_dpath_cnu.sv``          61 (if), lines   a posterior value beyond the negative APP
                             61 and 62        limit
``bt_dsched_issue.sv``       391 (cond_else)  a write-back head position one past the
                                              widest row
``bt_enc_ldpc.sv``           215 (if), lines  a parity step offered while the last core
                             215 to 217       step is still in the first or second shifter
                                              stage, unreachable at the built step lists
``bt_enc_ldpc.sv``           222 (if), lines  a step that needs a credit offered while the
                             222 and 223      four-column queue to the packer is full
``bt_harq.sv``               493 (else)       the pass stage held without a pop
``bt_harq_slot.sv``          151              an operation kind outside the eight named
                                              ones, which no sender gives, so only the
                                              operation register's initial value before
                                              its first load can hold one
``bt_jobq_emit.sv``          38 (if), lines   the block length of a descriptor in error
                             38 and 39
``bt_jobq_segment.sv``       326 (if), lines  no lifting size found, unreachable while the
                             326 to 328       block count keeps K' at or below Kcb (8448
                                              and 3840), which Zc = 384 always covers
``bt_jobq_segment.sv``       442 (else)       a finished result held by ``i_ready`` low
``bt_out_drain.sv``          270              an issue while idle, unreachable
``bt_out_rob.sv``            157 (if), line   flags and allocation of one slot in one cycle
                             157
``bt_rrec_place.sv``         99 (if), line 99 a placement step that wraps the circular
                                              buffer twice
``bt_rrec_place.sv``         100 (if), line   a placement step that wraps the circular
                             100              buffer once
``bt_rrec_tile.sv``          139 (if), lines  a soft bit of -128 at the rate recovery input
                             139 and 140
============================ ================ =============================================

The five that cannot be reached follow from the code as follows.

- ``bt_shift_mod`` is built only with ``VALUE_W`` = ``ZC_W`` = 9, in the decoder's shift
  table fill and in the LDPC encoder. Its eight steps fill four stages of two, so no
  stage has a step past the last.
- In ``bt_col_unpack`` a cycle that does not advance has its column end beyond the word
  (``col_end_r`` above ``WORD_SPAN``), and that sets ``word_done``, so it always emits.
- In ``bt_enc_ldpc`` the solve steps are placed two extension steps after the last core
  step (``SOLVE_GAP``). The issue takes at most one step a cycle and the shifter stages
  advance every cycle, so the last core step has reached the third stage when the first
  solve step is offered.
- ``bt_jobq_segment`` picks the lifting size after K' is set either to B at or below Kcb or
  to B / C + 24 with C = ceil(B / (Kcb - 24)), so K' never exceeds Kcb. At Zc = 384,
  Kb = 22 gives 8448 and Kb = 10 gives 3840, and Kb = 6, 8 and 9 are used only for B up to
  640.
- ``bt_out_drain`` issues only in a state other than ``ST_IDLE``, and the other three states
  of the two-bit encoding have their own arms.

Cover points
------------

The covergroups are described under Cover points in the test plan. The counts below come
from the same run of ``make coverage``, which reported 189 bins of the decoder's
covergroups and hit every one. Each covergroup is given with its least bin count, and
``build/coverage/report.txt`` lists every bin.

===================== ======================================================= ==========
Covergroup            Bins                                                    Least hits
===================== ======================================================= ==========
``cg_job``            base graph, Qm, layers, RV, limited buffer, HARQ use,    9
                      normalization, early termination, base graph by RV, RV
                      by limited buffer
``cg_block``          base graph by lifting-size set, base graph by C,          2
                      smallest Zc on each base graph, limited buffer at RV 3
                      wrapping (19 hits)
``cg_outcome``        early pass, pass and failure at the limit, by             9
                      normalization, aborted
``cg_pack_slot``      lane slot 0 to 7 by early stop, limit and abort           1
``cg_pack_open``      pack of 1, 2, 4 and 8 slots                               242
``cg_pack_close``     every close reason                                        53
``cg_status``         pass and fail by plain, combined and restarted            2
``cg_error``          every error kind                                          2
``cg_abort``          found (48 hits) and missed (12 hits)                      12
``cg_retx_behind_wb`` retransmission read behind a write-back in flight         36
``cg_abort_invalid``  slot INVALID after an abort in a core                     22
``cg_repetition``     one, two and three cycles apart                           296
``cg_shift_modulo``   Zc = 2, 3 to 7 and above, on each base graph              15435
``cg_harq_store``     first group of a block by format and scale                1
``cg_harq_straddle``  6-bit group across two beats, by which of them failed    1
``cg_harq_restart``   restart for a changed format and for a changed scale      2
===================== ======================================================= ==========

An earlier run failed on bins that were not hit, each mended as follows.

================================== =========================================================
Bin                                Reason, and what reaches it now
================================== =========================================================
``cg_block`` smallest Zc on base   no top-level test sent a base graph 1 job of A = 24,
graph 1 (Zc = 2)                   the only one that segments to Zc = 2, and
                                   ``test_bg1_smallest_lifting`` now does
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

Encoder
-------

The encoder (``bt_enc_top``) is measured in the same run as the decoder. Its data come from
the unit benches ``dv/unit/enc_csr``, ``enc_jobq``, ``enc_seg``, ``enc_ldpc``, ``enc_rm`` and
``enc_out`` and from the top-level tests in ``dv/enc``, whose build compiles
``rtl/bt_enc_top.f`` with ``dv/coverage/tb_cover_enc.sv`` bound into ``bt_enc_top``. The
units ``enc_csr`` to ``enc_out`` and ``enc_hand`` are the files of ``rtl/enc``. The encoder
also compiles shared files of ``rtl/csr``, ``rtl/jobq``, ``rtl/out``, ``rtl/ingest`` and
``rtl/common``, which are counted in those units with the decoder's runs, as described
under Measurement. ``bt_enc_top`` holds instances, continuous assignments and port checks,
so its unit ``enc_top`` has no points once its property declaration is excluded.

Encoder results
~~~~~~~~~~~~~~~

The encoder's units are given in the table under Results, from the same run, and the shared
units that it compiles are counted there with the decoder's runs. In an earlier run
``bt_enc_out.sv`` reached its held flush (now the else arm of line 166) only with
``test_flush_held``, a unit test in which the write channel stalls in 90% of cycles.

Encoder exclusions
~~~~~~~~~~~~~~~~~~

================================== =========================================================
Excluded                           Reason
================================== =========================================================
``bt_enc_rm_pack.sv`` ``row_bits`` constant function, evaluated by the compiler at
                                   elaboration and never at run time
``bt_enc_rm_setup.sv`` default arm the eight named states fill the three-bit encoding and each
of the state case                  has its own arm
``bt_enc_ldpc.sv``,                every named state has its own arm and reset loads a named
``bt_enc_seg.sv`` default arm of   state, so the default arm cannot be reached after reset
the state case
``bt_enc_top.sv``                  property declaration of the port checks, which Verilator
``held_until_ready``               counts as lines although an assertion adds no points
================================== =========================================================

The default arm of the state case in ``bt_enc_out.sv`` is not excluded, because the
top-level runs reach it before reset. Those above were not reached in any run, before reset
or after it, and a seed that reaches one fails the run, as for the decoder.

Encoder uncovered code
~~~~~~~~~~~~~~~~~~~~~~

Of the encoder's own files only ``bt_enc_ldpc.sv`` has lines and branches that no run
reached, the arms of lines 215 and 222 listed under Uncovered code. Both are stalls of the
step issue, and neither is excluded. Neither the LDPC unit bench, which runs every
lifting size of both graphs with random periods without a free buffer, nor the top-level
tests at ``Zc = 384`` reached them. The first cannot happen at the built step lists, as
shown under Uncovered code, and no assertion states this yet. For the second it is not
known whether the packer can fall four columns behind, so it needs a directed case or an
assertion that it cannot. ``bt_shift_mod.sv`` (unit ``common``), which the LDPC encoder
uses, misses the else arm of line 40, which cannot be reached at the built width.

Encoder cover points
~~~~~~~~~~~~~~~~~~~~

The covers are defined in ``dv/coverage/tb_cover_enc.sv``. Jobs are sampled as the
segmenter takes them (``job_valid`` and ``job_ready``), and those with ``desc_err`` count
only for ``cov_enc_err_desc_field``. An abort is placed in a stage by the job identifier
that the stage holds in the cycle in which the job's ``aborted`` flag is set: the
segmenter's job while it is not idle, the LDPC encoder's block while it is not idle, the
block that rate matching runs, or the job open in the output unit. A job can be held by
several stages at once and then counts for each. An abort counts as queued when the job's
read was issued and the segmenter has not yet taken it.

``cg_enc_lifting`` has a bin for each of the 51 lifting sizes on base graph 1 and for the
44 that base graph 2 reaches. A transport block is a whole number of bytes, so K' is a
multiple of 8 from 40 up. Base graph 2 then takes Kb = 6 up to K' = 192, which gives
Zc = 7 at the smallest and never 9 (K' from 49 to 54) or 13 (K' from 73 to 78). Sizes 2 to 6
on base graph 2 are reached by the LDPC unit bench, which is not sampled.

The top-level tests hit every bin of ``cg_enc_lifting`` and every cover property in the
run above. The counts are listed below, the lifting sizes by their least count.

================================= ======= ==================================== =======
Cover                             Hits    Cover                                Hits
================================= ======= ==================================== =======
``cg_enc_lifting`` (95 bins)      1 least ``cov_enc_repetition``               38
``cov_enc_bg1_one_block``         98      ``cov_enc_limited_buffer``           27
``cov_enc_bg1_blocks``            53      ``cov_enc_qm6``                      38
``cov_enc_bg2_one_block``         219     ``cov_enc_e_not_bytes``              98
``cov_enc_bg2_blocks``            11      ``cov_enc_g_not_bytes``              94
``cov_enc_crc16_largest``         5       ``cov_enc_abort_queued``             2
``cov_enc_crc24a_smallest``       4       ``cov_enc_abort_seg``                6
``cov_enc_bg2_kb6``               31      ``cov_enc_abort_ldpc``               6
``cov_enc_bg2_kb8``               42      ``cov_enc_abort_rm``                 2
``cov_enc_bg2_kb9``               6       ``cov_enc_abort_out``                5
``cov_enc_bg2_kb10``              151     ``cov_enc_err_desc_field``           16
``cov_enc_bg2_short_after_wide``  31      ``cov_enc_err_desc_read``            2
``cov_enc_rv3_wrap_filler``       33      ``cov_enc_err_tb_read``              5
``cov_enc_err_out_write``         1       ``cov_enc_err_header_write``         1
``cov_enc_err_head_write``        1       ``cov_enc_err_doorbell``             3
``cov_enc_err_apb``               32
================================= ======= ==================================== =======

Six covers rest on one or two hits: the descriptor read error, the output, header and head
write errors, and the aborts in the queue and in rate matching. A change in the timing of
the tests that hit them can lose them, which the run then reports.

Not measured
------------

Toggle, expression and state-machine coverage are not measured. The full-width decoder
bench and the long top-level runs are left out as described under Runs. The figures hold
for the seeds that the benches fix, and code that only another parameter set elaborates
is not counted.
