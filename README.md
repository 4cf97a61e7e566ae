# Batam-LDPC

Batam-LDPC is a 5G NR uplink shared-channel LDPC decoding subsystem in SystemVerilog. It
takes a transport-block descriptor from one of four rings in system memory, recovers every
code block's circular buffer from the demapper's soft bits, combines it with the stored HARQ
soft buffer, decodes it on one of four layered normalized min-sum cores, and writes the
decoded bits, per-block status and a job header back to memory in transport-block order.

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
  ring head write-back and interrupt coalescing.

The specification is in `doc/`: `interface.rst` (ports, descriptor, status, registers,
ordering and error rules), `arithmetic.rst` (every rounding and saturation rule),
`microarchitecture.rst`, `decoder.rst` and one chapter per unit in `doc/units/`. The
register header for software is `sw/bt_regs.h`.

## Building and testing

The test command is `make lint test elab test-sim2 formal`, which `.ci/run` calls after
installing the Python packages it uses. Python 3.11 with cocotb 2.1, cocotbext-axi, cocotbext-apb, py3gpp
and NumPy is needed, plus Verilator 5.052 and slang.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on each build, waivers in `rtl/lint_waivers.vlt` |
| `make test` | every unit bench and top-level test (cocotb on Verilator, pytest) |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make test-sim2` | `test_smoke` and `test_random_jobs` on the second simulator |
| `make perf` | long top-level runs: largest blocks and the throughput test |
| `make accuracy` | bit-true model against a floating-point decoder in NumPy |
| `make formal` | SymbiYosys proofs of the reorder buffer and the HARQ hazard table |
| `make model` | the HARQ ordering models (Murphi), outside CI |
| `make mutants` | planted one-line faults (`dv/mutants/mutants.csv`) against their tests |

The team tools used for synthesis, layout, the second simulator and equivalence are named
only in `tools/`, whose README gives their versions and which step each runs.

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cycles per layered iteration, BG1, Zc = 384 | 379 or fewer | 348 | `make test` (`dv/unit/dec/test_dec.py::test_full_size`) |
| Cycles per layered iteration, BG2, Zc = 384 | 236 or fewer | 232 | `make test` (`dv/unit/dec/test_dec.py::test_full_size`) |
| Rate recovery input, Zc = 384, every Qm | 32 LLRs per cycle | 31.94 to 32.00 | `make test` (`dv/unit/rrec`) |
| Rate recovery read-out | 64 positions per cycle | 64.00 | `make test` (`dv/unit/rrec`) |
| Soft-bit ingest, 300-cycle latency | 32 LLRs per cycle | 32.00 aligned, 31.95 at byte offset 7 | `make test` (`dv/unit/ingest`) |
| Cores busy, 48 blocks K = 8448, 8 iterations, half at RV2, sustained window | 90% or more | 95.6% | `make perf` (`test_throughput`) |
| Cores busy, same run, first doorbell to last completion | no target | 90.8% | `make perf` (`test_throughput`) |
| Accuracy gap at BLER 10%, QPSK, BG1 R=1/3, R=2/3 | 0.25 dB or less | -0.113, -0.014 dB | `make accuracy` |
| Accuracy gap at BLER 10%, QPSK, BG2 R=1/5, R=1/2 | 0.25 dB or less | -0.115, +0.008 dB | `make accuracy` |

## Known issues

- Line and branch coverage is not measured yet (`make coverage` fails, saying so).
- The mutant rows are judged by `make mutants`, which is not part of the test command
  because it would take CI past its time budget. Of the 30 rows in
  `dv/mutants/mutants.csv`, 25 were killed, one was proved equivalent, two are waived with
  reasons, one survives (M32, which looks equivalent but is not proved), and one row drawn
  after a later RTL change has not been judged yet.
- The formal proofs hold the HARQ environment to 4 of the 16 reorder slots, and the write
  queue room behind the reorder buffer's progress proof is checked only to depth 36
  (`doc/formal.rst`).
- Timing was met unit by unit at the slow corner with the RAMs as black boxes, except one
  input path of `bt_jobq_fetch` at -21 ps against its unit budget. The whole top has not
  been synthesized, and the RAM wrappers do not yet map to ASAP7 macros.
- `make test` takes longer than the ten-minute aim, about 35 minutes here: the full top and
  the full-width decoder each compile for several minutes in Verilator, and the top-level
  tests run one after another.
- The stimulus uses soft bits of amplitude 12, because check messages saturate at 31 and
  larger inputs, combined retransmissions above all, decode worse.
- py3gpp's `nrLDPCEncode` picks the wrong shift set and Kb for base graph 2 below K = 640,
  and `nrRateRecoverLDPC` fails when E is a multiple of the non-filler buffer. The
  testbench and the model call py3gpp's encoder core with the set of 38.212 Table 5.3.2-1
  and use their own bit selection in those cases.
- An abort that arrives after a job's header was issued but before its write response is
  reported as found, although the header already written does not show it. An abort that
  arrives while a decoded block waits to hand over its result leaves that result unchanged.
- The HARQ pipeline model is too small to show the landing-buffer deadlock of reads issued
  out of order; that case rests on the top-level test alone.
- Not targeted at the top level: `IRQ_COUNT` above 1, `IRQ_TIMER`, `CNT_CTRL`, and most
  same-cycle cases of the interface chapter's table of requests that meet.
