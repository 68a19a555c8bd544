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
  skips the bimodal and tagged reads, and the loop predictor is searched only for blocks with a
  conditional branch.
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
  back-end redirect arbitration under the three back-end rules, traps that cut before an
  instruction, two resolutions and a commit of four instructions per cycle. The back-end
  redirect, resolution and commit ports are registered, and the first fetch request of a new path
  still leaves within three cycles of a redirect.
- Loop buffer that locks a loop of up to 8 fall-through blocks and 64 parcels closed by a
  confident loop branch, and replays it to the trip count with no fetch, BTB or TAGE read.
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
| `make lint test elab mutants` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration, and the planted test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make perf` | Throughput, accuracy and array reads of the full programs, printed against the targets |
| `make test-filter` | Every program with lookup filtering on and off, which must differ only in the read counters |
| `make coverage` | Line, branch and cover-point coverage of the tests |
| `make formal` | SymbiYosys proofs of the update queue at a depth of 4, with a summary of results and times |
| `make synth` | ASAP7 synthesis of the whole design and timing at the WC and BC corners |
| `make synth-units` | The same synthesis and timing for each unit alone, with standard cells by unit |
| `make pnr` | Stock OpenROAD flow unit by unit to a routed layout (hours, outside CI) |
| `make programs` | Builds the test programs and records their committed paths |

The test command is `make lint test elab mutants`. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, and `gcc-riscv64-unknown-elf` and `qemu-user` from Debian, which `.ci/run`
installs. `JOBS` sets how many builds and harness runs go at once and defaults to the number of
cores. `make mutants` runs half as many rows at a time, and `MUTANT_ROWS` (for example
`MUTANT_ROWS="m001 m019"`) limits it to the rows you name.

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
| interp | 0.77 | 0.98 | 98.51% (225 misses) | 100% | 100% | 0 of 32,622 |
| tree | 0.67 | 1.25 | 83.70% (6,134 misses) | 100% | 100% | 0 of 33,914 |
| sort | 0.54 | 1.12 | 83.28% (8,796 misses) | 100% | 100% | 5 of 48,325 |
| fir | 2.10 | 2.21 | 99.43% (138 misses) | 100% | 100% | 0 of 13,790 |
| hash | 1.00 | 1.49 | 92.01% (3,062 misses) | 100% | 100% | 0 of 32,558 |
| loops | 2.04 | 2.19 | 99.83% (48 misses) | 100% | 100% | 0 of 25,647 |
| recurse | 1.76 | 1.92 | 99.98% (1 miss) | 98.45% | 100% (9,600 returns) | 0 of 9,986 |
| dense | 1.09 | 1.71 | 97.45% (333 misses) | 100% | 100% | 0 of 15,856 |
| straddle | 2.19 | 2.22 | 99.90% (1 miss) | 100% | 100% | 0 of 2,418 |
| callret | 0.84 | 0.84 | no conditionals | 100% | 100% | 0 of 1,032 |
| qmac | 1.62 | 1.64 | 100.00% (1 miss) | 100% | 100% | 0 of 12,405 |

| Target (requirements) | Measured | Make target | Status |
| --- | --- | --- | --- |
| 3.5 instructions per cycle on straight-line code | 3.93 (3.94 away from redirects), also with way prediction | `make perf` | met |
| 3.5 instructions per cycle on micro-BTB loops | 3.66 away from redirects, 2.42 over the run | `make perf` | met only away from redirects |
| 3.5 instructions per cycle with the loop buffer locked | shortloop never locks (each of its loops runs once) | `make perf` | not measured |
| 96% conditional accuracy per workload | 3 of 13 workloads below: tree 83.70%, sort 83.28%, hash 92.01% | `make perf` | not met, see known issues |
| 99% return targets within 32 levels | 100% | `make perf` | met |
| 30% fewer array reads per retired instruction on the fixed-point loop kernels with the loop buffer and filters, at unchanged accuracy | fir 2.404 to 0.994 reads (58.7% fewer) with 136 and 138 misses after the warmup, qmac 2.374 to 1.727 (27.2% fewer) with 1 and 1 | `make perf` | not met, see known issues |
| BTB reads per block lower with way prediction | straight 3.963 to 0.008, dense 1.353 to 0.011, no way miss | `make perf` | met |

Verification (`make test`): the reference model matches every prediction, override, flush,
update, training write, silent completion, loop count, corrector threshold, loop-buffer replay
and way-miss hold bit for bit, and the delivered stream equals the recorded path, in 64 random
runs (16 programs, 4 seeds) and 47 directed runs, of which `loop_trip` on `loopexit_short` and
`lpbuf_mid_redirect` fail as known issues. `make test-filter` runs 19 programs with lookup
filtering on and off, and 8 of them differ as a known issue. The unit tests of `ol_btb`, `ol_ftq`,
`ol_pred_lpbuf`, `ol_pred_s2`, `ol_predec`, `ol_ras` with `ol_hist`, `ol_update`, `ol_tage`,
`ol_sc_loop`, the boundary registers and the context reclaim pass. `make mutants` (part of CI):
of the 40 planted test bugs, 36 are killed, 2 are equivalent (m020 by eqy on an earlier revision,
m043 by a SymbiYosys proof from reset) and 2 are waived with reasons (m017, m018). Seven of them
were drawn this time from `ol_btb`, `ol_ubtb`, `ol_lpbuf`, `ol_ctl` and `ol_pred_s2`. One more
drawn row left the table because its mutant does not build, and m006, m011 and m012 left it
because their lines are gone. The local `.ci/run` took 45 minutes, 16 of them for lint, test and
elab and the rest for the mutant rows, far from the ten-minute aim.

Coverage (`make coverage`, 476 s with `JOBS=4`) runs every test target except the two self-tests
with line, branch and cover-point counters, and merges the data of all runs. It measured 97.1% of
lines (3,125 of 3,219) and 97.4% of branches (1,127 of 1,157) against the 90% target, with four
exclusions, each with its reason in `dv/coverage/exclusions`. Of the 40 cover points, 37 are hit,
`StraddlingBranch_C` is waived and `DecodeRule4_C` and `UbtbS3Inval_C` are missed. `make coverage`
still exits with a failure, because `test-unit-update` fails in its instrumented build and the two
cover points are missed (see known issues). The figures by unit are in the verification guide.

Synthesis figures come from `make synth-units` on the revision before this one's filtering, way
prediction, loop buffer, clock gating and registered S3 loop result: ASAP7, 2,500 ps clock, setup at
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

`make synth` of the whole design, run on the revision before the `ol_update` and `ol_ftq`
changes above and before this one's features, took 114 minutes. It gave 442,036 standard cells and 54 macros, a worst setup
slack of -200.3 ps over 1,412 failing endpoints and a worst hold slack of 48.4 ps at WC, and a
worst setup slack of 891.6 ps and a worst hold slack of -1.6 ps at BC. Its report lists registers
and macros by unit but not the other cells, because mapping keeps unit names only on registers
and macros, which is why cells by unit come from `make synth-units`. The last complete `make synth`, on an earlier revision without the
tagged tables, loop predictor, corrector, indirect tables and the registered back-end ports, gave
322,254 cells and 23 macros.

## Known issues

- Conditional accuracy is below the 96% target on tree (83.70%), sort (83.28%) and hash
  (92.01%), measured by `make perf`. These programs branch on random data, which no history
  predictor learns well.
- `loop_trip` on `loopexit_short` (one loop branch run with trip counts 300 and 37 in turn, which
  the specified loop predictor cannot follow) sees 6 conditional misses after the warmup against
  2 allowed, and runs in `make test` as a known issue.
- `lpbuf_mid_redirect` on `qmac_short` never sees a back-end redirect of a replayed block while
  the lock holds (0 against 5 needed), because the qmac capture is never kept (below). It runs as
  a known issue.
- The array-read target is not met. On fir the loop buffer and filters cut reads per retired
  instruction by 58.7%, but the conditional misses after the warmup go from 136 to 138, because a
  replayed block trains only the loop predictor. On qmac the cut is 27.2%: its main loop body ends
  in a 32-bit instruction that crosses a block's length, so its capture is never kept, every lock
  ends in the decode redirect of its first replayed block, and qmac runs at 1.62 instead of 2.22
  instructions per cycle with the loop buffer on. Keeping such instructions whole (review finding
  L5) is not built.
- Throughput with the loop buffer locked is not measured, because the loops of shortloop run once
  each and never lock. Micro-BTB loops reach 3.66 instructions per cycle away from redirects and
  2.42 over the whole shortloop run.
- Lookup filtering changes training, so later predictions can differ. With `CTRL.FILTER` clear
  the corrector and indirect tables are read, and so trained, for more blocks, and a skipped read
  frees a port cycle in which a training write lands earlier. `make test-filter` finds 8 of 19
  programs that differ in their committed predictions or misses (interp, sort, dense, fir, hash,
  lpexit, straddle, tree, by up to 5 misses) and lists them as known issues.
- Review findings L7 and L9 are not adopted: a `FLUSH` command of other structures leaves a lock
  in place, and a replayed block's update is never queued, so a branch first taken inside a
  replayed block reaches the BTB only after the lock ends.
- After a `LOOP` flush, the RTL gives a block no loop record again when a later redirect keeps its
  slot, and the reference model does. The specification supports the RTL, and the model is not
  yet changed. The difference appears only in counts of invalid entries, which the model does not
  compare, and no test in `make test` shows it.
- The whole design misses timing. `make synth`, run on the revision before this one's filtering,
  way prediction and loop buffer, took 114 minutes and gave 442,036 standard cells and 54 macros,
  a worst setup slack of -200.3 ps over 1,412 failing endpoints at WC, and a worst hold slack of
  -1.6 ps at BC. The worst setup paths started at the loop predictor's S3 lookup (`s3_idx_q` in
  `ol_loop`) and ran through the S3 override and the flush into the restore logic of the return
  stack, loop records and predecode. The loop predictor now registers the matched entry's fields
  at the end of S2, which gave the unit's S3 result 847 ps more slack, but `make synth` has not
  been run again. The hold path is the S4 metadata register of `ol_pred` driving the write data of
  the FTQ metadata macro directly, against the macro's 50 ps hold time. The new paths of this
  revision are not timed either, among them the way-miss tag compare into the S1 fire and the
  micro-BTB compare into the filtered read enables and training grants.
- Unit by unit (`make synth-units`, on the revision before this one's features), three
  port-to-port paths fail setup at WC under the unit's own port delays: `ol_sc_loop` (-422.3 ps,
  commit update to the loop table's written-entry count), `ol_ftq` (-293.6 ps, back-end redirect
  to the pushed return address of the flush) and `ol_btb` (-80.4 ps, training request to the
  written way). `make synth-units` also stops at the timing of `ol_sc_loop` with no constrained
  path, because that unit is clocked by `loop_clk_i` and `sc_clk_i` and the constraints define
  `clk_i` only.
- Clock gating is coarser than one gate per array: the bimodal and tagged tables share one gate,
  and so do the BTB arrays and flops.
- `make pnr` has not been run on this revision. It last routed `ol_tage` (bimodal only),
  `ol_pred` and `ol_ctl` with positive slack on an earlier revision, and leaves out `ol_ftq` and
  `ol_btb`, which have no reduced size.
- `make formal` proves only the update queue, and the progress bound of 22 cycles is checked in
  `make test-unit-update` only. The FTQ has no proof yet.
- Coverage and formal are not part of CI.
- `make coverage` fails. In its instrumented build `test-unit-update` stops at
  `OwnReadReturns_A` of `ol_update_port` (time 54805, in the drops phase), although it passes
  without counters. The testbench clears `ports_blocked` right after a rising clock edge, in the
  same time step as the design samples the grant, and the instrumented build orders the two the
  other way. On a copy of the testbench, clearing it after the next falling edge made the
  instrumented test pass. Because that test gives no data, the aging logic of `ol_update_tage`
  shows as uncovered (81.4% of its lines).
- No run hits the cover points `DecodeRule4_C` (a decode redirect by predecode rule 4) and
  `UbtbS3Inval_C` (a micro-BTB entry invalidated at S3 on a BTB miss), so `ol_ubtb` lines 251 and
  252 are not covered either. Whether the inclusion rules of the micro-BTB make the S3
  invalidation unreachable has not been worked out, so it is not excluded.
- The waived mutants m017 and m018 change reset values that no legal input can observe. The
  equivalence proof of m020 was made on an earlier revision, and its re-run on the current
  `ol_ras` did not finish within 25 minutes.
- `ol_ftq` (691 lines without comments and blank lines), `ol_predec` (655) and `ol_btb` (617),
  counting their port lists and declarations, are at or past the limit of about 600 lines of
  logic per file. They were not split again after the loop buffer and way prediction grew them.
- Verilator puts no line counters in a package function that it inlines into an RTL module, so
  the `ol_pkg` figure of `make coverage` (37.1% of lines) counts only the calls made by the TAGE
  testbench. `predict_block` and the hashes therefore show as uncovered, and the totals include
  them as measured.
