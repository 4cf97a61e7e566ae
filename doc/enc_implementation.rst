Encoder implementation
======================

The encoder is synthesized, timed, checked and laid out with the flow of the decoder (see
Implementation). The PDK, cells, corners, clock of 2,500 ps and synthesis settings are the
same. ``syn/bt_top.sdc`` serves the encoder unchanged, because ``bt_enc_top`` and each of its
units have the same clock and reset ports (``i_clk``, ``i_rst_n``) and the same port rules,
with 40 % of the period outside the unit at every port. The encoder adds no timing exception
to the reset rule of Implementation, section Constraints. The tools that run each step are
listed in ``tools/README.rst``.

Each unit is synthesized alone from the packages and shared modules of ``rtl/bt_enc_top.f``
and its own list (``rtl/enc/bt_enc_<unit>.f``). ``bt_enc_seg`` also reads the ingest package,
which gives its count width. The whole encoder is synthesized once more as one flat design,
which is the only run that times the paths between units.

Every figure below comes from the make target named with it, run on the RTL of commit
``5b1bd80``, except those of ``bt_enc_csr`` and ``bt_enc_jobq``, which are of the later
commits given with them. The targets write their reports under ``build/``. Slacks are in picoseconds and
areas in square micrometres. The figures (estimate, unrepaired, WC and BC setup, hold) have
the meaning given in Implementation, section Timing figures. A unit meets its synthesis
target when both the estimate and the WC setup slack are zero or more.

Units
-----

Measured by ``make synth-units`` with ``SYNTH_UNITS`` set to the six encoder units (each unit
also by ``make synth-<unit>``, such as ``make synth-enc_csr``). The row of ``bt_enc_ldpc`` was
measured again by ``make synth-enc_ldpc`` after its step list was padded. The rows of
``bt_enc_jobq`` and ``bt_enc_csr`` were measured again by ``make synth-enc_jobq`` on commit
``cc11c2f``, where the job queue registers its ring read outputs, and by ``make
synth-enc_csr`` on commit ``43cf6af``, where the shared ring module adds a completion without
head write-back to its interrupt count a cycle after it. ``make synth`` builds the
same units after those of the decoder. Cells and area include the macros.

=========== ====== ========= ===== ====== ===== ======== ========== ======== ======== ======= ======= ======
Unit        Cells  Registers Area  Macros Macro Estimate Unrepaired WC setup BC setup WC hold BC hold Target
                                          area
=========== ====== ========= ===== ====== ===== ======== ========== ======== ======== ======= ======= ======
bt_enc_csr  7,218  1,437     987   0      0     336      259        397      925      32      16      met
bt_enc_jobq 23,838 5,888     5,289 8      1,835 15       76         128      284      6       -4      met
bt_enc_seg  29,291 3,887     3,884 0      0     133      234        600      1,014    31      16      met
bt_enc_ldpc 48,740 8,662     8,152 6      1,376 80       397        634      1,026    7       -4      met
bt_enc_rm   26,177 6,606     6,030 8      2,202 0        59         100      270      7       9       met
bt_enc_out  29,739 8,291     5,607 5      1,147 1        86         132      284      24      -4      met
=========== ====== ========= ===== ====== ===== ======== ========== ======== ======== ======= ======= ======

The table is of earlier commits of each unit. The figures of the present RTL are in the
results table of the implementation chapter, from one run of ``make synth``, where every
encoder unit meets its target with an estimate of 18 ps or more. ``bt_enc_out`` now keeps its
header records in a RAM-backed queue, because its 5,824 bits of flops exceeded synthesis's
memory limit of 4,096 bits.

Every unit meets its target. An earlier ``bt_enc_seg`` missed the estimate by 14 ps on the
path from ``i_aborted`` to ``o_info_push``, because the push of a dropped record followed the
abort flag of the job in the same cycle. The unit now pushes dropped records from a state of
their own, and the path is gone.

The estimates of ``bt_enc_rm`` (0.4 ps) and ``bt_enc_out`` (1 ps) are set by paths from an
input straight to an output, which have 20 % of the period in the unit constraints. Any logic
added on them will miss. The WC netlist meets them by 100 ps and 132 ps. The estimate of
``bt_enc_jobq`` (15 ps) is set in the same way, by the abort answer, which a header issue in
the answer cycle decides (``i_hdr_issue_job`` to ``o_abort_rsp_found``). Its ring read
outputs leave from registers.

In ``bt_enc_csr`` the estimate is set by a head write's response (``i_hwb_done_valid``) on
its way to a ring's completion count (``counted_r``), and the unrepaired figure by a write's
byte strobes on their way to a ring's count of unwritten completions. A new completion
reaches the count only through a register.

Worst paths
-----------

The table gives each unit's worst path by the estimate (``build/syn/<unit>/estimate.rpt``) and,
where it differs, its worst register path by the unrepaired figure
(``build/syn/<unit>/paths.rpt``), from ``make synth-<unit>``. Depth counts the cells after the
launching register or port. For ``bt_enc_jobq`` the worst path by the unrepaired figure ends
at an output, and the table gives it. The rows of ``bt_enc_csr`` and ``bt_enc_jobq`` are of
the commits of their synthesis rows.

=========== ================================ ===================================== ===== ===== ==========
Unit        Start                            End                                   Depth Slack Figure
=========== ================================ ===================================== ===== ===== ==========
bt_enc_rm   ``i_cb_rec``                     ``o_cb_pop``                          6     0     estimate
bt_enc_out  ``i_bits_count``                 ``o_bits_ready``                      6     1     estimate
bt_enc_jobq ``i_hdr_issue_job``              ``o_abort_rsp_found``                 6     15    estimate
bt_enc_ldpc ``core_col_r``                   ``o_info_pop``                        10    80    estimate
bt_enc_seg  ``u_pack.write_ptr_r``           ``u_pack.gear_r``                     17    133   estimate
bt_enc_csr  ``i_hwb_done_valid``             ``g_ring[0].ring_regs.counted_r``     21    336   estimate
bt_enc_csr  ``i_apb_pstrb``                  ``g_ring[1].ring_regs.unwritten_r``   24    259   unrepaired
bt_enc_jobq ``i_hdr_issue_valid``            ``o_abort_rsp_found``                 6     76    unrepaired
bt_enc_rm   ``u_fetch.read_valid_r``         ``u_fetch.gen_word_r``                30    366   unrepaired
=========== ================================ ===================================== ===== ===== ==========

Memories
--------

Every RAM of the encoder above 4,096 bits is a 1R1W wrapper and is built from
``fakeregfile`` macros of the shape that needs the fewest (RAM wrappers, section Tiling). Fill
is the share of the macro bits that the array uses. ``make synth-<unit>`` lists each instance
in ``build/syn/<unit>/rams.txt``. The row of ``bt_enc_jobq`` is of commit ``cc11c2f``.

=========== ============================ ===== ===== ===== ====== ============================ ====
Unit        Instance                     Ports Depth Width Bits   Macros                       Fill
=========== ============================ ===== ===== ===== ====== ============================ ====
bt_enc_jobq ``u_sched.u_jobs``           1R1W  16    480   7,680  8 x ``fakeregfile_64x64``    23 %
bt_enc_ldpc ``u_info_ram``               1R1W  64    384   24,576 6 x ``fakeregfile_64x64``    100 %
bt_enc_rm   ``u_ram``                    1R1W  256   256   65,536 8 x ``fakeregfile_128x64``   100 %
bt_enc_out  ``u_burst.wdata_fifo.u_ram`` 1R1W  64    289   18,496 5 x ``fakeregfile_64x64``    90 %
=========== ============================ ===== ===== ===== ====== ============================ ====

The whole encoder also holds the stream buffer of its ``bt_ingest`` instance
(``u_ingest.u_stream.u_buffer``, 4 x ``fakeregfile_128x64``), 30 macros in all. In it the job
store of ``bt_enc_jobq`` keeps 7 of its 8 macros (see Whole encoder).

Whole encoder
-------------

``make synth-enc_top`` synthesizes ``bt_enc_top`` flat and times the netlist at both corners.

================================= ======================
Figure                            ``make synth-enc_top``
================================= ======================
cells, macros included            173,627
registers                         37,649
area (µm²)                        32,446
macros                            30
estimate (ps)                     33
unrepaired (ps)                   17
WC setup (ps)                     421
BC setup (ps)                     958
WC hold (ps)                      6
BC hold (ps)                      -6
================================= ======================

The figures meet the target. The worst path by the estimate runs inside ``bt_enc_ldpc``, from
``u_ldpc.core_col_r`` to ``u_ldpc.u_front.select_step_r`` (depth 16), where the column count
drives 199 and then 159 pins through single inverters. Layout must buffer these nets.

The target nevertheless fails in its last step, the check of the macros against the tiling
rule. In the whole encoder ``u_jobq.u_sched.u_jobs`` holds 7 ``fakeregfile_64x64`` in place of
8. Synthesis removed the second column (bits 64 to 127 of the job record), because no logic
of the encoder reads those bits. The unit alone keeps all 8, because there they reach a port.
The figures above are read from the reports that the run wrote before the check
(``synth.log``, ``results.rpt``, ``sta_wc.txt``, ``sta_bc.txt``, the netlist).

The table gives the worst path between each pair of units by the WC netlist figure, from
``build/syn/enc_top/sta_wc_crossings.rpt``. Paths that start or end at a port of the encoder
take the 40 % of the period that the constraints give a port.

==================================== ============================================ =====
Start                                End                                          Slack
==================================== ============================================ =====
``i_apb_pstrb``                      ``u_csr.g_ring[3].ring_regs.tail_r``         442
``u_out.u_wr.tag_fifo.read_ptr_r``   ``u_csr.g_ring[0].ring_regs.counted_r``      720
``i_sys_wready``                     ``u_out.u_wr.w_slice.out_data_r``            794
``i_sys_arready``                    ``u_ingest.u_desc_slice.skid_data_r``        794
``u_out.u_pack.fill_r``              ``u_rm.u_stream.skid_data_r``                825
``u_out.u_hdr.rec_fifo.read_ptr_r``  ``u_jobq.u_emit.aborted_r``                  1,002
``u_info_hand.rptr_r``               ``u_ldpc.u_pack.buffer_r``                   1,117
==================================== ============================================ =====

Every other pair has more than 1,200 ps.

Synthesis lint
--------------

The synthesis lint of ``make elab`` was run on the encoder as a build of its own, given on the
command line (``make elab BUILDS=enc enc_FILES="-f rtl/bt_enc_top.f" enc_TOPS=bt_enc_top``),
because ``BUILDS`` does not name the encoder yet. The same lint was run by hand on each unit
with its synthesis file list. No run found a latch, combinational loop, undriven net or net
with more than one driver, and none gave a warning.

Equivalence
-----------

Measured by ``make equiv-run EQUIV_UNIT=<unit>`` with ``EQUIV_THREADS=2`` and
``EQUIV_WALL=1200``. The method is that of Implementation, section Equivalence. Every netlist
checked is byte for byte that of ``make synth-<unit>``. Times are the checker's own, without
the synthesis of the guide (20 to 60 s a unit).

=========== ====== ======================== ====== ===============
Unit        Cells  Netlist                  Time   Result
=========== ====== ======================== ====== ===============
bt_enc_csr  7,218  synthesized              2 s    equivalent
bt_enc_jobq 23,838 synthesized              5 s    equivalent
bt_enc_seg  29,291 synthesized              51 s   equivalent
bt_enc_rm   26,177 synthesized              103 s  equivalent
bt_enc_out  29,739 synthesized              60 s   equivalent
bt_enc_ldpc 48,740 synthesized              260 s  equivalent
bt_enc_csr  8,338  routed, current flow     2 s    equivalent
bt_enc_seg  37,967 routed                   132 s  equivalent
bt_enc_jobq 29,921 routed, current flow     5 s    equivalent
bt_enc_rm   42,383 routed                   81 s   equivalent
bt_enc_out  35,880 routed                   60 s   equivalent
bt_enc_ldpc 56,879 routed, current flow     119 s  equivalent
=========== ====== ======================== ====== ===============

Every synthesized unit netlist of the encoder is proved under the normal rule, from power-up
and without a reset. The routed rows were measured by
``make equiv-run EQUIV_NETLIST=routed EQUIV_UNIT=<unit>`` with ``EQUIV_WALL=600``, on the
layouts made before the change of the port constraints (see Layout), and the rows marked
current flow on layouts made after it.

The rows of ``bt_enc_csr`` and ``bt_enc_jobq`` were measured again on the commits of their
synthesis rows, by ``make equiv-run EQUIV_UNIT=<unit>`` and ``make equiv-routed
EQUIV_ROUTED_UNITS=<unit>`` with the defaults of four threads and 3,600 s, on the netlist of
``make synth-<unit>`` and on the layout of the second layout table. Each peaked below 1 GB.

Before its step list was padded to a power of two, ``bt_enc_ldpc`` read past the end of the
list, and its check ended with no answer after 869 s under the normal rule. The same netlist
was proved in 375 s with an unknown of the RTL taken as any value (``golden_x: dont_care``).
Neither run is of the current RTL.

Gate-level reset
----------------

Measured by ``make gate-reset`` with ``GATE_RESET_UNITS`` set to the six units and
``enc_top`` (each also by ``make gate-reset-run GATE_UNIT=<unit>``). Each netlist starts with
every register and macro word unknown and is held in reset for 16 cycles with every input at
0, then runs 8 idle cycles. An output counts as a control output by its name (``valid``, ``ready``, ``irq``,
``busy`` and single-bit strobes).

=========== ======= ======= =============== ==================================================
Netlist     Outputs Control Unknown control Unknown data outputs
=========== ======= ======= =============== ==================================================
bt_enc_csr  18      4       none            none
bt_enc_jobq 16      5       none            ``o_desc_req_addr``, ``o_job``, ``o_tb_req_addr``,
                                            ``o_tb_req_bytes``
bt_enc_seg  8       4       none            ``o_info_col``, ``o_info_rec``, ``o_info_wdata``
bt_enc_ldpc 7       2       none            ``o_cb_rec``, ``o_cb_wdata``
bt_enc_rm   8       3       none            ``o_bits``, ``o_bits_count``, ``o_bits_last``,
                                            ``o_blk``
bt_enc_out  25      11      none            ``o_hdr_issue_job``, ``o_job_done``,
                                            ``o_sys_awaddr``, ``o_sys_awlen``,
                                            ``o_wr_err_ring``
bt_enc_top  22      7       none            ``o_sys_araddr``, ``o_sys_arid``, ``o_sys_arlen``,
                                            ``o_sys_awaddr``, ``o_sys_awlen``
=========== ======= ======= =============== ==================================================

Every control output is known after reset, and each unknown data output is the payload of a
valid that is low. The name rule counts the pops, pushes and pulses (``o_cb_pop``,
``o_info_pop``, ``o_cb_push``, ``o_info_push``, ``o_block_pulse``, ``o_job_pulse``) as data,
and each of them was known after reset.

The rows of ``bt_enc_csr`` and ``bt_enc_jobq`` were measured again by ``make gate-reset-run
GATE_UNIT=<unit>`` on the netlists of their synthesis rows. The ring read outputs of
``bt_enc_jobq`` (``o_read_start``, ``o_read_job`` and ``o_read_drop``) are four bits wide, so
the name rule counts them as data, and they were known after reset.

Layout
------

``make pnr`` lays out the encoder's units with the decoder's (implementation chapter, section
Layout). With the present settings and RTL all six are clean, and the figures of each are in
the layout table of that chapter. The rows below are of earlier layouts. Each unit is laid out
by ``make pnr-run PNR_UNIT=<unit> PNR_SYNTH=0`` from its netlist of ``make synth-<unit>``, with ``syn/config.mk`` and ``syn/bt_top.sdc`` as for the decoder
(``CORNERS`` WC and BC, a core utilization of 45 %, a macro halo of 2 µm unless a row says
otherwise). A layout is clean when every signal net with two or more pins is routed, detailed
routing reports no DRC violation, global routing ends with no overflow and no edge over
capacity, and no setup or hold slack is negative at either corner.

The rows below were laid out before commit ``34be4a1``, which made the port delays count from
the clock at a register of the unit once the clock tree is built (``syn/cts_ports.tcl``) and
gave the macros early clock pins. The rows of that flow follow in the second table.

=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ========== ========
Unit        Cells  Macros Core area Overflow Router DRC WC setup BC setup WC hold BC hold Result     Attempts
                          (µm²)     (edges)
=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ========== ========
bt_enc_csr  8,196  0      2,043     0 (0)    0          467      964      63      27      clean      1
bt_enc_jobq 31,474 8      11,565    0 (0)    0          78       259      60      14      clean      2
bt_enc_seg  37,967 0      8,592     0 (0)    0          174      304      59      19      clean      1
bt_enc_ldpc 63,313 6      18,108    0 (0)    0          713      1,063    47      12      clean      2
bt_enc_rm   42,383 8      13,448    0 (0)    0          44       238      57      15      clean      1
bt_enc_out  35,880 5      12,465    0 (0)    0          97       262      55      14      clean      2
=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ========== ========

Cells are the standard cells, buffers and taps included, without fill. Overflow is in tracks
at the end of global routing, and the edges still over capacity after repair are in
parentheses. Attempts count every layout of the unit in this flow. The first layout of
``bt_enc_out`` was made from a netlist of older RTL, and the row of ``bt_enc_ldpc`` is of its
netlist from before the step list was padded (48,643 cells).

The first layouts of ``bt_enc_jobq`` and ``bt_enc_ldpc``, with the halo of 2 µm, ended global
routing with overflow on M6 beside the pin column of one ``fakeregfile_64x64``, the pattern
that the decoder's units showed at ``fakeregfile_128x64``. In ``bt_enc_ldpc`` the two edges
carried the write-data nets from ``i_info_wdata`` to a macro of ``u_info_ram``. The second
layouts keep 4 µm to the left and right of each macro, where its pins are
(``macro_halo_enc_jobq``, ``macro_halo_enc_ldpc``), and are clean. They were made with
``MACRO_PLACE_HALO`` on the command line, and ``syn/config.mk`` now holds the same halo.

=========== ===================================== ==================
Unit        Halo 2 µm                             Halo 4 µm at pins
=========== ===================================== ==================
bt_enc_jobq 1 (1), 31,638 cells, WC setup 31      0 (0), clean
bt_enc_ldpc 2 (1), 62,674 cells, WC setup 676     0 (0), clean
=========== ===================================== ==================

Both first layouts routed without a DRC violation and met setup and hold at both corners.

In the flow after ``34be4a1`` the first layout of ``bt_enc_rm``, with the halo of 2 µm, ended
with 2 tracks of overflow on two M6 edges above one ``fakeregfile_128x64``. The write-data nets
(``i_cb_wdata``) of the macro beside it, whose pin column faced it 2.8 µm away, crossed it on
M6. Its second layout keeps 4 µm at the pins (``macro_halo_enc_rm``) and is clean.

After commit ``34be4a1`` the units were laid out again, one at a time, on their current
netlists and with the halos of ``syn/config.mk``. The rows of ``bt_enc_csr`` and
``bt_enc_jobq`` were laid out once more on the netlists of their synthesis rows (commits
``43cf6af`` and ``cc11c2f``), by ``make pnr-run PNR_UNIT=<unit>``, which synthesized the unit
again with the same netlist, on four cores, in about 35 s and 51 s with synthesis and the
timing of the routed design. Each was clean at its first attempt. Every unit of the encoder has a clean layout in
this flow.

=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ==========
Unit        Cells  Macros Core area Overflow Router DRC WC setup BC setup WC hold BC hold Result
                          (µm²)     (edges)
=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ==========
bt_enc_csr  8,338  0      2,172     0 (0)    0          438      941      40      20      clean
bt_enc_jobq 29,921 8      11,798    0 (0)    0          118      276      33      19      clean
bt_enc_seg  33,543 0      8,592     0 (0)    0          194      310      35      19      clean
bt_enc_ldpc 56,879 6      18,116    0 (0)    0          821      1,132    34      11      clean
bt_enc_rm   32,167 8      13,448    2 (2)    0          55       245      30      20      not clean
bt_enc_rm   32,394 8      13,448    0 (0)    0          91       259      32      19      clean
bt_enc_out  34,346 5      12,465    0 (0)    0          102      262      27      14      clean
=========== ====== ====== ========= ======== ========== ======== ======== ======= ======= ==========

Layout of the whole encoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole encoder was laid out by ``make pnr-run PNR_UNIT=enc_top PNR_SYNTH=0`` from the
netlist of ``make synth-enc_top``, on four cores, with a budget of 2,400 to 3,300 s
(``PNR_BUDGET``). It holds the stream buffer of its ``bt_ingest`` and the two buffer
hand-overs, which no unit layout covers. ``PNR_SYNTH=0`` is needed because
``make synth-enc_top`` exits with the error of its macro check (see Whole encoder).

======= ================ ======= ========= ======== ======== ======== ======= ======= =========
Attempt Settings         Cells   Core area Overflow WC setup BC setup WC hold BC hold Result
                                 (µm²)     (edges)
======= ================ ======= ========= ======== ======== ======== ======= ======= =========
1       45 %, halo 4 µm  212,661 72,405    3 (2)    54       239      47      9       not clean
2       40 %, halo 8 µm  213,259 81,509    2 (1)    64       267      47      2       not clean
3       as 2, density    201,847 81,370    1 (1)    204      307      18      -2      not clean
        0.50, new flow
======= ================ ======= ========= ======== ======== ======== ======= ======= =========

Every attempt routed every net without a DRC violation. The first two were made before the
step list of ``bt_enc_ldpc`` was padded (netlist of 174,830 cells) and before commit
``34be4a1``. The third was made on the current netlist and flow.

In the first attempt one of the two edges still over capacity lay at the pin column of a
``fakeregfile_128x64`` of ``u_ingest.u_stream.u_buffer``, and the other among standard cells,
with a clock net among its nets. The second kept 8 µm at the pins of each macro, as ``bt_out``
of the decoder needed, at 40 % utilization. An edge at the pins of a ``fakeregfile_64x64`` of
``u_ldpc.u_info_ram`` then cleared in repair, and the edge left lay among standard cells, 22 µm
from the right edge of the die and away from every macro. The third also placed the cells at
a density of 0.50. Its one edge left lies on the side without pins of a ``fakeregfile_64x64``
of ``u_ldpc.u_info_ram``, and it misses hold at BC by 1.6 ps at a write-data pin of the job
store of ``bt_enc_jobq``. The whole encoder has no clean layout after three attempts.
Not run
-------

- ``make equiv`` and ``make gate-reset`` have not run through the decoder's units and the
  encoder's together, and ``make synth`` has (implementation chapter, section Results).
  ``make pnr`` has not run in one go, and the layout figures come from ``make pnr-run`` of
  each unit.
- ``make elab`` has run on the encoder only with the build given on the command line (see
  Synthesis lint).
- ``make gate-smoke`` and ``make gate-replay`` have not run on any encoder netlist. Both are
  built around the decoder's top and its testbench, and the encoder's testbench has not been
  wired into them.
- The whole encoder has no equivalence run, and of the layouts of the current flow only those
  of ``bt_enc_csr``, ``bt_enc_jobq`` and ``bt_enc_ldpc`` have a routed equivalence run.
- ``make synth-enc_top`` and the layout of the whole encoder were not run again on the present
  RTL of ``bt_enc_csr``, ``bt_enc_jobq`` and ``bt_enc_top``, so their figures are of the
  earlier RTL.
- The whole encoder has no clean layout (Layout of the whole encoder).
