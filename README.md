# Batam-LDPC

Batam-LDPC is a 5G NR uplink shared-channel LDPC decoding subsystem in SystemVerilog,
release 1.0. It takes a transport-block descriptor from one of four rings in system memory,
recovers every code block's circular buffer from the demapper's soft bits, combines it with
the stored HARQ soft buffer, decodes it on one of four layered normalized min-sum cores,
and writes the decoded bits, per-block status and a job header back to memory in
transport-block order.

```
 APB4 ── bt_csr ───────────────────────────────────────────────────── o_irq
           │ rings, doorbells, abort, slots         ▲ completions, head write-back
 AXI 256 ──┼─ bt_ingest ◄── descriptors ── bt_jobq ── tasks ── bt_disp
  (read)   │      │ 32 LLRs/cycle                          │ blocks in dispatch order
           │   bt_rrec ── 64 sums/cycle ── bt_harq ── 64 values/cycle ── bt_core x4
 AXI 512 ───────────────────────────────────┘  ▲ write-back read-out ─┘  (bt_load,
 AXI 256 (write) ── bt_out ◄── reorder buffer ◄── hard bits, status ──────  bt_dec, bt_chk)
```

## Features

- Both base graphs and every lifting size, segmentation and rate recovery per
  3GPP TS 38.212 (sections 5.2.2, 5.3.2 and 5.4.2), Qm 1 to 8, one to four layers,
  redundancy versions 0 to 3 and limited-buffer rate matching.
- Layered normalized min-sum with 8-bit APP values and 6-bit compressed messages, a
  sixteen-entry normalization table per job or the adaptive option, early termination on
  a clean iteration and a matching CRC, and a final check pass at the iteration limit.
- HARQ soft combining with saturating 8-bit adds, a slot table with generations and an
  address-hazard table, written back in 16-beat bursts on its own 512-bit AXI port.
- Four descriptor rings with doorbells, priority queues with aging, in-order completion,
  ring head write-back, interrupt coalescing, job abort and per-core counters.
- Every RAM above 4,096 bits is built from the ASAP7 platform's memory macros inside one of
  two wrappers, with the team's own simulation models of the macros.

The specification is in `doc/`. Its chapters are Interface (ports, descriptor, status,
registers, ordering and error rules), Decoder arithmetic (every rounding and saturation
rule), Microarchitecture, Decoder core, RAM wrappers and one chapter per unit in
`doc/units/`. Verification is described in the Test plan, Coverage, Formal verification
and HARQ ordering models chapters, synthesis, equivalence and layout in Implementation,
decoding performance in Decoder accuracy, and the review of the plan in Design review. The
register header for software is `sw/bt_regs.h`, which a test checks against the interface
chapter's register tables.

## Building and testing

The test command is `make lint test elab test-sim2 formal`, which `.ci/run` calls after
installing the packages it uses. Python 3.11 with cocotb 2.1, cocotbext-axi,
cocotbext-apb, py3gpp, NumPy, pytest and pytest-xdist is needed, plus Verilator 5.052,
slang and SymbiYosys. `make test` runs on as many workers as `nproc` reports (`JOBS` sets
another count), hands the longest tests out first, builds each Verilator model once, and
ends with the CPU seconds of its longest tests. The test plan (section Where tests run)
lists the tests that run outside CI and the cases that CI runs shorter.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build, waivers in `rtl/lint_waivers.vlt` |
| `make test` | every unit bench and top-level test (cocotb on Verilator, pytest), the register header check and the generators' self-checks |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make test-sim2` | every top-level test of `make test` on the second simulator |
| `make formal` | SymbiYosys proofs of the reorder buffer, the HARQ hazard table and the HARQ slot table |
| `make perf` | the tests marked perf: largest blocks, throughput, the decoder's full-size set and the RAM tilings' long random runs |
| `make regress SEEDS=N` | the two random top-level tests over seeds 1 to N |
| `make coverage` | line, branch and functional coverage of every bench, per unit |
| `make accuracy` | bit-true model against a floating-point decoder in NumPy |
| `make model` | the HARQ ordering models (Murphi) |
| `make mutants` | planted one-line faults (`dv/mutants/mutants.csv`, deliberate test bugs applied to a copy of `rtl/`) against their tests |
| `make synth`, `make synth-top` | every unit, and the whole top, synthesized with its macros and timed at both corners |
| `make equiv`, `make equiv-routed` | each synthesized or routed unit netlist proved equal to its RTL |
| `make gate-smoke`, `make gate-replay`, `make gate-reset` | `test_smoke` with a unit's netlist in place of its RTL, the same test recorded on the RTL and replayed on the netlist, and every netlist through reset from unknown state |
| `make pnr` | layout of every unit small enough to lay out whole, with `syn/config.mk` and `syn/bt_top.sdc`; `make pnr-run PNR_UNIT=core` lays out one core, and `make pnr-stage` times a stopped layout at its last finished stage |

Only the first five targets run in CI. The team tools used for synthesis, layout, the
second simulator and equivalence are named only in `tools/`, whose README gives their
versions and which step each runs.

The block is laid out unit by unit, from one config and one SDC. Every unit and the
decoder route without a DRC violation, and one core has been taken as far as global
routing. The whole top (about 2.7 million cells and 1,157 macros) is synthesized and timed
but not laid out.

## Measured results

Release 1.0 is commit `39273d9`. The release checks below ran on it, or where the table
says so on a commit whose RTL, tests and settings for that check are the same. Commit
`9a8f6a0` differs from the release only in the regression target, one log line of the
random tests, the mutant table, the layout's macro halos and the documents.

| Check | Commit | Result |
|---|---|---|
| `.ci/run` on a clean clone, empty HOME | `39273d9` | passed in 35 minutes on an idle eight-core machine |
| `make perf` | `9a8f6a0` | 23 tests passed in 17 minutes |
| `make accuracy` | `704c9d3` (same model and script) | all four gaps within 0.25 dB, 29 minutes |
| `make coverage` | `9a8f6a0` | passed, 107 bench tests, 27 minutes on three workers |
| `make regress SEEDS=20` | `39273d9` | every seed passed, 11 minutes |
| `make mutants` | rows on the commits the table records, with the release RTL or, for the last four proofs, the RTL with registered unit boundaries | 83 killed, 11 proved equivalent, 2 waived, 2 survive |
| `make synth` | `3aa4c85` for the nine units laid out, earlier for `bt_dec` and `bt_core` (same RTL, SDC and synthesis script) | every unit meets 2,500 ps |
| `make pnr` (as `make pnr-run` for each unit, and for `bt_dec` and `bt_core`) | `3aa4c85` netlists, settings of `39273d9` | clean for 5 of 9 units, misses below |
| `make model` | `39273d9` | no error in either model |

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cycles per layered iteration, BG1, Zc = 384 | 379 or fewer | 348 | `make test` (`dv/unit/dec/test_dec.py::test_full_size`) |
| Cycles per layered iteration, BG2, Zc = 384 | 236 or fewer | 232 | `make test` (`dv/unit/dec/test_dec.py::test_full_size`) |
| Rate recovery input, Zc = 384, every Qm | 32 LLRs per cycle | 31.94 to 32.00 | `make test` (`dv/unit/rrec`) |
| Rate recovery read-out | 64 positions per cycle | 64.00 | `make test` (`dv/unit/rrec`) |
| Soft-bit ingest, 300-cycle latency | 32 LLRs per cycle | 32.00 aligned, 31.95 at byte offset 7 | `make test` (`dv/unit/ingest`) |
| Cores busy, 48 blocks K = 8448, 8 iterations, half at RV2, sustained window | 90% or more | 95.6% (40,628 cycles), the same as the release | `make perf` (`test_throughput`) |
| Cores busy, same run, first doorbell to last completion | no target | 90.8% (42,764 cycles) | `make perf` (`test_throughput`) |
| Accuracy gap at BLER 10%, QPSK, BG1 R=1/3, R=2/3 | 0.25 dB or less | -0.113, -0.014 dB | `make accuracy` |
| Accuracy gap at BLER 10%, QPSK, BG2 R=1/5, R=1/2 | 0.25 dB or less | -0.115, +0.008 dB | `make accuracy` |
| Line and branch coverage, every unit | 90% each | lines 99.4%, branches 98.6% over all units; every unit 98.0% or more; all 127 cover bins hit; 107 bench tests passed | `make coverage` |
| Slack at 2,500 ps, slow corner, synthesis estimate, every unit | 0 ps or more | 0 ps or more (bt_disp 0 ps, bt_jobq 2 ps, bt_harq 7 ps) | `make synth` |
| Slack at 2,500 ps, slow corner, netlist (WC setup), every unit | 0 ps or more | met in all 11 units, 82 ps or more | `make synth` |
| Whole top at 2,500 ps, estimate and wire loads by fan-out (unrepaired) | 0 ps or more | estimate -4.8 ps, unrepaired -78.3 ps, every unit boundary registered; netlist timing at both corners not run | `make synth-top` |
| Unit layouts clean (routed, no DRC, no overflow, timing met at both corners) | every unit | bt_csr, bt_disp, bt_jobq, bt_ingest, bt_out; bt_chk, bt_rrec and bt_load route with no DRC and meet timing but overflow by 1, 21 and 6,740 tracks; bt_harq overflows by 644 tracks and misses setup by 15 ps (WC) and hold by 17 ps (BC); bt_core failed in global routing (after the clock tree: setup met, hold -1 ps at BC); bt_dec routes with no DRC but overflows by 1,003 tracks and misses hold by 5 ps (BC) | `make pnr`, `make pnr-stage` |
| Unit netlists proved equal to their RTL | every unit | 11 of 11 synthesized units (`bt_harq` and `bt_rrec` from reset, with an unknown of the RTL standing for any value; `bt_dec` in 1,556 s, `bt_core` in 1,450 s); routed netlists not checked on the current layouts | `make equiv`, `make equiv-run EQUIV_UNIT=<unit>`, `make equiv-routed` |
| Top-level test on a synthesized netlist from unknown state | one test on the whole top's netlist, or on one `bt_core` netlist in the RTL top | `test_smoke` replayed on the `bt_core` netlist in core 0: 2,964 samples, no output bit differs from the RTL run (also `test_bg1_smallest_lifting` and `test_harq_multiblock`); the whole top did not fit in 7 GiB | `make gate-replay GATE_UNIT=core` |
| Random regression, `test_random_jobs` and `test_random_mixed` | every seed passes | seeds 1 to 20 pass, each test logging the seed it ran with | `make regress SEEDS=20` |
| Mutants killed or proved equivalent | every row but two waived | 98 of 98 rows judged: 83 killed (1 of them only through a simulator fault), 11 proved equivalent, 2 waived, 2 survive (M41, M67) | `make mutants`, `python3 dv/mutants/mutants.py prove` |
| CI run (`.ci/run`) on eight cores | 20 minutes or less | 35 minutes on a clean clone of the release on an idle machine (`make test` 11, `make test-sim2` about 19, `make formal` about 7); 73 minutes on `9a8f6a0` at a load average of 14 to 22 | `.ci/run` |

## Known issues

Each line names the issue and its reason or best figure.

- Registered unit boundaries are tested by `make test` in two parts, not in one run.
  `make lint` and `make elab` pass. `make test` on `9f2a82f` was stopped with 35 of its
  222 tests finished: 34 passed, and `test_abort_after_header` failed on the write port's
  header stability check, because a header held for an abort lookup now takes the aborted
  bit on purpose. `4e7e185` lets the held cycles out of that check. On `4e7e185` the 193
  tests outside the top level passed (`test_full_size` with 348 and 232 cycles per
  iteration), and so did `test_abort_after_header` and the 14 top-level tests that the
  stopped run had not reached. The other 14 top-level tests passed on `9f2a82f`, whose RTL
  differs only in that check. `make test-sim2`, `make formal` and `make coverage` have not
  been run on the new RTL.

- The CI run misses its 20-minute aim after two attempts. `.ci/run` took 35 minutes on a
  clean clone of the release with an empty HOME on an otherwise idle eight-core machine:
  all 222 tests of `make test` passed in 11 minutes (4,826 CPU seconds), all 29 top-level
  tests passed on the second simulator in about 19 minutes, and every proof of
  `make formal` passed in about 7 (`wr_queue`'s induction step 201 s on eight solver
  processes). The second simulator's run of every top-level test, and the models with the
  full-width decoder (the top level, the core bench and the 384-lane decoder bench), each
  built once for its bench, set the time. A two-core machine has not been tried.
- Coverage leaves 23 lines and 19 branches unreached, each listed with the case that would
  reach it in the coverage chapter. Two cannot be reached by construction at the built
  sizes (`bt_dpath` line 485, `bt_jobq_segment` line 325), and no assertion states that yet.
- The whole top misses 2,500 ps at the slow corner by 4.8 ps on the estimate and by
  78.3 ps by wire loads by fan-out (`make synth-top`), although every signal between units
  now leaves a register. The estimate fails on paths into a core whose own logic after the
  port takes nearly the whole period (from the dispatch abort mask to core 3, and from the
  ROM's valid register to core 0 by 0.8 ps). Unrepaired, the worst paths lie inside the job
  queue's scheduler (`now_r` to `wait_r`) and run from `i_harq_arready` to the HARQ landing
  count (-75.7 ps). Both met the target in the run before the boundary change with the same
  RTL for their units, so one run's figures move by up to 290 ps on untouched paths. The
  timing of this netlist at the two corners was not run. `bt_disp` meets its estimate with
  0 ps to spare, `bt_jobq` with 2 ps and `bt_harq` with 7 ps, which is why `bt_harq` is
  synthesized without the buffer trees that cost it 12 ps there (`make synth`). The worst
  paths listed in the implementation chapter are partly those of the run before the
  decoder's last change.
- Layout (`make pnr`) is clean for `bt_csr`, `bt_disp`, `bt_jobq`, `bt_ingest` and
  `bt_out`. Every unit laid out whole now routes without a DRC violation, since
  `fakeregfile_128x64` is read from a copy of its abstract whose M4 rails keep the spacing
  from its pins. Global routing still overflows in `bt_chk` (1 track), `bt_rrec` (21),
  `bt_harq` (644) and `bt_load` (6,740, against 267 on the netlist before the synthesis
  buffer trees), after three or more attempts each. `bt_harq` misses hold at BC by 17 ps
  and setup at WC by 15 ps, because the SDC's minimum input delay of 35 ps does not cover
  its clock tree's latency (about 235 ps at BC), and hold repair stops at the flow's
  buffer limit. `bt_core` at 35 % utilization failed in global routing after timing repair
  (52,090 tracks of overflow), and was timed after its clock tree. The first core attempt,
  on an older netlist, reached global routing with 2,485 tracks. `bt_dec` routes with no
  DRC violation, but overflows by 1,003 tracks and misses hold at BC by 5 ps. The whole
  top around four cores was not laid out, because no core layout finished.
- Equivalence: `bt_harq` and `bt_rrec` are proved only from reset, and only with an unknown
  of the RTL allowed to stand for whatever value the netlist gives. Each indexes an array
  with an index wider than the array in one place (`rtl/harq/bt_harq_slot.sv` line 114,
  `rtl/rrec/bt_rrec_bank.sv` line 148). The units' assertions keep the index in range
  wherever the value read is used, but the checker does not take them, and under the normal
  rule `bt_harq` stayed undecided on the register loaded from that read. `make
  equiv-routed` has not run on the current layouts (it proved the earlier layouts of
  `bt_csr`, `bt_disp`, `bt_jobq` and `bt_chk`), and the whole top's netlist has no proof of
  its own.
- Gate-level: `test_smoke` did not run with cocotb on the netlist of the core or of the
  whole top, because the simulator then needed more than 7 GiB for either. The test was
  replayed instead on the RTL top with the `bt_core` netlist in core 0, which decodes the
  test's block, and every output bit matched the RTL run in all 2,964 samples
  (`make gate-replay GATE_UNIT=core`). The replay compares outputs only, so the test's own
  checks did not run on the gates. The whole top's netlist passed 7 GiB in the simulator's
  build even without cocotb, and has only been taken through reset from unknown state.
  The top-level testbench now reads the cores' done handshakes inside `bt_top`, which a
  netlist of the whole top may name otherwise, and `make gate-smoke GATE_UNIT=top` has not
  been run since.
- Formal: direct proofs of the HARQ hazard table and its harness with all 16 reorder slots
  did not finish. The table's properties reach 16 entries through a proof that any two
  entries behave as entries 0 and 1 (`make formal`, task `haz_pair`), while the read
  stage, read and write units around the table and the retire bound are proved with 4
  slots in use. Progress of the reorder buffer is proved over cycles in which the drain
  has queue room, and the write path is proved to move a W beat in every cycle without
  room (`make formal`, tasks `wr_queue`, `wr_rate` and `wr_rate_tags`), with the queue
  lemmas proved unbounded. The rate proof still assumes a port that is always ready and
  answers every write within 8 cycles, or covers any answer time only while fewer than 64
  writes are outstanding. `wr_queue` is the longest proof in CI, with its induction step
  checked one assertion at a time by the team's own script on the model that sby writes.
- Mutants: every row of `dv/mutants/mutants.csv` has a result: 83 killed, 11 proved
  equivalent, 2 waived and 2 surviving (`make mutants`). The `bt_disp` and `bt_csr` rows were judged on
  an earlier commit whose RTL is the same for those units, with a lint of their own module
  only, where later rows lint the whole top. The registered unit boundaries moved the lines
  of M36, M37, M76, M102 to M107 and M113, which were repointed to their unchanged text and
  not run again on the new RTL.
- Mutants surviving: M41 (`bt_jobq_sched` entry time written without the ready term,
  `dv/unit/jobq`). It changes behaviour only if the job queue offers a job to a full
  scheduler queue, which the scheduler's `enqueue_has_room` assertion rules out in every
  simulation. No test can reach that, and the proof of the assertion on the whole job queue
  (`dv/mutants/sby/M41.sby`) had not finished after 40 minutes. M67 (`bt_dpath` line 300,
  a loop one lane past a vector, `dv/unit/dec/test_dec.py::test_small`) is equivalent by the
  language rules, which was not proved: its miter (`dv/mutants/sby/M67.sby`) keeps three
  output comparisons after merging the two halves and had not finished.
- Mutants: the proof of M45 assumes that every block reaches the soft-bit stream with at
  least one buffer beat, which the segmentation's `lengths_fit` assertion gives in
  simulation and no proof covers. M94 is proved by a miter of the original and the mutated
  ROM from equal power-up states (every register at zero).
- Mutants: eqy's sat strategy passed a one-register design that loads `x` against the same
  design loading `!x`, so every eqy proof was run again with its sby strategy. M29, M32,
  M43 and M99 hold under it.
- Mutants: M57, M65, M70, M91 and M95 change behaviour only in states the design never
  reaches. sby proves on the original RTL the invariant that hides each change
  (`dv/mutants/sby`), and a negated copy of each fails. For M91 and M95 the proof covers
  the scheduler's reads of the shift table, and that the rows change only entries past the
  last circulant is read from the ROM's code, not proved.
- Mutants: Verilator 5.052 writes an index past the top of a packed vector into its lowest
  element, where the language drops the write. M16, a loop run one lane too far, was killed
  only through that fault. By the language rules it is equivalent, which was not proved.
- A doorbell and a fetch of the same ring in one cycle, a row of the interface chapter's
  table of requests that meet, cannot be made to meet from the ports and rests on the job
  queue's bench. Two cores finishing in one cycle is reached from the ports only with an
  aborted block (`test_cores_finish_together`), because two decoded blocks' dones are kept
  apart by the reorder buffer.
- An abort that reaches a core whose result is already offered to dispatch leaves that
  offer unchanged, because a handshake payload must hold, and relies on the dispatch and
  output units to report the block as aborted. An abort while the decoder's end record
  waits cannot be reached inside a core and is tested in the check unit's bench only.
- The RAM wrappers' registered write, hit and row flops have no reset, because the
  wrappers have no reset port. A power-up write goes to contents that are undefined anyway
  (RAM wrappers chapter).
- The two read-out buffers of `bt_load` use 26% of their `fakeram7_256x256` macros and
  hold 55% of a core's macro area.
- The interface chapter does not give the time from a `SLOT_CMD` clear until `SLOT_INFO`
  shows it. The tests wait 10 cycles.
- The stimulus uses soft bits of amplitude 12, because check messages saturate at 31 and
  larger inputs, combined retransmissions above all, decode worse.
- py3gpp's `nrLDPCEncode` picks the wrong shift set and Kb for base graph 2 below K = 640,
  and `nrRateRecoverLDPC` fails when E is a multiple of the non-filler buffer. The
  testbench and the model call py3gpp's encoder core with the set of 38.212 Table 5.3.2-1
  and use their own bit selection in those cases.
- The HARQ pipeline model is too small to show the landing-buffer deadlock of reads issued
  out of order. That case rests on the HARQ bench and the top-level test.
- The unit benches run in Verilator, which has no unknown values, so unknowns are only
  seen at the top level on the second simulator.
