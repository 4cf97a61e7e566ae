Implementation
==============

The block is synthesized unit by unit for the ASAP7 PDK of the reference flow, with RVT
cells at the slow corner and one clock of 2,500 ps (400 MHz). Every RAM array above 4,096
bits is built from the platform's ``fakeram`` and ``fakeregfile`` macros, which synthesis
takes from their Liberty files. Each netlist is timed at the slow and the fast corner. The
netlist of every unit is proved equal to its RTL by the equivalence checker, and those of
the smaller units are placed and routed with their macros. The whole top is synthesized
once, with the cores kept as modules, to time the paths between units. The tools that run each step are listed in
``tools/README.rst``.

Every figure below comes from the make target named with it, run on the RTL as it stands.
The targets write their reports under ``build/``.

Corners and clock
-----------------

======= ========================== ======= ====== =========================================
Corner  Liberty (NLDM, RVT)        Supply  Temp.  Used for
======= ========================== ======= ====== =========================================
WC      ``asap7sc7p5t_*_RVT_SS``   0.63 V  100 °C synthesis, setup and hold
BC      ``asap7sc7p5t_*_RVT_FF``   0.77 V  25 °C  setup and hold
======= ========================== ======= ====== =========================================

The macros have one Liberty corner each, which is read at both corners.

The clock ``core_clk`` is created on ``i_clk`` with a period of 2,500 ps. The setup
uncertainty is 75 ps and the hold uncertainty 10 ps. Before clock tree synthesis the clock
is ideal with a transition of 20 ps. The cells that the platform bars (``*x1p*``, ``*xp*``,
scan and clock-gate cells) are not used.

Constraints
-----------

``syn/bt_top.sdc`` serves the top and every unit, in synthesis and in layout. All times are
in picoseconds.

============================ ========= ========= ==============================================
Ports                        Max       Min       Notes
============================ ========= ========= ==============================================
inputs except clock, reset   1,000     35        driven by ``BUFx2_ASAP7_75t_R``
outputs                      1,000     -25       4 fF load
``i_rst_n``                  1,000     35        from clock tree synthesis on, see below
============================ ========= ========= ==============================================

Logic outside a unit may take 40 % of the period at each port, so a path from an input
straight to an output has 20 % (500 ps less the uncertainty). Two units joined at a port may
together need up to 120 % of the period, so paths across units are judged only in the run of
the whole top. The minimum delays are chosen so that an output that meets its own hold check
never breaks the hold assumption of the input that it drives.

There is one timing exception. ``i_rst_n`` has no input delay in synthesis and up to
placement, because the reset net reaches every register with a reset and has no buffers
until placement, which makes its timing meaningless before then. The layout hook
``syn/cts_reset.tcl`` gives it the budget of the data inputs before clock tree synthesis,
and the constraints written from then on keep it. There are no false paths and no multicycle
paths.

Synthesis settings
------------------

The RAM wrappers are built as they are, so each large array becomes its macros and the
wrapper's own registers (the registered write, the forwarding word and the read row). The
macro models in ``rtl/macros`` are read with the sources, and synthesis puts the Liberty cell
in place of every module that has a cell's name. Registers keep the polarity of the RTL, so
that the equivalence checker can pair them.

Synthesis builds the buffer tree of every net that reaches 16 or more data pins of
registers and macros, such as the read address or read enable that a RAM wrapper gives to
each of its macros. The netlist that layout receives is therefore timed with these trees.
``bt_harq`` is built without them, because they cost its estimate 12 ps on the input path
from ``i_blk`` to ``o_blk_ready`` and its netlist meets timing without them. No register is
copied.

``SYNTH_RAMS=boxes`` leaves the wrappers as black boxes and ``SYNTH_RAMS=mock`` cuts each
large array to one word. Neither mode is used for the figures below.

Timing figures
--------------

Each unit is given four setup figures and two hold figures.

========== ===================================================================================
Figure     Meaning
========== ===================================================================================
estimate   the synthesis estimate of the laid-out unit: wires of a rough placement, clock
           tree, port buffers and the buffering of long nets
unrepaired the netlist with ideal clocks and wire loads by fan-out, with the buffer trees of
           synthesis and before any repair
WC setup   the netlist at the slow corner with pin loads only and no buffering beyond that of
           synthesis
BC setup   the same at the fast corner
hold       the netlist at each corner with ideal clocks and pin loads only
========== ===================================================================================

A unit meets its synthesis target when both the estimate and the WC setup slack are zero or
more. Hold is repaired and judged after clock tree synthesis, so the hold figures of the
netlist are listed only.

Results
-------

Measured by ``make synth`` (each unit also by ``make synth-<unit>``). Cells and area
include the macros. Slacks are in picoseconds and areas in square micrometres.

========= ======= ========= ======= ====== ======== ======== ========== ======== ======== ======= ======= ======
Unit      Cells   Registers Area    Macros Macro    Estimate Unrepaired WC setup BC setup WC hold BC hold Target
                                           area
========= ======= ========= ======= ====== ======== ======== ========== ======== ======== ======= ======= ======
bt_csr    8,800   1,659     1,160   0      0        278      243        357      394      33      16      met
bt_jobq   24,839  6,357     5,457   8      1,835    2        27         84       262      6       -4      met
bt_disp   1,134   61        108     0      0        0        39         82       256      36      17      met
bt_ingest 15,828  4,340     6,836   16     4,403    220      105        444      1,082    6       12      met
bt_rrec   66,784  16,814    36,273  96     26,418   140      -14        524      1,110    36      19      met
bt_harq   53,577  13,175    19,818  44     12,108   7        -15        130      284      -6      -15     met
bt_out    53,477  13,808    14,618  25     6,650    15       154        183      304      28      -5      met
bt_load   72,303  18,085    76,873  24     66,045   236      155        361      395      11      15      met
bt_chk    17,637  4,002     3,968   6      1,376    51       105        193      314      7       -2      met
bt_dec    511,815 107,085   125,777 212    51,735   26       397        851      1,223    6       -5      met
bt_core   606,767 128,863   207,080 242    119,157  121      146        442      950      6       -5      met
========= ======= ========= ======= ====== ======== ======== ========== ======== ======== ======= ======= ======

The rows of ``bt_dec`` and ``bt_core`` were measured again after the decoder's pass results
were moved to clear at promotion (``make synth-dec``, ``make synth-core``), and their worst
paths below are those of the run before it.

``bt_core`` holds one ``bt_load``, ``bt_dec`` and ``bt_chk``, at ``LANES`` = 384. The
register counts include the wrappers' own registers, most of them the registered write and
the forwarding word of each ``bt_ram_1r1w``.

Every unit meets its target. Before synthesis built the buffer trees, ``make synth`` gave
WC setup figures of -1,502 ps for ``bt_out``, -3,298 ps for ``bt_dec`` and -3,672 ps for
``bt_core``, each set by one unbuffered net. In ``bt_out`` it was the read address of the reorder buffer, an adder output that
drives the address pins of its 20 macros and the compare of the registered write. In
``bt_dec`` it was the read enable after ``u_dsched.u_issue.o_read_valid``, which drives
the 138 macro read enables of the decoder's stores.

Worst paths
-----------

The table gives the worst endpoint of the leading blocks by the unrepaired figure, as listed
in ``build/syn/<unit>/paths.rpt`` by ``make synth``. Depth counts the cells after the
launching register or port.

========= ============================================= ============================================= ===== =====
Unit      Start                                         End                                           Depth Slack
========= ============================================= ============================================= ===== =====
bt_harq   ``i_blk``                                     ``alloc_end_r``                               30    -15
bt_rrec   ``u_place.active_r``                          ``u_place.cursor_r``                          26    -14
bt_jobq   ``i_job_free_id``                             ``o_abort_valid``                             9     27
bt_harq   ``i_blk``                                     ``o_blk_ready``                               6     63
bt_jobq   ``u_sched.now_r``                             ``u_sched.wait_r``                            34    106
bt_out    ``i_rob_valid``                               ``o_rob_ready``                               4     154
bt_core   ``i_wbrd_start_buffer``                       ``u_load.u_readout.gap_r``                    21    178
bt_dec    ``u_dsched.u_front.read_ptr_r``               ``u_dsched.u_issue.pool_meta_r``              14    403
========= ============================================= ============================================= ===== =====

The two paths below zero are logic of 26 to 30 cells that the estimate meets (``bt_harq``
by 7 ps, ``bt_rrec`` by 140 ps). In ``bt_harq`` the end of the hazard range is summed from
the block's fields before ``alloc_end_r``, and in ``bt_rrec_place`` the active flag chooses
between the advanced start cursor and the advanced running cursor before ``cursor_r``. The paths from ports to outputs have 20 % of the period.
In the decoder the worst path is now the scheduler's pool bookkeeping, and the lane logic
follows at 499 ps.

Memories
--------

Every RAM instance holds more than 4,096 bits, so each is built from macros. A one-port
wrapper takes ``fakeram`` macros and a 1R1W wrapper ``fakeregfile`` macros, of the shape
that needs the fewest macros (``rams.rst``). Fill is the share of the macro bits that the
array uses. ``make synth`` lists each instance in ``build/syn/<unit>/rams.txt`` and fails
if the macros in the netlist differ from this rule.

========= ============================================ ===== ===== ===== ======= ================================ ====
Unit      Instance                                     Ports Depth Width Bits    Macros                           Fill
========= ============================================ ===== ===== ===== ======= ================================ ====
bt_dec    ``u_dpath.u_app_ram``                        1R1W  68    3,072 208,896 48 x ``fakeregfile_128x64``      53 %
bt_dec    ``u_dpath.u_row_ram``                        1R1W  46    5,760 264,960 90 x ``fakeregfile_64x64``       72 %
bt_dec    ``u_dpath.u_sign_ram``                       1R1W  316   384   121,344 18 x ``fakeregfile_128x64``      82 %
bt_dec    ``u_dpath.u_pool_ram``                       1R1W  38    3,456 131,328 54 x ``fakeregfile_64x64``       59 %
bt_dec    ``u_dsched.u_shift_table``                   1R1W  80    72    5,760   2 x ``fakeregfile_128x64``       35 %
bt_load   ``g_buffer[0..1].u_ram``                     1RW   66    3,072 202,752 12 x ``fakeram7_256x256`` each   26 %
bt_chk    ``u_banks``                                  1R1W  44    384   16,896  6 x ``fakeregfile_64x64``        69 %
bt_rrec   ``g_bank[0..1].u_bank.g_buffer[0..1].u_ram`` 1R1W  396   384   152,064 24 x ``fakeregfile_128x64`` each 77 %
bt_ingest ``u_stream.u_buffer``                        1R1W  512   256   131,072 16 x ``fakeregfile_128x64``      100 %
bt_harq   ``slots.slot_ram``                           1R1W  256   183   46,848  6 x ``fakeregfile_128x64``       95 %
bt_harq   ``slots.view_ram``                           1R1W  256   31    7,936   2 x ``fakeregfile_128x64``       48 %
bt_harq   ``reads.land_ram``                           1R1W  512   513   262,656 36 x ``fakeregfile_128x64``      89 %
bt_out    ``rob.ram``                                  1R1W  528   256   135,168 20 x ``fakeregfile_128x64``      82 %
bt_out    ``burst_former.wdata_fifo.u_ram``            1R1W  64    289   18,496  5 x ``fakeregfile_64x64``        90 %
bt_jobq   ``u_sched.u_jobs``                           1R1W  16    464   7,424   8 x ``fakeregfile_64x64``        23 %
========= ============================================ ===== ===== ===== ======= ================================ ====

A core holds 242 macros (119,157 µm²), so the four cores hold 968. The front end and the
output hold 189 more (``bt_jobq`` 8, ``bt_ingest`` 16, ``bt_rrec`` 96, ``bt_harq`` 44,
``bt_out`` 25), 1,157 in all. The two read-out buffers of ``bt_load`` use a quarter of
their macros' words, yet they hold 55 % of a core's macro area, because the one-port shape
with the fewest macros for 3,072 bits is 256 words deep.

Whole top
---------

``make synth-top`` synthesizes ``bt_top`` once, with each core kept as a module of its own
(the four differ in ``CORE_ID``), and times the netlist at both corners. It is the only run
that times the paths between units.

================================= ==========================
Figure                            ``make synth-top``
================================= ==========================
cells, macros included            2,626,346
registers                         570,906
area (µm²)                        914,122
macros                            1,157
macro area (µm²)                  528,041
estimate (ps)                     6
unrepaired (ps)                   -141
WC setup (ps)                     21
BC setup (ps)                     963
WC hold (ps)                      6
BC hold (ps)                      -7
synthesis time, peak memory       902 s of CPU, 6.1 GB (earlier run)
================================= ==========================

The top meets its target, by 6 ps on the estimate and 21 ps on the WC setup figure. These
are the figures of the final RTL. The worst unrepaired path (-141 ps, wire loads by fan-out)
runs from the header unit's done queue (``u_out.hdr.done_fifo.write_ptr_r``) to the next
block register of a core's decoder control (``u_dec.u_dsched.u_ctrl.next_blk_r``). In the
run before the decoder's pass-result change, the worst path by both netlist figures ran
from ``u_harq.writes.eng_entry_r`` to the read-out gap counter (``u_load.u_readout.gap_r``)
of every core, with 3 ps of WC setup slack and -1,101 ps unrepaired, because two inverters
on it drive their whole fan-out without a buffer tree. Layout must buffer such nets, and
the table below is that of the earlier run.

The table gives the worst path between each pair of units, by the unrepaired figure, from
``build/syn/top/endpoints.rpt``. Paths that start at a port of the top take the 40 % of the
period that the constraints give a port, so they are judged against the same budget as the
units.

==================================== ================================================== =========
Start                                End                                                Slack
==================================== ================================================== =========
``u_harq.writes.eng_entry_r``        ``g_core[1].u_core`` ``u_load.u_readout.gap_r``    -1,101
``u_out.hdr.done_fifo.write_ptr_r``  ``u_harq.before_stage_r``                          48
``u_out.hdr.done_fifo.write_ptr_r``  ``u_jobq.u_emit.last_r``                           61
``u_out.hdr.done_fifo.write_ptr_r``  ``u_ingest.u_issue.u_commands`` storage            87
``u_out.hdr.done_fifo.write_ptr_r``  ``u_rrec.u_blk_queue`` storage                     111
``u_out.hdr.done_fifo.write_ptr_r``  ``g_core[3].u_core`` ``u_cmd`` storage             168
``u_out.hdr.done_fifo.write_ptr_r``  ``u_disp.used_r``                                  179
``u_out.wr.tag_fifo.read_ptr_r``     ``u_csr.g_ring[0].ring_regs.counted_r``            304
any core                             ``u_csr.count.busy_r``                             808
==================================== ================================================== =========

The paths from ``bt_harq`` to cores 0, 2 and 3 are as late as that to core 1, within 57 ps.

``bt_out_wr`` registers the write response at the port (``i_sys_bvalid`` and
``bready_r``), so the job free, the abort lookup in ``bt_jobq`` and the flush of that job in
every unit start at a register of ``bt_out``. The latest of these paths starts at the head
of the header's done FIFO, which gives the freed job identifier. The job free and the
completion count come one cycle after the response, and no rule of the interface chapter
depends on that cycle.

The netlist timing of the top (``build/syn/top/sta_wc_crossings.rpt``) lists the pairs of
units among its 20,000 worst setup paths. By pin loads alone, ``bt_harq`` to the cores has
3 to 21 ps at the slow corner. The ports of the top to ``bt_csr``, ``bt_harq`` and
``bt_out`` and the paths from ``bt_out`` to ``bt_harq`` and ``bt_ingest`` follow with 480 to
674 ps.

Equivalence
-----------

``make equiv`` proves each unit's netlist equal to its RTL. The netlist is synthesized again
with its inner stages, which guide the search, and is byte for byte that of ``make synth``.
The reference is the RTL read as written, with the macros as black boxes, so the macros are
compared at their pins. ``make equiv-routed`` does the same for the routed netlist of each
unit that ``make pnr`` lays out.

The registers are compared as free registers, not one to one. The check is one-way: every
behaviour of the netlist from power-up must be one that the RTL can show from some power-up
state. A one-to-one pairing of the registers was tried on ``bt_chk`` and gave no answer,
because synthesis merges or removes some registers. There is one clock, so no crossing is
checked. Only a proof counts as a pass, and a run that ends without a verdict within its
budget (``EQUIV_WALL``, 3,600 s unless a row says otherwise) is listed as undecided.

An unknown value in the RTL normally has to be matched by the netlist whatever it holds. The
RTL of ``bt_harq`` and ``bt_rrec`` indexes an array with an index wider than the array in
one place each (the slot bitmap in ``rtl/harq/bt_harq_slot.sv``, line 114, and the written
flags in ``rtl/rrec/bt_rrec_bank.sv``, line 148). Assertions keep the index in range wherever
the value read is used, but the checker does not take them. An index past the end gives an
unknown in simulation and any value in the netlist, so for these two units an unknown of the RTL may stand for whatever value the
netlist gives (``EQUIV_X_UNITS``). Under the normal rule ``bt_harq`` was left with one open
point, the combine bit of the slot result register, which is loaded from that read.

``bt_harq`` and ``bt_rrec`` gave no answer from power-up, because their netlists may start
in states that the RTL lacks (a register without a reset that synthesis took for a constant,
for example). They are checked from reset instead, with ``i_rst_n`` low for two cycles,
which proves equality of every behaviour after a reset. Both are proved in this way. Before
the unknowns were given that freedom, a job that let the registers that the reset leaves
unset take any value chosen after reset (``EQUIV_UNSET=chosen_after_reset``) gave no answer
for ``bt_harq`` either.

========= ======= ======================== ======== ===============
Unit      Cells   Netlist                  Time     Result
========= ======= ======================== ======== ===============
bt_disp   1,134   synthesized              5 s      equivalent
bt_csr    8,800   synthesized              26 s     equivalent
bt_chk    17,637  synthesized              156 s    equivalent
bt_jobq   24,839  synthesized              59 s     equivalent
bt_ingest 15,828  synthesized              30 s     equivalent
bt_harq   55,446  synthesized, no reset    1,813 s  no answer
bt_harq   55,446  synthesized, from reset  2,400 s  no answer
bt_harq   53,577  from reset, unset free   2,700 s  no answer
bt_harq   53,577  from reset, x as any     41 s     equivalent
bt_out    53,477  synthesized              109 s    equivalent
bt_load   72,303  synthesized              130 s    equivalent
bt_rrec   65,526  synthesized, no reset    2,419 s  no answer
bt_rrec   65,526  synthesized, from reset  1,800 s  no answer
bt_rrec   66,784  synthesized, from reset  2,400 s  no answer
bt_rrec   66,784  from reset, x as any     60 s     equivalent
bt_dec    511,815 synthesized              1,556 s  equivalent
bt_core   606,767 synthesized              1,450 s  equivalent
bt_csr    10,023  routed                   31 s     equivalent
bt_disp   1,289   routed                   9 s      equivalent
bt_jobq   34,387  routed                   86 s     equivalent
bt_chk    24,598  routed                   189 s    equivalent
========= ======= ======================== ======== ===============

Rows whose cell count is that of the results table were measured by ``make equiv`` (each
unit also by ``make equiv-run EQUIV_UNIT=<unit>``) on the netlists of ``make synth`` as it
stands. The other rows are of earlier netlists. The rows marked ``x as any`` and those of
``bt_dec`` and ``bt_core`` were measured by ``make equiv-run EQUIV_UNIT=<unit>`` alone, and
their times are the checker's own (with the synthesis of the guide, 80 s for ``bt_harq`` and
103 s for ``bt_rrec``).

``bt_dec`` and ``bt_core`` are proved from power-up under the normal rule, although their
findings also name unknowns. The checker took 1,556 s and a peak of 3,829 MB for ``bt_dec``,
and 1,450 s and 3,659 MB for ``bt_core``, with two threads. The guide of ``bt_core`` was synthesized by
``make synth-run`` with the settings of ``make equiv-run`` and then taken by ``make equiv-run
EQUIV_UNIT=core EQUIV_SYNTH=0``. Both netlists are byte for byte those of ``make synth-dec``
and ``make synth-core``, so all eleven unit netlists of ``make synth`` are proved,
``bt_harq`` and ``bt_rrec`` under the conditions above.

Gate-level runs
---------------

The netlists are simulated with the PDK's cell models, without their timing, and with the
macro models of ``rtl/macros``. Every register and macro word starts unknown.

``make gate-smoke`` runs ``test_smoke`` on the RTL top with one unit's netlist in place of
its RTL (``GATE_UNIT``, ``bt_chk`` by default), in every instance of that unit. With
``GATE_UNIT=top`` it runs on the netlist of ``make synth-top``. With ``GATE_UNIT=core`` the
netlist takes the place of the first core only and the other three stay RTL, because the
netlist is built for ``CORE_ID`` 0 and has no parameter. The simulator refused the four
instances for that reason. The build writes a copy of the top's source with this binding
into the run's folder, so ``rtl/`` is not changed.

The simulator holds far more memory for a netlist when cocotb is attached. The ``bt_core``
netlist alone took 0.81 GiB without cocotb and 5.6 GiB with it, and ran 2.9 ns of simulated
time a second. With cocotb neither the core nor the whole top fitted in 7 GiB, the memory
that these runs were allowed.

``make gate-replay`` therefore runs each test on the RTL top with cocotb and a recorder
bound into the bench, which writes every port of the bench 100 ps before each rising edge.
The gate-level design then takes the recorded inputs without cocotb, and every output bit
that the RTL run knew must have the same value at every sample. An unknown or a different
bit fails the run, as does a record that is not replayed to its end. The outputs carry all
that the bench reads (the register reads, the decoded bits and header written to memory, and
the interrupt), so equal outputs give the bench the same inputs and the test the same
result. The test's own checks do not run on the gates, but the assertions of the RTL units
around the core do, and any error fails the run. The one block of ``test_smoke`` is decoded
by core 0, which holds the gates, and in the two other tests of the table core 0 decodes one
block of four. Two planted faults were caught, each in a copy: a record with one output bit
flipped, and a netlist whose AND gate before ``o_done_valid`` was made an OR (24 port
samples differed and two assertions of the RTL failed).

=========== =============== ============ ============================= ===== ======= =========================
Netlist     Gates in        Cells        Test                          Time  Memory  Result
=========== =============== ============ ============================= ===== ======= =========================
``bt_chk``  4, one per core 70,296       ``test_smoke``                205 s 1.3 GiB passed, ``gate-smoke``
``bt_core`` core 0          606,767      ``test_smoke``                87 s  1.9 GiB passed, 2,964 samples,
                                                                                     ``gate-replay``
``bt_core`` core 0          606,767      ``test_bg1_smallest_lifting`` 65 s  2.0 GiB passed, 6,026 samples,
                                                                                     ``gate-replay``
``bt_core`` core 0          606,767      ``test_harq_multiblock``      77 s  2.0 GiB passed, 9,660 samples,
                                                                                     ``gate-replay``
``bt_core`` core 0          606,767      ``test_smoke``                62 s  7.7 GiB stopped at time 0,
                                                                                     ``gate-smoke``
``bt_core`` 4, one per core 606,767 each ``test_smoke``                8 s   0.9 GiB refused (no ``CORE_ID``),
                                                                                     ``gate-smoke``
``bt_top``  whole top       2,626,346    ``test_smoke``                60 s  6.7 GiB stopped before time 0,
                                                                                     ``gate-smoke``
``bt_top``  whole top       2,626,346    ``test_smoke``                80 s  7.9 GiB stopped in the build,
                                                                                     ``gate-replay``
=========== =============== ============ ============================= ===== ======= =========================

Each row ran with ``GATE_UNIT`` set to the unit (``make gate-replay GATE_UNIT=core``, for
example). A stopped run was ended when it passed 7 GiB, so it has no result. Times cover the
build and the run. The RTL run with cocotb that the replay needs took a further 36 s. The
whole top also stopped at 7.4 GiB with one build thread. The four-instance row was run
before ``GATE_FIRST_UNITS`` bound the core netlist to core 0 alone.

``make gate-reset`` holds each unit's netlist in reset for 16 cycles from unknown state,
with every input at 0, then releases it for 8 cycles and reads every output in the last
reset cycle and in each of the 8. A control output is one whose name holds ``valid``,
``ready``, ``irq``, ``busy`` or ``gnt``, or a one-bit output ending in ``_done``, ``_req``,
``_start``, ``_en``, ``_we`` or ``_re``. The run fails if any control output is unknown.
Payloads that a valid qualifies may stay unknown, and are listed.

Measured by ``make gate-reset`` (each unit also by ``make gate-reset-run GATE_UNIT=<unit>``).

========= ======= ======= ================ =============
Unit      Outputs Control Unknown control  Unknown other
========= ======= ======= ================ =============
bt_csr    21      5       0                2
bt_jobq   15      6       0                6
bt_disp   18      9       0                0
bt_ingest 18      6       0                7
bt_harq   45      16      0                17
bt_out    27      13      0                7
bt_load   7       4       0                3
bt_chk    10      5       0                5
bt_rrec   6       3       0                3
bt_dec    18      7       0                8
bt_core   18      8       0                8
bt_top    40      12      0                11
========= ======= ======= ================ =============

The row of ``bt_top`` is the netlist of ``make synth-top``, run by ``make gate-reset-run
GATE_UNIT=top``, which ``make gate-reset`` leaves out because it needs the top run first.

Layout
------

``make pnr`` lays out every unit that fits whole (``bt_csr``, ``bt_disp``, ``bt_jobq``,
``bt_ingest``, ``bt_rrec``, ``bt_harq``, ``bt_out``, ``bt_load`` and ``bt_chk``) with the
stock OpenROAD flow scripts, one at a time, from its netlist of ``make synth``.
``make pnr-run PNR_UNIT=<unit>`` lays out one, and ``PNR_UNIT=core`` lays out one
``bt_core`` with its macros. Every unit takes ``syn/config.mk`` and ``syn/bt_top.sdc``
(``CORNERS`` WC and BC, a core utilization of 45 %, 10 % for ``bt_disp``, whose die is sized
by its 1,303 ports, and 40 % for ``bt_core``). The macros are placed by the flow's macro
placer with a halo of 2 µm. Detailed routing stops after 20 passes, and a unit that has not
converged by then is reported with its violations. ``PNR_BUDGET`` (seconds) ends the long
steps of a run early, and the run then fails.

The routed design is then timed at both corners with the extracted parasitics
(``syn/layout_check.tcl``), and ``syn/layout_report.py`` reads the flow's reports. A
missing report or section fails the run. A layout is clean when every signal net with two
or more pins has wires, detailed routing reports no DRC violation, global routing ends with
no overflow and no edge over capacity, and no slack is negative.

A run that stopped before its end is timed by ``make pnr-stage PNR_UNIT=<unit>`` at its
last finished stage (global routing, clock tree, placement or floorplan), at both corners,
with the parasitics of global routing or, before it, of the placement
(``syn/stage_check.tcl``). Its figures are the best the run reached, and such a layout is
never counted as clean. The layouts of ``bt_rrec``, ``bt_harq``, ``bt_core`` and ``bt_dec`` and
the second attempt on ``bt_load`` were made from netlists of the RTL at commit ``d425fc9``.

========= ======= ====== ========= ======== ========== ======== ======== ======== ======== ================ ======== ===========
Unit      Cells   Macros Core area Overflow Router DRC WC setup BC setup WC hold  BC hold  Stage reached    Attempts Measured by
                         (µm²)              (passes)
========= ======= ====== ========= ======== ========== ======== ======== ======== ======== ================ ======== ===========
bt_csr    10,023  0      2,447     0        0          126      278      48       19       finished, clean  1        pnr-run
bt_disp   1,289   0      1,262     0        0          31       231      12       6        finished, clean  1        pnr-run
bt_jobq   34,387  8      12,040    0        0          63       256      64       11       finished, clean  1        pnr-run
bt_chk    24,598  6      8,839     11       0          168      303      45       12       finished         2        pnr-run
bt_load   128,589 24     172,800   267      0          268      388      44       12       finished         2        pnr-run
bt_rrec   105,409 96     81,694    35       7,349 (3)  455      871      30       0        detailed routing 1        pnr-stage
bt_harq   103,326 44     44,512    598      3,486 (9)  26       231      -27      -54      extraction       1        pnr-stage
bt_ingest -       -      -         -        615 (11)   -        -        -        -        detailed routing 2        pnr-run
bt_out    -       -      -         -        2,876 (9)  -        -        -        -        extraction       1        pnr-run
bt_core   870,687 242    522,582   2,485    -          64       650      38       0        global routing   1        pnr-stage
bt_dec    649,906 212    281,627   -        -          221      1,114    40       -3       placement        1        pnr-stage
========= ======= ====== ========= ======== ========== ======== ======== ======== ======== ================ ======== ===========

Cells are the standard cells, buffers and taps included, without fill. Slacks are in
picoseconds. Where the run stopped in detailed routing, the violations are those of the last
pass that ended, and the number of passes is in parentheses. Rows measured by ``pnr-stage``
give the timing after the repair of the last finished stage.

``bt_csr``, ``bt_disp`` and ``bt_jobq`` were laid out before detailed routing was limited
to 20 passes, and converged in 6 to 8.

``bt_chk`` ends global routing with 11 tracks of overflow on 11 edges, and 3 edges are still
over capacity after repair, all in one spot of the die. Detailed routing then finishes with
no violation, but the layout is not clean by the rule above. A second attempt at 35 %
utilization (``make pnr-run PNR_UNIT=chk`` with ``utilization_chk = 35``) left 12 tracks
and 6 edges, with setup slacks of 245 and 336 ps and hold slacks of 42 and 12 ps. The table
gives the first attempt, whose settings ``syn/config.mk`` holds.

``bt_load`` routes without a violation and meets timing at both corners, but global routing
ends with 267 tracks of overflow, and 219 edges are still over capacity after repair. Its
24 ``fakeram7_256x256`` macros each have 525 pins in one column on one edge. A second
attempt with a macro halo of 8 µm left more overflow (760 tracks, 703 edges after repair)
and was stopped at the start of detailed routing. Its timing after global routing was 267
and 383 ps of setup slack and 39 and 12 ps of hold slack (``make pnr-stage``). Of the edges
over capacity, 441 lie within 12 µm of a macro's pin column. The table gives the first
attempt, whose settings ``syn/config.mk`` holds.

Macros with pins beside their supply rails
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit with ``fakeregfile_128x64`` macros that reached detailed routing (``bt_ingest``,
``bt_rrec``, ``bt_harq`` and ``bt_out``) ends it with hundreds to thousands of violations at
those macros' pin columns, and ``bt_core`` holds 68 of them. The cause is in the macro's
LEF. Its M4 supply rails start 0.048 µm from the pin edge, so a signal pin ends 0.024 µm from a rail. M4 needs 0.072 µm beside metal
wider than 0.025 µm, and the rails are 0.096 µm wide. Of the 210 signal pins, 78 lie beside a
rail. A wire or via that lands on one of them in M4 breaks that spacing against the macro's
own rail unless its metal stays within the pin's outline, which leaves the router few legal
ways in. ``fakeregfile_64x64`` and ``fakeregfile_32x46`` start their rails 0.096 µm from the
pin edge, 0.072 µm from the pin, and route clean in ``bt_jobq`` and ``bt_chk``.
``fakeram7_256x256`` has the same rails as ``fakeregfile_128x64`` but an M4 obstruction over
its whole outline, and routes clean in ``bt_load``.

In ``bt_harq``, 3,201 of the 3,648 violations after 6 passes were of this kind (M4, against
a fixed shape, within 0.15 µm of a ``fakeregfile_128x64`` pin column), and in ``bt_rrec``
5,728 of 7,349 after 3 passes, with nearly all the rest on M5 and M6 at the same columns.
A larger halo (``bt_ingest``, second attempt) does not act on this spacing, and neither do
vias kept inside the pins, because the M4 enclosure of the platform's M4 to M5 via reaches
0.011 µm past the pin towards the rail. No setting of ``syn/config.mk`` changes the
geometry. The macro's abstract would have to keep its rails 0.072 µm from the pins, as the
other ``fakeregfile`` shapes do, and until then no layout that holds ``fakeregfile_128x64``
has routed clean here, which includes every core and the whole top.

======= =============== ================================ ===================================
Attempt Macro halo (µm) Detailed routing                 Stopped
======= =============== ================================ ===================================
1       2 x 2           615 violations after 11 passes   ``bt_ingest``, by hand, not converging
2       10 x 10         1,406 violations after 11 passes ``bt_ingest``, by hand, not converging
======= =============== ================================ ===================================

``bt_ingest`` was stopped in detailed routing twice, so it has no timing. ``bt_out`` was laid
out once. Detailed routing ended after 9 passes with 2,876 violations, and extraction then
refused the layout (362 faults), so it has no timing. Its 20 ``fakeregfile_128x64`` macros
hold the reorder buffer. It was not laid out a second time, because neither setting that
was open to it (a larger halo, or vias kept inside the pins) acts on the cause above.

``bt_rrec`` was stopped by hand after 3 passes, and ``bt_harq`` after 7 passes of its
first run, both to free memory for the core. The flow of ``bt_harq`` was then resumed from
its global routing. Detailed routing ended by itself after 9 passes with 3,486 violations,
525 shorts and 28 opens among them, nearly all at the ``fakeregfile_128x64`` pin columns,
and extraction refused the layout (534 faults). Neither unit has timing after detailed
routing, and both rows give the timing after global routing.

Both meet setup after global routing. ``bt_harq`` misses hold on its inputs by up to 54 ps
at BC. Its clock tree has a latency of about 235 ps at BC, and ``syn/bt_top.sdc`` gives the
inputs a minimum delay of 35 ps from the ideal clock edge, so repair has to pad every input
path by the tree's latency. Repair added 17,226 hold buffers and left 730 ends failing.

Core
~~~~

One ``bt_core`` was laid out once, with its 242 macros (24 ``fakeram7_256x256``, 68
``fakeregfile_128x64`` and 150 ``fakeregfile_64x64``, 121,245 µm² with the flow's count) and
606,282 cells from synthesis. At a core utilization of 40 % the die is 727 µm square
(528,615 µm²), and the standard cells fill 25 % of the core after placement. The run was
given a budget of 10,348 s (``PNR_BUDGET``), after which its long steps end.

============================== ========== ======= ======= ======== ========
Stage                          Wall time  Peak    Cells   Setup    Hold
                               (min)      (GB)            (ps)     (ps)
============================== ========== ======= ======= ======== ========
floorplan and its repair       8.3        3.8     620,739 13       -5
macro placement                7.0        2.4     -       -        -
taps and power grid            0.7        1.3     -       -        -
global placement and pins      27.7       5.5     817,495 103      -2
placement repair               3.7        3.7     819,242 244      -2
detailed placement             7.8        4.1     819,242 256      -3
clock tree and its repair      34.0       7.2     846,787 67       0
global routing and its repair  13.9       7.3     870,687 71       0
detailed routing, first pass   4, stopped 8.2     -       -        -
============================== ========== ======= ======= ======== ========

The times and memory are those of the flow's logs, on a machine shared with other jobs.
The slacks are the flow's own figures at the end of each stage, with ideal clocks before the
clock tree.

The core reached global routing. After the repair of that stage it meets setup and hold at
both corners by the parasitics of global routing (``make pnr-stage PNR_UNIT=core``). Global
routing ends with 2,485 tracks of overflow, and 2,280 edges are still over capacity after
repair. Of these, 879 lie within 12 µm of a ``fakeram7_256x256`` pin column and 457 within
12 µm of the other macros' pin columns. After clock tree synthesis, 7,535 ends missed hold
by up to 665 ps, and repair met hold with 31,259 buffers.

Detailed routing was stopped by hand four minutes into its first pass, with 8.2 GB in use
and growing by about 0.75 GB a minute, to keep the two layout runs under the 14 GB that the
machine allowed them. The run took 103 minutes from the floorplan to the end of global
routing, after 17 minutes of synthesis. A second attempt was not made, because the first
did not end early for a cause that a setting could change. Its 68 ``fakeregfile_128x64``
are expected to stop it in detailed routing, as above, and its overflow is of the same kind as that
of ``bt_load``.

``bt_dec`` (511,567 cells from synthesis and 212 macros, 68 of them ``fakeregfile_128x64``)
was laid out once at 45 % utilization after the core run had ended. It was stopped by hand
19 minutes into the hold repair of its clock tree stage, in which 10,178 ends had missed
hold before repair, to leave time for this chapter. Its row gives the timing after placement with ideal clocks,
so its hold slacks say little.

The top around four cores needs the abstract of a finished core layout (LEF and Liberty),
and no core layout finished. The top was therefore not laid out.

Not run
-------

- The gate-level runs, the layouts and the equivalence runs of routed netlists above were
  made from the netlists of ``make synth`` before synthesis built the buffer trees and
  before ``bt_out`` registered its write response. They have not been repeated.
- ``bt_dec`` was laid out only as far as placement. The whole top was not laid out, because
  no core layout finished.
- ``bt_dec`` and ``bt_core`` have no equivalence run, for lack of time. A decoder has
  512,631 cells, and the units of 50,000 to 70,000 cells took 2 to 30 minutes each, so the
  decoder may have to be proved in parts, each kept module of a hierarchical netlist alone.
- ``test_smoke`` has not run on the netlist of the whole top or of a core. Only ``bt_chk``
  ran as gates inside the RTL top.
- ``make pnr`` has not run through all its units in one go. The figures in the layout
  table come from ``make pnr-run`` and ``make pnr-stage`` of each unit.
- ``make equiv-routed`` has run only on the units whose layout finished (``bt_csr``,
  ``bt_disp``, ``bt_jobq`` and ``bt_chk``).
- The RTL top does not build in the team's Verilator test flow on this branch, because
  ``rtl/bt_top.f`` does not list the macro wrappers (``bt_ram_macro_1rw``,
  ``bt_ram_macro_1r1w``) and the macro models of ``rtl/macros``. The gate-level targets add
  them to their own file lists.

