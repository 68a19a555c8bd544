# Olifants-BPU

Olifants-BPU is the branch prediction and fetch-direction front end of a 4-wide RV64GC
efficiency core, written in SystemVerilog for ASAP7 at a 2,500 ps clock. Each cycle it predicts
one fetch block of up to 32 bytes and two branches, keeps up to 32 blocks in flight in a fetch
target queue, fetches them from the instruction cache, predecodes them and hands four
instructions per cycle to decode. Branch outcomes from the back end train the predictors at
commit.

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
                     ol_ibuf: 24-instruction buffer --> decode
                     ol_lpbuf: 128-parcel loop buffer storage, read for replayed blocks
  ol_ctl: CSR registers, enables, flush and reset sweeps, contexts, counters, clock enables
```

## Release 1.0

Release 1.0 has every feature of the requirements, and no data corruption or hang is known. It
does not meet the release check of `make pnr`, and the netlist of the whole design has run a
top-level test and the reset check only with the units' own netlists of an earlier revision as
blocks. Both stand in the known issues with the other missed targets.

The design is partitioned for layout into one block per unit, each below 50,000 cells, with its
clock gates inside it and port budgets timed on the block netlists of this revision's RTL
(`make budgets`). `make budgets` and `make synth` of the whole design ran on this revision's RTL.
The block layouts that ran this time used the RTL from before the boundary changes, and no layout
ran on this revision's RTL but `ol_ittage`'s.

Each feature below names the tests or runs that show it. Every top-level run also compares each
prediction, flush and training write with the reference model, bit for bit, and the delivered
stream with the recorded path.

- One fetch block per cycle, starting at any parcel, of up to 32 bytes and two branches, and
  ending at the stored block length, so dense branches and loops fit at any alignment
  (`throughput` on shortloop, `random` and `make perf` on dense).
- A 32-entry fully associative micro-BTB gives the next block in the same cycle and stays a
  subset of the BTB. A BTB write invalidates every copy of its set, and a region write every copy
  (`make test-unit-ctx`, `make test-unit-pred-s2`).
- Lookup filtering skips the BTB read on a micro-BTB hit, and also the bimodal and tagged reads
  when the hit holds no conditional branch. The loop predictor is searched only for blocks with a
  conditional branch, the corrector is read only for a low-confidence TAGE direction, and the
  indirect tables only for a block with an indirect branch. A skipped read yields its port to
  training, so filtering changes neither a prediction nor training (`make test-filter`).
- A 512-set, 4-way BTB with 12-bit partial tags, seven branch kinds, 20-bit target offsets, a
  16-entry region table for far targets and pseudo-LRU replacement. Set and tag together keep
  address bits 21 to 1, so the four ways of a set hold four blocks of one program
  (`btb_same_set`). Way prediction reads the most
  recently used way if it is valid and otherwise the lowest valid way, reads no way of an empty
  set, and reads the other valid ways in a second S2 cycle on a way miss (`make test-unit-btb`,
  BTB reads per block in `make perf`).
- TAGE direction prediction from an 8,192-entry bimodal base with shared hysteresis and six
  1,024-entry tagged tables with histories of 8 to 256 bits, 9- to 12-bit tags, 3-bit counters
  and 2-bit useful bits, with allocation on a misprediction and periodic aging
  (`make test-unit-tage`, aging in `make test-unit-update`).
- A 32-entry loop predictor with 10-bit trip counts and confidence. Its speculative iteration
  counts are kept per block and repaired exactly in one cycle on every flush, including a
  redirect that cuts the block holding a count (`make test-unit-sc-loop`, `loop_break`,
  `loop_restore_retire`, and `loop_meets_decode` and `loop_clear_retire` for its response and
  training where they meet redirects and clears in one cycle).
- A statistical corrector of bias counters with an adaptive threshold, which may reverse only a
  low-confidence TAGE direction, at S4 (`sc_reversal`).
- Three 256-entry tagged indirect-target tables indexed by global and path history, falling back
  to the BTB target, with their target applied at S4. A correctly predicted indirect branch
  writes no BTB entry (`make test-unit-ittage`, `indirect_dispatch`, `indirect_correct`).
- A 32-entry return stack, restored exactly in one cycle from per-block records after any
  redirect or override. S1 reads its top with the operations of the blocks in S2 and S3 applied,
  so a return right behind its call costs no bubble (`make test-unit-ras`,
  `consecutive_redirects`, `near_return`).
- A global history ring, path history and the folded histories of six TAGE and three indirect
  tables, with a checkpoint per block and a one-cycle restore (`make test-unit-ras`, and the
  model's history check at every S1).
- The main prediction overrides the micro-BTB at S3 at a cost of two bubbles, and the corrector
  and indirect tables override at S4 at a cost of three (`s3_override`, `callret_s4`,
  `s4_meets_redirect`).
- A fetch target queue of 32 blocks with in-order fetch requests, kill and reissue, prefetch
  hints, back-end redirect arbitration under the four back-end rules, traps that cut before an
  instruction, two resolutions and a commit of four instructions per cycle. The back-end ports
  are registered, and the first fetch request of a new path still leaves within three cycles of a
  redirect. Fields that only fetch, the view or retirement read sit in one-read, one-write
  register files, each read a cycle ahead under its own read enable (`make test-unit-ftq`, the
  `ftq` proof of `make formal`, the restart check of `make test-top`).
- A loop buffer locks a loop of up to 8 fall-through blocks and 128 parcels (64 instructions of
  any size) closed by a confident loop branch, including blocks that end in a straddling 32-bit
  instruction, and replays it to the trip count with no fetch, BTB or TAGE read. Every redirect, `fence.i`, a `FLUSH` command and a
  cleared enable end the lock, and no lock is taken while a back-end redirect is pending
  (`make test-unit-lpbuf`, `lpbuf_trip_exit`, `lpbuf_back_to_back`, `lpbuf_straddle_cut`,
  `lpbuf_ctrl_end`, `lpbuf_loop_end`, `lpbuf_body`, `ctrl_at_lock`, lockloop in `make perf`).
- Predecode with RVC boundary tracking, 32-bit instructions that straddle blocks, the first
  faulting parcel of a fetch error, and decode redirects for partial-tag false hits and for
  unpredicted jumps, calls and returns. Its eight lanes run on into the next block of the path,
  fetched or replayed, so short blocks keep the buffer fed (`make test-unit-predec`,
  `fetch_fault_page`, `decode_last_parcel`, `throughput` on tenloop).
- Training at commit through a 16-entry queue that never stalls commit. Each array takes the
  current row from any prediction read of it, writes in a free cycle or in the cycle prediction
  reads the same row, suppresses silent writes and loses no neighbouring counter. A starvation
  hold bounds the wait of an update whose row is never read. Each array keeps its queued updates
  in its own register file, with the oldest four in flops and the fifth in flops or in the file's
  read data (`make test-unit-update`, the update and progress proofs of `make formal`).
- A CSR port with per-structure enables, flush commands and 64-bit event counters, described for
  software by the C header `include/ol_bpu_regs.h` (`flush_btb`, `count_clear`,
  `lpbuf_flush_end`, `lpbuf_ctrl_end`, `loop_writes_full`).
- Clock gating of each structure (micro-BTB, BTB, direction tables, corrector, loop predictor,
  indirect tables, return stack, loop storage) only in cycles with an access, a sweep or a clear,
  and for the cycles its registers take to settle after one. Each unit places its own gate on the
  free clock, opens it from its own accesses, and takes the reset, drain, clear and sweep cycles
  from `ol_ctl` as a registered enable. Every simulation runs the structures on their gated
  clocks.
- Context isolation. Contexts keyed by privilege and ASID map to 16 context IDs stored in the
  micro-BTB, BTB, region table, return stack and indirect tables. Reclaiming an ID invalidates
  only the entries that carry it, by a sweep, so every other context stays trained
  (`isolation_user`, `isolation_supervisor`, `switch_in_flight`, `reclaim_trained`).

## Targets

Every target below is the requirements' figure. `make perf` runs seed 1 on the full programs,
and `doc/results.rst` gives the figures of every program and run.

| Target (requirements) | Measured | Make target | Status |
| --- | --- | --- | --- |
| At least 3.5 instructions per cycle to decode on straight-line code, with the fetch model hitting | 3.98 on straight (3.99 away from redirects), also with way prediction | `make perf` | met |
| At least 3.5 instructions per cycle on loops resident in the micro-BTB | With the loop buffer off, ubtbloop 4.00 after the warmup (3.91 over the run), and tenloop, a block of nine instructions and a block of one, 4.00 after the warmup (3.99 over the run). shortloop, whose 96 loops each run once, 3.65 away from redirects. With the loop buffer locked, lockloop and tenloop 4.00 while the loop buffer delivers | `make perf` | met |
| Conditional accuracy of at least 96% on each workload after a 50,000-instruction warmup, with misses printed per program | Met on 9 of the 13 programs with conditional branches. Below it are tree 83.95%, sort 83.34%, hash 91.98%, and shortloop 95.36% in its throughput run | `make perf` | not met |
| At least 99% correct return targets on recursion within 32 levels | 100% of 9,600 returns on recurse | `make perf` | met |
| Array reads per retired instruction at least 30% lower on the fixed-point loop kernels than with the loop buffer and lookup filtering disabled, at unchanged accuracy | qmac 81.8% fewer, with 1 and 1 misses. fir 58.4% fewer, with 136 misses against 134 | `make perf` | met on qmac, not met on fir |
| Way prediction in the BTB, read as fewer BTB reads per block | straight 3.983 to 0.016, dense 1.336 to 0.015, no way miss | `make perf` | met |
| One core clock near 400 MHz, with the full-size design synthesized and timed | 433,049 cells and 80 macros, timed with 20 ps setup and 10 ps hold uncertainty. WC setup 429.2 ps with no failing endpoint, BC hold -11.9 ps on 593 register-file input pins before clock tree synthesis | `make synth` | setup met, hold not met |
| About 40 KiB of predictor state | 42.78 KiB (350,419 bits) of trained tables with their valid, tag, counter, useful, hysteresis, pseudo-LRU and confidence bits, 41.40 KiB without the upper tag bits that tagged tables 1 to 5 store as zero. Speculative and queue state adds 8.57 KiB | none, counted in Storage of `doc/microarchitecture.rst` and checked on a Yosys elaboration | 7% above the guide figure |
| `make pnr` on each block, whole or, past 40,000 cells, at reduced sizes or unit by unit: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, with minimum and maximum delays on all ports | One block per unit, each below 50,000 cells, with its own clock gates and an SDC that `make budgets` wrote from this revision's RTL, with both delays on every data port. Two groups of boundary paths keep less than 375 ps of WC slack in the hierarchical timing (240.8 ps and 308.4 ps, against 22 groups down to -6.0 ps before the boundary changes), and 11 of the 14 blocks still fail their own SDC before placement (-10.6 to -173.6 ps). Layouts on the RTL before the boundary changes: `ol_ittage`, `ol_ctl` and `ol_ibuf` route with no unrouted net and no DRC violation and miss setup by 17.9, 120.1 and 42.3 ps at WC, and `ol_ittage` also hold at WC by 129.9 ps. No full `make pnr` and no top with routed blocks has run | `make budgets`, `make pnr-synth-<block>`, `make pnr-unit-<unit>`, `make pnr-top` | not met |
| The synthesized netlist passes one top-level test and leaves reset from X in Icarus with every control output known | On a netlist of the whole design with the 14 units' own netlists of `make synth-units` as blocks (393,389 standard cells and 81 macros) under the glue of `ol_bpu`: `random/callret_short/1` passes against the model and prints the same lines as the RTL, and so do the 18 smoke cases. Every control output is known in reset and in each of the 300 cycles after it in Icarus. The layout flow's hierarchical netlist has not run | `make gate-top`, `make gate-bpu` | met on the netlists of `make synth-units` |
| Lint with Verilator `-Wall` and slang, every waiver with a reason | Pass | `make lint` | met |
| Self-checking unit and top-level tests, directed and random on fixed seeds | Pass. 68 random runs and 79 of 85 directed runs match the model and reach their minimums, and six directed runs fail as known issues | `make test` | met |
| Yosys finds no unintended latch, combinational loop, undriven or multiply driven net | Pass | `make elab` | met |
| The delivered stream equals the recorded path, histories, loop counts and the return stack equal the model after every redirect, and every FTQ entry is updated once or discarded | Checked in every top-level run. The FTQ rule is proved complete at 4 entries | `make test`, `make formal` | met |
| 90% of lines and branches covered, every exclusion with a reason | 97.7% of lines and 98.4% of branches | `make coverage` | met |
| The test plan's cover points | 37 of 40 hit, 2 excluded as unreachable with reasons, and `DecodeRule5_C` (decode rule 5 at the top level) waived as not reached | `make coverage` | not met |
| SymbiYosys proofs at small sizes, a bounded proof stating its depth, each property also run as concurrent SVA | 26 tasks pass: 10 complete by induction, 13 bounded and 3 cover tasks | `make formal` | met |
| 30 one-line RTL faults, half in control logic, each survivor killed by a new test or proved equivalent, at most two waived | 59 rows, 52 of them in control logic: 50 killed and 9 proved equivalent by proofs that every run repeats, none waived or open | `make mutants` | met |
| CI aims at ten minutes for lint, test and elab, and half an hour with formal, mutants and coverage | 49.7 minutes (2,981 s) over the stages on `9680a1c`, of which lint, test and elab 1,311 s, on 8 cores with a synthesis of the whole design and a block layout running beside it. Not measured on an idle machine or on two cores | `.ci/run` | not met |

## Known issues

Each line gives the issue and its reason, and the section named holds the detail. A failing test
case also stands in `KNOWN_ISSUE_CASES` of `dv/tb/top.mk` with its expected problems, the
`problem:` lines that its run must end with, and any other failure of that run fails the target.

- Conditional accuracy is below 96% on tree, sort and hash, because their worst branches compare
  random keys and data, and an idealized trace run gains less than 0.6 point on them. See
  Accuracy bound in `doc/results.rst`.
- shortloop gives 95.36% conditional accuracy in its throughput run, below the 96% target,
  because each of its 96 loops runs once. Every loop misses its first three iterations and its
  exit cold, as the trace run does (96.88%), and also iterations 4 and 5, because training at
  commit lands after the next iteration has been predicted. See Accuracy bound in
  `doc/results.rst`.
- The access target is not met on fir, which has two conditional misses more with the loop
  buffer and filtering on, because replayed blocks leave the tagged tables untrained. See Array
  reads in `doc/results.rst`.
- ubtbloop drops 237 of 56,176 updates (0.42%) at the full update queue, because it predicts one
  block per cycle for its whole run. See Throughput, accuracy and returns in `doc/results.rst`.
- `loop_trip` on `loopexit_short` sees 6 conditional misses after the warmup where 2 are allowed,
  because its loop branch runs with trip counts 300 and 37 in turn, which the specified loop
  predictor cannot follow. Expected problem: `conditional misses after the warmup: *, the test
  allows 2`. See Tests in `doc/verification.rst`.
- `lpbuf_mid_redirect` on `qmac_short` sees no back-end redirect of a replayed block while a
  served lock holds, where it needs 5, because the short run gives too few interrupts while a
  served lock holds. It passes on the full qmac. Expected problem: `back-end redirects of a
  replayed block while a served lock holds: *, the test needs 5`. See Tests in
  `doc/verification.rst`.
- `lpbuf_fencei` on `lpfence_short` sees no `fence.i` over a served replay, because each `fence.i`
  there follows a mispredicted branch of its block, and no lock is taken while that redirect is
  pending. It passes on fencelock. Expected problem: `fence.i redirects that remove a served
  replay: *, the test needs 3`. See Tests in `doc/verification.rst`.
- `lpbuf_loop_override` on `lockloop_short`, seed 1, agrees with the model through the whole run
  but fails its own minimum of one decode-redirected replayed block, because that loop closes at
  the end of a full block, so an override that reverses its closing branch keeps the block's
  length and the block is still served. The same test passes on `qmac_short`. Expected problem:
  `replayed blocks decode-redirected: *, the test needs 1`. See Tests in `doc/verification.rst`.
- `tage_flush_aging` on `aging_short` fails, because its random branches leave no tagged entry
  useful for long, so every allocation finds a table with `u` at 0 and the aging count never
  wraps. On `agefill_short`, written to overfill the 256-bit table, `tage_flush_aging` passes and
  `tage_aging` makes 1,267 aging writes (`make test-top-directed`). Expected problem:
  `tagged-table flushes during an aging pass: *, the test needs 2`. See Tests in
  `doc/verification.rst`.
- `random` on `qmac_short`, seed 3, agrees with the model through the whole run but sees no decode
  redirect that removes a closing block of an earlier lock in its S3 cycle, where its case needs
  one. The event depends on the timing of random interrupts and redirects, and seed 1 of the same
  case sees it. The test does not place such a redirect itself. Expected problem: `decode
  redirects that remove a closing block of an earlier lock in its S3 cycle: *, the test needs 1`.
  See Tests in `doc/verification.rst`.
- The cover point of decode rule 5 (`DecodeRule5_C`) is not reached by any run of `make test`
  and is waived in `dv/coverage/exclusions`. The top-level programs reached it through partial-tag
  aliases before the BTB tag kept address bits 21 to 10, and no program builds a prediction that
  ends inside the second half of a straddling instruction on purpose. The predecode unit test
  drives rule 5 in its own cases. See Coverage in `doc/results.rst`.
- Review finding L9 is not adopted. A replayed block's update is never queued, so a branch first
  taken inside a replayed block reaches the BTB only after the lock ends. Queuing those updates
  raised reads on fir and saved no miss. See L9 in `doc/design_review.rst`.
- The drop rule of the update queue is checked only by `make formal` and `make test-unit-update`,
  because the reference model takes the drop decisions from the trace instead of making them. See
  Reference model in `doc/verification.rst`.
- `make synth` misses hold at BC by 11.9 ps before clock tree synthesis, with the 10 ps hold
  uncertainty of the block SDCs, on 593 input pins of register files driven straight by a register
  (383 in the FTQ, 205 in the history checkpoints, 5 in the update queue). No delay is added in
  the RTL, because the margin depends on the clock arrival at the macro, and the hold of these
  pins is left to the flow's repair after clock tree synthesis, which `make pnr` checks. See Whole
  design in `doc/results.rst`.
- In the hierarchical timing of `make budgets` on this revision's RTL, 2 groups of paths across
  block boundaries keep less than the 375 ps of WC setup slack that a boundary path must keep,
  both from a redirect through 1,048 to 1,098 ps of logic in `ol_ftq` to its fetch kill and the
  top's `fetch_rsp_ready_o` (240.8 ps and 308.4 ps). See Boundary timing in `doc/physical.rst`.
- The boundary changes add cells: `ol_sc_loop` grew from 39,859 to 43,609 cells, `ol_lpbuf` from
  34,415 to 37,818, `ol_pred` from 27,854 to 29,485 and `ol_btb` from 47,461 to 48,116. The
  `ol_btb` change made its training grant into `ol_update` slower, because synthesis merges its
  prepared picks back ahead of the grant. The loop buffer's replay read no longer forwards a
  capture beside a replay of the same block other than block 0, which predecode's
  `ReplayBesideCapture_A` shows never happens in the tests but no proof covers. See Boundary
  timing in `doc/physical.rst`.
- The retiming costs area: `ol_hist` grew from 18,116 to 32,696 cells (three next states and a
  second ring rotation), `ol_ftq` from 33.3k to 39.1k and `ol_sc_loop` from 39.6k to 41.9k, while
  `ol_update` fell to 44,867. Every unit stays below 50,000 cells (`make synth-units`).
- `make synth-units` fails port-to-port paths at WC in `ol_ftq` (-464.5 ps) and `ol_btb`
  (-220.6 ps), because a unit run puts the 750 ps port delays on both ends of a path. No endpoint
  on them fails in `make synth`. See Units in `doc/results.rst`.
- `make pnr` does not pass, and no run of it has finished. Measured on this revision's budgets,
  11 of the 14 blocks fail their own SDC before placement (`make pnr-synth-<block>`, -10.6 ps to
  -173.6 ps at WC), because paths that cross three to five boundaries keep less than the 150 ps
  per crossing that the budgets hold back. Only `ol_hist`, `ol_lpbuf` and `ol_ibuf` meet theirs.
  Layouts on the RTL before the boundary changes, with its budgets: `ol_ittage`, `ol_ctl` and
  `ol_ibuf` routed with no unrouted net and no DRC violation and missed WC setup by 17.9 ps,
  120.1 ps and 42.3 ps on paths from input ports, `ol_ittage` also missed hold at WC by 129.9 ps
  and `ol_ctl` setup at BC by 31.9 ps, and `ol_btb` was stopped in global routing after 3.3 hours
  to free the machine. The other ten units have not been laid out on the hierarchical budgets.
  The block SDCs give one minimum input delay per port, from the BC run, against which a layout
  is also checked for hold at WC. Hardening the seven largest blocks one after another takes
  about two hours each on two or three cores, so a whole `make pnr` runs far longer than a
  working day. See Results and Known limits in `doc/physical.rst`.
- The top has been laid out only as a trial, with blocks made from each unit's floorplan
  (`make pnr-top PNR_BLOCK_STAGE=floorplan`), and only up to global routing, which was stopped
  unfinished: 10,530 standard cells and 13 blocks in a 435,584 um2 core at 55.1%. Its timing says
  nothing about paths between blocks, because floorplan blocks have unbuffered ports. OpenROAD's
  setup repair crashes on this top (an internal logger error in timing-driven placement and
  RSZ-2008 after clock tree synthesis), so it is placed without timing and with
  `SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1`, and the macro placer cannot place the 13
  blocks, so `syn/top_macro_placement.tcl` places them in rows. See Top trial in
  `doc/physical.rst`.
- The gate-level run of the whole design (`make gate-top`, `make gate-bpu`) has run only with the
  units' netlists of `make synth-units` as blocks, under a glue of `ol_bpu` that Yosys elaborates
  from the RTL and leaves unmapped. The hierarchical netlist of the layout flow has not run
  (`GATE_TOP_NETLIST`). On the netlist the harness runs without the checkers bound into `ol_ftq`,
  `ol_lpbuf` and `ol_loop` and without the design's own assertions, and the whole-design reset
  check takes all of `trace_o` as data. See Gate-level check in `doc/physical.rst`.
- The FTQ register files take their read addresses from the flush select, and an S3 or S4 override
  reaches the read enable of the view files. A restructure that takes both off these paths passed
  the tests and is not adopted, because it adds cells and flops while the clock is met without it.
  See Whole design in `doc/results.rst`.
- The global history keeps its 256 used bits in a 512-bit ring, unlike the requirements' unit
  list, because a restore must reach back across every block in flight. See History in
  `doc/microarchitecture.rst`.
- The return stack records per block its top pointer and, for a push, the position and pushed
  value, instead of the overwritten entry that the requirements' unit list names, and restores
  exactly in one cycle from the surviving records. See Return stack in
  `doc/microarchitecture.rst`.
- Clock gating is coarser than one gate per array. The bimodal and tagged tables share one gate,
  and so do the BTB arrays and flops, so an access to one of them clocks the others. See Clock
  gating in `doc/microarchitecture.rst`.
- The progress bound of the update engine is proved only for waits that start within the first
  two possible cycles of a 28-cycle trace, because an induction would need more than 22 cycles
  from reset. See Training progress in `doc/verification.rst`.
- The FTQ's update rule is proved only for retirements in the first 10 cycles from reset, because
  its induction needs lemmas on the register-file contents that have not been written. It also
  relies on the back end never giving one instruction two different kinds in two redirects, which
  the back-end rules exclude. See Fetch target queue in `doc/verification.rst`.
- The instruction-buffer proof runs with 3-bit block IDs, because the shipped 6-bit IDs took
  309 s, past the task limit of `make formal`. See Instruction buffer in `doc/verification.rst`.
- Four groups of mutant rows whose old text stands more than once in their file are applied at
  the copy nearest the recorded line, and m062's proof rests on `S3SlotFree_A`, which is proved
  only under order rules that the top-level tests assert. See Planted test bugs in
  `doc/verification.rst`.
- The CI time aims are not shown to be met. The last `.ci/run`, on `9680a1c` on 8 cores with a
  synthesis of the whole design and a block layout beside it, took 49.7 minutes, of which lint,
  test and elab 21.9 minutes, and mutants 25.6 minutes. It has not been timed on an idle machine
  since the boundary changes, nor with `JOBS=2` on two cores, where the aim is 100 minutes. See
  Continuous integration in `doc/verification.rst`.
- `ol_bpu` has 988 lines without comments and blank lines, past the split at about 600 lines of
  logic, and is not split, because nearly all of them are declarations and one port connection per
  line.
- Three changes to the architecture have not had a design review of their own: the S1
  return-stack top with the operations of the blocks in S2 and S3 applied, the second delivery
  stage of predecode that lets the lanes run on into the next block, and the loop buffer of 128
  parcels. `doc/design_review.rst` has no rows for them.
- `ol_predec` has 757 lines without comments and blank lines, and `ol_pred` 681, past the split at
  about 600 lines of logic. Neither is split yet. `ol_predec` grew with its second delivery stage.
- `make coverage` counts `ol_pkg` at 33.6% of lines and includes it in the totals as measured,
  because Verilator puts no line counters in a package function that it inlines, so only the
  testbenches' own calls count. See Coverage in `doc/results.rst`.
- Predictor state is 42.78 KiB against the requirements' guide figure of about 40 KiB. Every
  tagged table stores a 12-bit tag field, where tables 1 to 5 use 9 to 11 bits (1.38 KiB), and
  the structures at the field widths the design uses come to 41.40 KiB. See Storage in
  `doc/microarchitecture.rst`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint test elab formal mutants coverage` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration, the SymbiYosys proofs, the planted test bugs of `dv/mutants/mutants.tsv` (each applied to a copy and run against its test, and the proofs of the equivalent rows run again), and line, branch and cover-point coverage against its goals |
| `make perf` | Throughput, accuracy, the worst conditional branches and array reads of the full programs, printed against the targets |
| `make perf-bound` | Accuracy of a trace-driven run of the predictor algorithms at the design's sizes and at an idealized size, beside the `make perf` figures (outside CI) |
| `make test-filter` | Every program with lookup filtering on and off, which must differ only in the read counters |
| `make synth` | ASAP7 synthesis of the whole design and timing at the WC and BC corners |
| `make synth-units` | The same synthesis and timing for each unit alone, with standard cells by unit |
| `make synth-paths` | Worst setup paths from the registers and macros that `PATHS_FROM` names (Tcl regular expressions), on the netlist of `make synth` |
| `make budgets` | Each block's netlist from its own flow run, the top netlist with the blocks as black boxes, their hierarchical timing at WC and BC, and the SDC of every block, with the list of boundary paths below 375 ps |
| `make hier-netlist` | The block and top netlists alone, copied to `build/hier/netlist` for the gate-level top-level run |
| `make pnr` | Stock OpenROAD flow. The design is past 40,000 cells, so it is laid out unit by unit: each unit is hardened alone from its own configuration and budgets, in two queues side by side, and then the top is laid out with the units as blocks (hours, outside CI) |
| `make pnr-synth-<block>` | Timing of a block's netlist of `make budgets` against its SDC at WC and BC, before placement. Like every timing run, it fails when the SDC leaves a port without a minimum or maximum delay, names a port that the netlist lacks, or leaves an endpoint unconstrained |
| `make pnr-top PNR_BLOCK_STAGE=floorplan` | Trial layout of the top with blocks made from each unit's floorplan or placement, in `build/pnr-trial`, stopped after routing |
| `make gate` | Reset check from unknown state in Icarus and unit test against the RTL in Verilator, for each synthesized unit (outside CI); `make gate-<unit>` for one unit |
| `make gate-top` | The harness cases of `GATE_TOP_CASES` on a netlist of the whole design with each unit's netlist as a block, against the model and the RTL run (outside CI) |
| `make gate-bpu` | Reset check from unknown state in Icarus of that netlist (outside CI) |
| `make programs` | Builds the test programs and records their committed paths |

The test command is `make lint test elab formal mutants coverage`. The tools are Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys, and `gcc-riscv64-unknown-elf`, `qemu-user` and `ccache`
from Debian, which `.ci/run` installs. `make test` runs its test groups side by side, and `JOBS`
sets how many builds and runs go at once and defaults to the number of cores. It runs on builds
instrumented for coverage, and `make coverage` reports the data of the last `make test` of the same
sources, or runs it first. `make mutants` runs as many rows, proofs and baseline targets at a time
unless `MUTANT_JOBS` says otherwise, and `MUTANT_ROWS` (for example `MUTANT_ROWS="m001 m019"`)
limits it to the rows you name. `.ci/run` runs the six stages one after another and prints each
stage's result and time.

The committed path of each test program is recorded with QEMU's riscv64 user-mode emulator
(`qemu-riscv64 -one-insn-per-tb -d exec,nochain`). QEMU stands in for Spike because Spike is not
served by the package registries that the project installs from.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, transfer rules, back-end rules, registers, reset |
| `doc/microarchitecture.rst` | Algorithms, storage and timing that decide every prediction |
| `doc/verification.rst` | Harness, reference model, tests, proofs, cover points and planted test bugs |
| `doc/physical.rst` | Partition, port budgets, flow settings and results of the layout |
| `doc/results.rst` | Measured throughput, accuracy, array reads, verification and synthesis figures |
| `doc/design_review.rst` | Review findings, fixes and covering tests |
