# Olifants-BPU

Olifants-BPU is the branch prediction and fetch-direction front end of a 4-wide RV64GC
efficiency core, written in SystemVerilog. Each cycle it predicts one fetch block of up to
32 bytes and two branches, keeps up to 32 blocks in flight in a fetch target queue, fetches them
from the instruction cache, predecodes them and hands four instructions per cycle to decode.
Branch outcomes from the back end train the predictors at commit.

```
              back end: redirect, 2 resolutions, commit of 4 with 2 branches
                                      |
                              ol_backend_reg (one register stage)
   reset pc   +-----------------------v-----------------------+
  ----------->| ol_ftq   32 blocks, redirect arbitration,     |---> fetch request, kill
              |          fetch and prefetch, commit, retire   |---> prefetch hint
              +---^-------------^------------------|----------+
     S1 alloc,    |  S3, S4     |                  | commit updates
     S3, S4 write |  overrides  |                  v
  +---------------+-------------+-----+   +-------------------+
  | ol_pred   S1 -> S2 -> S3 -> S4     |   | ol_update         |
  |  S1  ol_ubtb (zero bubbles), or    |<--| 16-entry queue,   |
  |      loop replay (ol_pred_lpbuf)   |   | one port engine   |
  |  S1  filtered ol_btb, ol_tage reads|   | per array, rows   |
  |  S2  tag compares, way miss, loop  |   | taken from        |
  |      lookup, SC and ITTAGE reads   |   |                   |
  |  S3  main prediction, override     |   | prediction reads  |
  |  S4  corrector, indirect target,   |   +---------^---------+
  |      override (ol_pred_s4)         |             | decode fixes
  |  ol_ras, ol_sc_loop records,       |             |
  |  ol_hist checkpoints               |             |
  +------------------------------------+             |
  fetch response --> ol_predec: boundaries, straddling, decode redirects
                         |
                         v
                     ol_lpbuf: 24-instruction buffer and 64-parcel loop buffer --> decode
  ol_ctl: CSR registers, enables, flush and reset sweeps, contexts, counters, clock enables
```

## Features

These run in the top-level tests today.

- One fetch block per cycle, starting at any parcel, up to 32 bytes and two branches, ending at
  the stored block length so that dense branches and loops at any alignment fit.
- 32-entry fully associative micro-BTB giving the next block in the same cycle, kept a subset of
  the BTB: a BTB write invalidates every copy of its set, a region write every copy.
- Lookup filtering: a micro-BTB hit skips the BTB read, a hit with no conditional branch also
  skips the bimodal and tagged reads, the loop predictor is searched only for blocks with a
  conditional branch, the corrector is read only for a low-confidence TAGE direction and the
  indirect tables only for a block with an indirect branch. A skipped read yields its port to
  training, so filtering changes neither a prediction nor training.
- 512-set, 4-way BTB with 12-bit partial tags, seven branch kinds, 20-bit target offsets, a
  16-entry region table for far targets and pseudo-LRU replacement. Way prediction reads only the
  most recently used valid way, reads no way of an empty set, and on a way miss reads the other
  valid ways in a second S2 cycle.
- TAGE direction prediction: an 8,192-entry bimodal base with shared hysteresis and six
  1,024-entry tagged tables with histories of 8 to 256 bits, 9- to 12-bit tags, 3-bit counters,
  2-bit useful bits, allocation on a misprediction and periodic aging.
- 32-entry loop predictor with 10-bit trip counts and confidence. Its speculative iteration counts
  are kept per block and repaired exactly in one cycle on every flush, including a redirect that
  cuts the block holding a count.
- Statistical corrector of bias counters with an adaptive threshold, which may reverse only a
  low-confidence TAGE direction, at S4.
- Three 256-entry tagged indirect-target tables indexed by global and path history, falling back
  to the BTB target, with their target applied at S4.
- 32-entry return stack restored exactly in one cycle from per-block records after any redirect
  or override.
- Global history ring, path history and the folded histories of six TAGE and three ITTAGE tables,
  with a checkpoint per block and a one-cycle restore.
- S3 override of the micro-BTB by the main prediction at a cost of two bubbles, and S4 override by
  the corrector and indirect tables at a cost of three.
- Fetch target queue of 32 blocks with in-order fetch requests, kill and reissue, prefetch hints,
  back-end redirect arbitration under the four back-end rules, traps that cut before an
  instruction, two resolutions and a commit of four instructions per cycle. The back-end
  redirect, resolution and commit ports are registered, and the first fetch request of a new path
  still leaves within three cycles of a redirect.
- Loop buffer that locks a loop of up to 8 fall-through blocks and 64 parcels closed by a
  confident loop branch, including blocks that end in a straddling 32-bit instruction, and
  replays it to the trip count with no fetch, BTB or TAGE read. Every redirect, `fence.i`, a
  `FLUSH` command and a cleared enable end the lock, and no lock is taken while a back-end
  redirect is pending.
- Predecode with RVC boundary tracking, 32-bit instructions that straddle blocks, the first
  faulting parcel of a fetch error, and decode redirects for partial-tag false hits and for
  unpredicted jumps, calls and returns.
- Training at commit through a 16-entry queue that never stalls commit. Each array takes the
  current row from any prediction read of it, writes in a free cycle or in the cycle prediction
  reads the same row, suppresses silent writes, and loses no neighbouring counter. A starvation
  hold bounds the wait of an update whose row is never read.
- CSR port with per-structure enables, flush commands and 64-bit event counters. The C header is
  `include/ol_bpu_regs.h`.
- Clock gating: `ol_ctl` opens the clock of each structure (micro-BTB, BTB, direction tables,
  corrector, loop predictor, indirect tables, return stack, loop storage) only in cycles with an
  access, a sweep or a clear, and for the cycles its registers take to settle after one.
- Context isolation: contexts keyed by privilege and ASID map to 16 context IDs stored in the
  micro-BTB, BTB, region table, return stack and indirect tables. Reclaiming an ID invalidates only
  the entries that carry it, by a sweep, so every other context stays trained.

## Using it

| Command | What it does |
| --- | --- |
| `make lint test elab formal mutants` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration, the SymbiYosys proofs, and the planted test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make perf` | Throughput, accuracy and array reads of the full programs, printed against the targets |
| `make test-filter` | Every program with lookup filtering on and off, which must differ only in the read counters |
| `make coverage` | Line, branch and cover-point coverage of the tests |
| `make formal` | SymbiYosys proofs of the update queue at a depth of 4, with a summary of results and times |
| `make synth` | ASAP7 synthesis of the whole design and timing at the WC and BC corners |
| `make synth-units` | The same synthesis and timing for each unit alone, with standard cells by unit |
| `make pnr` | Stock OpenROAD flow unit by unit to a routed layout (hours, outside CI) |
| `make programs` | Builds the test programs and records their committed paths |

The test command is `make lint test elab formal mutants`. The tools are Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, and `gcc-riscv64-unknown-elf`, `qemu-user` and `ccache` from
Debian, which `.ci/run` installs. `make test` runs its targets side by side, and `JOBS` sets how many builds and harness
runs go at once across all of them and defaults to the number of cores. `make mutants` runs half
as many rows at a time, and `MUTANT_ROWS` (for example `MUTANT_ROWS="m001 m019"`) limits it to the
rows you name.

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
warmup. Return accuracy is given over all returns and over the returns that a 32-entry stack can
hold. Drops are updates lost at a full update queue.

| Program | Instructions per cycle to decode | Steady | Conditional accuracy | Returns, all | Returns within 32 levels | Updates dropped |
| --- | --- | --- | --- | --- | --- | --- |
| straight | 3.93 | 3.94 | no conditionals | 100% | 100% | 0 of 6 |
| shortloop | 2.42 | 3.66 | 95.36% (152 misses) | 100% | 100% | 3 of 12,296 |
| lockloop | 3.99 | 4.00 | 99.99% (1 miss) | 100% | 100% | 0 of 2,187 |
| interp | 0.77 | 0.98 | 98.51% (225 misses) | 100% | 100% | 0 of 32,623 |
| tree | 0.67 | 1.25 | 83.70% (6,134 misses) | 100% | 100% | 0 of 33,914 |
| sort | 0.54 | 1.12 | 83.28% (8,796 misses) | 100% | 100% | 5 of 48,325 |
| fir | 2.10 | 2.21 | 99.45% (133 misses) | 100% | 100% | 0 of 13,913 |
| hash | 1.00 | 1.49 | 92.01% (3,062 misses) | 100% | 100% | 0 of 32,558 |
| loops | 2.04 | 2.19 | 99.83% (48 misses) | 100% | 100% | 0 of 25,674 |
| recurse | 1.76 | 1.92 | 99.98% (1 miss) | 98.45% | 100% (9,600 returns) | 0 of 9,986 |
| dense | 1.09 | 1.71 | 97.45% (333 misses) | 100% | 100% | 0 of 15,856 |
| straddle | 2.19 | 2.22 | 99.90% (1 miss) | 100% | 100% | 0 of 2,418 |
| callret | 0.84 | 0.84 | no conditionals | 100% | 100% | 0 of 1,032 |
| qmac | 2.22 | 2.25 | 100.00% (1 miss) | 100% | 100% | 0 of 4,535 |

| Target (requirements) | Measured | Make target | Status |
| --- | --- | --- | --- |
| 3.5 instructions per cycle on straight-line code | 3.93 (3.94 away from redirects), also with way prediction | `make perf` | met |
| 3.5 instructions per cycle on micro-BTB loops | 3.66 away from redirects, 2.42 over the run | `make perf` | met only away from redirects |
| 3.5 instructions per cycle with the loop buffer locked | lockloop 4.00 while the loop buffer delivers, 3.99 over the run, 86.7% of its instructions from the loop buffer | `make perf` | met |
| 96% conditional accuracy per workload | 3 of 13 workloads below: tree 83.70%, sort 83.28%, hash 92.01% | `make perf` | not met, see known issues |
| 99% return targets within 32 levels | 100% | `make perf` | met |
| 30% fewer array reads per retired instruction on the fixed-point loop kernels with the loop buffer and filters, at unchanged accuracy | qmac 2.374 to 0.432 reads (81.8% fewer) with 1 and 1 misses after the warmup, fir 2.393 to 0.992 (58.6% fewer) with 135 and 133 misses | `make perf` | met on qmac, on fir with 2 fewer misses instead of the same, see known issues |
| BTB reads per block lower with way prediction | straight 3.963 to 0.008, dense 1.353 to 0.011, no way miss | `make perf` | met |

Verification (`make test`): the reference model matches every prediction, override, flush,
update, training write, silent completion, loop count, corrector threshold, loop-buffer replay
and way-miss hold bit for bit, and the delivered stream equals the recorded path, in 64 random
runs (16 programs, 4 seeds) and 52 directed runs, of which `loop_trip` on `loopexit_short`,
`lpbuf_mid_redirect` on `qmac_short` and `lpbuf_fencei` on `lpfence` fail as known issues. In runs
without fetch faults the model also requires every replayed block of a kept capture to be served.
`make test-filter` runs 20 programs with lookup filtering on and off, with way prediction off and
on, and all 40 pairs give the same stream, misses, S1 cycles and training writes. The unit tests
of `ol_btb`, `ol_ftq`, `ol_pred_lpbuf`, `ol_lpbuf`, `ol_pred_s2`, `ol_predec`, `ol_ras` with
`ol_hist`, `ol_update`, `ol_tage`, `ol_sc_loop`, the boundary registers and the context reclaim
pass. `make formal` proves the update queue's ordering, drop rule and completion rules by
induction at a queue of 4 in about a minute. `make mutants` (part of CI): the table holds 57
planted test bugs, of which 49 are killed, 6 are equivalent (m020 by eqy on an earlier revision,
m059 by eqy, m043, m048 and m051 by SymbiYosys proofs from reset, m062 by a SymbiYosys proof from
reset that assumes the design's assertion `S3SlotFree_A`) and 2 are waived with reasons (m017,
m018). No row is open. Each figure is the result of the row's latest
run. After the prediction pipeline, the return stack, the BTB and the loop records were rewritten
for timing, every earlier row's line was still found, six rows (m060 to m065) were drawn from those
files and run, and the ten earlier rows in them were run again with unchanged results. The local
`.ci/run` on a clean clone with an empty HOME took 14 minutes, against the ten-minute aim.

Coverage (`make coverage`, 678 s at `JOBS=3`): 97.7% of lines and 97.9% of branches over every
test target, against the 90% goal, with four exclusions, each with its reason in
`dv/coverage/exclusions`. 37 of 40 cover points are hit, one is waived with its reason and two are
never hit (known issues). Figures by unit are in `doc/verification.rst`.

Synthesis figures by unit come from `make synth-units` on an earlier revision, before lookup
filtering, way prediction, the loop buffer, clock gating and the registered S3 loop result were
added: ASAP7, 2,500 ps clock, setup at
the slow corner (WC) and hold at the fast corner (BC), before placement with ideal clocks. Each
unit is synthesized alone with the configuration and constraints of the whole design, so the SDC's
750 ps input and output delays apply to the unit's own ports. "All paths" therefore includes
paths from a unit input to a unit output, which in the whole design run through the neighbouring
units, and "registers and macros" covers the paths that start and end inside the unit. The cells
are standard cells, without the macros.

| Unit | Cells | Macros | WC setup slack, all paths | WC setup slack, registers and macros | BC hold slack |
| --- | ---: | ---: | ---: | ---: | ---: |
| `ol_backend_reg` | 801 | 0 | 943.6 ps | 2,341.2 ps | 55.5 ps |
| `ol_btb` | 57,115 | 16 | -80.4 ps | 1,086.5 ps | 48.8 ps |
| `ol_ctl` | 12,988 | 0 | 859.5 ps | 1,493.1 ps | 35.9 ps |
| `ol_ftq` | 62,102 | 14 | -293.6 ps | 1,047.5 ps | 36.0 ps |
| `ol_hist` | 18,076 | 6 | 143.2 ps | 1,421.2 ps | 11.4 ps |
| `ol_ittage` | 2,558 | 3 | 542.4 ps | 1,906.7 ps | 41.5 ps |
| `ol_lpbuf` | 40,261 | 0 | 440.8 ps | 1,099.5 ps | 51.1 ps |
| `ol_pred` | 12,042 | 0 | 218.5 ps | 1,674.4 ps | 50.2 ps |
| `ol_predec` | 26,303 | 0 | 99.3 ps | 867.3 ps | 38.4 ps |
| `ol_ras` | 38,203 | 0 | 183.8 ps | 920.4 ps | 39.3 ps |
| `ol_sc_loop` | 43,240 | 1 | -422.3 ps | 1,079.4 ps | 36.9 ps |
| `ol_tage` | 7,683 | 14 | 266.3 ps | 2,062.0 ps | 38.2 ps |
| `ol_ubtb` | 25,639 | 0 | 407.8 ps | 1,419.4 ps | 50.8 ps |
| `ol_update` | 89,347 | 0 | 157.5 ps | 823.3 ps | 39.0 ps |
| Sum of the units | 436,358 | 54 | | | |

Every path between registers and macros meets setup and hold inside every unit. The three failing
unit paths are port-to-port paths, and the paths that cross units fail, as listed under known
issues. `ol_update` went from 102,431 to 89,347
cells on this revision, with unchanged behaviour, because the BTB engine no longer rewrites a row
copy that it drops and the indirect tables share one copy of each update's context and target.
`ol_ftq` went from 65,290 to 62,102 cells, because it reads the retiring entry through a one-hot
head pointer.
A unit run takes between 1 and 20 minutes on two cores, and all units take about 105 minutes.
Most cells sit in the flop-based queues and records: the update engine's 16 queued updates with
their row copies (`ol_update`), the FTQ entries and their read ports (`ol_ftq`), the BTB's valid,
pseudo-LRU and way-read registers (`ol_btb`), the loop entries and per-block loop records
(`ol_sc_loop`), the instruction buffer (`ol_lpbuf`) and the per-block return-stack records
(`ol_ras`).

Two units were synthesized again on this revision's own changes. `ol_sc_loop`, which `make
synth-units` can now time because the unit run gives its gated clock ports a clock, has 39,648
cells, 45.8 ps of WC setup slack on all paths, 795.6 ps inside the unit and 36.9 ps of BC hold
slack. `ol_ftq` has 64,584 cells, 979.0 ps inside the unit and 35.3 ps of BC hold slack, and fails
one port-to-port path by 457.1 ps (known issues).

`make synth` of the whole design, run on this revision's RTL before the lock hold of the loop
buffer was added, took 79 minutes and gave 468,687 standard cells and 54 macros, a worst setup
slack of -144.2 ps over 339 failing endpoints and a worst hold slack of 48.4 ps at WC, and a worst
setup slack of 984.2 ps and a worst hold slack of -1.6 ps at BC (known issues). The run on the
revision before this one's RTL changes gave -115.2 ps over 146 endpoints, the best figure so far. Its report lists registers and macros by
unit but not the other cells, because mapping keeps unit names only on registers and macros,
which is why cells by unit come from `make synth-units`.

## Known issues

- Conditional accuracy is below the 96% target on tree (83.70%), sort (83.28%) and hash
  (92.01%), measured by `make perf`. These programs branch on random data, which no history
  predictor learns well.
- Micro-BTB loops reach the 3.5 instructions per cycle target only away from redirects: shortloop
  runs at 3.66 there and at 2.42 over the whole run (`make perf`).
- The access target asks for the same conditional misses after the warmup with the loop buffer and
  filtering on and off. On fir they differ by two the other way: 133 with both on against 135 with
  both off (`make perf`), so the target is listed as not met on fir. Two attempts were made: queuing the
  updates of replayed blocks, which was measured and not adopted (reads rose and no miss was
  saved), and holding off a lock while a back-end redirect is pending, which is built and took fir
  from 138 to 133 misses. Replayed blocks still leave the tagged tables untrained, which is why the
  counts differ.
  qmac meets the target (81.8% fewer reads, 1 and 1 misses).
- `loop_trip` on `loopexit_short` (one loop branch run with trip counts 300 and 37 in turn, which
  the specified loop predictor cannot follow) sees 6 conditional misses after the warmup against
  2 allowed, and runs in `make test` as a known issue.
- Since a closing block is not eligible while a back-end redirect is pending,
  `lpbuf_mid_redirect` on `qmac_short` reaches 9 served locks against 10 needed, and
  `lpbuf_fencei` on `lpfence` sees no `fence.i` over a served replay, because each `fence.i` there
  follows a mispredicted branch of its block. Both run as known issues. The same tests pass on the
  full qmac and on fencelock.
- Review finding L9 is not adopted: a replayed block's update is never queued, so a branch first
  taken inside a replayed block reaches the BTB only after the lock ends.
- The reference model takes the update queue's drop decisions from the trace instead of making
  them, so the drop rule is checked by `make formal` and `make test-unit-update` only.
- The whole design misses timing. `make synth` on this revision's RTL before the lock hold gave
  468,687 standard cells and 54 macros, a worst setup slack of -144.2 ps over 339 failing endpoints
  at WC, and a worst hold slack of -1.6 ps at BC. The best figure so far, -115.2 ps over 146
  endpoints, came from the revision before this one's RTL changes. The worst paths start at the
  S3 stage register of `ol_pred` and run through the S3 override and the flush into the
  return-stack restore (103 failing endpoints in `ol_ras`), and failing endpoints also lie in the
  loop records of `ol_sc_loop` (221), the event counters of `ol_ctl` (13) and the loop storage
  (2). Two fixes proposed for the flush paths are not made: giving `ol_ras` its back-end restore
  before the FTQ's flush select, and deciding the S3 and S4 overrides earlier. The hold path is
  the S4 metadata register driving the FTQ metadata macro's write data with no logic between,
  left to hold repair after clock tree synthesis.
- `make synth-units` fails one unit port-to-port path at WC, `ol_ftq` at -457.1 ps from the
  back-end redirect input to the pushed return address of the flush. In the whole design both
  redirect sources are registers and the path ends in a short select into `ol_ras`, and no such
  endpoint fails in `make synth`, so the failure comes from the 750 ps port delays that the unit
  run applies to its own ports. Unit figures for the other units were not re-measured this time.
- Clock gating is coarser than one gate per array: the bimodal and tagged tables share one gate,
  and so do the BTB arrays and flops.
- `make pnr` has not been run on this revision. It last routed `ol_tage` (bimodal only),
  `ol_pred` and `ol_ctl` with positive slack on an earlier revision, and leaves out `ol_ftq` and
  `ol_btb`, which have no reduced size.
- `make formal` (part of CI) proves only the update queue, and the progress bound of 22 cycles is
  checked in `make test-unit-update` only. The FTQ has no proof yet.
- Coverage is not part of CI.
- `make coverage` fails on its cover points only. No run hits `DecodeRule4_C` (a decode redirect
  by predecode rule 4) or `UbtbS3Inval_C` (a micro-BTB entry invalidated at S3 on a BTB miss), so
  `ol_ubtb` lines 251 and 252 are not covered either. Whether the inclusion rules of the micro-BTB make the S3
  invalidation unreachable has not been worked out, so it is not excluded.
- The waived mutants m017 and m018 change reset values that no legal input can observe. The
  equivalence proof of m020 was made on an earlier revision, and its re-run on the current
  `ol_ras` did not finish within 25 minutes.
- `ol_bpu` has 977 lines without comments and blank lines, nearly all of them declarations and one
  port connection per line, and was not split. Every other module is below about 600 lines of
  logic.
- Verilator puts no line counters in a package function that it inlines into an RTL module, so
  the `ol_pkg` figure of `make coverage` (37.1% of lines) counts only the calls made by the TAGE
  testbench. `predict_block` and the hashes therefore show as uncovered, and the totals include
  them as measured.
