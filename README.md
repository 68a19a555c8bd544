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
  most recently used way if it is valid and otherwise the lowest valid way, reads no way of an empty set, and on a way miss reads the other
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
- Queue storage in one-read, one-write register files: the FTQ keeps the fields that only fetch,
  the view or retirement read in files read a cycle ahead, each with a read enable, and each array
  of the update engine keeps its queued updates in its own file, with the oldest four in flops and
  the fifth in flops or in the file's read data.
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
| `make lint test elab formal mutants coverage` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration, the SymbiYosys proofs, the planted test bugs of `dv/mutants/mutants.tsv` (each applied to a copy and run against its test), and line, branch and cover-point coverage against its goals |
| `make perf` | Throughput, accuracy, the worst conditional branches and array reads of the full programs, printed against the targets |
| `make perf-bound` | Accuracy of a trace-driven run of the predictor algorithms at the design's sizes and at an idealized size, beside the `make perf` figures (outside CI) |
| `make test-filter` | Every program with lookup filtering on and off, which must differ only in the read counters |
| `make synth` | ASAP7 synthesis of the whole design and timing at the WC and BC corners |
| `make synth-units` | The same synthesis and timing for each unit alone, with standard cells by unit |
| `make budgets` | Port budgets of each unit from the whole-design netlist of `make synth` |
| `make pnr` | Stock OpenROAD flow: each unit hardened from its own configuration and budgets, then the top with the units as blocks (hours, outside CI) |
| `make gate` | Gate-level check of synthesized units against their RTL, and reset from unknown state in Icarus (outside CI) |
| `make programs` | Builds the test programs and records their committed paths |

The test command is `make lint test elab formal mutants coverage`. The tools are Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys, and `gcc-riscv64-unknown-elf`, `qemu-user` and
`ccache` from Debian, which `.ci/run` installs. `make test` and `make coverage` run their targets
side by side, and `JOBS` sets how many builds and runs go at once and defaults to the number of
cores. `make mutants` runs half as many rows at a time, and `MUTANT_ROWS` (for example
`MUTANT_ROWS="m001 m019"`) limits it to the rows you name.

The committed path of each test program is recorded with QEMU's riscv64 user-mode emulator
(`qemu-riscv64 -one-insn-per-tb -d exec,nochain`). QEMU stands in for Spike because Spike is not
served by the package registries that the project installs from.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, transfer rules, back-end rules, registers, reset |
| `doc/microarchitecture.rst` | Algorithms, storage and timing that decide every prediction |
| `doc/verification.rst` | Harness, reference model, tests, proofs, cover points and planted test bugs |
| `doc/physical.rst` | Partition, port budgets and flow settings of the layout |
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
| ubtbloop (loop buffer off) | 3.91 | 3.97 | 100.00% (2 misses) | 100% | 100% | 230 of 56,176 |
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
| 3.5 instructions per cycle on loops resident in the micro-BTB | ubtbloop with the loop buffer off, 4.00 after the warmup (3.91 over the whole run). shortloop, whose 96 loops each run once, gives 3.66 away from redirects and 2.42 over the run | `make perf` | met |
| 3.5 instructions per cycle with the loop buffer locked | lockloop 4.00 while the loop buffer delivers, 3.99 over the run, 86.7% of its instructions from the loop buffer | `make perf` | met |
| 96% conditional accuracy per workload | 3 of 14 workloads below: tree 83.70%, sort 83.28%, hash 92.01% | `make perf` | not met, see known issues |
| 99% return targets within 32 levels | 100% | `make perf` | met |
| 30% fewer array reads per retired instruction on the fixed-point loop kernels with the loop buffer and filters, at unchanged accuracy | qmac 2.374 to 0.432 reads (81.8% fewer) with 1 and 1 misses after the warmup, fir 2.393 to 0.992 (58.6% fewer) with 135 and 133 misses | `make perf` | met on qmac, on fir with 2 fewer misses instead of the same, see known issues |
| BTB reads per block lower with way prediction | straight 3.963 to 0.008, dense 1.353 to 0.011, no way miss | `make perf` | met |

`make perf` also lists the ten conditional branches with the most misses after the warmup in each
program. `make perf-bound` runs the model's predictor code over each program's committed path,
trained at once, at the design's sizes and with six 64K-entry tables, 16-bit tags and histories up
to 640 bits, and gives these figures for the programs below the target.

| Program | `make perf` | Trace run, design sizes | Trace run, idealized | Worst branches |
| --- | --- | --- | --- | --- |
| tree | 83.70% | 83.62% | 84.03% | `find` (tree.c:74), the left or right step on a random key, 42.9% of the misses, then the key compares of `insert` and `height` |
| sort | 83.28% | 83.21% | 83.81% | the partition scans of `quick_sort` (sort.c:33 to 38) and the swap compare of `bubble_sort` (sort.c:56) on random data |
| hash | 92.01% | 92.04% | 92.02% | the probe loop of `probe` (hash.c:39 and 40), whose chain length follows random keys |

Verification (`make test`): the reference model matches every prediction, override, flush,
update, training write, silent completion, loop count, corrector threshold, loop-buffer replay
and way-miss hold bit for bit, and the delivered stream equals the recorded path, in 68 random
runs (17 programs, 4 seeds) and 66 directed runs. Six directed runs fail as known issues:
`loop_trip` on `loopexit_short`, `lpbuf_mid_redirect` on `qmac_short`, `lpbuf_fencei` on
`lpfence_short`, `lpbuf_loop_override` on `lockloop_short` and on `qmac_short`, and
`tage_flush_aging` on `aging_short`. In runs without fetch faults the model also requires every
replayed block of a kept capture to be served. `make test-filter` runs 21 programs with lookup
filtering on and off, with way prediction off and on, and all 42 pairs give the same stream,
misses, S1 cycles and training writes. The unit tests of `ol_btb`, `ol_ftq`, `ol_ittage`,
`ol_pred_lpbuf`, `ol_lpbuf`, `ol_pred_s2`, `ol_predec`, `ol_ras` with `ol_hist`, `ol_update`,
`ol_tage`, `ol_sc_loop`, the boundary registers and the context reclaim pass, and so does the
model's own self-test.

`make formal` (part of CI) proves in 26 tasks:

- the update queue's ordering, drop rule and completion rules, complete by induction at a queue
  of 4;
- the FTQ at 4 entries, complete by induction: allocation and retirement in order, each entry
  retired once and only when final, the count and pointers consistent, the flush priority of back
  end, decode, S4 and S3, and fetch requests and responses in order, once per block;
- that a retiring FTQ entry gives its update exactly when it needs one, bounded at 10 cycles from
  reset at 4 entries;
- the 24-entry instruction buffer (order, count, nothing lost or duplicated, flush), complete by
  induction, with 3-bit block IDs and a one-bit payload in place of the instruction data, which
  the buffer moves without reading;
- the loop records' `S3SlotFree_A` at full size, complete by induction, under order rules of the
  FTQ and the prediction pipeline that every top-level test asserts and no proof covers;
- the progress bound of 22 cycles for each array of the update engine, bounded at 28 cycles from
  reset.

`make mutants` (part of CI): of the 57 planted test bugs, 49 are killed, 6 are equivalent (m020 by
a Yosys induction of the current `ol_ras` against its mutant, m043, m048 and m051 by SymbiYosys
proofs from reset, m059 by eqy, and m062 by a SymbiYosys proof from reset under `S3SlotFree_A`,
which `make formal` proves) and 2 are waived with reasons (m017, m018). None is open. Rows m054 to
m059 were drawn from the rewritten FTQ files and m060 to m065 from the rewritten `ol_ras`,
`ol_loop`, `ol_pred` and `ol_btb`. m055 is killed by the FTQ unit test's replayed-block scenario.

Coverage (`make coverage`, part of CI): 97.7% of lines (3,450 of 3,530) and 98.3% of branches
(1,235 of 1,256), against the 90% goal, with every exclusion's reason in `dv/coverage/exclusions`. 38 of 40 cover points are hit.
`StraddlingBranch_C` is excluded because a 32-bit slot at position 15 is never stored, and
`UbtbS3Inval_C` (a micro-BTB entry invalidated at S3 on a BTB miss) is excluded because a
SymbiYosys induction on `ol_ubtb` under the micro-BTB's inclusion rules proves it unreachable.
`DecodeRule4_C` is hit by the `decode_last_parcel` case on the `falsehit` program.

### Area and timing

Unit figures from `make synth-units`: ASAP7, 2,500 ps clock, setup at the slow corner (WC) and
hold at the fast corner (BC), before placement with ideal clocks. Each unit is synthesized alone
with the constraints of the whole design, so the 750 ps port delays apply to the unit's own
ports, and "all paths" includes unit input to unit output paths that in the whole design run
through neighbouring units. The cells are standard cells, without the macros.

| Unit | Cells before | Cells now | Macros now | WC setup slack, all paths | WC setup slack, registers and macros | BC hold slack |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| `ol_update` | 89,475 | 48,426 | 18 | 339.6 ps | 1,023.3 ps | 5.0 ps |
| `ol_ftq` | 63,165 | 32,962 | 23 | -464.5 ps | 845.8 ps | 36.4 ps |
| `ol_btb` | 67,801 | 47,906 | 16 | -220.6 ps | 1,145.7 ps | 38.0 ps |
| `ol_sc_loop` | 39,968 | 39,579 | 1 | 251.6 ps | 1,086.5 ps | 37.3 ps |
| `ol_ras` | 38,203 | 39,099 | 0 | 224.6 ps | 901.8 ps | 38.7 ps |
| `ol_pred` | 12,042 | 26,766 | 0 | 142.4 ps | 1,531.2 ps | 36.3 ps |
| `ol_ctl` | 12,988 | 13,305 | 0 | 580.6 ps | 1,596.1 ps | 32.1 ps |

"Before" is the revision at the start of this work, except for `ol_ras`, `ol_pred` and `ol_ctl`,
whose figures come from an earlier revision. Each unit was measured on its own branch just before
it was merged. The other units were not re-measured: `ol_lpbuf` 40,261, `ol_predec` 26,303,
`ol_ubtb` 25,639, `ol_hist` 18,076, `ol_tage` 7,683, `ol_ittage` 2,558 and `ol_backend_reg` 801
cells on an earlier revision, every one below 50,000. The failing unit paths of `ol_ftq` and
`ol_btb` are port to port and come from the unit run's port delays (known issues).

The area came down by moving flop queues into register files (`ol_update`, `ol_ftq`), by cutting
the BTB's read ports of its valid and pseudo-LRU state and expanding only the hit way, and by a
loop-record restore that needs no search of the surviving records. The per-unit layout budgets of
`make budgets` replace the blanket port delays for `make pnr`.

`make synth` of the whole design (revision `88156d6`, whose RTL is that of this revision) gives 382,154 standard cells and 80 macros, against 473,049 cells and 54
macros at the start of this work (19% fewer cells). At WC the worst setup slack is 259.5 ps with
no failing endpoint, on a CSR counter read of `ol_ctl`, then 278.0 ps from the registered back-end
redirect into the return-stack view. At BC the worst hold slack is -1.9 ps, on 380 endpoints, every
one an input pin of an FTQ register file driven straight by a register (known issues). The run took 5,838 s on a loaded machine. Two earlier runs measured the parts of this
work alone: the earlier override decisions and return-stack restore gave 470,597 cells and three
failing CSR read endpoints of `ol_ctl` at -47.0 ps, and the register-file storage alone gave 398,725
cells and 3,043 failing endpoints by up to -136.7 ps on paths from the old S4 override compare.

## Known issues

- Conditional accuracy is below the 96% target on tree (83.70%), sort (83.28%) and hash
  (92.01%), measured by `make perf`. The idealized trace run of `make perf-bound` reaches only
  84.03%, 83.81% and 92.02%, so these programs lose less than 0.6 point to the design's sizes, and
  their worst branches compare random keys and data. Candidate changes measured in the trace run
  (allocating in two tables, an adaptive use-alt-on-new counter, other hashes, a fixed corrector
  threshold, more rows) each move these three programs by less than 0.6 point. Allocating in two
  tables raised dense by 4.2 points in the trace run, and is not built. The trace run is 1.8
  points worse than the design on dense and 0.4 on loops, for a reason not yet found, so it is no
  bound for those two.
- The access target asks for the same conditional misses after the warmup with the loop buffer and
  filtering on and off. On fir they differ by two the other way: 133 with both on against 135 with
  both off (`make perf`), so the target is listed as not met on fir. Two attempts were made: queuing the
  updates of replayed blocks, which was measured and not adopted (reads rose and no miss was
  saved), and holding off a lock while a back-end redirect is pending, which is built and took fir
  from 138 to 133 misses. Replayed blocks still leave the tagged tables untrained, which is why the
  counts differ. qmac meets the target (81.8% fewer reads, 1 and 1 misses).
- ubtbloop, which predicts one block per cycle for its whole run, drops 230 of 56,176 updates
  (0.41%) at the full update queue (`make perf`).
- `loop_trip` on `loopexit_short` (one loop branch run with trip counts 300 and 37 in turn, which
  the specified loop predictor cannot follow) sees 6 conditional misses after the warmup against
  2 allowed, and runs in `make test` as a known issue.
- Since a closing block is not eligible while a back-end redirect is pending,
  `lpbuf_mid_redirect` on `qmac_short` reaches 9 served locks against 10 needed, and
  `lpbuf_fencei` on `lpfence` sees no `fence.i` over a served replay, because each `fence.i` there
  follows a mispredicted branch of its block. Both run as known issues. The same tests pass on the
  full qmac and on fencelock.
- `lpbuf_loop_override` on `qmac_short`, seed 1, stops at cycle 11619 on the design's assertion
  `ReplayMarkAlone_A` in `ol_ftq`, a design failure. A `CTRL` write that clears `CTRL.LOOP` is
  accepted in the S2 cycle of a replayed closing block and ends the lock. That block keeps the loop
  direction it sampled at S2 and arms a capture at S3, and the next block, already fired as a
  replay, reaches S3 while the capture records, so S3 would mark a replayed block as captured. The
  model had matched every check up to that cycle. The same case on `lockloop_short` fails only on
  its own minimum (one decode-redirected replayed block), because that loop closes at the end of a
  full block, so reversing its branch keeps the block's length and the block is still served.
  Both run as known issues, and finding L3 has no other passing test.
- No top-level program reaches a TAGE aging pass, because the aging count only grows when an
  update finds no tagged table to allocate in, so `tage_flush_aging` on `aging_short` fails as a
  known issue and `tage_aging` passes without an aging write. Finding T4 is covered by the aging
  flush phase of `make test-unit-update` instead.
- Review finding L9 is not adopted: a replayed block's update is never queued, so a branch first
  taken inside a replayed block reaches the BTB only after the lock ends.
- The reference model takes the update queue's drop decisions from the trace instead of making
  them, so the drop rule is checked by `make formal` and `make test-unit-update` only.
- Timing closure of the whole design is met for setup and missed for hold, after two attempts.
  `make synth` meets setup at WC with 259.5 ps to spare and misses hold at BC by 1.9 ps before
  clock tree synthesis, on 380 endpoints, all in `ol_ftq`: each is an input pin of a register file, driven
  straight by a register (the worst is a write address from the back-end resolution register). The macro models give a flat 50 ps hold time against the register's 48.1 ps
  clock-to-output delay with ideal clocks. No delay is added in the RTL, because the margin depends
  on the clock arrival that clock tree synthesis gives the macro, so the hold of these pins is left
  to the flow's hold repair after clock tree synthesis, which `make pnr` checks. `make synth-units`
  shows 5.0 ps of hold slack in `ol_update` for the same kind of pin.
- `make synth-units` fails unit port-to-port paths at WC in two units: `ol_ftq` by -464.5 ps from the
  back-end ports through the redirect flush adder to the flush output, and `ol_btb` by -220.6 ps
  from `rd_pc_i` to `read_count_o`. Both come from the 750 ps port delays on both ends of a unit
  run. No endpoint on these paths fails in `make synth` of the whole design.
- `make pnr` does not pass, and the top has not been laid out. Of the units, only `ol_ittage`
  meets every check (on `ea7f9fe`, 30.8 ps WC setup, 30.2 ps WC and 32.9 ps BC hold, no unrouted
  net, no DRC violation, 3.5 GB, 1,744 s). `ol_tage` routed cleanly on its third layout after a
  macro placement of its own but misses setup by -1,410.9 ps and hold by -47.7 ps (WC) and -10.8 ps
  (BC), all on paths from its update request ports, on budgets made before the current rule.
  `ol_ctl` routed cleanly on the earlier budgets and missed setup by -829.5 ps on `access_i` to
  `clk_en_o`, and its second layout did not finish (-160.6 ps after global routing). `ol_hist`,
  `ol_ubtb`, `ol_ras` and `ol_lpbuf` were started and did not finish, and `ol_pred`, `ol_predec`,
  `ol_btb`, `ol_ftq`, `ol_sc_loop` and `ol_update` have not been laid out. Every miss so far is on a
  path from an input port: `make budgets` times only about 40% of the unit port bits on the
  whole-design netlist, where synthesis merges logic across units, so a unit's own netlist can
  need more time after a port than its budget leaves. See `doc/physical.rst`, Results and Known
  limits.
- `make gate` passed on `ol_ctl` and `ol_tage` (reset from unknown state with every control output
  known, and each unit test with identical output on RTL and netlist). The whole-design netlist
  has not been simulated, because Icarus took more than 5 GB to compile it, and no top-level test
  has run on a netlist.
- The FTQ register files take their read addresses from the flush select, and an S3 or S4
  override reaches the read enable of the view files through predecode's load. In `make synth`
  these pins keep 321.6 ps (view read enables) and 620.7 ps (start-file read addresses) of setup
  slack at WC. A restructure that takes both off these paths was built and passed the unit and
  top-level tests, but
  added 2,158 cells and 183 flops to `ol_ftq` and `ol_predec` (`make synth-units`), so it was not
  adopted while the clock is met without it. The read enables cost 2,190 cells and 85 ps on the
  unit port-to-port path of `ol_ftq`.
- Two units differ from the requirements' unit list in method, as the architecture defines them.
  The global history keeps its 256 used bits in a 512-bit ring, so that a restore can reach back
  across every block in flight. The return stack records per block its top pointer and, for a
  push, the position and pushed value, instead of the overwritten entry, and is restored exactly
  in one cycle from the surviving records.
- Clock gating is coarser than one gate per array: the bimodal and tagged tables share one gate,
  and so do the BTB arrays and flops.
- The progress bound is proved only for waits that start within the first two possible cycles of
  a 28-cycle trace, and the FTQ's update rule only for retirements in the first 10 cycles from
  reset. The instruction-buffer proof runs with 3-bit block IDs, because the shipped 6-bit IDs
  took 309 s, over the task limit of CI. The FTQ proof's update rule depends on the back end never
  giving one instruction two different kinds in two redirects (the back-end rules exclude it),
  because one register-file row of a block holds both its cut branch and a redirected indirect
  target.
- The waived mutants m017 and m018 change reset values that no legal input can observe. Where a
  row's old text stands more than once in its file, the run edits the copy nearest the recorded
  line (m001 and m003, m009 and m014, m022 and m025, m058).
- The local `.ci/run` on a clean clone of `bf1255f` with an empty `HOME` passed in 58.5 minutes,
  against the 30-minute aim: lint 48 s, test 1,076 s, elab 14 s, formal 147 s, mutants 928 s and
  coverage 1,292 s, on a machine that other builds loaded for its first half. The stages run one
  after another, `make coverage` runs every test again instrumented, and the case runner of
  `dv/tb/run_cases.sh` lost job slots when a slot arrived as its poll timed out, so the coverage
  stage ran its harness cases nearly one at a time. That runner is fixed after the run. A flow that
  runs the stages side by side and decides the test verdict on the instrumented runs was built
  and not adopted, because its only full run, on a loaded machine, failed three stages.
- `ol_bpu` has 988 lines without comments and blank lines, nearly all of them declarations
  and one port connection per line, and was not split.
- Verilator puts no line counters in a package function that it inlines into an RTL module, so
  the `ol_pkg` figure of `make coverage` (33.6% of lines) counts only the calls made by the TAGE
  testbench. `predict_block` and the hashes therefore show as uncovered, and the totals include
  them as measured.
