# Batam-LDPC

Batam-LDPC is a pair of 5G NR shared-channel LDPC blocks in SystemVerilog. The uplink
decoder (``bt_top``, release 1.0) takes a transport-block descriptor from one of four rings
in system memory, recovers every code block's circular buffer from the demapper's soft bits,
combines it with the stored HARQ soft buffer, decodes it on one of four layered normalized
min-sum cores, and writes the decoded bits, per-block status and a job header back to memory
in transport-block order. The downlink encoder (``bt_enc_top``) takes a descriptor from one
of its own four rings, reads the transport block, attaches its CRC, segments it, encodes and
rate-matches every code block, and writes the concatenated rate-matched bits and a job header
back to memory. The two blocks have their own ports, registers and file lists
(``rtl/bt_top.f`` and ``rtl/bt_enc_top.f``) and share modules, not state.

Decoder:

```
 APB4 ── bt_csr ───────────────────────────────────────────────────── o_irq
           │ rings, doorbells, abort, slots         ▲ completions, head write-back
 AXI 256 ──┼─ bt_ingest ◄── descriptors ── bt_jobq ── tasks ── bt_disp
  (read)   │      │ 32 LLRs/cycle                          │ blocks in dispatch order
           │   bt_rrec ── 64 sums/cycle ── bt_harq ── 64 values/cycle ── bt_core x4
 AXI 512 ───────────────────────────────────┘  ▲ write-back read-out ─┘  (bt_load,
 AXI 256 (write) ── bt_out ◄── reorder buffer ◄── hard bits, status ──────  bt_dec, bt_chk)
```

Encoder:

```
 APB4 ── bt_enc_csr ───────────────────────────────────────────────── o_irq
            │ rings, doorbells, abort             ▲ completions, head write-back
 AXI 256 ───┼─ bt_ingest ◄── descriptors, reads ── bt_enc_jobq ── jobs, one at a time
  (read)    │      │ 32 bytes/cycle                              │
            │  bt_enc_seg ── info buffers ── bt_enc_ldpc ── circular buffers ── bt_enc_rm
 AXI 256 (write) ── bt_enc_out ◄────────────────────── 64 bits/cycle ──────────────┘
```

## Features

Decoder:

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
- Code-block packing: a core decodes up to eight small code blocks of one base graph at
  once, each in its own group of 384 / S lanes (S = 1, 2, 4 or 8) with its own lifting
  size, factor table, iteration limit, early termination, CRC and HARQ process, through
  segmented shifters, per-slot iteration control and per-slot hard-decision banks. Packing
  is invisible in every output and is set by `PACK_CTRL`.
- Compressed soft-buffer storage: each job keeps its HARQ soft buffer in 8, 6 or 4 bits a
  position with a scale of 0 to 4, chosen in the descriptor. The write-back compresses
  (round half away from zero, symmetric saturation) and packs whole beats, and the read
  side unpacks and decompresses, both at 64 positions a cycle, so a 6-bit job moves three
  quarters and a 4-bit job half the beats of an 8-bit one. The decoder always decodes the
  8-bit combined values. `VERSION` reads 1.1, and `SLOT_RECORD` shows the record's format
  and scale.
- Every RAM above 4,096 bits is built from the ASAP7 platform's memory macros inside one of
  two wrappers, with the team's own simulation models of the macros.

Encoder:

- The encoder covers 3GPP TS 38.212 sections 7.2.1 to 7.2.6: CRC24A or CRC16, segmentation
  with CRC24B and filler, LDPC encoding of both base graphs at every lifting size, bit
  selection from k0 for every redundancy version with limited-buffer Ncb, filler skip, wrap
  and repetition, interleaving for Qm 1 to 8, one to four layers, and concatenation.
- The encoder encodes one nonzero circulant a cycle through a 384-lane cyclic shifter,
  rate-matches 64 bits a cycle, and keeps three blocks in flight with ping-pong buffers
  between its stages. Its rings, job queue, read unit, register logic, CRC, base-graph
  tables, shifter, RAM wrappers and AXI write engine are the decoder's modules.

The specification is in `doc/`. Its chapters are Interface (ports, descriptor, status,
registers, ordering and error rules), Decoder arithmetic (every rounding and saturation
rule), Microarchitecture, Decoder core, RAM wrappers and one chapter per unit in
`doc/units/`. Verification is described in the Test plan, Coverage, Formal verification
and HARQ ordering models chapters, synthesis, equivalence and layout in Implementation,
decoding performance in Decoder accuracy, and the review of the plan in Design review. The
encoder has an Encoder interface chapter, an Encoder microarchitecture chapter, a chapter
per unit in `doc/units/` (`bt_enc_*`), an Encoder test plan and an Encoder implementation
chapter. The register headers for software are `sw/bt_regs.h` and `sw/bt_enc_regs.h`,
which tests check against the two interface chapters' register tables.

## Building and testing

The test command is `make lint test elab coverage test-sim2-checkers formal mutants`, whose
targets `.ci/run` runs one at a time with `make -k`, timing each, after installing the
packages it uses. Python 3.11 with cocotb 2.1, cocotbext-axi, cocotbext-apb, py3gpp, NumPy,
pytest and pytest-xdist is needed, plus Verilator 5.052, slang, Yosys, SymbiYosys, eqy and
ccache. `make test` runs on as many
workers as `nproc` reports (`JOBS` sets another count), hands the longest tests out first,
builds each Verilator model once with coverage, and ends with the CPU seconds of its longest
tests. `make coverage` and `make mutants` then read what `make test` left, so they must run
after it on the same sources. The test plan (section Where tests run) lists the tests that
run outside CI and the cases that CI runs shorter.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both shipped builds, waivers in `rtl/lint_waivers.vlt` |
| `make test` | every unit bench and top-level test of both blocks (cocotb on Verilator, pytest), the encoder's round trip into the decoder, the model checks against py3gpp, the register header checks and the order generator's self-check, with every model built for coverage |
| `make elab` | synthesis lint of both blocks: no latch, combinational loop, undriven or multiply driven net |
| `make test-sim2-checkers` | four decoder and all 26 encoder top-level tests on the second simulator with the proofs' checkers bound in (`make -C formal sim-second sim-second-enc`) |
| `make test-sim2` | every top-level test of both blocks in `make test` on the second simulator (`test-sim2-dec`, `test-sim2-enc`) |
| `make formal` | SymbiYosys proofs of the reorder buffer, the HARQ hazard table, the HARQ slot table, the write queue, the encoder's buffer hand-over and its bit packer |
| `make perf` | the tests marked perf: largest blocks, throughput, the decoder's full-size set and the RAM tilings' long random runs |
| `make regress SEEDS=N` | the two random top-level tests over seeds 1 to N |
| `make coverage` | line, branch and functional coverage of the last `make test`, per unit, failing below 90% or on an unhit cover point (`python3 dv/coverage/run.py --run` runs the benches again on their own) |
| `make accuracy` | bit-true model against a floating-point decoder in NumPy |
| `make model` | the HARQ ordering models (Murphi) |
| `make mutants` | every planted one-line fault of `dv/mutants/mutants.csv` (deliberate test bugs applied to a copy of `rtl/`) judged against its status, with counts per block; `MUTANT_JOBS` sets the rows judged at once, one a core by default |
| `make synth`, `make synth-top` | every unit of both blocks (`make synth`), and the whole decoder top (`make synth-top`), synthesized with its macros and timed at both corners; `make synth` fails if a unit misses its target |
| `make synth-enc_top`, `make pnr-enc` | the whole encoder synthesized flat and timed, and the encoder's units laid out one by one (`make synth` and `make equiv` include the encoder's units) |
| `make equiv`, `make equiv-routed` | each synthesized or routed unit netlist proved equal to its RTL |
| `make gate-smoke`, `make gate-replay`, `make gate-reset` | `test_smoke` with a unit's netlist in place of its RTL, the same test recorded on the RTL and replayed on the netlist, and every netlist through reset from unknown state |
| `make pnr` | layout of every unit of both blocks, `bt_core` as its four units, with `syn/config.mk` and `syn/bt_top.sdc`; it fails if any layout is not clean; `make pnr-run PNR_UNIT=<unit>` lays out one, and `make pnr-stage` times a stopped layout at its last finished stage |

CI runs `lint`, `test`, `elab`, `coverage`, `test-sim2-checkers`, `formal` and `mutants`,
for both blocks. `make test-sim2`, the second simulator's run of every top-level test,
runs only before a release. Its decoder half took 16 of the 32 minutes of the last eight-core
CI run that timed it (`0f3c1ad`), longer than `make test`, and CI must finish on a two-core
machine. The proofs' assertions and a few top-level tests of each block still run on the
second simulator in every CI run (`make test-sim2-checkers`). `make perf`, `make regress`,
`make accuracy` and `make model` run on demand, and synthesis, layout, equivalence and the
gate-level runs before a release. The team tools used for synthesis, layout, the second
simulator and equivalence are named only in `tools/`, whose README gives their versions and
which step each runs.

Both blocks are laid out unit by unit, from one config and one SDC, whose port budgets follow
the clock tree from clock tree synthesis on. `make pnr` lays out every unit of the decoder and
the encoder at full size, each core as its four units (`bt_core_pack`, `bt_load`, `bt_dec` and
`bt_chk`), and fails if any layout is not clean. The units with many macros are placed by
floorplan scripts (`syn/floorplan.tcl`, `syn/macros_<unit>.tcl`, `syn/pins_<unit>.tcl`),
and hold is repaired with a margin for the skew that routing adds. On the present RTL 17 of
the 18 units are laid out clean. `bt_dec` routes with no DRC violation and meets setup, but
global routing overflows by 5,317 tracks among its cyclic shifters and hold misses by 8 ps at
BC, so `make pnr` fails (known issues). The implementation chapter (section Layout) lists
every unit and the logic of the two tops that no unit holds. The whole decoder top (about
2.7 million cells and 1,157 macros) is synthesized and timed but not laid out, and the whole
encoder (about 210,000 cells and 30 macros after placement) routes with one track of
overflow.

## Measured results

Release 1.0 is commit `39273d9`. The release checks below ran on it, or where the table
says so on a commit whose RTL, tests and settings for that check are the same. Commit
`9a8f6a0` differs from the release only in the regression target, one log line of the
random tests, the mutant table, the layout's macro halos and the documents.

| Check | Commit | Result |
|---|---|---|
| `.ci/run` on a clean clone, empty HOME | `39273d9` | passed in 35 minutes on an idle eight-core machine |
| `.ci/run` on a clean clone, empty HOME, with the encoder | `5b1bd80` | passed in 75 minutes on the eight-core machine at a load average of 20 to 30 from other runs (`make test` 356 tests in 42 minutes, `make test-sim2` 29 decoder and 26 encoder tests, `make formal`); not measured on an idle machine |
| `.ci/run` on a clean clone, empty HOME, both blocks with registered unit boundaries | `0f3c1ad` | passed in 32 minutes on the eight-core machine with no other run (`make test` 359 tests in 11 minutes, `make test-sim2` 29 decoder tests in 16 minutes and 26 encoder tests in 31 s after its build, `make formal`) |
| `make perf` | `9a8f6a0` | 23 tests passed in 17 minutes |
| `make accuracy` | `704c9d3` (same model and script) | all four gaps within 0.25 dB, 29 minutes |
| `make coverage` | `9a8f6a0` | passed, 107 bench tests, 27 minutes on three workers |
| `make regress SEEDS=20` | `39273d9` | every seed passed, 11 minutes |
| `.ci/run` on a clean clone, empty HOME, with the whole mutant table | `b3e1137` | passed in 70 minutes and 340 CPU-minutes on the eight-core machine, a core layout on four threads running beside it for its first 50 minutes (`make test` 359 tests in 11 minutes, `make test-sim2`, `make formal`, `make mutants` in 31 minutes) |
| `make mutants` (in that `.ci/run`, four rows at once, empty compiler cache) | `b3e1137` | all 150 rows as their status says: 128 killed, 19 proved equivalent, 2 waived, 1 known survivor (M41), no failure; 31 minutes and 135 CPU-minutes |
| `make synth` | `3aa4c85` for the nine units laid out, earlier for `bt_dec` and `bt_core` (same RTL, SDC and synthesis script) | every unit meets 2,500 ps |
| `make pnr` (as `make pnr-run` for each unit, and for `bt_dec` and `bt_core`) | `3aa4c85` netlists (same RTL and synthesis figures on this branch), settings of `da81c15` for the nine units and of `39273d9` for `bt_dec`; `bt_core` from the RTL and settings of `08341b4` | clean for 5 of 9 units; the other four meet timing and miss by overflow or DRC; `bt_core` routes every net and misses by overflow, 2 DRC violations and hold at BC, below |
| `make equiv-routed` (as `make equiv-routed EQUIV_ROUTED_UNITS=<unit>` for each unit) | settings of `da81c15` | all nine routed netlists proved equal to their RTL, the five clean ones and the four that miss |
| `make model` | `39273d9` | no error in either model |
| `.ci/run` on a clean clone, empty HOME, two cores (`taskset -c 0,1`, `nproc` 2) | `c89931c` | passed in 60 minutes and 116 CPU-minutes, with other runs on the machine's other six cores (load average 4 to 28, mean 18): `make lint` 0.7 minutes, `make test` 359 tests in 18.9 minutes and 37 CPU-minutes, `make elab` and `make coverage` under 5 s each, `make test-sim2-checkers` 2.2 minutes and 4 CPU-minutes, `make formal` 4.6 minutes and 6.5 CPU-minutes, `make mutants` 33.7 minutes and 67 CPU-minutes |
| `.ci/run` on a clean clone, empty HOME, two cores, again | `e31ec2b` | passed in 65.5 minutes and 121 CPU-minutes, other runs on the other six cores (load average 3 to 18, mean 10): `make test` 22.8 minutes, `make test-sim2-checkers` 2.8, `make formal` 5.1, `make mutants` 33.8 and 67 CPU-minutes |
| `.ci/run` on a clean clone, empty HOME, eight cores | `c89931c` | passed in 32.0 minutes and 135 CPU-minutes, sharing cores 3 to 7 with other runs (load average 3 to 20, mean 13): `make test` 10.6 minutes, `make test-sim2-checkers` 2.2, `make formal` 2.2, `make mutants` 16.0 with the top-level rows one at a time |
| `.ci/run` on a clean clone, empty HOME, eight cores, second attempt | `e31ec2b` | passed in 28.6 minutes and 150 CPU-minutes, sharing cores 3 to 7 with other runs (load average 3 to 26, mean 15): `make lint` 0.8 minutes, `make test` 7.6 minutes and 48 CPU-minutes, `make elab` and `make coverage` under 5 s each, `make test-sim2-checkers` 2.7 minutes and 7 CPU-minutes, `make formal` 2.3 minutes and 12 CPU-minutes, `make mutants` 15.1 minutes and 83 CPU-minutes with two top-level rows at once; not measured on an idle machine |
| `.ci/run` on a clean clone, empty HOME, eight cores, with code-block packing | `ae0cb26` | passed in 32.8 minutes and 156 CPU-minutes, with another CI run on two of the cores: `make lint` 0.8 minutes, `make test` 404 tests and 1 expected failure in 10.1 minutes and 58 CPU-minutes, `make coverage` passed (lines 99.4%, branches 99.0%, every cover point hit), `make test-sim2-checkers` 2.8 minutes, `make formal` 7.1 minutes, `make mutants` 11.8 minutes and 67 CPU-minutes (all 150 rows as their status says: 130 killed, 17 proved equivalent, 2 waived, 1 known survivor, no failure); not run on two cores |
| `make coverage` (in the two-core `.ci/run`) | `c89931c` | passed on the data of `make test`: 189 bench tests, lines 99.4% (4,758 of 4,786) and branches 98.8% (1,776 of 1,798) over both blocks, every unit 97.6% or more, all 252 cover bins and cover properties hit |
| `make mutants` (in the two-core `.ci/run`, two rows at once, empty compiler cache) | `c89931c` | all 150 rows as their status says: 128 killed, 20 proved equivalent, 2 waived, no survivor, no failure; 33.7 minutes and 67 CPU-minutes |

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
| Line and branch coverage, every unit | 90% each | lines 99.4%, branches 98.8% over all units of both blocks; every unit 97.6% or more; all 252 cover bins and cover properties hit; 189 bench tests passed (commit `c89931c`, in CI) | `make coverage` on the data of `make test` |
| Slack at 2,500 ps, slow corner, synthesis estimate, every unit | 0 ps or more | met in all 19 units of both blocks, on a clean checkout in one run, and `bt_disp` again alone after its last change (`bt_out` 1 ps, `bt_core_pack` 2 ps, `bt_harq` 3 ps, `bt_disp` 12 ps) | `make synth` |
| Slack at 2,500 ps, slow corner, netlist (WC setup), every unit | 0 ps or more | met in all 19 units, 61 ps or more (`bt_disp`) | `make synth` |
| Whole top at 2,500 ps, estimate and wire loads by fan-out (unrepaired) | 0 ps or more | estimate -4.8 ps, unrepaired -78.3 ps, every unit boundary registered; netlist timing at both corners not run; missed after two attempts (known issues) | `make synth-top` |
| Unit layouts clean (routed, no DRC, no overflow, timing met at both corners), present RTL | every unit of both blocks | 17 of 18 units clean (implementation chapter, section Layout); `bt_dec` routes with no DRC violation and meets setup (+133 ps at WC) but overflows by 5,317 tracks and misses hold by 8 ps at BC, after four attempts (known issues) | `make pnr` (as `make pnr-run PNR_UNIT=<unit>` for each unit) |
| Unit layouts, RTL before packing | every unit | bt_csr, bt_disp, bt_jobq, bt_ingest and bt_out; every unit laid out whole meets timing at both corners; bt_chk overflows by 3 tracks, bt_rrec by 18, bt_harq by 6 with 4 DRC violations and bt_load by 310 with 6 DRC violations (the violations are `Min Step` on M8); bt_core routes every net, overflows by 329 tracks (243 edges), has 2 `Min Step` violations on M8 and misses hold by 17 ps at BC, setup and WC hold met (known issues); bt_dec routes with no DRC but overflows by 1,003 tracks and misses hold by 5 ps (BC, release settings) | `make pnr`, `make pnr-stage` |
| Unit netlists proved equal to their RTL | every unit | 11 of 11 synthesized units (`bt_harq` and `bt_rrec` from reset, with an unknown of the RTL standing for any value; `bt_dec` in 1,556 s, `bt_core` in 1,450 s); routed netlists of all nine units laid out whole proved equal, the four that miss included | `make equiv`, `make equiv-run EQUIV_UNIT=<unit>`, `make equiv-routed` |
| Top-level test on a synthesized netlist from unknown state | one test on the whole top's netlist, or on one `bt_core` netlist in the RTL top | `test_smoke` passed with its own checks on the shipped `bt_core` netlist in core 0 (1,354 s, 9.2 GiB, commit `08341b4`); also replayed on an earlier core netlist with no output bit different from the RTL run (`test_smoke`, `test_bg1_smallest_lifting`, `test_harq_multiblock`); the whole top did not fit in 7 GiB | `make gate-smoke GATE_UNIT=core`, `make gate-replay GATE_UNIT=core` |
| Random regression, `test_random_jobs` and `test_random_mixed` | every seed passes | seeds 1 to 20 pass, each test logging the seed it ran with | `make regress SEEDS=20` |
| Mutants killed or proved equivalent | every row but two waived | 114 decoder rows: 98 killed, 14 proved equivalent, 2 waived, none surviving on `c89931c`; with code-block packing 100 killed, 11 proved equivalent, 2 waived, 1 survivor (M41) on `ae0cb26`; with the review fixes and compressed storage all 152 rows as their status says, 132 killed, 18 proved equivalent (M41 included), 2 waived, no survivor and no failure, 14.2 minutes and 87 CPU-minutes on eight cores (`9ffcdbe`); with the register and ring fixes all 158 rows as their status says, 138 killed, 18 proved equivalent, 2 waived, no survivor and no failure, 32.8 minutes and 65 CPU-minutes on two cores in CI (`b3273cc`); with the job-end and abort mends all 162 rows as their status says, 141 killed, 18 proved equivalent, 2 waived, 1 known survivor (M208) and no failure, 40.5 minutes and 80.5 CPU-minutes on two cores in CI (`97a4d94`) | `make mutants` |
| CI run (`.ci/run`) on eight cores | 20 minutes or less (the release's aim), half an hour once every unit runs at the top level | 35 minutes on a clean clone of the release on an idle machine (`make test` 11, `make test-sim2` about 19, `make formal` about 7); 70 minutes and 340 CPU-minutes on `b3e1137` with both blocks and the whole mutant table, beside a core layout; with coverage added and the repeated work removed, 32.0 minutes on `c89931c` and 28.6 minutes and 150 CPU-minutes on `e31ec2b`, each sharing five of the cores with other runs (known issues) | `.ci/run` |
| CI run (`.ci/run`) on two cores | CI's limit of 120 minutes, with 100 minutes or less required | 60 minutes and 116 CPU-minutes on `c89931c` and 65.5 minutes and 121 CPU-minutes on `e31ec2b`, with coverage and the whole mutant table, other runs on the other six cores; with code-block packing (`ae0cb26`) not run on two cores, 156 CPU-minutes on eight; with packing, compressed storage and the register and ring fixes 78.7 minutes and 152 CPU-minutes on `b3273cc` (`make test` 30.6 minutes, `make mutants` 32.8) | `.ci/run` under `taskset -c 0,1` |

### Code-block packing

The packing figures were measured on the packing work's commits, on a machine shared with
other runs, as the second column gives. The requirement's small-jobs runs use 300-cycle
memory latency and 10 % random backpressure on every AXI channel.

| Figure | Commit | Target | Measured | Target that measured it |
|---|---|---|---|---|
| Bit-exactness: every block's bits, status, iterations and HARQ contents packed as alone | `580211f` | every S, every mix of slot parameters | every output of the packing tests in `make test` equal to the model's, which decodes each block alone, at S = 1, 2, 4 and 8 with mixed lifting sizes, factor tables, adaptive and fixed normalization, limits, early termination, CRC16 and CRC24A, retransmissions, aborts, read errors and resets; the same random jobs with packing on and off give identical outputs | `make test` (`dv/top/pack_tests.py`) |
| Cycles per pack iteration, every S | BG1 379, BG2 236 | 348 (BG1) and 232 (BG2) at S = 1 to 8, unchanged from one block | `make test` (`dv/unit/dec/test_dec.py::test_full_size`, `dv/unit/dsched`, `dv/unit/chk/test_core.py`) |
| 64 one-block jobs (BG2, A = 200, QPSK, G = 1,200, 8 iterations, new data, HARQ) | `bdd69fb` | complete within 13,600 cycles of the first doorbell | 8,542 cycles with waiting packs counted as work (10,471 before, 32,720 on the release RTL without packing) | `make perf` (`test_pack_small_jobs_target`) |
| Same run, four cores' busy cycles summed | `bdd69fb` | at most 64 / 3 single-block decodes, 41,472 cycles | 26,135 cycles in 12 packs (one block alone 1,944) | `make perf` (`test_pack_small_jobs_target`) |
| The same rules scaled to 32 jobs | `bdd69fb` | 8,800 cycles, 32 / 3 single-block decodes (20,736 cycles) | 6,301 cycles, 17,659 busy cycles | `make test` (`test_pack_small_jobs`) |
| Younger jobs behind a never-converging slot, sent once every core decodes or while the long pack still loads | `bdd69fb` | each within 1,856 cycles of the long job | 4 to 31 cycles while it loads (2,127 to 2,150 without waiting packs counted) | `make test` (`test_pack_long_slot`, `test_pack_long_slot_loading`) |
| Cores busy, 48 blocks K = 8448, 8 iterations, half at RV2, sustained window | `580211f` | 90% or more | 95.5% (40,463 cycles); 90.9% from the first doorbell to the last completion; `test_large_blocks` passed | `make perf` (`test_throughput`) |
| Accuracy gap at BLER 10%, four codes | `11b6b01` (model unchanged by packing) | 0.25 dB or less | -0.113, -0.014, -0.115, +0.008 dB | `make accuracy` |

### Compressed soft-buffer storage

The figures below were measured on the compressed-storage work, on a machine shared with
other runs. The accuracy curves store redundancy version 0 after a failed decode and combine
redundancy version 2 at the same Es/N0, QPSK, with the decoder accuracy test's quantization
(4 steps per unit of LLR), iteration limit and blocks per point, at the scales that the
decoder arithmetic chapter recommends (1 for 6 bits, 2 for 4 bits).

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Bit-exactness, every format and scale, HARQ bytes included | every byte of every buffer, bits, status and iterations as the model | the ten soft-buffer format tests pass: every scale three transmissions deep, repetition, the RV3 wrap, `Ncb` = 1,400 and a limited 25,000, filler at every scale, format and scale changes, descriptor errors, straddling read errors, aborts, reset and a pack of mixed formats | `make test` (`dv/top/harq_fmt_tests.py`) |
| Storage beats a block at `Ncb` = 10,400, formats 0, 1 and 2 | 3/4 and 1/2 of 8-bit, within one unit | 163, 123 and 82 beats (0.755 and 0.503), each read and write-back exactly the block's storage beats | `make test` (`test_harq_fmt_footprint`) |
| Read stream and combine, `Ncb` = 25,344 | 64 positions a cycle | 396 groups in 396 cycles in every format | `make test` (`dv/unit/harq`, `stream_rate`) |
| Write-back gearbox, `Ncb` = 25,344 | 64 positions a cycle | a read-out group every cycle in every format, 396, 297 and 198 beats | `make test` (`dv/unit/harq_pack`, `throughput`) |
| Cores busy, sustained-throughput run, each format | 90% or more | 95.5% in formats 0, 1 and 2 (40,463, 40,478 and 40,472 cycles) | `make perf` (`test_throughput`, `test_harq_fmt_throughput_6bit`, `_4bit`) |
| Accuracy, 6-bit against 8-bit storage at combined BLER 10% | 0.1 dB or less | +0.036 dB (BG1 R = 2/3, K = 8,448), +0.036 dB (BG2 R = 1/2) | `make accuracy` |
| Accuracy, 4-bit against 8-bit storage at combined BLER 10% | 0.5 dB or less | +0.089 dB (BG1 R = 2/3), +0.086 dB (BG2 R = 1/2) | `make accuracy` |
| Slack at 2,500 ps, slow corner, estimate and wire loads by fan-out, present RTL | 125 ps or more | `bt_csr` +277 and +243 ps; `bt_jobq` +38 and +77 ps (WC setup +137 ps); `bt_harq` +3 and -140 ps (WC setup +276 ps); missed in `bt_jobq` and `bt_harq` (known issues) | `make synth-csr`, `make synth-jobq`, `make synth-harq` |
| Netlists proved equal to their RTL, present RTL | every changed unit | `bt_csr` and `bt_jobq` under the normal rule, synthesized and routed; `bt_harq` from reset with an unknown of the RTL standing for any value, as before, synthesized and routed | `make equiv-run EQUIV_UNIT=<unit>`, `make equiv-routed EQUIV_ROUTED_UNITS=<unit>` |

### Register ports

The figures below were measured on the present RTL, where slot clears and job ends are never
lost, and a ring enabled again counts and aborts only the jobs fetched since.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Five to eight back-to-back `SLOT_CMD` writes within 262 cycles of the end of a reset of 1 to 20 cycles | every clear applied (interface chapter, Registers) | `SLOT_INFO` EMPTY at generation n in all 12 cases; the fifth write waits until the slot table is set, 262 cycles after the reset | `make test` (`test_slot_clears_after_reset`) |
| Wait of a `SLOT_INFO` or `SLOT_RECORD` read right after a clear, no job in flight | 6 cycles (interface chapter, Registers) | 6 in every case | `make test` (`test_slot_clear_read_wait`) |
| Bursts of eight clears while HARQ jobs of other slots run | every clear applied, jobs as the model | all applied, jobs and slots as the model; 0 or 1 wait state after the set-up | `make test` (`test_slot_clears_with_jobs`) |
| `RING_HEAD`, head write-back and interrupt after an enable while earlier jobs run | only jobs fetched since the enable (interface chapter, Registers) | decoder: 0 until a new job completes, head writes 1 and 2 only, one interrupt, the earlier jobs' outputs and headers as the model, also after a halt and across a second enable; encoder: the same with and without a halt, `JOBS` counting all six jobs | `make test` (`test_ring_reenable_while_decoding`, `test_ring_halt_recovery`, `test_ring_reenable_twice`, `test_reenable_in_flight`, `test_reenable_after_halt`) |
| Job ends of 40 one-block HARQ jobs whose header responses arrive back to back while the HARQ port's held write responses are released one a cycle | every job end applied, `SLOT_INFO` DONE or HELD as the block passed (interface chapter, HARQ soft buffer) | all applied as the model gives in three runs, no assertion failed, and every `SLOT_INFO` read placed 7 cycles after a passing job's header response (7 to 10 a run, where the bus was free) showed DONE | `make test` (`test_jobends_behind_writeback_results`, and `jobends_during_retires` of `dv/unit/harq`) |
| `ABORT` of an index held by a job fetched before the ring's last enable and by one fetched after it, either holding the lower identifier, and of an index held only by an earlier job | the new job aborted, the earlier one complete and unaborted, and found 0 for an earlier job alone (interface chapters, Abort) | as given in the decoder and the encoder, outputs and headers as the model | `make test` (`test_abort_after_reenable`, `test_abort_after_reenable_other_ring`, `test_abort_earlier_period`, `test_abort_reenable_other_ring`, `test_abort_reenable_old_index`, `test_abort_after_enable` of `dv/unit/jobq` and `dv/unit/enc_jobq`) |
| Layouts of the changed units, present RTL | clean, timing met at both corners | `bt_harq`, `bt_jobq`, `bt_csr`, `bt_enc_jobq` and `bt_enc_csr` clean, WC setup +158, +87, +296, +144 and +438 ps, BC hold +4, +19, +22, +19 and +20 ps; `bt_harq` with a hold margin of 40 ps after a first layout missed hold by 2 ps at BC with 20 ps (`syn/config.mk`); `bt_csr` and `bt_enc_csr` are those of the RTL before the job-end and abort mends, which did not change them | `make pnr-run PNR_UNIT=<unit>` |
| Sign-off of the changed units, present RTL | netlists equal to the RTL, every control output known after reset | synthesized and routed netlists of all five proved equal, and no control output unknown after reset from unknown state, `bt_harq`, `bt_jobq` and `bt_enc_jobq` on the present RTL, `bt_csr` and `bt_enc_csr` on the same RTL before the job-end and abort mends; no ECO or metal-change script exists for any unit | `make equiv-run`, `make equiv-routed`, `make gate-reset-run GATE_UNIT=<unit>` |

### Encoder

The encoder's figures were measured on the commits that added it, on a machine shared with
other runs, as the last column gives.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Encode time at Zc = 384, first info-column read to last parity position written, BG1 | 316 cycles or fewer | 273 | `make test` (`dv/unit/enc_ldpc`, `test_encode_time`) |
| Encode time at Zc = 384, BG2 | 197 cycles or fewer | 160 | `make test` (`dv/unit/enc_ldpc`, `test_encode_time`) |
| Rate-matching rate while a block is read, Zc = 384, E = 25,344 | 64 bits a cycle (60 at Qm = 6) | Qm 1: 63.84; Qm 2 and 4: 64.00 aligned, 63.84 not aligned; Qm 6: 59.92; Qm 8: 64.00 aligned, 63.52 not aligned | `make test` (`dv/unit/enc_rm`, `test_rates`) |
| Large blocks: 48 blocks of K = 8,448, QPSK, E = 25,344, 300-cycle latency, 10% backpressure | 25,600 cycles or fewer from the doorbell | 18,952 | `make test` (`dv/enc`, `test_throughput_large`) |
| High rate: the same blocks at Qm = 8, E = 9,392 | 20,320 cycles or fewer | 13,755 | `make test` (`dv/enc`, `test_throughput_high_rate`) |
| Small jobs: 64 jobs of BG2, A = 1,000, Qm = 2, G = 3,000 | 16,800 cycles or fewer | 12,322 | `make test` (`dv/enc`, `test_throughput_small`) |
| Line and branch coverage, every encoder unit | 90% each | every encoder unit 97.6% or more of lines and branches (`bt_enc_ldpc` 97.6%, the others 100%), all 31 cover properties and the lifting-size covergroup hit | `make coverage` (data of one full run, reported again with the final exclusions) |
| Slack at 2,500 ps, slow corner, every encoder unit, estimate and WC setup | 0 ps or more | met in all six units on the present RTL: estimate +18 ps (`bt_enc_seg`) to +336 ps, WC setup +128 ps or more | `make synth` (`synth-enc_<unit>`) |
| Whole encoder at 2,500 ps, estimate and WC setup | 0 ps or more | estimate +33 ps, WC setup +421 ps, 173,627 cells and 30 macros; the target exits with an error in its macro check (known issues) | `make synth-enc_top` |
| Encoder unit layouts clean (routed, no DRC, no overflow, timing met at both corners) | every unit, or the whole encoder | all six units clean with the current port timing | `make pnr-enc` (as `make pnr-run PNR_UNIT=enc_<unit>`) |
| Whole encoder laid out clean | no target beyond the units | not clean after three attempts: every net routed, no DRC violation, 1 track of overflow, hold -1.6 ps at BC | `make pnr-run PNR_UNIT=enc_top PNR_SYNTH=0` |
| Encoder unit netlists proved equal to their RTL | every unit | all six synthesized netlists; routed netlists of the earlier layouts and the current `bt_enc_ldpc` layout | `make equiv`, `make equiv-routed` |
| Encoder netlists through reset from unknown state | every control output known | all six units and the whole encoder | `make gate-reset` |
| Encoder mutants killed or proved equivalent | every row | 36 rows, six per unit: 30 killed, 6 proved equivalent by sby (M128, M129, M137, M138, M143, M151), none surviving, no waiver | `make mutants` |
| `make mutants` in CI | 15 minutes on eight cores, under 60 CPU-minutes | 15.1 minutes and 83 CPU-minutes on eight cores shared with other runs (`e31ec2b`); 33.7 minutes and 67 CPU-minutes on two cores (`c89931c`); all 150 rows, empty compiler cache; missed (known issues) | `make mutants` |

## Known issues

Each line names the issue and its reason or best figure.

Register ports:

- A slot clear is applied only in a cycle that the HARQ unit's other slot operations leave
  free, and none in the 256 cycles after reset, so the wait states of a `SLOT_CMD` write or
  a slot view read have no fixed bound while jobs run. The tests saw 0 or 1 wait state with
  jobs in flight and up to 262 cycles after a reset.
- The 7 cycles from a header's write response to `SLOT_INFO` showing the job's end state
  (interface chapter, HARQ soft buffer) are checked for passing jobs only, because a
  failing job's HELD looks like the state before its end. The interface chapters give no
  time from a header's write response to `RING_HEAD`, so the decoder's ring tests accept a
  read up to 100 cycles behind the model and the encoder's 200 cycles, and saw 2.
- The HARQ unit reads a job's slot, generation and live bit as its job end arrives and
  applies it in the next cycle. That the job's identifier is not reused in between, and
  that a write-back result waits behind at most 64 job ends, rest on reasoning and on
  assertions in simulation, not on a proof.
- The abort lookup applies a ring's restart to its jobs a cycle late, which relies on no
  job of the new period becoming live within two cycles of the enable. The encoder's job
  queue bench does not try lookups around the restart cycle, and the decoder's does, on
  the same shared module.
- Mutant M208 (the read-stage operation's take without the slot table's ready) survives
  every test. The ready is low only in the sweep after reset, when the read stage is empty,
  so the row is equivalent in every reachable state by reasoning, which no proof checks.
- A write error of a job fetched before the ring's last enable is checked in the register
  benches only (`test_earlier_write_error` of `dv/unit/csr` and `dv/unit/enc_csr`), not at
  the top level.

Compressed soft-buffer storage:

- CI time. `.ci/run` passed on a clean clone of the last commit that changed RTL or tests
  (the dispatch unit's grant fix), with an empty HOME, on five cores (`taskset -c 0-4`) in
  about 63 minutes, while layouts and equivalence checks ran on the other three: `make lint`
  1.2 minutes, `make test` 598 tests in 17.4 minutes, `make coverage` lines 99.5 % and
  branches 99.2 %, `make test-sim2-checkers` 5.5, `make formal` 13.0 and `make mutants` 25.8
  minutes (162 rows as their status says). It was not run on two cores. The last two-core
  run (`97a4d94`, the same tests) took 97.9 minutes, within the 100 minutes by only 2, and
  the added RTL adds no test. Later commits change documents only.
- Synthesis misses the 125 ps of slack that the units changed for compressed storage must
  keep, after two attempts each and a third on the abort answer. On the present RTL
  `bt_jobq` has +38 ps on the estimate, on the abort answer from `i_hdr_issue_job` to
  `o_abort_rsp_found` (a port-to-output path through 7 cells), and +77 ps with wire loads by
  fan-out, on the head-wait subtraction of the scheduler. Equivalent forms of the abort
  answer gave +2 to +61 ps on the estimate. `bt_harq` has +3 ps and -140 ps, on the search
  for the next two free hazard entries (`first_entry_r` and `second_entry_r`); a
  parallel-prefix search for the free entries and a job table entered a cycle after
  acceptance were not tried. Between
  runs of one RTL the figures move by about 20 ps on the estimate and 60 ps with wire loads
  (`make synth-jobq`, `make synth-harq`). `bt_csr` keeps it (+277 and +243 ps).
- A write-back takes a few cycles more per block than in release 1.0 (the entry's counts
  load a cycle after its selection, the read-out start is registered and the gearbox
  drains), about 1 % of a largest block, and the read side gives a combined group four
  cycles later. The throughput runs are unchanged at 95.5 %. The write-back gearbox adds
  about 3,250 registers.
- In the top-level tests the blocks with `A` = 200 have a filler position at position 170
  of their first unit, so the straddling read error is checked at positions 341 and 426 of
  the second unit. Which blocks of the aborted two-block job end aborted depends on timing,
  and the scoreboard accepts either outcome.
- The accuracy curves reached a combined BLER of 10 % where every first decode had failed,
  so counting only failed first decodes changed no point.

Code-block packing:

- A closed pack that waits on a core counts as that core's work from its close until the
  first cycle in which the core is busy with it and reports work left. `bt_disp` infers that
  hand-over from the decoder's pipeline, which reports the previous pack's work as zero
  before the next pack starts. That reasoning is not proved. A pack whose blocks are all
  aborted before it starts counts as waiting until its buffer is free, so its core's work is
  overcounted until then.
- Synthesis: `bt_disp` meets 2,500 ps on the estimate by 12 ps and misses by 141 ps with
  wire loads by fan-out (WC setup +61 ps), since each lane slot keeps its job's abort bit
  (`make synth-disp`, from -2 and -94 ps). Its estimate had fallen to -2 ps on the path from a
  core's done to `o_wb_cancel`, which failed `make synth`. By wire loads by fan-out `bt_chk`
  falls below zero (-191 ps); `bt_jobq` and `bt_harq` are given under compressed storage.
  The whole top was not synthesized again.
- Equivalence of the changed units' netlists holds under the normal rule for `bt_csr`,
  `bt_jobq`, `bt_disp`, `bt_out`, `bt_chk`, `bt_load`, `bt_dec` and `bt_core`, the last two
  from reset and from power-up (`make equiv-run EQUIV_UNIT=<unit>`, on the commit that
  bounded their reads). `bt_harq` is still proved from reset with an unknown of the RTL
  standing for any value. The dispatch unit's netlist was not proved again after its
  waiting-pack rule. No unit was laid out again, so the layout figures below are
  those of the RTL before packing. `bt_load` now holds 96
  `fakeram7_128x64` macros per core (52 % fill, against 24 `fakeram7_256x256` at 26 %), and
  `bt_chk`'s hard-decision banks, 16,896 bits a core, are built of flops because each of
  its eight arrays is below the RAM wrapper's macro threshold.
- The reorder-buffer proof covers packs of one and two blocks (4 reorder slots of 2 lane
  slots); at packs of four it had not finished after 1,500 s. The hazard-table proof's
  harness uses 2 reorder slots of 2 lane slots and at most 8 entries by assumption. Larger
  packs and the full table rest on simulation and the checkers that run in it.
- M41's two proofs rest on each other's assumptions: the scheduler's proof assumes the
  bound on its input, and the feed's proof assumes that the scheduler delivers only jobs it
  holds. Each assumption can always be met by the free input of the current cycle, which is
  argued in the test plan (section Mutants) and not checked by a tool.

- Registered unit boundaries were tested in parts before they joined the encoder, not in
  one `make test` run on their own commit. On `4e7e185` the 193 tests outside the top level
  passed (`test_full_size` with 348 and 232 cycles per iteration) with the 14 top-level
  tests that an earlier stopped run had not reached, and the other 14 passed on `9f2a82f`,
  whose RTL differs only in the write port's header check. With the encoder merged in, the
  top-level tests of both blocks, the round trip and the benches of every unit that either
  change touched passed (125 tests), as did `make lint`, `make elab`, `make formal` and
  `make test-sim2` on both blocks. `make coverage` has since passed on the data of a full
  `make test` of the current RTL, which holds both changes.

- CI time. `.ci/run` runs coverage and the whole mutant table for both blocks, and passed
  on a clean clone of `c89931c` with an empty HOME on two cores (`taskset -c 0,1`) in
  60 minutes and 116 CPU-minutes, while other runs used the machine's other six cores. That
  is within the 100 minutes that a two-core machine allows. On eight cores, of which other
  runs used five (load average 3 to 26), it passed in 32.0 minutes on `c89931c` and, with
  two top-level mutant rows at once, in 28.6 minutes and 150 CPU-minutes on `e31ec2b`, which
  meets the half-hour aim. Neither eight-core run was on an idle machine. On two cores
  `e31ec2b` passed again in 65.5 minutes and 121 CPU-minutes, with 5 CPU-minutes more in all
  target and `make test` 4 minutes slower in wall time, which leaves 35 minutes to the limit
  of 100 and 10 to the aim of 75 that keeps room for later work. These runs are of the CI
  work before code-block packing was merged, which raised the CPU time to 156 minutes
  (eight-core run on `ae0cb26`, above under code-block packing).
  Of the 116 CPU-minutes, `make mutants` took 67, `make test` 37, `make formal` 6.5, the
  second simulator 4 and lint 0.7. The run was cut from 340 CPU-minutes (`b3e1137`) by
  removing repeated work: coverage is measured from `make test`'s own builds and runs,
  the decoder's 29 top-level tests on the second simulator moved to the release target
  `make test-sim2` while CI runs four of them and every encoder test there with the
  proofs' checkers bound in, `make mutants` no longer runs again the tests that `make test`
  passed (31 of the 48 that the rows name), and the proofs of M138 and M32 run at the depth
  they need. The earlier figures were 35 minutes for the release on an idle eight-core
  machine, 75 and 32 minutes with the encoder, and 70 minutes and 340 CPU-minutes with the
  whole mutant table beside a core layout.
- `make mutants` takes 67 CPU-minutes in CI on two cores and 15.1 minutes and 83
  CPU-minutes on eight shared ones, which misses its aims of 60 CPU-minutes and 15 minutes
  on eight cores. On two cores its
  six top-level rows took 18 minutes of the rows' 64 (the first builds the top without help
  from the compiler cache in six minutes, each of the others about two and a half), the 22
  proofs 16 (M32 five minutes, M138 four) and the 13 rows of the decoder bench 9.
- Coverage leaves 28 lines and 17 branches unreached, each listed with the case that would
  reach it in the coverage chapter. Five cannot be reached by construction (`bt_jobq_segment`
  line 326, `bt_col_unpack` line 202, `bt_out_drain` line 270, and at the built sizes
  `bt_shift_mod` line 40 and `bt_enc_ldpc` line 215), and no assertion states that yet.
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
  decoder's last change. A second attempt registered or recomputed every path that had
  failed in any run: the scheduler's time was taken with the head stamps, both HARQ
  landing counts were formed ahead of the address handshake, the output port's readies
  were formed from their own picks, each core registered its abort and ROM inputs, the
  HARQ read address and write response were registered at the top's ports, the k0 factor
  was decoded as a job is taken, and the drain's byte strobes were formed by comparison.
  Each fixed path then had 116 ps or more, but four runs gave estimate and unrepaired
  slacks of +67/-101.2 (before the change), +54/+2.4, +23/-164.5 and -6/-125.8 ps, each time
  on other paths inside units (the burst address of `bt_ingest_issue`, the burst former of
  `bt_out`), because any change of the source re-draws synthesis's gate order. That RTL
  met neither figure reliably, added a cycle to the cores' aborts and to the HARQ read
  ports, and would have made the unit layouts and their proofs stale, so it was not kept.
  Meeting the target needs more margin than the spread between runs on many paths.
- Layout: `make pnr` fails, because `bt_dec` is not clean after four attempts on the present
  RTL. Its best layout routes every net with no DRC violation and meets setup at both
  corners (+133 ps at WC), but global routing leaves 5,317 tracks of overflow on 4,222 edges
  among the datapath's two segmented shifters, and hold misses by 8 ps at BC at macro
  write-data pins (`make pnr-run PNR_UNIT=dec`). A larger die, M9 and a placement that swells
  the cells until the route estimate is at 0.8 of capacity cut the overflow from 7,390
  tracks, and a floorplan of the datapath's lanes or shifters whose wide stages cross fewer
  lanes were not tried (implementation chapter, section Layout). The other 17 units are laid
  out clean. Whole `bt_core` layouts were not made again. The layout folders of `bt_dec` take
  about 18 GB.
- Equivalence of routed netlists: `make pnr` does not run the equivalence checker, and `make
  equiv-routed` has not run through all units in one go. The routed netlists of the layouts
  made with the present settings were proved equal to their RTL one unit at a time (`make
  equiv-routed EQUIV_ROUTED_UNITS=<unit>`: `bt_disp`, `bt_rrec`, `bt_out`, `bt_load`,
  `bt_core_pack`, `bt_bg_rom` and the encoder's six units), and those of `bt_csr`,
  `bt_jobq`, `bt_ingest` and `bt_harq` on layouts of the same netlists. `bt_chk`'s present
  layout and `bt_dec`'s have no proof.
- Before the floorplans, layout (`make pnr`) was clean for `bt_csr`, `bt_disp`, `bt_jobq`,
  `bt_ingest` and `bt_out` on the RTL before packing. The other four units had two attempts each after the causes were found, and each meets
  timing at both corners. The port delays used to count from the ideal clock edge after the
  clock tree too, so hold repair padded every input path by the tree's latency (315 to 577
  ps at WC). They now count from the clock at a register of the unit (`syn/cts_ports.tcl`),
  which cleared the timing of `bt_harq` and most of the hold buffers of every unit. What is
  left is wiring over and beside the macros, which block M1 to M4. `bt_harq` overflows by 6
  tracks and has 4 `Min Step` violations on M8, the layer added to route over its macros (up
  to M7, with the early-clock models described below, it overflowed by 104 tracks with no
  violation). `bt_rrec` overflows by 18 tracks up to M7, and up to M8 it had no overflow but
  2 `Min Step` violations. `bt_load` overflows by 310 tracks and has 6 `Min Step` violations
  on M8, because its 24 `fakeram7_256x256` stand in three rows across the whole die and
  vertical wiring crosses them on M5 and M7 only. `bt_chk` overflows by 3 tracks among cells
  away from its macros (1 track in the release) for a cause not found. Clocking the macros
  40 ps early through a clock tree path in copies of their models (`BT_MACRO_CLOCK_EARLY`)
  cleared nearly all their hold misses, but made the layout buffer every net near them, and
  was turned off.
  One `bt_core` was laid out twice after the port delays were taken from a register
  (`make pnr-run PNR_UNIT=core`). The first, with the release's density, routed with no
  DRC violation and met setup and hold at both corners (+247 and +39 ps at WC, +870 and
  +7 ps at BC), but global routing overflowed by 18,439 tracks, nearly all in the middle of
  the die where the decoder's lanes sit between the macro columns. Hold repair after the
  clock tree needed 24,461 buffers, against 59,260 in the release, and the worst miss
  before repair was 29 ps at a macro's data pin, the macros' own 50 ps of hold. The second
  spreads the core's cells to a placement density of 0.45 and also routes it on M8
  (`syn/config.mk`). It overflows by 329 tracks on 243 edges, has 2 `Min Step` violations
  on M8 and meets setup (+241 ps at WC, +827 ps at BC) and WC hold (+9 ps), but misses hold
  by 17 ps at BC, at the app memory's write-data pins and between neighbouring registers of
  a check node unit whose clocks differ by about 40 ps after routing, while the hold repair
  ran on the clock tree's estimate before routing. The same settings on a netlist of the
  timing attempt above that was not kept, whose core registers its abort and ROM inputs,
  gave 41 tracks, no DRC violation and hold -6 ps at WC and -19 ps at BC, so the overflow
  left moves by hundreds of tracks with small changes of the netlist. `bt_dec` was not laid
  out again (1,003 tracks, hold -5 ps at BC in the release). The whole top around four cores was not laid out, because no core
  layout is clean, and the core's routed netlist has no equivalence proof.
- Equivalence: `bt_harq` and `bt_rrec` are proved only from reset, and only with an unknown
  of the RTL allowed to stand for whatever value the netlist gives. Each indexes an array
  with an index wider than the array in one place (`rtl/harq/bt_harq_slot.sv` line 115,
  `rtl/rrec/bt_rrec_bank.sv` line 149). The units' assertions keep the index in range
  wherever the value read is used, but the checker does not take them, and under the normal
  rule `bt_harq` stayed undecided on the register loaded from that read. `make
  equiv-routed` ran one unit at a time on the nine layouts, and the routed netlists of
  `bt_dec` and `bt_core` and the whole top's netlist have no proof of their own.
- Gate-level: `test_smoke` passed with its own checks on the shipped core's netlist in core 0
  of the RTL top on the second simulator (`make gate-smoke GATE_UNIT=core`, 1,354 s and
  9.2 GiB, where the first tries were stopped at 7 GiB), with the other three cores in RTL.
  No other top-level test has run on a core's netlist with its own checks; three were
  replayed on an earlier core netlist, comparing outputs only (`make gate-replay
  GATE_UNIT=core`). The whole top's netlist passed 7 GiB in the simulator's build even
  without cocotb, and has only been taken through reset from unknown state. The top-level
  testbench now reads the cores' done handshakes inside `bt_top`, which a netlist of the
  whole top may name otherwise, and `make gate-smoke GATE_UNIT=top` has not been run since.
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
- Formal: the reorder checker bound into the top followed the allocations on `bt_disp`'s
  side of the registers between the two units, so `head_present` failed on the second
  simulator in all four tests of `make -C formal sim-second`, which CI did not run then. It
  is now bound at `bt_out`'s ports and counts the slots still in those registers for the
  dispatch unit's offers (formal chapter, section Simulation). `make -C formal sim`, which
  binds the same checker in Verilator, has not been run since. The encoder packer's
  properties have no concurrent form, so they run in no simulator.
- Mutants: `make mutants` judged every row of `dv/mutants/mutants.csv` on `b3e1137` in
  `.ci/run`: 128 killed, 19 proved equivalent, 2 waived and 1 known survivor, in 31 minutes
  and 135 CPU-minutes, which misses the aim of 15 minutes on eight cores and 60
  CPU-minutes. The proofs of M138 (566 s) and M32 (270 s) and the six top-level rows (about
  three minutes each) set the time. A
  row's lint elaborates the mutated module alone with its default parameters, not the whole
  top, so a fault whose lint error shows only under the parameters the top gives would be
  run instead of failing the target. Each killed row runs only the test that killed it
  when the row ran against its whole bench; that test alone was confirmed to kill it.
  Every narrowed test (`BT_COCOTB_TESTS`) still runs once on an unmutated copy, because
  it runs alone there and within its bench in `make test`. The first top-level row builds
  the top without help from the compiler cache, because `make test`'s top is built with
  coverage and the rows' copies are not.
- Mutants: M41 (`bt_jobq_sched` entry time written without the ready term) was proved
  equivalent with 16 job slots by two proofs: on the scheduler alone, that it never takes a
  job into a full queue while fewer than `JOB_SLOTS` jobs are held between its input and its
  deliveries, and on the job queue that feeds it, that it keeps that bound (test plan,
  section Mutants). With the decoder's 64 job slots the feed's proof is made inductive by
  counts of allocated identifiers per group of eight, proved alongside it, and passes in
  about 15 s (`make mutants`). The scheduler's proof takes the pick as free among the
  queues that hold a job, which the scheduler's `pick_from_present` assertion checks in
  simulation and no proof covers. The feed's proof assumes that the output unit returns
  only identifiers of delivered jobs.
- Mutants: M16, M29, M43, M67, M143 and M151, each a loop run one element past a vector,
  are proved by merging the original and the mutated netlist cell for cell
  (`dv/mutants/sby`). The proof relies on the front end dropping the writes past the
  vector, as the language requires, and on slang's `--keep-hierarchy`, which slang marks
  experimental, and it holds from any equal power-up state of the two halves. M16 and M143
  had been killed only through Verilator's write of such an index into the lowest element.
- Mutants: M153 to M168 restore sixteen rows that had left the table, nine of them
  wrongly, because only their line number or indentation had changed (test plan, section
  Mutants). All sixteen are killed, M160 by a HARQ test added for it. Four restored rows put
  the fault on a line that now does more than the original did (M156, M158, M160 and
  M161), and M25 stays out because M37 holds its fault.
- Mutants: the proof of M45 assumes that every block reaches the soft-bit stream with at
  least one buffer beat, which the segmentation's `lengths_fit` assertion gives in
  simulation and no proof covers. M94 is proved by a miter of the original and the mutated
  ROM from equal power-up states (every register at zero).
- Mutants: eqy's sat strategy passed a one-register design that loads `x` against the same
  design loading `!x`, so every eqy proof was run again with its sby strategy. M32 and M99
  hold under it.
- Mutants: M57, M65, M70, M91 and M95 change behaviour only in states the design never
  reaches. sby proves on the original RTL the invariant that hides each change
  (`dv/mutants/sby`), and a negated copy of each fails. For M91 and M95 the proof covers
  the scheduler's reads of the shift table, and that the rows change only entries past the
  last circulant is read from the ROM's code, not proved.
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
  hold 55% of a core's macro area. Their macros are the cause of `bt_load`'s remaining
  overflow, and no other organisation behind the RAM wrapper has been tried.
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

Encoder:

- The rate-matching rate misses 64 bits a cycle by a little where a row's segment does not
  end on a 64-bit boundary, because each such end costs one short beat. At Zc = 384 and
  E = 25,344 the worst figure is 63.52 bits a cycle (Qm = 8, not aligned), and Qm = 6 gives
  59.92 against 60 (`dv/unit/enc_rm`, `test_rates`). A jump that lands near the end of a
  word stalls one cycle, because each row keeps a two-word window. The tiny spans of
  limited buffers at A = 24 were not measured. Blocks are 5 to 12 cycles apart, because the
  windows fill only once a block starts.
- `make synth-enc_top` exits with an error in its macro check. In the whole encoder one of
  the eight `fakeregfile_64x64` of the job queue's scheduler (`u_jobq.u_sched.u_jobs`) is
  removed, because it holds decoder-only fields of the shared job record that the encoder's
  parser sets to 0 and nothing reads. The unit build keeps all eight. The timing figures of
  that run stand, and its layout runs from the kept netlist (`PNR_SYNTH=0`).
- The whole encoder is not laid out clean after three attempts (1 track of overflow at a
  macro of `u_ldpc`, and hold -1.6 ps at BC at a macro pin of `u_jobq` in the third). Every
  unit is clean, which the requirement accepts in place of the whole block. The encoder's
  `bt_ingest` is laid out only as the decoder's, which has the larger buffer and the LLR
  mapping, and its two `bt_enc_hand` instances only inside the whole encoder.
- `bt_enc_out` meets its estimate by 30 ps since its header queue moved into a RAM, where its
  5,824 bits of flops had stopped synthesis at its memory limit and failed `make synth`.
- Coverage: in `bt_enc_ldpc` the stall of the solve behind the last core step (lines 214 to
  216) is not reached. The sby proof of mutant M138 shows that no core step is in the
  shifter's first two stages while a parity step is offered, so the stall cannot be taken,
  but the RTL carries no assertion of it. The stall for a full
  column queue to the packer (lines 221 and 222) is not reached either, and no test or
  assertion settles whether it can be.
- The Encoder interface chapter does not give the time from a completion's last write
  response to its `IRQ_STATUS` bit. The tests allow 200 cycles and saw 4.
- The rows of the Encoder interface chapter's table of requests that meet have no test of
  their own, except an abort that meets the end of a block, which the abort tests accept
  either way. The stage that held a job when an abort found it cannot be seen at the ports,
  so the abort tests sweep its time, and the cover points infer the stage from the units'
  state.
- `BUSY_CYCLES` is checked only to count while jobs run and to stop while idle.
- `bt_enc_seg` relies on `bt_ingest` delivering exactly `A / 8` bytes for each job's read.
  A short or long stream is caught only by assertions, and would misalign later jobs.
- Base graph 2 lifting sizes 2 to 6, 9 and 13 are reached by no job, so only the model's
  direct test and the LDPC unit's own bench cover them.
- py3gpp's row-by-row LDPC encoder reads a shift of `Zc - 105 = -1` as an empty circulant,
  so at Zc = 104 on base graph 1 it leaves row 3 unsatisfied. The project uses it only for
  base graph 2, where no lifting size meets the case. `nrRateMatchLDPC` takes one layer and
  `Ncb = N` only, so the model test uses its per-block core for the other cases.
- The gate-level targets `gate-smoke` and `gate-replay` are built around the decoder's
  top-level bench and have not run on an encoder netlist. The encoder's netlists have only
  been taken through reset from unknown state.
- Encoder mutants: M143 (a loop in `bt_enc_rm_fetch` run one row too far) is proved
  equivalent by the cell-for-cell merge above. M137's proof shows the changed read enable harmless only with
  the reading of the code that the shifter's result is used under `x3_valid_r`. M134 is
  killed only by the encode-time check and M133 only by the segmentation bench's throughput
  check, so they need another test if those limits change.
