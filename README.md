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
  |  S1  ol_ubtb (zero bubbles)        |<--| 16-entry queue,   |
  |  S1  ol_btb, ol_tage reads         |   | one port engine   |
  |  S2  tag compares, loop lookup,    |   | per array, rows   |
  |      corrector and ol_ittage reads |   | taken from        |
  |  S3  main prediction, override     |   | prediction reads  |
  |  S4  corrector, indirect target,   |   +---------^---------+
  |      override (ol_pred_s4)         |             | decode fixes
  |  ol_ras, ol_sc_loop records,       |             |
  |  ol_hist checkpoints               |             |
  +------------------------------------+             |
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
  the BTB: a BTB write invalidates every copy of its set, a region write every copy.
- Lookup filtering: a micro-BTB hit skips the BTB read, a hit with no conditional branch also
  skips the bimodal and tagged reads, and the loop predictor is searched only for blocks with a
  conditional branch.
- 512-set, 4-way BTB with 12-bit partial tags, seven branch kinds, 20-bit target offsets, a
  16-entry region table for far targets and pseudo-LRU replacement.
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
- CSR port with per-structure enables, flush commands, 64-bit event counters and clock enables.
  The C header is `include/ol_bpu_regs.h`.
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
| interp | 0.75 | 0.98 | 97.24% (416 misses) | 100% | 100% | 0 of 32,629 |
| tree | 0.64 | 1.23 | 82.61% (6,544 misses) | 100% | 100% | 0 of 33,888 |
| sort | 0.53 | 1.09 | 82.55% (9,180 misses) | 100% | 100% | 0 of 48,376 |
| fir | 1.83 | 2.17 | 97.50% (603 misses) | 100% | 100% | 0 of 30,377 |
| hash | 1.00 | 1.50 | 91.96% (3,081 misses) | 100% | 100% | 0 of 32,543 |
| loops | 1.62 | 2.12 | 97.59% (683 misses) | 100% | 100% | 0 of 26,516 |
| recurse | 1.73 | 1.89 | 99.98% (1 miss) | 98.45% | 100% (9,600 returns) | 0 of 9,988 |
| dense | 0.99 | 1.52 | 95.16% (633 misses) | 100% | 100% | 0 of 15,880 |
| straddle | 2.20 | 2.23 | 99.90% (1 miss) | 100% | 100% | 0 of 2,417 |
| callret | 0.84 | 0.84 | no conditionals | 100% | 100% | 0 of 1,032 |
| qmac | 1.63 | 2.18 | 94.03% (1,296 misses) | 100% | 100% | 0 of 26,561 |

| Target (requirements) | Measured | Make target | Status |
| --- | --- | --- | --- |
| 3.5 instructions per cycle on straight-line code | 3.93 | `make perf` | met |
| 3.5 instructions per cycle on micro-BTB loops | 3.66 steady, 2.42 over the run, the loop buffer never locked | `make perf` | met only away from redirects, not measured with the loop buffer locked |
| 96% conditional accuracy per workload | 5 of 12 workloads below: tree 82.61%, sort 82.55%, hash 91.96%, dense 95.16%, qmac 94.03% | `make perf` | not met, see known issues |
| 99% return targets within 32 levels | 100% | `make perf` | met |
| 30% fewer array reads per retired instruction with the loop buffer and filters, at the same conditional misses | fir 58.7% (136 and 138 misses after the warmup), qmac 27.2% (1 and 1) | `make perf` | not met, see known issues |
| BTB reads per block lower with way prediction | 3.995 with and without on straight, 4.002 on dense | `make perf` | not met, not built |

Verification (`make test`): the reference model matches every prediction, override, flush,
update, training write, silent completion, loop count and corrector threshold bit for bit, and the
delivered stream equals the recorded path, in 64 random runs (16 programs, 4 seeds) and 40
directed runs, of which `loop_trip` on `loopexit_short` and `lpbuf_mid_redirect` fail as known
issues. The unit tests of `ol_ftq`, `ol_pred_lpbuf`, `ol_predec`, `ol_ras` with `ol_hist`, `ol_update`, `ol_tage`, `ol_sc_loop`, `ol_pred_s2`, the
boundary registers and the context reclaim pass. `make mutants` (part of CI): 32 of the 36 planted test bugs
killed, 2 equivalent (m006, m020) and 2 waived with reasons (m017, m018).

Synthesis figures come from `make synth-units` on this revision: ASAP7, 2,500 ps clock, setup at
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

`make synth` of the whole design, run on the revision before the `ol_update` and `ol_ftq`
changes above, took 114 minutes. It gave 442,036 standard cells and 54 macros, a worst setup
slack of -200.3 ps over 1,412 failing endpoints and a worst hold slack of 48.4 ps at WC, and a
worst setup slack of 891.6 ps and a worst hold slack of -1.6 ps at BC. Its report lists registers
and macros by unit but not the other cells, because mapping keeps unit names only on registers
and macros, which is why cells by unit come from `make synth-units`. The last complete `make synth`, on an earlier revision without the
tagged tables, loop predictor, corrector, indirect tables and the registered back-end ports, gave
322,254 cells and 23 macros. `make coverage` was not run on this revision. `make pnr` last routed
`ol_tage` (bimodal only), `ol_pred` and `ol_ctl` with positive slack, on that earlier revision.

## Known issues

- Conditional accuracy is below the 96% target on tree (82.61%), sort (82.55%), hash (91.96%),
  dense (95.16%) and qmac (94.03%), measured by `make perf`. Tree, sort and hash branch on random
  data, which no history predictor learns well. The qmac loops have fixed trip counts, and their
  exits are missed for the loop-predictor reason below.
- The loop predictor does not remove the exit mispredictions of counted loops. `loop_trip` on
  `loopexit_short` (one loop branch run with trip counts 300 and 37 in turn, which the specified
  loop predictor cannot follow) sees 6 conditional misses after the warmup, against 2 allowed,
  and runs in `make test` as a known issue.
- Micro-BTB loops reach 3.66 instructions per cycle only away from redirects, and 2.42 over the
  whole shortloop run, which includes its loop-exit mispredictions.
- The loop buffer does not help qmac. Its main loop body ends in a 32-bit instruction that
  crosses the first block's length, so no capture is kept, and every lock ends in the decode
  redirect of its first replayed block (729 in the first 30,000 cycles). Instructions per cycle
  fall from 2.22 to 1.62 with the loop buffer on. `lpbuf_mid_redirect` on `qmac_short` sees no
  back-end redirect of a replayed block while the lock holds, against 5 needed, and runs as a
  known issue.
- On fir, the loop buffer and filters change the conditional misses after the warmup from 136 to
  138, so the array-read target is not met at unchanged accuracy.
- The reference model does not yet follow lookup filtering and the micro-BTB inclusion rules,
  so with the micro-BTB enabled the top-level model comparison fails. Runs with `+model=0` still
  check the delivered stream against the recorded path.
- Two back-end rule violations pass the port assertions unflagged: a commit lane of a block that
  a redirect of the same cycle removes, and a redirect that names an instruction already
  committed. The harness never makes either.
- The whole design misses timing (`make synth`, on the revision before the `ol_update` and
  `ol_ftq` changes). At WC, 1,412 endpoints fail setup. The worst paths start at the loop
  predictor's S3 lookup (`s3_idx_q` of `ol_loop` in `ol_sc_loop`), which decides the S3 override
  in `ol_pred`. The loop predictor now registers the matched entry's fields at the end of S2, so
  its S3 result starts from flops, and `make synth` has not been run again since. In `ol_sc_loop`
  alone the result output gained 847 ps of slack at WC (from 653.0 ps to 1,500.5 ps).
- `make synth-units` stops at the timing step of `ol_sc_loop` with no constrained path, because
  the unit is clocked by `loop_clk_i` and `sc_clk_i` and the constraints define `clk_i` only. The
  `ol_sc_loop` slack figures above were measured with `clk_i` defined on those two ports by hand. `ol_ftq` turns the override into the flush of the cycle, and the flush reaches
  the restore logic of the other units. Failing endpoints and worst slack by end unit: `ol_ras`
  115 (-200.3 ps), `ol_sc_loop` 312 (-180.5 ps), `ol_ctl` 21 (-146.0 ps), `ol_update` 2
  (-87.8 ps), `ol_lpbuf` 4 (-68.9 ps), output ports 38 (-55.7 ps) and `ol_predec` 920
  (-45.9 ps). At BC, one hold path fails by 1.6 ps: the S4 metadata register of `ol_pred`
  (`final_meta_o`) drives the write data of the FTQ metadata register-file macro directly,
  against the macro's 50 ps hold time.
- Timing the netlists of `make synth-units` linked under the separately synthesized top level,
  which allows no optimization across units, gives -1,063.8 ps at WC over 25,125 endpoints, on
  the same S3 override path. It also shows a path from the retiring FTQ entry (`head_q`) through
  the loop table's commit training and written-entry count to the `ol_ctl` counters, which the
  one-hot head pointer of `ol_ftq` improved from -687.4 ps to -523.3 ps. The rest of it in
  `ol_ftq` is the binary-indexed read of the head's block length.
- Unit by unit (`make synth-units`), three port-to-port paths fail setup at the WC corner under
  the unit's own port delays. In `ol_sc_loop` (-422.3 ps), the commit update (`commit_upd_i`)
  reaches the loop table's written-entry count (`loop_write_count_o`) through the next-state
  logic of all 32 loop entries, a compare with the current entries and a 32-input count. In
  `ol_ftq` (-293.6 ps), a back-end redirect (`redir_valid_i`) selects the named block, reads its
  start and adds the instruction end to form the pushed return address of the flush
  (`flush_o.ras_push`). In `ol_btb` (-80.4 ps), the training request (`upd_req_i`) reaches the
  written way (`wr_way_o`).
- `make pnr` has not laid out `ol_ubtb`, `ol_ras`, `ol_hist`, `ol_predec`,
  `ol_lpbuf`, `ol_update`, `ol_sc_loop` and `ol_ittage`, and leaves out `ol_ftq` and `ol_btb`,
  which have no reduced size.
- The formal proofs are not in the repository. Proofs of an earlier FTQ and update queue passed,
  but they bind to internals that have since changed, and the instruction-buffer proofs timed out.
- `make coverage` last failed on 6 cover points that no test reached: predecode rules 4 and 5 at
  the top level (a partial-tag alias needs addresses more than 1 GiB apart), the micro-BTB
  invalidation at S3, region-table match and allocation, and a BTB merge past the block length.
  Coverage and formal are not yet part of CI.
- The waived mutants m017 and m018 change reset values that no legal input can observe.
- Verilator does not measure line coverage inside package functions, so `predict_block` and
  the hashes in `ol_pkg` have no coverage figure.
- CI takes longer than its ten-minute aim, because the top-level runs and the mutant rows run one
  after another: `make lint test elab` took about 40 minutes here and `make mutants` about 40 more.
- The equivalence proof of m020 was made on an earlier revision and is not yet proved on this
  one. m020's line is unchanged, but `ol_ras` around it
  changed with the registered back-end ports, and its proof run on this revision did not finish
  within 25 minutes.
