Implementation
==============

The block is synthesized unit by unit for the ASAP7 PDK of the reference flow, with RVT
cells at the slow corner and one clock of 2,500 ps (400 MHz). Every RAM array above 4,096
bits is built from the platform's ``fakeram`` and ``fakeregfile`` macros, which synthesis
takes from their Liberty files. Each netlist is timed at the slow and the fast corner. The
netlist of every unit is checked against its RTL by the equivalence checker, and those of
the smaller units are placed and routed with their macros. The whole top is synthesized
once, with the cores kept as modules, to time the paths between units. The tools that run
each step are listed in ``tools/README.rst``.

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

The port delays count from the clock at the register on the far side of the port. While the
clock is ideal, in synthesis and up to placement, that is the ideal clock edge. From clock
tree synthesis on, the layout hook ``syn/cts_ports.tcl`` reads the SDC again with
``port_reference`` set to the clock pin of one flip-flop of the unit, and every port delay
then counts from the clock's arrival at that pin (``-reference_pin``), at each corner. The
top's clock tree brings the clock to the registers of every unit at one time, so the
register that drives or receives a port is clocked when this unit's registers are, one tree
latency after the clock port. The port share of 40 % and the period stay as they are. The
latency depends on the die and the corner. The clock tree step gives 315 to 340 ps at WC in
``bt_harq`` and 547 to 577 ps in ``bt_load`` (``make pnr-run``), and it is shorter at BC, so
a fixed source latency on a virtual clock would be wrong at one corner or the other. With
the delays counted from the ideal edge after the clock tree as well, as in the release, hold
repair padded every input path by the whole latency. The clock tree stage then added 14,353
hold buffers in ``bt_harq``, where repair reached its limit, and 15,919 in ``bt_load``, most
of them on input paths. With the delays taken from a register, it found no hold violation in
either.

There is one timing exception. ``i_rst_n`` has no input delay in synthesis and up to
placement, because the reset net reaches every register with a reset and has no buffers
until placement, which makes its timing meaningless before then. ``syn/cts_ports.tcl`` gives
it the budget of the data inputs, from the same reference, before clock tree synthesis, and
the constraints written from then on keep it. There are no false paths and no multicycle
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
more. The units that were changed for compressed storage (``bt_csr``, ``bt_jobq`` and
``bt_harq``) must also keep 125 ps on the estimate and on the unrepaired figure. Hold is
repaired and judged after clock tree synthesis, so the hold figures of the netlist are listed
only.

Results
-------

``make synth`` ran through every unit of both blocks in one go on a clean checkout, one unit
at a time, and every unit met its target. The table gives its figures, except for
``bt_disp``, whose done lookup changed once more after that run and which was synthesized
again alone (``make synth-disp``). Cells and area include the macros. Slacks are in
picoseconds and areas in square micrometres.

============ ======= ========= ======= ====== ====== ======== ========== ======== ======== ======= ======= ======
Unit         Cells   Registers Area    Macros Macro  Estimate Unrepaired WC setup BC setup WC hold BC hold Target
                                              area
============ ======= ========= ======= ====== ====== ======== ========== ======== ======== ======= ======= ======
bt_csr       9,448   1,882     1,318   0      0      277      243        357      394      29      16      met
bt_jobq      45,225  10,515    8,227   8      1,835  38       77         137      288      6       -4      met
bt_disp      8,861   1,467     1,155   0      0      12       -141       61       256      34      17      met
bt_ingest    15,839  4,340     6,838   16     4,403  203      122        435      1,140    6       12      met
bt_rrec      66,835  16,814    36,279  96     26,418 332      85         543      1,106    36      19      met
bt_harq      160,384 36,274    34,810  44     12,108 3        -140       276      352      -6      -15     met
bt_out       55,952  14,454    16,856  32     8,439  1        112        147      286      28      -5      met
bt_load      87,515  18,488    45,837  96     33,023 15       355        361      395      8       13      met
bt_chk       79,887  21,304    11,824  0      0      37       -191       133      350      34      15      met
bt_dec       531,675 111,355   132,428 227    55,588 16       126        590      1,046    22      -5      met
bt_core      708,777 153,815   191,752 323    88,611 14       118        571      1,094    32      -5      met
bt_core_pack 10,436  2,667     1,462   0      0      2        51         114      281      33      16      met
bt_bg_rom    3,876   90        404     0      0      55       99         142      289      36      16      met
bt_enc_csr   7,218   1,437     987     0      0      336      259        397      924      32      16      met
bt_enc_jobq  24,091  5,904     5,306   8      1,835  30       101        150      291      6       -4      met
bt_enc_seg   28,716  3,903     3,844   0      0      18       316        364      906      33      16      met
bt_enc_ldpc  49,008  8,678     8,180   6      1,376  83       -23        255      822      7       -4      met
bt_enc_rm    26,284  6,622     6,046   8      2,202  23       81         128      282      7       9       met
bt_enc_out   31,161  8,637     6,272   7      1,605  30       109        159      298      28      -4      met
============ ======= ========= ======= ====== ====== ======== ========== ======== ======== ======= ======= ======

``bt_core`` holds one ``bt_core_pack``, ``bt_load``, ``bt_dec`` and ``bt_chk``, at ``LANES`` =
384. The register counts include the wrappers' own registers, most of them the registered
write and the forwarding word of each ``bt_ram_1r1w``. The growth of ``bt_jobq``, ``bt_harq``
and ``bt_chk`` follows from the 64 job slots and the 64 hazard entries, and from the check
unit's hard-decision banks, which are eight arrays of 2,112 bits each and so are built of
flops (section Memories).

``bt_disp`` keeps, for every lane slot of each core's two buffers, its block's job and that
job's bit of the abort mask, so that a core's done reads 16 entries of its own core and no
longer looks up the 64-bit mask by job on its way to ``o_wb_cancel``. That path had fallen to
-2 ps by the estimate, and the unit now meets it by 12 ps. It costs 448 registers. Its
unrepaired figure is set by the overlap test of the head task's HARQ region
(``regions.overlap_r``). ``bt_enc_out`` keeps its header records in a RAM-backed queue,
because its 5,824 bits of flops had stopped synthesis at the memory limit of 4,096 bits. By
wire loads by fan-out (the unrepaired figure), ``bt_disp``, ``bt_harq``, ``bt_chk`` and
``bt_enc_ldpc`` fall below zero. The unit target does not include that figure (section
Timing figures).

Of the three units changed for compressed storage only ``bt_csr`` keeps the 125 ps that they
must (section Timing figures). ``bt_jobq`` and ``bt_harq`` miss it on both figures, as the
table gives from ``make synth-<unit>``. No constraint was relaxed to reach it.

========= ======== ========== ========
Unit      Estimate Unrepaired 125 ps
========= ======== ========== ========
bt_csr    277      243        met
bt_jobq   38       77         missed
bt_harq   3        -140       missed
========= ======== ========== ========

In ``bt_csr`` the estimate is set by the slot view from ``bt_harq`` on its way to PRDATA
(``i_slot_gen`` to ``o_apb_prdata``), and the unrepaired figure by a head write's response
(``i_hwb_done_valid``) on its way to a ring's completion count (``counted_r``), 20 cells
deep. A new completion reaches the count only through a register. In
``bt_jobq`` the ring read outputs leave from registers, and the path from the ring tails to
them keeps 538 ps by wire loads. The estimate is set by the abort answer, in which the returned
identifier (``i_job_free_id``) is compared with the lowest matched identifiers to choose the
one named, a path from ``i_hdr_issue_job`` to ``o_abort_rsp_found`` straight from a port
to an output. The unrepaired figure is set by the subtraction of the head wait in the
scheduler. In
``bt_harq`` both figures are set by the search for the two lowest free hazard entries, which
the allocation of the entries just found feeds back into (section Worst paths).

``bt_out`` meets its estimate by 1 ps, ``bt_core_pack`` by 2 ps and ``bt_harq`` by 3 ps.
Synthesis gives the same netlist for the same inputs, so these figures repeat run to run,
but any change of a unit's source draws its gates anew and can move them by 20 ps.

Worst paths
-----------

The first table gives the worst endpoint of the leading blocks by the unrepaired figure, as
listed in ``build/syn/<unit>/paths.rpt`` by ``make synth-<unit>``. Depth counts the cells
after the launching register or port. The rows are of earlier runs than the results table,
whose figures are those of the present RTL, and ``bt_disp``'s done lookup and ``bt_jobq``'s
abort answer have changed since.

========= ======================================================== ================================================ ===== =====
Unit      Start                                                    End                                              Depth Slack
========= ======================================================== ================================================ ===== =====
bt_chk    ``i_crc_req_valid``                                      ``u_unpack.gap_r``                               27    -191
bt_harq   ``first_entry_r``                                        ``first_entry_r``                                38    -166
bt_disp   ``i_task`` (HARQ address)                                ``regions.end_r``                                33    -136
bt_disp   ``i_task`` (HARQ address)                                ``o_out_blk_valid``                              11    -16
bt_rrec   ``u_place.active_r``                                     ``u_place.cursor_r``                             26    -14
bt_jobq   ``i_job_free_id``                                        ``o_abort_valid``                                7     41
bt_csr    ``i_hwb_done_valid``                                     ``g_ring[0].ring_regs.counted_r``                20    243
bt_jobq   ``u_sched.g_queue[2].u_queue.read_ptr_r``                ``u_sched.wait_high_r``                          37    58
bt_harq   ``invalid_pending_r``                                    ``slots.slot_ram.g_macros.hit_r``                31    77
bt_dec    ``u_dsched.u_ctrl.g_slot[0].u_slot.o_remaining``         ``u_dsched.u_ctrl.remaining_max_r``              43    126
bt_core   ``u_dec.u_dsched.u_ctrl.g_slot[0].u_slot.o_remaining``   ``u_dec.u_dsched.u_ctrl.remaining_max_r``        43    131
bt_load   ``i_done_ready``                                         ``o_blk_ready``                                  1     348
========= ======================================================== ================================================ ===== =====

The second table gives the paths that missed the estimate in those runs, from
``build/syn/<unit>/estimate.rpt``. None misses it on the present RTL. Cells count the logic after the port's driver.

========= ============================== ====================== ===== =====
Unit      Start                          End                    Cells Slack
========= ============================== ====================== ===== =====
bt_disp   ``i_task`` (job identifier)    ``o_task_ready``       9     -39
bt_disp   ``i_task`` (HARQ address)      ``o_core_blk_valid``   11    -39
========= ============================== ====================== ===== =====

The estimates of ``bt_chk`` and ``bt_harq`` (37 and 15 ps) meet every path
of the first table, and that of ``bt_disp`` gives ``regions.end_r`` 29 ps. In ``bt_chk`` the
crc request selects its lane slot's code record, and the column unpacker subtracts the
lifting size from the slot's length before ``gap_r``. In ``bt_harq`` the entries that an
allocation takes (``first_entry_r`` and ``second_entry_r``) are decoded, cleared from the 64
free bits, and the next two lowest free entries are found by borrow chains and encoded back
into the same registers. The estimate gives this search 15 ps, from ``alloc_valid_r`` to
``second_entry_r``, 43 cells deep. In ``bt_disp`` the end of the head's HARQ region is summed
over 35 bits from the port before ``regions.end_r`` and ``regions.head_end_r``. In the decoder
the worst path is now the packing control's maximum of the slots' remaining iterations. The
estimate of ``bt_load`` is set by the shift of a column's lane groups to the slot's first
group before the macros' write data, 93 ps, where the rotation before the bounded reads
left 34 ps.

Memories
--------

Every RAM instance above 4,096 bits is built from macros. A one-port wrapper takes
``fakeram`` macros and a 1R1W wrapper ``fakeregfile`` macros, of the shape that needs the
fewest macros (RAM wrappers chapter, section Tiling). Fill is the share of the macro bits
that the array uses. ``make synth`` lists each instance in ``build/syn/<unit>/rams.txt`` and
fails if the macros in the netlist differ from this rule. The rows of ``bt_out`` are those
of commit ``dd2c73a``, and those of ``bt_harq`` and ``bt_jobq`` of the commits of the
results table (section Results).

========= ================================================= ===== ===== ===== ======= ================================ ====
Unit      Instance                                          Ports Depth Width Bits    Macros                           Fill
========= ================================================= ===== ===== ===== ======= ================================ ====
bt_dec    ``u_dpath.g_app_bank[0..7].u_app_ram``            1R1W  68    384   26,112  6 x ``fakeregfile_128x64`` each  53 %
bt_dec    ``u_dpath.g_message_bank[0..7].u_row_ram``        1R1W  46    720   33,120  12 x ``fakeregfile_64x64`` each  67 %
bt_dec    ``u_dpath.g_message_bank[0..7].u_sign_ram``       1R1W  316   48    15,168  3 x ``fakeregfile_128x64`` each  62 %
bt_dec    ``u_dpath.u_pool_ram``                            1R1W  38    3,456 131,328 54 x ``fakeregfile_64x64``       59 %
bt_dec    ``u_dsched.u_shift_table``                        1R1W  632   48    30,336  5 x ``fakeregfile_128x64``       74 %
bt_load   ``g_buffer[0..1].g_bank[0..47].u_ram``            1RW   66    64    4,224   1 x ``fakeram7_128x64`` each     52 %
bt_chk    ``u_banks.g_group[0..7].u_ram``                   1R1W  44    48    2,112   flops                            -
bt_rrec   ``g_bank[0..1].u_bank.g_buffer[0..1].u_ram``      1R1W  396   384   152,064 24 x ``fakeregfile_128x64`` each 77 %
bt_ingest ``u_stream.u_buffer``                             1R1W  512   256   131,072 16 x ``fakeregfile_128x64``      100 %
bt_harq   ``slots.slot_ram``                                1R1W  256   190   48,640  6 x ``fakeregfile_128x64``       99 %
bt_harq   ``slots.view_ram``                                1R1W  256   38    9,728   2 x ``fakeregfile_128x64``       59 %
bt_harq   ``reads.land_ram``                                1R1W  512   513   262,656 36 x ``fakeregfile_128x64``      89 %
bt_out    ``rob.ram``                                       1R1W  640   256   163,840 20 x ``fakeregfile_128x64``      100 %
bt_out    ``g_ram_queue.blk_fifo.u_ram``                    1R1W  128   196   25,088  4 x ``fakeregfile_128x64``       77 %
bt_out    ``burst_former.wdata_fifo.u_ram``                 1R1W  64    289   18,496  5 x ``fakeregfile_64x64``        90 %
bt_out    ``hdr.rec_fifo.u_ram``                            1R1W  64    129   8,256   3 x ``fakeregfile_64x64``        67 %
bt_jobq   ``u_sched.u_jobs``                                1R1W  64    480   30,720  8 x ``fakeregfile_64x64``        94 %
========= ================================================= ===== ===== ===== ======= ================================ ====

A core holds 323 macros (88,611 µm²), so the four cores hold 1,292. ``bt_jobq``,
``bt_ingest``, ``bt_rrec``, ``bt_harq`` and ``bt_out`` hold 196 more (8, 16, 96, 44 and
32), 1,488 in all. Each read-out buffer of ``bt_load``
is now 48 banks of 64 bits, and each bank of 66 words takes one ``fakeram7_128x64``. The
96 macros take 33,023 µm², half the area of the 24 ``fakeram7_256x256`` of the unbanked
buffers (66,045 µm²). The hard-decision banks of ``bt_chk`` are built of flops, where one
array of 16,896 bits took 6 ``fakeregfile_64x64`` before.

Whole top
---------

``make synth-top`` synthesizes ``bt_top`` once, with each core kept as a module of its own
(the four differ in ``CORE_ID``), and times the netlist at both corners. It is the only run
that times the paths between units. Every signal between two units leaves a register of the
sending unit or passes a register slice or pipeline register of ``bt_top`` (Microarchitecture
chapter, section Unit boundaries), so a path that crosses units runs through the logic of
the receiving unit only.

================================= ==========================
Figure                            ``make synth-top``
================================= ==========================
cells, macros included            2,703,459
registers                         587,565
area (µm²)                        920,593
macros                            1,157
estimate (ps)                     -4.8
unrepaired (ps)                   -78.3
WC setup, BC setup, hold (ps)     not measured
synthesis time, peak memory       738 s of CPU, 3.3 GB
================================= ==========================

The top misses its target by 5 ps on the estimate and by 78 ps unrepaired. No failing path
runs through the logic of two units. The estimate fails on two paths into a core, where the
core's own logic after the port takes nearly the whole period: from the dispatch abort mask
(``u_disp.abort_r``), whose registers drive four cores and ``bt_harq``, to the abort-mask
input of core 3 (-4.8 ps), and from the ROM's valid register to core 0 (-0.8 ps). By wire
loads by fan-out the worst paths lie inside one unit or start at a port: in the scheduler of
``bt_jobq`` from ``now_r`` to ``wait_r`` (-78 ps) and from ``i_harq_arready`` to the
landing-space count ``u_harq.reads.free_r`` (-76 ps). With the same RTL for those two units
the run before the boundary change gave them +9 and +212 ps, so one run's unrepaired
figures move by up to 290 ps on paths the change did not touch. The timing of the netlist at
both corners was not run on this netlist.

Before the boundary change the top met its estimate by 6 ps and missed by 141 ps unrepaired,
on a path from the header unit's done queue (``u_out.hdr.done_fifo.write_ptr_r``) through
the abort lookup of ``bt_jobq`` to the next-block register of a core's decoder control.

A second attempt changed the RTL at every path that had failed in any run: the scheduler
took its time for the waits together with the head stamps, ``bt_harq_read`` formed both
landing counts ahead of the address handshake, ``bt_out_wr`` formed the head-write and
header readies from their own picks, each core registered its abort and ROM inputs, the
top registered the HARQ read address and write response at its ports, ``bt_jobq_segment``
decoded the k0 factor as a job was taken, and the drain formed its byte strobes by
comparison. Every path it changed then had 116 ps or more, and the tests of the units
it touched, the core bench, all top-level tests and the round trip passed. Four runs of
``make synth-top`` gave these slacks:

============================================ ============ ==============
RTL                                          Estimate     Unrepaired
============================================ ============ ==============
shipped (the run above repeated)             +67          -101.2
part of the changes, first run               +54          +2.4
part of the changes, second run              +23          -164.5
all changes                                  -6           -125.8
============================================ ============ ==============

Each run failed on other paths inside units (the HARQ write response into its retire
count, the k0 dividend, the drain token, the burst address of ``bt_ingest_issue``, the
burst former of ``bt_out``), because synthesis re-draws its gate order whenever the source
changes, and the same RTL gave -4.8/-78.3 ps in one run and +67/-101.2 ps in the next. The
changed RTL met neither figure reliably, added a cycle to the cores' aborts and to the HARQ
read ports, and would have left the unit layouts and their proofs stale, so it was not kept.
Meeting the target needs more margin than that spread on many paths of several units.

The table gives the worst unrepaired path between each pair of units, and from ports, from
``build/syn/top/endpoints.rpt``. A slice or pipeline register of ``bt_top`` counts as the
receiving side. Paths that start at a port of the top take the 40 % of the period that the
constraints give a port, so they are judged against the same budget as the units.

========================================= ================================================ =====
Start                                     End                                              Slack
========================================= ================================================ =====
``i_harq_arready``                        ``u_harq.reads.free_r``                          -76
``i_apb_pstrb``                           ``u_csr`` ring tail register                     77
``u_out.hdr.rec_fifo.read_ptr_r``         ``u_hwb_slice``                                  124
``u_harq.writes.eng_entry_r``             ``g_core_link[3].u_wbrd_slice``                  451
``u_harq_blk_slice``                      ``u_harq.alloc_end_r``                           482
``u_out.hdr.rec_fifo.read_ptr_r``         ``hdr_issue_valid_r``                            548
``abort_job_r``                           ``u_task_slice``                                 744
``g_core_link[3].u_start_slice``          ``g_core[3].u_core`` ``u_load.u_readout.gap_r``  845
``g_core_link[0].u_rob_slice``            ``u_out.rob`` write address                      888
``u_csr.age_limit_r``                     ``u_jobq.u_sched.aged_r``                        1,095
========================================= ================================================ =====

``bt_out_wr`` registers the write response at the port (``i_sys_bvalid`` and
``bready_r``), so the job free and the header issue start at a register of ``bt_out`` and
reach ``bt_jobq`` and ``bt_disp`` through a pipeline register. The abort broadcast leaves
``bt_jobq``'s lookup through another, so the flush of an aborted job in every unit starts
at a register of ``bt_top``. No rule of the interface chapter depends on these cycles.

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
RTL of two units reads past the end of an array in some cases: the slot bitmap in
``rtl/harq/bt_harq_slot.sv`` (line 115) and the written flags in
``rtl/rrec/bt_rrec_bank.sv`` (line 149). An index past the end gives an unknown in
simulation and any value in the netlist, so for these units an unknown of the RTL may stand
for whatever value the netlist gives (``EQUIV_X_UNITS``). Under the normal rule
``bt_harq`` was left with one open point, the combine bit of the slot result register, which
is loaded from that read.

``bt_chk``, ``bt_load``, ``bt_dec`` and ``bt_core`` are proved under the normal rule. Their
reads once passed the end of three arrays, and each is now bounded:

- The hard-decision banks of ``bt_chk_bank`` hold 44 words behind a 6-bit address. A column
  past the last is read as column 0, so that no address reaches word 44.
- The lane groups of a column in ``bt_load`` are shifted to and from a slot's first group
  with zeros where a rotation would wrap, so every select stays inside the column.
- The update masks of the five layer contexts in ``bt_dsched_issue`` are read with a 3-bit
  index through a copy padded with zero masks to eight.

Assertions check in simulation that no bound ever acts: the hard-decision reads name a
column below 22, a slot's lanes end inside the column at fill and read-out, and the read and
write-back contexts stay below five. The reference of ``bt_chk`` and ``bt_core`` still names
the read of the 44-word flop array as one that can pass the end, because that warning is
given for the RAM wrapper's read port whatever address reaches it. No address past word 43
does, so the unknown that the reference holds there cannot reach an output. Before the
bounds, ``bt_chk`` and ``bt_load`` ended without an answer under the normal rule.

``bt_harq`` and ``bt_rrec`` gave no answer from power-up, because their netlists may start
in states that the RTL lacks (a register without a reset that synthesis took for a
constant, for example). They are checked from reset instead, with ``i_rst_n`` low for two
cycles, which proves equality of every behaviour after a reset (``EQUIV_RESET_UNITS``).
Both are proved in this way. ``bt_dec`` gave no answer from power-up while its context read
could pass the end, and it and ``bt_core`` were then checked from reset. With the reads
bounded, both are proved from power-up and from reset. Before
the unknowns were given that freedom, a job that let the registers that the reset leaves
unset take any value chosen after reset (``EQUIV_UNSET=chosen_after_reset``) gave no answer
for ``bt_harq`` either.

========= ======= ======================== ======== ===============
Unit      Cells   Netlist                  Time     Result
========= ======= ======================== ======== ===============
bt_disp   5,731   synthesized              4 s      equivalent
bt_csr    9,448   synthesized              2 s      equivalent
bt_chk    79,794  synthesized              1,010 s  no answer
bt_chk    79,887  synthesized              24 s     equivalent
bt_jobq   44,557  synthesized              10 s     equivalent
bt_ingest 15,828  synthesized              30 s     equivalent
bt_harq   55,446  synthesized, no reset    1,813 s  no answer
bt_harq   55,446  synthesized, from reset  2,400 s  no answer
bt_harq   53,577  from reset, unset free   2,700 s  no answer
bt_harq   155,812 from reset, x as any     36 s     equivalent
bt_out    55,906  synthesized              -        equivalent
bt_load   89,980  synthesized              1,139 s  no answer
bt_load   87,803  synthesized              30 s     equivalent
bt_rrec   65,526  synthesized, no reset    2,419 s  no answer
bt_rrec   65,526  synthesized, from reset  1,800 s  no answer
bt_rrec   66,784  synthesized, from reset  2,400 s  no answer
bt_rrec   66,784  from reset, x as any     60 s     equivalent
bt_dec    511,815 synthesized              1,556 s  equivalent
bt_dec    530,259 synthesized              1,742 s  no answer
bt_dec    531,675 synthesized, from reset  158 s    equivalent
bt_dec    531,675 synthesized              230 s    equivalent
bt_core   606,767 synthesized              1,450 s  equivalent
bt_core   711,172 synthesized, from reset  229 s    equivalent
bt_core   711,172 synthesized              294 s    equivalent
bt_csr    10,854  routed                   2 s      equivalent
bt_disp   8,714   routed                   67 s     equivalent
bt_jobq   51,922  routed                   10 s     equivalent
bt_ingest 23,802  routed                   4 s      equivalent
bt_out    72,804  routed, not clean        20 s     equivalent
bt_chk    89,334  routed                   29 s     equivalent
bt_rrec   100,791 routed, not clean, reset 22 s     equivalent
bt_harq   193,084 routed, reset            33 s     equivalent
bt_load   139,580 routed, not clean        41 s     equivalent
========= ======= ======================== ======== ===============

The rows of the changed units whose cell count is that of the results table were measured
one unit at a time, and their times are the checker's own wall time. Each of these netlists
is byte for byte that of ``make synth-<unit>``. The rows of ``bt_chk``, ``bt_load``,
``bt_dec`` and ``bt_core`` were measured on the RTL of commit ``8f0cc14`` by ``make
synth-<unit>`` and then ``make equiv-run EQUIV_UNIT=<unit>``, from reset for ``bt_dec`` and
``bt_core``, on four threads, with peaks of 1.7, 1.9, 8.5 and 10.9 GB. Their rows from
power-up were measured by ``make equiv-run EQUIV_UNIT=<unit> EQUIV_SYNTH=0`` on the guide of
the run from reset, which is how ``make equiv`` now runs them, with peaks of 8.6 and 10.8
GB. The rows of ``bt_csr``, ``bt_jobq`` and ``bt_harq`` were measured by ``make equiv-run
EQUIV_UNIT=<unit>`` on the commits of the results table, on four threads, with peaks of 0.45,
1.3 and 4.8 GB. The other rows marked ``synthesized`` were measured by ``make equiv
EQUIV_UNITS=<unit>`` on commit ``42581f9``.
The row of ``bt_out`` was measured by ``make equiv EQUIV_UNITS=out`` on commit ``dd2c73a``,
on a netlist that the target synthesized from the same RTL with the same cell count as the
results row, and its time was not recorded.

The rows of ``bt_ingest`` and ``bt_rrec`` whose cell count is that of the results table are
of ``make equiv`` before code-block packing, on the RTL that they still have. The other rows
of synthesized netlists are of earlier netlists. The routed rows were measured by ``make
equiv-routed`` on the layouts of the layout table, one unit at a time
(``EQUIV_ROUTED_UNITS``), and their cell counts are those of the layout. Every one of these
layouts is of the present RTL, those of ``bt_csr``, ``bt_jobq`` and ``bt_harq`` of the
commits of the results table. Those marked not clean are the layouts that miss, and
``bt_harq`` and ``bt_rrec`` are proved from reset with an unknown of the RTL as any value.
The times of the routed rows of ``bt_csr``, ``bt_jobq`` and ``bt_harq`` are the checker's own
wall time, and those of the other routed rows run from the job file to the verdict.

The rows of ``bt_dec`` and ``bt_core`` with 511,815 and 606,767 cells are those of the
netlists before code-block packing, proved from power-up under the normal rule by ``make
equiv-run EQUIV_UNIT=<unit>`` with two threads. The ``bt_dec`` netlist of 530,259 cells,
whose context read could pass the end, gave no answer in that job after 1,742 s, with 1,467
registers left without a partner and a peak of 10.9 GB. Every unit netlist of the current
RTL that synthesizes is proved, under the conditions above.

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
that these runs were first allowed. Given more, ``make gate-smoke GATE_UNIT=core`` ran
``test_smoke`` with its own checks on the netlist of the shipped core (commit 08341b4, whose
RTL is the shipped RTL) in core 0, which decodes the test's block, and
the test's scoreboard passed it. It took 9.2 GiB and simulated 7,541 ns at 5.7 ns a second.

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

=========== =============== ============ ============================= ======= ======= =========================
Netlist     Gates in        Cells        Test                          Time    Memory  Result
=========== =============== ============ ============================= ======= ======= =========================
``bt_chk``  4, one per core 70,296       ``test_smoke``                205 s   1.3 GiB passed, ``gate-smoke``
``bt_core`` core 0          606,767      ``test_smoke``                87 s    1.9 GiB passed, 2,964 samples,
                                                                                       ``gate-replay``
``bt_core`` core 0          606,767      ``test_bg1_smallest_lifting`` 65 s    2.0 GiB passed, 6,026 samples,
                                                                                       ``gate-replay``
``bt_core`` core 0          606,767      ``test_harq_multiblock``      77 s    2.0 GiB passed, 9,660 samples,
                                                                                       ``gate-replay``
``bt_core`` core 0          606,767      ``test_smoke``                62 s    7.7 GiB stopped at time 0,
                                                                                       ``gate-smoke``
``bt_core`` core 0          606,450      ``test_smoke``                1,354 s 9.2 GiB passed, ``gate-smoke``,
                                                                                       own checks
``bt_core`` 4, one per core 606,767 each ``test_smoke``                8 s     0.9 GiB refused (no ``CORE_ID``),
                                                                                       ``gate-smoke``
``bt_top``  whole top       2,626,346    ``test_smoke``                60 s    6.7 GiB stopped before time 0,
                                                                                       ``gate-smoke``
``bt_top``  whole top       2,626,346    ``test_smoke``                80 s    7.9 GiB stopped in the build,
                                                                                       ``gate-replay``
=========== =============== ============ ============================= ======= ======= =========================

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
The rows of ``bt_csr``, ``bt_jobq`` and ``bt_harq`` were measured again by ``make
gate-reset-run GATE_UNIT=<unit>`` on the netlists of the results table. The ring read
outputs of ``bt_jobq`` (``o_read_start``, ``o_read_job`` and ``o_read_drop``) are four bits
wide and count as data by the name rule, and they were known in every cycle read.
``o_slot_clear_done`` of ``bt_harq`` counts as a control output.

========= ======= ======= ================ =============
Unit      Outputs Control Unknown control  Unknown other
========= ======= ======= ================ =============
bt_csr    23      5       0                0
bt_jobq   18      6       0                2
bt_disp   18      9       0                0
bt_ingest 18      6       0                7
bt_harq   50      17      0                20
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

``make pnr`` lays out every unit of both blocks with the stock OpenROAD flow scripts, one at
a time, each from its netlist of ``make synth``, and fails if any layout is not clean. The
decoder's units are ``bt_csr``, ``bt_jobq``, ``bt_disp``, ``bt_ingest``, ``bt_rrec``,
``bt_harq``, ``bt_out`` and the base-graph ROM ``bt_bg_rom``, and each core is laid out as
its four units, ``bt_core_pack``, ``bt_load``, ``bt_dec`` and ``bt_chk``, because a whole core
(about 710,000 cells from synthesis) is past the 40,000 cells up to which the requirements
ask for a block laid out whole. The encoder's units are ``bt_enc_csr``, ``bt_enc_jobq``,
``bt_enc_seg``, ``bt_enc_ldpc``, ``bt_enc_rm`` and ``bt_enc_out``. Every unit is laid out at
its full size. The encoder's ``bt_ingest`` is the decoder's module with a smaller buffer and no
LLR mapping, so the decoder's layout of it stands for both. The logic of the two tops
themselves, their register slices and the encoder's two buffer hand-overs
(``bt_enc_hand``), is laid out in no unit.
``make pnr-run PNR_UNIT=<unit>`` lays out one unit, and ``PNR_UNIT=core`` one whole
``bt_core``.

Every unit takes ``syn/config.mk`` and ``syn/bt_top.sdc`` (``CORNERS`` WC and BC). The core
utilization is 45 %, with these exceptions: 10 % for ``bt_disp``, whose die is sized by its
1,303 ports, 35 % for ``bt_out``, ``bt_dec`` and ``bt_core``, and 40 % for ``bt_rrec`` and
``bt_load``. The die is square, but that of ``bt_load`` is 1.25 times as tall as wide. The
macros of ``bt_rrec`` and ``bt_load`` are placed by scripts of their own, and their pins are
kept to the ends of their channels (section Floorplans). The macros of the other units are
placed by the flow's macro placer with a halo of 2 µm. ``bt_ingest``, ``bt_rrec``,
``bt_load`` and ``bt_core`` keep 4 µm to the left and right of each macro, where the pins
are, ``bt_harq`` 6 µm and ``bt_out`` 8 µm (``macro_halo_<unit>``). Signals route on M2 to
M7. ``bt_harq``, ``bt_rrec``, ``bt_out`` and ``bt_core`` also route on M8, because only M6
runs horizontally over the macros, and ``bt_load`` and ``bt_dec`` on M8 and M9
(``routing_top_<unit>``). Cells are placed at a density of 0.60, those of ``bt_chk`` at 0.50
and those of ``bt_core`` at 0.45 (``place_density_<unit>``). The placement of ``bt_dec``
swells its cells until its estimate of the routes is at 0.8 of capacity
(``gpl_args_dec``). The pins of ``bt_chk`` stand at least four tracks apart and those of
``bt_load`` two (``place_pins_args_<unit>``). The clock tree of ``bt_load`` keeps its skew
within 50 ps (``tools/synth.mk``).
``fakeregfile_128x64`` is read from a corrected copy of its abstract, described below, and
the macros' Liberty models are the platform's (section Macro clock pins). The port delays
follow the clock tree from clock tree synthesis on (section Constraints). Hold is repaired
to 20 ps above its check (``HOLD_SLACK_MARGIN``), in the clock tree stage on the placement's
wires and after global routing on their estimate, because the routed tree and wires take up
to that much from a path that the repair left at zero (17 ps in the fifth core layout,
below). ``bt_harq`` and ``bt_load`` keep 40 ps (``hold_margin_<unit>``), and ``bt_out`` is
repaired to zero, as in its best layout. Global routing may take 100 rounds to remove
overflow, and detailed routing 64 passes. ``PNR_BUDGET`` (seconds) ends the long steps of a
run early, and the run then fails.

The routed design is then timed at both corners with the extracted parasitics
(``syn/layout_check.tcl``), and ``syn/layout_report.py`` reads the flow's reports. A
missing report or section fails the run. A layout is clean when every signal net with two
or more pins has wires, detailed routing reports no DRC violation, global routing ends with
no overflow and no edge over capacity, and no slack is negative.

A run that stopped before its end is timed by ``make pnr-stage PNR_UNIT=<unit>`` at its
last finished stage (global routing, clock tree, placement or floorplan), at both corners,
with the parasitics of global routing or, before it, of the placement
(``syn/stage_check.tcl``). Its figures are the best the run reached, and such a layout is
never counted as clean.

============ ======= ====== ========= ============= ========== ======== ======== ======= ======= =========
Unit         Cells   Macros Core area Overflow      Router DRC WC setup BC setup WC hold BC hold Result
                            (µm²)     (edges)
============ ======= ====== ========= ============= ========== ======== ======== ======= ======= =========
bt_csr       10,854  0      2,904     0 (0)         0          296      362      34      22      clean
bt_jobq      52,336  8      18,320    0 (0)         0          87       263      24      19      clean
bt_disp      11,518  0      11,507    0 (0)         0          51       238      38      18      clean
bt_ingest    23,802  16     15,372    0 (0)         0          642      1,126    23      13      clean
bt_rrec      101,025 96     91,985    0 (0)         0          648      1,084    36      13      clean
bt_harq      228,172 44     77,836    0 (0)         0          158      293      43      4       clean
bt_out       74,849  32     48,588    0 (0)         0          174      295      28      7       clean
bt_bg_rom    4,424   0      887       0 (0)         0          158      297      44      20      clean
bt_core_pack 12,848  0      3,227     0 (0)         0          128      286      54      26      clean
bt_load      129,456 96     118,613   0 (0)         0          261      341      66      29      clean
bt_dec       711,469 227    381,427   5,317 (4,222) 0          133      816      16      -8      not clean
bt_chk       89,334  0      26,200    0 (0)         0          196      310      32      19      clean
bt_enc_csr   8,338   0      2,172     0 (0)         0          438      941      40      20      clean
bt_enc_jobq  30,272  8      11,851    0 (0)         0          144      285      26      19      clean
bt_enc_seg   32,895  0      8,502     0 (0)         0          279      352      35      21      clean
bt_enc_ldpc  57,429  6      18,188    0 (0)         0          711      1,062    31      16      clean
bt_enc_rm    33,027  8      13,498    0 (0)         0          49       238      29      19      clean
bt_enc_out   36,355  7      13,960    0 (0)         0          100      263      37      20      clean
============ ======= ====== ========= ============= ========== ======== ======== ======= ======= =========

Cells are the standard cells, buffers and taps included, without fill. Slacks are in
picoseconds. Overflow is in tracks at the end of global routing, and the edges still over
capacity after repair are in parentheses. Those edges are counted in the router's
congestion report, which lists fewer than its log states where there are many.

Every row was laid out from the netlist of the present RTL with the settings that
``syn/config.mk``, ``syn/bt_top.sdc`` and ``tools/synth.mk`` now hold, one unit at a time by
``make pnr-run PNR_UNIT=<unit>``, which is the step that ``make pnr`` runs for each unit.
The rows of ``bt_csr``, ``bt_jobq``, ``bt_ingest``, ``bt_harq`` and ``bt_chk`` are of a run of
``make pnr`` on the same netlists before global routing took 100 rounds and detailed routing
64 passes. Both limits act only while overflow or violations are left, and these five units
had none. ``make pnr`` has not run through all its units in one go on the present commit.

``bt_dec`` is the one unit that is not clean. Detailed routing ends with no violation and
setup is met at both corners, but global routing leaves 5,317 tracks of overflow on 4,222
edges, each about one track over the capacity that global routing keeps for itself, and hold
misses by 8 ps at BC at macro write-data pins. Four layouts were made from the netlist of the
present RTL, and the table gives the last, whose settings ``syn/config.mk`` holds.

============================================== ================ ========== ======== ========
``bt_dec`` layout                              Overflow (edges) Router DRC WC setup BC hold
============================================== ================ ========== ======== ========
M8, 45 %                                       7,390 (6,462)    -          -        -
M8, 40 %, route estimate 0.8                   5,897 (4,712)    22         131      -15
M9, 35 %, estimate 0.8, swelling 5, hold 40 ps 5,534            0          -        -
M9, 35 %, estimate 0.8, swelling 5, hold 20 ps 5,317 (4,222)    0          133      -8
============================================== ================ ========== ======== ========

The first run was stopped after global routing. The third ended in detailed routing with no
violation but could not write its result for want of disk space, so it has no timing. It
added 93,799 hold buffers in the clock tree stage, against 15,833 with a margin of 20 ps,
because every one of the 227 macros needs 50 ps of hold at each input pin, which a register
alone does not give. The overflow lies among the two segmented shifters of the datapath,
each a downward and an upward shifter of 384 lanes of 8 bits, whose widest stages cross half
the lane array. A lower density, a larger die and the swelling of cells only spread it, and
about 5,000 edges stay one track over. A floorplan of its own for the datapath's lanes, or
shifters whose wide stages cross fewer lanes, would be the next step, and neither was tried.

The layouts that cleared the other units changed only settings:

- ``bt_rrec`` overflowed by 3 tracks at a column's pin edge in a slice channel of 22 µm. Its
  channels are now 26 µm on a die at 40 % and it routes on M8. With the channels and die alone
  it still overflowed by 2 tracks.
- ``bt_out`` overflowed by 17 tracks at the left edge, where the macro placer puts
  reorder-buffer macros beside the 1,024 pins of ``i_rob_data``. At 35 % one track was left,
  at the same place, and routing on M8 cleared it.
- ``bt_load`` overflowed by 20 tracks with 4 ``Min Step`` violations on M8. Routing on M9
  cut it to 4 tracks, and bounding the clock tree's skew to 50 ps removed the hold misses on
  the paths from the macros to the decoder read registers, where the tree had clocked the
  macros 200 ps early. Its die at 40 %, its read pins two tracks apart and a hold margin of
  40 ps cleared the rest. Variants at 38 % and 42 %, with other hold margins or with the pins
  packed left one or two ``Min Step`` violations on M8 or up to 6 tracks of overflow.

Global routing now takes up to 100 rounds, where the flow's 30 ended while it still gained,
and it still ends by its own rule once the overflow left lies on edges that keep free tracks
(``tools/README.rst``). Detailed routing takes the router's 64 passes, where 20 ended ``bt_load`` with
violations that its last passes had cleared.

The layouts below were made before these settings, and they are kept for what they showed.

``bt_chk`` was laid out twice more with the port delays taken from a register, from the
netlists before code-block packing: at 45 % utilization with 3 tracks of overflow and at 40 %
with 5, among the cells near the left edge of the die. With the RTL of the in-range reads its
hard-decision banks are flops and it has no macros. Laid out with the settings of the other
units, it routes with no DRC violation and meets timing, but global routing ends with one
track of overflow on M2 at (17.7, 121.4) µm. There the placer had packed the XOR gates of the
unpacker and the CRC (``u_unpack``, ``crc_r``) at the density of 0.60, next to the 256 pins of
the reorder-buffer words (``o_rob_data``), which ``place_pins`` had put into 28 µm of the left
edge. With the pins at least four tracks apart (``place_pins_args_chk``) those pins spread
over 49 µm, but one track of overflow was left on M4 among the same gates (13.1, 127.1 µm).
With the cells also placed at a density of 0.50 (``place_density_chk``) the layout is clean,
and the table gives it.

``bt_harq`` was laid out twice on the netlist of the results table. With 4 µm beside the
macros' pins, global routing ended with 3 tracks of overflow on three horizontal M8 edges,
still over capacity after repair, at x = 91.8 to 92.9 µm and y = 131.7 to 135.7 µm. That is
the pin edge of one ``reads.land_ram`` macro (row 3, column 4), which faced the back of its
neighbour 5.1 µm away, and the nets there were logic nets that cross the macro on M8. The
layout otherwise routed without a DRC violation and met timing (193,209 cells, setup and
hold +152 and +27 ps at WC, +285 and +14 ps at BC). With 6 µm (``macro_halo_harq``) it is
clean, and the table gives it. Both runs were ``make pnr-run PNR_UNIT=harq``.

``bt_rrec`` was laid out twice more with the port delays taken from a register and a halo of
4 µm, before the hold margin and its floorplan script. Routed up to M8, global routing ended
with no overflow but detailed routing left 2 ``Min Step`` violations on M8. Routed up to M7,
global routing overflowed by 18 tracks (13 edges after repair), all on M6. Its present
layout and the floorplans that were tried on it and on ``bt_out`` are described in section
Floorplans.

``bt_load`` was laid out three times more on the netlists before code-block packing, whose
read-out buffers were 24 ``fakeram7_256x256`` in three rows across the die, and its best
overflowed by 310 tracks. With the RTL of the in-range reads each buffer is 48 banks of one
``fakeram7_128x64``. Its present layout and the floorplans tried on it are described in
section Floorplans.

Floorplans
~~~~~~~~~~

A unit with a script ``syn/macros_<unit>.tcl`` has all its macros placed by it, which the flow
takes as ``MACRO_PLACEMENT_TCL``. The script places every macro with ``place_macro`` in
columns whose pin edges face channels of logic, using the procedures of
``syn/floorplan.tcl``. The flow's macro placer then only adds the halos. A unit's
``syn/pins_<unit>.tcl`` runs before pin placement (``PRE_IO_PLACEMENT_TCL``). It gives the
ports their edges and closes every stretch of an edge that lies beside a macro and its halo
(``exclude_io_pin_region``), so that the pins meet the channels. ``bt_rrec`` and
``bt_load`` have such scripts.

In ``bt_rrec`` each of the 12 columns holds the eight macros of one bank and one 64-bit slice,
the four rows of buffer 0 below those of buffer 1, spread evenly over the height of the core
(1.9 µm apart). The columns of bank 0 and bank 1 of a slice face each other across a channel
of 22 µm, which holds the slice's adders, registered writes and read multiplexers, and the
columns of neighbouring slices stand back to back. Slices 0 to 2 stand left of the die's
middle and slices 3 to 5 right of it, with a middle channel of 54 µm between their outer
columns for the soft-bit tiles and the placement logic. The inputs take the bottom edge and
the sums the top edge, each only where a channel meets the edge.

========================== ============= ========== ======== ======== ======= ======= =======
``bt_rrec`` layout         Overflow      Router DRC WC setup BC setup WC hold BC hold Cells
                           (edges)
========================== ============= ========== ======== ======== ======= ======= =======
macro placer, no margin    12 (10)       0          621      1,093    44      4       110,243
columns, equal channels    6 (3)         0          667      1,110    41      15      101,678
columns, middle channel    4 (4)         0          665      1,092    34      15      100,791
========================== ============= ========== ======== ======== ======= ======= =======

Each row is one ``make pnr-run PNR_UNIT=rrec`` on the netlist of the present RTL, the first
with the macro placer and without the hold margin, the other two with the margin. The macro
placer put the 96 macros in rows that span the die, with the buffers and slices mixed and
many pin edges 4.9 µm from the back of the next macro, and the overflow lay on M6 at those
pin edges. With six equal channels of 31 µm the soft-bit tiles (``u_tile``) and the placement
logic (``u_place``) were spread over all channels, and their wiring crossed the columns on M6,
the only horizontal layer over the macros, where it overflowed at the pin edges of slice 5
and slice 3 (y = 52 to 56 µm). With the middle channel that wiring stays between the columns,
but the slice channels are 22 µm wide. Three of the four edges left lie in the channel of
slice 3, vertical on M3 and M5 beside the pin edge of bank 0's column at y = 103 µm, and one
on M6 at that pin edge (y = 128 µm). The layout is not clean after these two attempts. Slice
channels of about 26 µm with a narrower middle channel were not tried. In the last layout
the clock tree stage added 3,983 hold buffers and the repair after global routing 569, where
the first row's repair after global routing added 2,624.

In ``bt_load`` each of the eight lane groups (six banks of 64 bits, two buffers each) has a
tile of two columns of six macros that face a channel, where the group's registered writes,
read multiplexers and decoder read registers sit. Groups 0 to 3 stand in a row at the bottom of
the die and groups 4 to 7 at the top, neighbouring tiles back to back, and the band between
the rows holds the fill assembly, the read-out and the lane-group shifts, whose wiring runs
across all groups. Each group's 384 read bits (``o_rd_data``) leave at its end of the die,
within the width of its tile, the fill beats come in on the left edge and the read-out beats
leave on the right edge, both within the band. The die is 1.25 times as tall as wide
(``aspect_ratio_load``), the halo is 4 µm to the left and right (``macro_halo_load``), and it
routes up to M8.

========================================= ============= ========== ======= ======= ======= =======
``bt_load`` layout                        Overflow      Router DRC WC hold BC hold WC      Cells
                                          (edges)                                  setup
========================================= ============= ========== ======= ======= ======= =======
macro placer, hold margin 20 ps           1,543 (1,111) 1          13      16      281     123,643
tiles, square die, margin 20 ps           101 (78)      0          -15     -7      292     124,535
tiles, taller die, margin 50 ps           5 (1)         4          39      24      259     139,580
========================================= ============= ========== ======= ======= ======= =======

Each row is one ``make pnr-run PNR_UNIT=load`` on the netlist of the present RTL. The macro
placer put the 96 macros over the upper two thirds of the die and the logic below them, and
the overflow lay on M7 and M5 over the lowest macros (y = 100 to 120 µm), where the wiring
between the logic and everything above crosses the macros on M5 and M7 only. With the tiles
on a square die the band was 60 µm tall, the logic of the band (9,100 µm², half its area)
spilled into the top of a middle channel (65 % full there), and its wiring crossed the
columns on M6 and M8. On that layout hold was missed on the paths from the macros to the
decoder read registers (``o_rd_data``): the clock tree reaches the macros some 230 ps before
those registers (its latency runs from 192 to 456 ps), and the routed tree brought the
macros' clock 65 ps earlier than the estimate after global routing had it, so that paths
repaired to 20 ps above their check ended 15 ps below it. The taller die gives the band
98 µm, and the repair keeps 50 ps (``hold_margin_load``), which added 18,744 hold buffers in
the clock tree stage and 2,418 after global routing. One edge of overflow is left, on M6 at
the pin edge of group 1's right column at the top of the lower row (130.0, 112.3 µm), and
detailed routing leaves 4 ``Min Step`` violations on M8, on two nets. The layout is not
clean after these two attempts. The last row is its second attempt run again after the
script was changed to place the tiles on whole sites: in the first run of that attempt
neighbouring tiles overlapped by 1 nm, which gave 48 spacing violations between the macros
on M1 to M4 (16 tracks of overflow on 6 edges, 2 ``Min Step`` violations on M8). Routing up
to M7 only, which would remove the M8 violations, was not tried.

``bt_core`` had two floorplans of its own on the netlist of the present RTL (711,172 cells and
323 macros from synthesis), and global routing overflowed far more with either than with the
macro placer, so the core keeps the macro placer. Both cut the core into the eight lane
groups of 48 lanes that the loader, the decoder and the check unit share. A group's tile held
five columns: its 12 loader macros in two columns facing one channel, its app memory and its
message rows facing a second, and its signs and its share of the pool memory facing a third,
338 µm tall. The first put four tiles in a row at the bottom of the die and four at the top,
with a band of 70 µm between the rows for the logic that spans the groups. The second put two
tiles on each side of each row and kept the middle of the die, 196 µm wide, free of macros
over its whole height.

============================================= ======================= ==========================
``bt_core`` layout                            Global routing overflow Where
============================================= ======================= ==========================
macro placer                                  10,603 tracks, pass 30  middle, upper middle
tiles in two rows of four                     35,019 tracks, pass 30  columns next to the middle
tiles on both sides of a free middle          141,254 tracks, pass 18 the free middle
============================================= ======================= ==========================

The figures are those of the congestion passes of global routing in ``make pnr-run
PNR_UNIT=core``. The runs with tiles were stopped there by hand, and the run with the macro
placer is described in section Core. With the macro placer the overflow
lay in the middle and the upper middle of the die (x = 200 to 350 µm, y = 300 to 750 µm),
where the decoder's lane logic stands between the macros. With the tiles it lay on M6 and M8 over the columns nearest
the middle of the die (x = 300 to 350 µm), across both rows and the band: the cyclic shifts,
the scheduler and the fill assembly take wiring from every lane group towards the middle, and
that wiring crosses the columns on M6 and M8 only. With the middle free of macros that logic
gathered there, and the overflow lay in the middle in both directions (x = 300 to 500 µm, y =
250 to 400 µm). A core floorplan would have to spread the logic that spans the lane groups
without walling it off, and none was found in these two attempts.

``bt_out`` had two floorplans of its own, both worse than the macro placer's, so it keeps
the macro placer, its halo of 8 µm and no hold margin. With the macro placer, global routing
ends with one track of overflow on M6 at (11.4, 98.6) µm, at the pin edge of a reorder-buffer
macro that stands at the left edge, where the pins of the 1,024 bits of the cores' words
(``i_rob_data``) are, and those wires cross it on M6.

=============================================== ============= ========== ======= =======
``bt_out`` layout                               Overflow      Router DRC WC hold BC hold
                                                (edges)
=============================================== ============= ========== ======= =======
macro placer                                    1 (1)         0          38      12
reorder buffer in columns, queues right         214 (175)     0          37      8
reorder buffer in columns, queues facing logic  31 (26)       0          33      4
=============================================== ============= ========== ======= =======

Both floorplans put the four reorder-buffer columns of five macros in two pairs that face
their channels, with a channel of 18 µm at the left edge for the cores' words, and the ports
on the left (cores), top (system bus) and bottom (the rest). The first put the 12 queue
macros in two columns facing a channel at the right edge. The queue column beside the
read-out channel then stood 190 µm tall with 0.5 µm between its macros, 1,550 nets crossed it
on M6, and the overflow lay over it (x = 150 to 160 µm). The second turned both queue
columns to face the read-out channel, one of them back to back with slice 3. The overflow
then lay on M6 over the back-to-back columns of slices 1 and 2, which 950 nets crossed, and
over slice 3 and the block queue (740 nets). Each column blocks M2 and M4 over its whole
height, and in ``bt_out`` more wiring has to cross the columns than M6 carries, where the
macro placer's scattered macros leave passages on every layer. Both met setup (+146 and
+140 ps at WC) with a hold margin of 20 ps. The scripts of these two floorplans were not
kept.

Macros with pins beside their supply rails
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The platform's abstract of ``fakeregfile_128x64`` starts its M4 supply rails 0.048 µm from
the pin edge, so a signal pin ends 0.024 µm from a rail. M4 needs 0.072 µm beside metal
wider than 0.025 µm, and the rails are 0.096 µm wide. Of the 210 signal pins, 78 lie beside
a rail, and a wire or via that lands on one of them in M4 breaks that spacing against the
macro's own rail. ``fakeregfile_64x64`` and ``fakeregfile_32x46`` start their rails
0.072 µm from the pins.

``pnr-run`` therefore writes a copy of the abstract into the layout's folder
(``syn/macro_lef.py``), and ``syn/config.mk`` reads it in place of the platform's
(``BT_FIXED_MACROS``). The copy starts every M4 supply rail that comes closer to a signal
pin than 0.072 µm at exactly that distance, which shortens 80 of the 88 M4 supply rects by
0.048 µm at the pin edge. The script fails if a rail still breaks the rule. Nothing else in
the abstract changes, and the platform's file is left as it is. The macro is a stand-in
with no layout of its own, so the copy describes no real cell, and the abstract of a real
register file would have to be checked the same way.

With the platform's abstract, every unit with this macro that reached detailed routing
ended it with hundreds to thousands of violations at the macros' pin columns. With the
copy, each of them routes without a violation in 6 passes. The earlier runs were made from
older netlists.

========= ===================================== ================
Unit      Platform abstract                     Corrected copy
========= ===================================== ================
bt_ingest 615 after 11 passes, stopped by hand  0 after 6 passes
bt_out    2,876 after 9 passes                  0 after 6 passes
bt_rrec   7,349 after 3 passes, stopped by hand 0 after 6 passes
bt_harq   3,486 after 9 passes                  0 after 6 passes
========= ===================================== ================

What remains at these macros is overflow in global routing, nearly all of it one track on
M6 on an edge next to a ``fakeregfile_128x64``. With the halo of 2 µm, every edge over
capacity after repair in ``bt_ingest``, ``bt_out`` and ``bt_rrec``, and 208 of 229 in
``bt_harq``, lies within 3 µm of one of these macros. A wider halo to the left and right of
the macros, where their pins are, cut the overflow of every unit and cleared ``bt_ingest``
and ``bt_out``.

========= ========== ========= ========= =========
Unit      2 µm       4 µm      6 µm      8 µm
========= ========== ========= ========= =========
bt_ingest 3 (3)      0 (0)     -         -
bt_out    31 (29)    7 (7)     1 (1)     0 (0)
bt_rrec   86 (62)    21 (11)   49 (41)   -
bt_harq   644 (229)  59 (51)   -         -
========= ========== ========= ========= =========

The figures are tracks of overflow, with the edges still over capacity after repair in
parentheses, for a halo of 2 µm above and below each macro and the width given beside it,
all from ``make pnr-run``. The runs with halos other than 2 µm were made with
``MACRO_PLACE_HALO`` set on the command line and the unit's netlist kept
(``PNR_SYNTH=0``), and the best of them were repeated from ``syn/config.mk`` with the same
figures. Every one of them routed without a DRC violation and met setup at both
corners. ``bt_rrec`` at 6 µm missed hold at BC by 3 ps, and ``bt_harq`` at 4 µm missed hold
at both corners, by up to 221 ps. These runs had the release's SDC, with the port delays
counted from the ideal edge. ``syn/config.mk`` holds the halo of the best run of each unit,
and for ``bt_harq`` that of its layout on the RTL with compressed storage (section Layout).

Macro clock pins
~~~~~~~~~~~~~~~~

The platform's ``fakeram`` and ``fakeregfile`` models give every input a setup and a hold time
of 50 ps and a clock-to-output of 218 ps, the same at both corners, and their clock pins have
no internal clock path. At BC a register's clock-to-output is about 40 ps, so a register that
drives a macro pin directly, as the registered write of every RAM wrapper does, needs its
clock to reach the macro no later than its own. In ``bt_harq``, with the port delays still
counted from the ideal edge, the tree had a latency of 315 to 340 ps at WC, its last sinks were
the macros' read clocks, and the routed layout missed hold by 17 ps at BC at the write-data
pins of ``slots.slot_ram``.

``pnr-run`` can write a copy of every macro model (``syn/macro_lib.py``) whose clock pins
carry a clock tree path, so that the clock tree takes it as an insertion delay inside the
macro and brings the clock to the macro's pin that much early. ``BT_MACRO_CLOCK_EARLY`` in
``syn/config.mk`` sets the delay in nanoseconds, and it is empty, so the platform's models are
read. With 40 ps, the clock tree stage of ``bt_harq`` left one end that missed hold, and the
stage added 17 hold buffers. The layout, however, then takes the macros for hard blocks, and
buffers the nets that run into or over them for sharper edges. In ``bt_harq`` the repair after
placement added 2,159 buffers and that after global routing 9,775, against 21 and 2 with the
platform's models, and global routing overflowed by 104 tracks. In ``bt_load`` the repair in
global placement grew the cell area by 49.8 %, against 9.8 %, and global routing still had
70,958 tracks of overflow after 5 of its 30 extra passes, when the run was stopped. With the
platform's models and the port delays taken from a register, the clock tree stage of
``bt_harq`` found no hold violation, and the timing repair after global routing added 1,917
hold buffers, so the macros' hold is left to repair. In that layout the tree itself reached
the macros first: on the routed design the clock arrives at a macro clock pin from 107 ps at
WC (74 ps at BC), and at the registers up to 323 ps (190 ps), so a path into a macro has that
much less setup time, and met it.

============================== ================= ================= =================
Figure (``bt_harq``)           Ports from the    Ports from a      Ports from a
                               ideal edge        register, macros  register,
                                                 40 ps early       platform models
============================== ================= ================= =================
clock tree latency at WC (ps)  315.1 to 339.5    303.0 to 357.1    103.3 to 289.9
ends that missed hold at the   4,597             1                 0
clock tree stage
hold buffers, clock tree stage 14,353 (limit)    17                0
buffers of the repair after    21                2,159             32
placement
buffers of the repair after    2                 9,775             0
global routing
hold buffers, global routing   17,226 (limit)    987               1,917
overflow (tracks)              644               104               6
============================== ================= ================= =================

The columns are the three layouts of ``bt_harq`` by ``make pnr-run PNR_UNIT=harq``, read from
the flow's logs. The first has a halo of 2 µm and routes up to M7, the second a halo of 4 µm,
and the third a halo of 4 µm and routes up to M8.

Core
~~~~

One ``bt_core`` was laid out twice, with its 242 macros (24 ``fakeram7_256x256``, 68
``fakeregfile_128x64`` and 150 ``fakeregfile_64x64``, 121,245 µm² with the flow's count).
The second attempt, on the current netlist of 606,767 cells, was made at a core utilization
of 35 % (die 777 µm square, core 597,294 µm²) on four cores, with a budget of 14,000 s
(``PNR_BUDGET``).

============================= ========== ======= ======= ======== ========
Stage                         Wall time  Peak    Cells   Setup    Hold
                              (min)      (GB)            (ps)     (ps)
============================= ========== ======= ======= ======== ========
floorplan and its repair      0.4        3.1     620,557 442      -5
macro placement               1.2        2.5     -       -        -
taps and power grid           0.2        1.5     -       -        -
global placement and pins     11.5       6.0     824,877 -103     -6
placement repair              2.4        3.9     829,759 148      -6
detailed placement            3.0        4.3     829,759 145      -6
clock tree and its repair     41.8       8.6     891,060 2        0
global routing and its repair 57.0, fail 9.0     -       -        -
============================= ========== ======= ======= ======== ========

The times and memory are those of the flow's logs, on a machine shared with other jobs.
The slacks are the flow's own figures at the end of each stage, with ideal clocks before the
clock tree.

Global routing first ended with 3,523 tracks of overflow, and 3,109 edges were still over
capacity after the repair of the design. Timing repair then took 28 minutes and added
about 10,800 hold buffers. The incremental routing of the repaired design left the die too
crowded, the router routed every net anew and ended with 52,090 tracks of overflow, and the
flow stopped on its congestion limit. The tightest spot, up to 166 % of what detailed
routing can fill, lies near (60, 495) µm. After clock tree synthesis, 10,416 ends had
missed hold by up to 822 ps, and repair met hold with 59,260 buffers.

The row in the layout table gives the timing after the clock tree, the last finished stage,
with the parasitics of the placement (``make pnr-stage PNR_UNIT=core``). It meets setup at
both corners and misses hold at BC by 1 ps, at the write-data pins of the decoder's
``fakeregfile_128x64`` macros.

The first attempt, at 40 % on a netlist of commit ``d425fc9``, reached global routing with
2,485 tracks of overflow and met setup and hold at both corners after its repair. It was
stopped by hand early in detailed routing, with 8.2 GB in use and growing by about
0.75 GB a minute. It went further than the second, but its netlist no longer matches the
RTL.

``bt_dec`` (511,815 cells from synthesis and 212 macros, 68 of them ``fakeregfile_128x64``)
was laid out a second time at 45 % utilization, on four cores after the core run had
ended, and finished in 53 minutes after synthesis with at most 10 GB in use. Placement
took 18 minutes, the clock tree 18, global routing 7 and detailed routing 5. Detailed
routing converged in 7 passes with no violation, but global routing ends with 1,003 tracks
of overflow, and 922 edges are still over capacity after repair by the router's log. It
misses hold at BC by 5 ps, on registers of the write data of the decoder's app memory.
After placement it had missed setup at WC by 311 ps, on the ``o_sel_app`` registers of
the lanes' check node units, and the clock tree stage met setup again (229 ps) with 74,213
hold buffers. The first attempt, on a netlist of commit ``d425fc9``, was stopped in the hold
repair of its clock tree stage.

A third core layout was started with the port delays taken from a register, the early-clock
macro models and a halo of 4 µm, on four cores with a budget of 7,800 s, on a machine whose
load average stood at 25 to 30. Its macro placement took 13 minutes and its global placement
was still running after 25. It was stopped in the repair after placement, once the runs of
``bt_harq`` and ``bt_load`` had shown that the early-clock models cost more routing than they
saved, so it gives no figure beyond its floorplan. The core layout has not been tried with the
settings that ``syn/config.mk`` now holds. The hold misses of up to 822 ps after the second
core's clock tree were not traced end by end. In every unit, inputs timed from the ideal edge
missed hold by about the tree's latency less the 35 ps of minimum input delay, and the units'
input paths no longer need padding (section Constraints), so the same cause is likely in the
core, whose die is 777 µm square, but it is not measured there. The macros' hold of 50 ps still needs about one hold
buffer at each macro pin that a register drives, some 1,900 in ``bt_harq`` and 5,900 in
``bt_load``, and the core has 242 macros. ``bt_load`` inside the core still overflows by
hundreds of tracks on its own.

Three more core layouts were made with the port delays taken from a register, on four
cores (``make pnr-run PNR_UNIT=core``). Each routes every net.

============================= ============== ============== ==================
Figure                        Fourth attempt Fifth attempt  Fifth attempt's
                                                            settings, other
                                                            netlist
============================= ============== ============== ==================
netlist                       shipped RTL    shipped RTL    registered core
                                                            inputs
placement density             0.60           0.45           0.45
top routing layer             M7             M8             M8
cells after routing           853,882        868,262        877,026
clock tree latency (ps)       775 to 802     571 to 596     557 to 583
hold buffers, clock tree      24,461         17,596         14,762
hold buffers, global routing  8,810          12,657         18,366
overflow (tracks)             18,439         329            41
edges over capacity           14,939         243            40
router DRC                    0              2 (M8)         0
WC setup, BC setup (ps)       +247, +870     +241, +827     +298, +912
WC hold, BC hold (ps)         +39, +7        +9, -17        -6, -19
layout wall time (min)        66             30             30
detailed routing peak (GB)    11.3           12.3           12.4
============================= ============== ============== ==================

The fourth attempt took the settings above, at the release's density of 0.60, on the
netlist of the shipped RTL. The worst hold miss after its clock tree was 29 ps, at the data
pins of the pool and app memories, which is the macros' own 50 ps of hold, and the 822 ps
misses of the release are gone. Its overflow lay almost wholly in the middle of the die,
about 200 by 150 µm where the decoder's lane logic is packed between the macro columns,
in both directions. The standard cells fill only 16 % of the core, so the fifth attempt
spreads them to a placement density of 0.45 and routes on M8 as well (``place_density_core``
and ``routing_top_core`` in ``syn/config.mk``). That leaves 329 tracks of overflow, nearly
all horizontal and scattered over the upper middle of the die, and two ``Min Step``
violations on M8, the same kind as in ``bt_harq`` and ``bt_load``. Its hold misses are at
the write-data pins of the app memory's macros and between neighbouring registers of a
check node unit (``message_rc_r`` to ``message_rd_r``), whose clocks differ by about 40 ps
after routing, while the hold repair ran on the clock tree's estimate before routing. A
hold margin in the repair, or repair after detailed routing, would be the next step.

The same settings were first run on a netlist of the second attempt at the whole top's
timing, whose core registers its abort and ROM inputs, and that RTL was not kept (section
Whole top). It overflowed by 41 tracks with no DRC violation, so the overflow left moves by
hundreds of tracks with small changes of the netlist. No core layout is clean, so no core's
routed netlist has an equivalence proof.

The core was laid out again on the netlist of the present RTL (711,172 cells and 323 macros
from synthesis, with the loader's 96 ``fakeram7_128x64`` and the check unit's flop banks),
with the settings of ``syn/config.mk``, the macro placer and the hold margin of 20 ps
included (``make pnr-run PNR_UNIT=core PNR_BUDGET=5400``). The clock tree's latency was
572.7 to 625.7 ps at WC, the clock tree stage added 10,384 hold buffers and the repair after
global routing 9,779. Global routing ended its 30 passes with 10,603 tracks of overflow, and
10,349 edges were still over capacity after repair by the router's log (8,729 in its
report), in the middle and the upper middle of the die. M6 held 3,044 tracks of the overflow
and M8 1,558. Detailed routing ended with 379 violations, 373 of them ``Min Step`` on M8, and
one net unrouted, because the count no longer fell (``DRT-9984``), and the flow stopped
there. Timed after global routing (``make pnr-stage PNR_UNIT=core``) it meets setup
(+268 ps at WC, +773 ps at BC) and hold (+34 ps at WC, +20 ps at BC). Detailed routing
peaked at 17.6 GB. Two floorplans of its own were worse (section Floorplans).

``bt_dec`` was laid out on the netlist of the present RTL (531,675 cells and 227 macros from
synthesis) with the settings of ``syn/config.mk`` (``make pnr-run PNR_UNIT=dec``). The macro
placer put the macros around the die's edges and the lane logic in the middle. Detailed
routing ends with no violation and timing is met at both corners (+362 and +34 ps at WC,
+927 and +11 ps at BC), so the hold margin cleared the release's miss of 5 ps at BC. Global
routing ends with 1,869 tracks of overflow (1,415 edges in the router's report), mostly
horizontal on M4 and M6 among the cyclic shifts of the datapath (``u_read_shift``,
``u_write_shift``) at x = 200 to 300 µm and y = 50 to 300 µm, with the check node units'
registers beside them. The clock tree stage added 23,834 hold buffers and the repair after
global routing 5,177, and the flow used at most 9.6 GB. With the cells placed at a density of 0.45, as in the core, global routing overflowed
by 3,012 tracks instead, so the density of 0.60 stays. No floorplan of its own was tried on
``bt_dec``, whose overflow lies among logic and not beside macros.

The top around four cores needs the abstract of a clean core layout (LEF and Liberty), and
no core layout is clean. The top was therefore not laid out.

Not run
-------

- The gate-level runs above were made from the netlists of ``make synth`` before synthesis
  built the buffer trees and before ``bt_out`` registered its write response. Only the reset
  runs of ``bt_csr``, ``bt_jobq`` and ``bt_harq`` have been repeated, on the netlists of the
  results table.
- ``bt_jobq`` and ``bt_harq`` miss the 125 ps of synthesis slack that they must keep, with
  estimates of 13 and 15 ps and unrepaired figures of 41 and -166 ps (section Results).
  ``bt_csr`` keeps it (277 and 243 ps). The synthesis target of each is met, their layouts
  are clean and their netlists are proved.
- The abort answer of ``bt_jobq`` runs from ``i_job_free_id`` straight to ``o_abort_job``,
  and the estimate leaves it 13 ps. Logic added on it will miss.
- The whole top was not laid out, because no core layout finished.
- ``bt_out``'s row in the results table and the proof of its synthesized netlist are of
  commit ``dd2c73a``, and it has no gate-level run of the current RTL. Its layout and the
  proof of its routed netlist are of the current RTL (section Layout).
- The gate-level runs other than those three reset runs, and ``make synth-top``, are of the
  netlists before code-block packing and were not repeated on commit ``42581f9`` or later.
- ``make equiv`` has not run through all its units in one go on the present RTL. Each
  changed unit ran alone (``make equiv-run``). ``make synth`` ran through all its units.
- ``test_smoke`` has not run with its own checks on the netlist of the whole top or of a
  core. Only ``bt_chk`` ran as gates inside the RTL top, and the core's netlist was replayed
  (section Gate-level runs). A Verilator build of the top with the core's netlist (606,767
  cells) was not tried, because the machine's memory was taken by the layouts and by other
  simulations at the time.
- ``make pnr`` has not run through all its units in one go. The figures in the layout
  table come from ``make pnr-run`` of each unit, with the settings of the present commit.
- The routed netlists of ``bt_chk`` and ``bt_load`` are of their RTL before code-block
  packing, and have not been checked under the normal rule.
- ``make equiv-routed`` has not run through all its units in one go. The routed netlists of
  ``bt_csr``, ``bt_jobq``, ``bt_ingest`` and ``bt_harq`` were proved on layouts of the same
  netlists (section Equivalence). Those of the layouts made with the present settings were
  proved one unit at a time (``make equiv-routed EQUIV_ROUTED_UNITS=<unit>``) for
  ``bt_disp``, ``bt_rrec``, ``bt_out``, ``bt_load``, ``bt_core_pack``, ``bt_bg_rom`` and the
  encoder's six units. ``bt_chk``'s present layout and ``bt_dec``'s have no proof.
- A hierarchical core flow was not tried.
- The RTL top does not build in the team's Verilator test flow on this branch, because
  ``rtl/bt_top.f`` does not list the macro wrappers (``bt_ram_macro_1rw``,
  ``bt_ram_macro_1r1w``) and the macro models of ``rtl/macros``. The gate-level targets add
  them to their own file lists.

