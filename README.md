# Olifants-BPU

Olifants-BPU is the branch prediction and fetch-direction front end of a 4-wide RV64GC
efficiency core, written in SystemVerilog. Each cycle it predicts one fetch block of up to
32 bytes and two branches, keeps up to 32 blocks in flight in a fetch target queue, fetches them
from the instruction cache, predecodes them and hands four instructions per cycle to decode.
Branch outcomes from the back end train the predictors at commit.

```
              back end: redirect, 2 resolutions, commit of 4 with 2 branches
                                      |
   reset pc   +-----------------------v-----------------------+
  ----------->| ol_ftq   32 blocks, redirect arbitration,     |---> fetch request, kill
              |          fetch and prefetch, commit, retire   |---> prefetch hint
              +---^-------------^------------------|----------+
     S1 alloc,    |  S3, S4     |                  | commit updates
     S3, S4 write |  overrides  |                  v
  +---------------+-------------+---+     +-----------------+
  | ol_pred   S1 -> S2 -> S3 -> S4   |     | ol_update       |
  |  S1  ol_ubtb (zero bubbles)      |<----| 16-entry queue, |
  |  S2  ol_btb, ol_tage (bimodal)   |     | read-modify-    |
  |  S3  main prediction, override   |     | write training  |
  |  ol_ras records, ol_hist ckpts   |     +--------^--------+
  +----------------------------------+              | decode fixes
  fetch response --> ol_predec: boundaries, straddling, decode redirects
                         |
                         v
                     ol_lpbuf: 24-instruction buffer --> decode, 4 per cycle
  ol_ctl: CSR registers, enables, flush and reset sweeps, contexts, counters, clock enables
```

## Features

These run in the top-level tests today.

- One fetch block per cycle, starting at any parcel, up to 32 bytes and two branches, ending at
  the stored block length so that dense branches and loops at any alignment fit.
- 32-entry fully associative micro-BTB giving the next block in the same cycle, kept a subset of
  the BTB by invalidation on every BTB write.
- 512-set, 4-way BTB with 12-bit partial tags, seven branch kinds, 20-bit target offsets, a
  16-entry region table for far targets and pseudo-LRU replacement.
- 8,192-entry bimodal direction predictor with shared hysteresis.
- 32-entry return stack restored exactly in one cycle from per-block records after any redirect
  or override.
- Global history ring, path history and the folded histories of six TAGE and three ITTAGE tables,
  with a checkpoint per block and a one-cycle restore.
- S3 override of the micro-BTB by the main prediction at a cost of two bubbles.
- Fetch target queue of 32 blocks with in-order fetch requests, kill and reissue, prefetch hints,
  back-end redirect arbitration under the three back-end rules, traps that cut before an
  instruction, two resolutions and a commit of four instructions per cycle.
- Predecode with RVC boundary tracking, 32-bit instructions that straddle blocks, the first
  faulting parcel of a fetch error, and decode redirects for partial-tag false hits and for
  unpredicted jumps, calls and returns.
- Training at commit through a 16-entry queue of read-modify-write updates that never stalls
  commit, drops and counts when full, and loses no neighbouring counter.
- CSR port with per-structure enables, flush commands, context map keyed by privilege and ASID,
  64-bit event counters and clock enables. The C header is `include/ol_bpu_regs.h`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint test elab` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration |
| `make mutants` | Applies each planted test bug of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make perf` | Throughput and accuracy of the full programs, printed against the targets |
| `make coverage` | Line, branch and cover-point coverage of the tests |
| `make synth` | ASAP7 synthesis of the whole design and timing at the WC and BC corners |
| `make pnr` | Stock OpenROAD flow unit by unit to a routed layout (hours, outside CI) |
| `make programs` | Builds the test programs and records their committed paths |

The test command is `make lint test elab`. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, and `gcc-riscv64-unknown-elf` and `qemu-user` from Debian, which `.ci/run`
installs.

The committed path of each test program is recorded with QEMU's riscv64 user-mode emulator
(`qemu-riscv64 -one-insn-per-tb -d exec,nochain`). QEMU stands in for Spike because Spike is not
served by the package registries that the project installs from.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, transfer rules, back-end rules, registers, reset |
| `doc/microarchitecture.rst` | Algorithms and timing that decide every prediction |
| `doc/verification.rst` | Harness, reference model, tests and cover points |
| `doc/design_review.rst` | Review findings, fixes and covering tests |

## Measured results

Figures from `make perf` (part of `make test`), seed 1, full programs. Throughput runs have the
fetch model always hitting and decode always ready. "Steady" counts only cycles more than 40
after the last back-end redirect. Accuracy counts conditional branches after a 50,000-instruction
warmup, and return accuracy counts the returns that a 32-entry stack can hold.

| Program | Instructions per cycle to decode | Steady | Conditional accuracy | Return accuracy |
| --- | --- | --- | --- | --- |
| straight | 3.93 | 3.94 | no conditionals | 100% |
| shortloop | 1.42 | 3.63 | 87.20% | 100% |
| interp | 0.46 | 0.08 | 96.55% (521 misses) | 100% |
| tree | 0.42 | 0.29 | 69.82% (11,354 misses) | 100% |
| sort | 0.44 | 1.01 | 76.65% (12,283 misses) | 100% |
| fir | 1.58 | 2.03 | 95.75% (1,023 misses) | 100% |
| hash | 0.82 | 1.35 | 87.97% (4,612 misses) | 100% |
| loops | 0.40 | 1.26 | 70.01% (8,492 misses) | 100% |
| recurse | 1.51 | 1.89 | 96.76% (146 misses) | 100% (9,600 returns) |
| dense | 0.31 | 0.09 | 48.23% (6,770 misses) | 100% |
| straddle | 1.53 | 1.82 | 71.28% (284 misses) | 100% |

| Target (requirements) | Measured | Make target | Status |
| --- | --- | --- | --- |
| 3.5 instructions per cycle on straight-line code | 3.93 | `make perf` | met |
| 3.5 instructions per cycle on micro-BTB loops | 3.63 steady, 1.42 over the run | `make perf` | met only away from redirects |
| 96% conditional accuracy per workload | 7 of 10 workloads below | `make perf` | not met, see known issues |
| 99% return targets within 32 levels | 100% | `make perf` | met |
| 30% fewer array reads with the loop buffer and filters | not measured | | not built |

Verification (`make test`): the reference model matches every prediction, flush, update and
training write bit for bit, and the delivered stream equals the recorded path, in 64 random runs
(16 programs, 4 seeds) and 25 directed runs. The unit tests of `ol_ftq`, `ol_predec`, `ol_ras`
with `ol_hist`, and `ol_update` pass. `make mutants`: 26 of the 30 planted
test bugs killed, 2 proved equivalent with eqy (m006, m020) and 2 waived with reasons (m017,
m018), in about 10 minutes with four rows at a time. `make coverage`, last run on an earlier
revision of the same RTL: 99.2% of lines and 98.7% of branches, with 6 of the 40 cover points
of the test plan not hit. `make synth SYNTH_MEMORY_MAX_BITS=8192` (322,254
cells and 23 macros) gives a worst setup slack of -862 ps at the WC corner, all on paths from
ports, and +301 ps between registers and macros, against the 2,500 ps clock. `make pnr` routed
`ol_tage`, `ol_pred` and `ol_ctl` with positive setup and hold slack at WC.

## Known issues

- Conditional accuracy is below the 96% target on dense, straddle, tree, sort, fir, hash and
  loops. Only the bimodal base predicts directions. The TAGE tables, loop predictor and
  corrector are not built yet. Tree, sort and hash branch on random data, which no history
  predictor learns well.
- Training writes starve in tight loops, because prediction reads win every port cycle and each
  write needs a free read cycle and a free write cycle. `UPDATE_DROPS` reaches 8,381 on
  shortloop. Lookup filtering, which frees ports, is not built yet.
- Micro-BTB loops reach 3.63 instructions per cycle only away from redirects, and 1.42 over the
  whole shortloop run, which includes its loop-exit mispredictions.
- Not built yet: the TAGE tagged tables, the loop predictor, the statistical corrector, the
  indirect predictor, the loop buffer, lookup filtering, way prediction, silent-write
  suppression, the cross-ASID isolation test with supervisor contexts, and the array-read
  reduction measurement.
- A context reclaim invalidates only the entries of the reclaimed ID, which its unit test checks,
  but the reference model still flushes the micro-BTB, BTB, region table and return stack on a
  reclaim, so the `context_reclaim` top-level runs disagree with it.
- `make synth` stops at the default memory limit of the flow, because the 7,232-bit prediction
  array of `ol_ftq` is not behind a wrapper. It runs with `SYNTH_MEMORY_MAX_BITS=8192`.
- Timing is not closed at 400 MHz (`make synth`, WC corner, before placement). Every failing
  path starts at a port, mostly the redirect input, which fans out to a few thousand flops.
  The worst path runs from `redir_valid_i` to the unregistered `trace_o` at
  -862 ps. `make pnr` has not laid out `ol_ubtb`, `ol_ras`, `ol_hist`, `ol_predec`, `ol_lpbuf`
  and `ol_update` yet, and leaves out `ol_ftq` and `ol_btb`, which have no reduced size. The
  formal proofs are not in the repository yet.
- `make coverage` fails on 6 cover points that no test reaches: predecode rules 4 and 5 at the
  top level (a partial-tag alias needs addresses more than 1 GiB apart), the micro-BTB
  invalidation at S3, region-table match and allocation, and a BTB merge past the block length.
  Coverage and formal are not yet part of CI, because not every unit of the block is built.
- `make mutants` is not yet part of CI. The waived mutants m017 and m018 change reset values
  that no legal input can observe, and m006 is equivalent only while no loop predictor uses its
  clock enable.
- Verilator does not measure line coverage inside package functions, so `predict_block` and
  the hashes in `ol_pkg` have no coverage figure.
