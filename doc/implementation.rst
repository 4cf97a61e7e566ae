Implementation
==============

The block is synthesized unit by unit for the ASAP7 PDK of the reference flow, with RVT
cells at the slow corner and one clock of 2,500 ps (400 MHz). Each netlist is then timed at
the slow and the fast corner. The RAM wrappers are still behavioural, so every RAM instance
is left as a black box and listed with the macros that it needs. Two small units are taken
through placement and routing. The synthesis commands, their options and the tools that run
each step are described in ``tools/README.rst``.

Every figure below comes from the make target named with it, run on the RTL as it stands.
The targets write their reports under ``build/syn``.

Corners and clock
-----------------

======= ========================== ======= ====== =========================================
Corner  Liberty (NLDM, RVT)        Supply  Temp.  Used for
======= ========================== ======= ====== =========================================
WC      ``asap7sc7p5t_*_RVT_SS``   0.63 V  100 °C synthesis, setup and hold
BC      ``asap7sc7p5t_*_RVT_FF``   0.77 V  25 °C  setup and hold
======= ========================== ======= ====== =========================================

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
together need up to 120 % of the period, so paths across units are judged only where the
whole top is built. The minimum delays are chosen so that an output that meets its own hold
check never breaks the hold assumption of the input that it drives.

There is one timing exception. ``i_rst_n`` has no input delay in synthesis and up to
placement, because the reset net reaches every register with a reset and has no buffers
until placement, which makes its timing meaningless before then. The layout hook
``syn/cts_reset.tcl`` gives it the budget of the data inputs before clock tree synthesis,
and the constraints written from then on keep it. There are no false paths and no multicycle
paths.

Synthesis settings
------------------

The RAM wrappers ``bt_ram_1rw`` and ``bt_ram_1r1w`` are black boxes, one for each set of
parameters. Their cells, registers and area are not in the counts below. Paths that begin
or end at a RAM port are in the synthesis estimate, which takes RAM outputs as valid at 40 %
of the period and RAM inputs as due at 60 %, but not in the reports of the netlist.

Registers keep the polarity of the RTL, so that the equivalence check can pair them.

Timing figures
--------------

Each unit is given three setup figures and two hold figures.

========== ===================================================================================
Figure     Meaning
========== ===================================================================================
estimate   the synthesis estimate of the laid-out unit: wires of a rough placement, clock
           tree, port buffers and the buffering of long nets, RAM ports with the assumed times
unrepaired the netlist with ideal clocks and wire loads by fan-out, before any buffering, so
           that nets of high fan-out make it pessimistic
WC setup   the netlist at the slow corner with pin loads only, which is optimistic
hold       the netlist at each corner with ideal clocks and pin loads only
========== ===================================================================================

A unit meets its synthesis target when both the estimate and the WC setup slack are zero or
more. Hold is repaired and judged after clock tree synthesis, so the hold figures of the
netlist are listed only. An unrepaired slack below zero marks a path that depends on the
buffering of layout.

Results
-------

Measured by ``make synth-units`` (each unit also by ``make synth-<unit>``). Slacks are in
picoseconds and areas in square micrometres.

========= ======= ========= ====== ======== ========== ======== ======= ======= ======
Unit      Cells   Registers Area   Estimate Unrepaired WC setup WC hold BC hold Target
========= ======= ========= ====== ======== ========== ======== ======= ======= ======
bt_csr    8,015   1,545     1,090  -2       -111       68       27      16      missed
bt_jobq   20,801  4,896     2,931  8        -204       75       33      16      met
bt_disp   1,209   77        116    -47      -41        3        36      17      missed
bt_ingest 13,940  3,806     2,116  306      229        498      6       12      met
bt_rrec   53,002  13,688    7,798  72       -19        394      36      19      met
bt_harq   not run
bt_out    50,041  12,677    7,328  8        132        180      45      17      met
bt_load   72,143  18,083    10,832 247      280        361      11      14      met
bt_chk    15,250  3,219     2,223  127      191        248      27      15      met
bt_dec    422,239 81,470    61,029 8        -33        558      6       12      met
bt_core   519,645 102,472   75,508 35       -198       412      6       12      met
========= ======= ========= ====== ======== ========== ======== ======= ======= ======

``bt_core`` holds one ``bt_load``, ``bt_dec`` and ``bt_chk``, at ``LANES`` = 384. The block
holds four cores, so the cores alone come to about 2.1 million cells and 302,000 µm² of
logic.

Worst paths
-----------

The table gives the worst endpoint of the leading blocks of each unit, by the unrepaired
figure, as listed in ``build/syn/<unit>/paths.rpt`` by ``make synth-units``. Depth counts the
cells after the launching register or port.

========= ============================================ ===================================== ===== =====
Unit      Start                                        End                                   Depth Slack
========= ============================================ ===================================== ===== =====
bt_dec    ``u_dsched.u_issue.write_circulant_r``       ``u_dsched.u_issue.o_write`` (``up``) 35    -33
bt_dec    ``u_dpath.wb_context_r``                     ``u_dpath.g_lane[*].u_cnu.o_sel_app`` 28    521
bt_dec    ``u_dpath.wc_op_r``                          ``u_dpath.u_write_shift.up_r``        13    836
bt_dec    ``u_dpath.rb_op_r`` (shift amounts)          ``u_dpath.u_read_shift.up_r``         14    965
bt_core   ``u_dec.u_dsched.u_issue.write_circulant_r`` ``u_dec.u_dsched.u_issue.o_write``    34    -198
bt_rrec   ``u_place.run_rem_r``                        ``u_place.cursor_r``                  35    -19
bt_jobq   ``i_ring_tail``                              ``u_fetch.req_addr_r``                30    -204
bt_jobq   ``u_segment.state_r``                        ``u_segment.div_dividend_r``          50    -94
bt_csr    ``i_job_done``                               ``g_ring[*].ring_regs.timer_r``       32    -111
bt_csr    ``i_apb_paddr``                              ``count.iter_r``                      32    -103
bt_disp   ``i_done_valid``                             ``o_wb_cancel``                       12    -41
bt_out    ``i_rob_valid``                              ``o_rob_ready``                       6     132
bt_out    ``burst_former.held_r``                      ``burst_former.burst_fifo``           29    356
bt_load   ``i_wbrd_start_buffer``                      ``u_readout.gap_r``                   24    280
bt_chk    ``i_end_valid``                              ``u_unpack.gap_r``                    23    214
bt_ingest ``u_issue.beat_addr_r``                      ``u_issue.beat_addr_r``               46    229
========= ============================================ ===================================== ===== =====

The check-node and shifter paths of the decoder meet the clock with 521 ps or more at the
slow corner. The scheduler path of ``bt_dec`` is the worst path of a core. Synthesis
builds it anew in each context, and its slack ranges from -33 ps (``make synth-dec``) to
-296 ps (``make synth-dec SYNTH_RAMS=mock``). The paths
that miss are these.

- In ``bt_dsched_issue``, ``write_circulant_r`` indexes the order table (``order_write``),
  whose position indexes ``slot_table_r``, whose slot indexes ``pool_meta_r``, and the
  result is compared with zero and selects ``o_write.up``. These are three dependent table
  reads in one cycle. ``write_circulant_r`` only counts, so the order-table entry of the next
  value can be registered a cycle early, which takes the first read off the path.
- In ``bt_rrec_place``, ``run_rem_r`` is compared with ``run_room_r`` (``last_segment``),
  which forms ``start`` and ``load``. ``start`` selects the cursor, which is then advanced by
  an add and two subtractions and loaded into ``cursor_r`` in every slot. The advance can be
  computed for both cursor sources in parallel and chosen by ``start`` at the end.
- In ``bt_jobq_fetch``, each ring's tail is compared with its fetch pointer, the round-robin
  arbiter grants a ring, and the granted base is added to the index before ``req_addr_r``.
  At the top the tail comes from a register of ``bt_csr``, so the path has more time there
  than the unit budget gives it. Adding base and index per ring before the arbiter takes the
  adder off the path.
- In ``bt_jobq_segment``, the dividend mux takes ``tbs_lbrm`` times 3 and the ``k0``
  products of ``ncb_r`` in the same cycle as the state decode. Both products can be
  registered when the job is loaded.
- In ``bt_csr_ring``, a completion (``i_job_done``) is added to ``pending_r``, saturated and
  compared with the threshold (``fire_count``), and then clears ``timer_r`` and
  ``pending_r``. Registering the completion count before the add costs one cycle of
  interrupt latency.
- In ``bt_csr_count``, the APB write decode of the clear reaches the 32-bit counters through
  their increment logic. The clear can be registered.
- In ``bt_csr``, the APB read mux runs from ``i_apb_paddr`` to ``o_apb_prdata`` within the
  access. Registering the read data in the setup phase (``psel`` and not ``penable``) keeps
  zero wait states.
- In ``bt_disp``, the done routing (``i_done_valid`` through the arbiter to ``o_wb_*``,
  ``o_status_valid`` and ``o_done_ready``) and the dispatch (``i_core_blk_ready`` and
  ``i_abort_job`` to ``o_blk`` and ``o_out_blk_valid``) run from input to output and exceed
  the 20 % that the constraints leave such paths. At the top these paths pass through two or
  three units, and only the top run can judge them.

RAM ports
---------

With ``SYNTH_RAMS=mock`` each large array is cut to one word in its wrapper, so that the
paths at the RAM ports are timed as at a register. ``make synth-dec SYNTH_RAMS=mock`` gives
an estimate of 14 ps and these RAM paths:

========================================== ================================= ===== =========
Start                                      End                               Depth Slack
========================================== ================================= ===== =========
``u_dpath.rf_op_r``                        ``u_dpath.u_row_ram`` write data  30    691
``u_dpath.we_valid_r``                     ``u_dpath.u_app_ram`` write data  11    1,554
any start, the APP read word among them    ``u_dpath.u_read_shift``          13    846
========================================== ================================= ===== =========

A macro reads out later than a register. The fakeram models give 218 ps at their one corner,
so the read paths keep roughly 750 ps.

Memories
--------

Every RAM instance of the synthesized units holds more than 4,096 bits, so each must map to
macros. A one-port wrapper needs ``fakeram`` macros (one port, no write mask) and a 1R1W
wrapper ``fakeregfile`` macros (one read and one write port, both clocked by ``i_clk``, write
mask tied high). The map below takes the fewest macros of the right kind for each shape, as
listed by ``make synth-units`` in ``build/syn/<unit>/rams.txt``.

=============================================== ===== ===== ===== ========= ===========================
Instance                                        Ports Depth Width Bits      Macros
=============================================== ===== ===== ===== ========= ===========================
``bt_dec u_dpath.u_app_ram``                    1R1W  68    3,072 208,896   48 x ``fakeregfile_128x64``
``bt_dec u_dpath.u_row_ram``                    1R1W  46    5,760 264,960   90 x ``fakeregfile_64x64``
``bt_dec u_dpath.u_sign_ram``                   1R1W  316   384   121,344   18 x ``fakeregfile_128x64``
``bt_dec u_dpath.u_pool_ram``                   1R1W  38    3,456 131,328   54 x ``fakeregfile_64x64``
``bt_dec u_dsched.u_shift_table``               1R1W  80    72    5,760     2 x ``fakeregfile_128x64``
``bt_load g_buffer[0..1].u_ram``                1RW   66    3,072 202,752   12 x ``fakeram7_256x256`` each
``bt_chk u_banks``                              1R1W  44    384   16,896    6 x ``fakeregfile_64x64``
``bt_rrec g_bank[0..1].u_bank.g_buffer[0..1]``  1R1W  396   384   152,064   24 x ``fakeregfile_128x64`` each
``bt_ingest u_stream.u_buffer``                 1R1W  512   256   131,072   16 x ``fakeregfile_128x64``
``bt_out rob.ram``                              1R1W  528   256   135,168   20 x ``fakeregfile_128x64``
``bt_out burst_former.wdata_fifo.u_ram``        1R1W  64    289   18,496    5 x ``fakeregfile_64x64``
``bt_jobq u_sched.u_jobs``                      1R1W  16    464   7,424     8 x ``fakeregfile_64x64``
=============================================== ===== ===== ===== ========= ===========================

A core needs 242 macros (119,157 µm²) for 1,154,688 bits, so the four cores need 968. The
front end and output need 145 more, before ``bt_harq``. Wide and shallow arrays cost many
macros: the row store of a core alone needs 90.

Layout
------

``make pnr-run PNR_UNIT=<unit>`` synthesizes the unit, runs the stock OpenROAD flow on its
netlist with ``syn/config.mk`` (``CORNERS`` WC and BC), and times the routed design at both
corners with the extracted parasitics (``syn/layout_check.tcl``). A layout is clean when
the router reports no DRC violation, global routing no overflow, the wiring check no fault,
and no slack is negative.

======== ===== ========= ====== ========= ========= ========= ========= ==========
Unit     Cells Core area Router WC setup  BC setup  WC hold   BC hold   Result
                         DRC
======== ===== ========= ====== ========= ========= ========= ========= ==========
bt_csr   9,589 2,401     0      34        230       38        20        clean
bt_disp  1,169 1,148     0      -7        210       12        6         not clean
======== ===== ========= ====== ========= ========= ========= ========= ==========

``bt_disp`` misses setup by 7 ps on the input-to-output paths named above. Its die is
sized by its 1,303 ports, at 10 % utilization.

Not run
-------

- ``bt_harq`` has no RTL yet, so ``make synth-harq`` fails and ``make synth-units`` fails with
  it.
- The whole top (``make synth-top``, four cores built once) needs ``bt_harq``. It is the only
  run that times paths across units.
- Units with RAM wrappers are not laid out, because the wrappers map to no macro yet.
- RAM ports are timed with one-word registers in place of macros, not with the macro
  timing models.
- No equivalence check of a netlist against its RTL, and no simulation of a netlist, has
  been run.
