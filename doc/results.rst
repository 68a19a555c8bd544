Measured results
================

This document holds the figures that the README sums up against the targets of the requirements.
Each figure names the make target that measured it, and you can repeat it with that target.
``make perf`` and ``make test-filter`` run inside ``make test``, and ``make formal``,
``make mutants`` and ``make coverage`` also run in CI. ``make perf-bound``, ``make synth``,
``make synth-units`` and the layout targets run outside CI. The layout and gate-level figures are in the Results and Gate-level
check sections of the physical design document, and the time of a CI run is in the Continuous
integration section of the verification document.

Throughput, accuracy and returns
--------------------------------

``make perf`` runs every program once on seed 1, at full size, with every feature enabled unless
the table names a setting. The figures are those of the perf runs of ``make test`` on the current
sources. The throughput runs (``perf_ipc`` on ``straight``, ``shortloop``, ``lockloop``,
``ubtbloop`` and ``tenloop``, the last with a fetch latency of two cycles) have the fetch model always hitting and decode always ready. The
Steady column counts only cycles more than 40 after the last back-end redirect. Accuracy counts
the conditional branches after a 50,000-instruction warmup, with the misses in brackets. Returns
are counted over all returns and over the returns that a 32-entry stack can hold. Drops are
updates lost at a full update queue.

========================== ===== ====== ===================== ======= ==================== ==============
Program                    IPC   Steady Conditional accuracy  Returns Returns within 32    Updates
                                                                      levels               dropped
========================== ===== ====== ===================== ======= ==================== ==============
straight                   3.98  3.99   No conditionals       100%    100%                 0 of 7
shortloop                  2.42  3.65   95.36% (152)          100%    100%                 3 of 12,296
ubtbloop, loop buffer off  3.91  3.97   100.00% (2)           100%    100%                 237 of 56,176
tenloop, loop buffer off   3.99  4.00   100.00% (1)           100%    100%                 0 of 55,211
lockloop                   3.99  4.00   99.99% (1)            100%    100%                 0 of 2,187
tenloop                    3.99  4.00   100.00% (1)           100%    100%                 0 of 2,366
interp                     0.77  0.98   98.51% (225)          100%    100%                 0 of 32,621
tree                       0.68  1.26   83.95% (6,038)        100%    100%                 0 of 33,894
sort                       0.54  1.11   83.34% (8,764)        100%    100%                 10 of 48,321
fir                        2.10  2.21   99.44% (136)          100%    100%                 0 of 13,921
hash                       1.01  1.51   91.98% (3,074)        100%    100%                 0 of 32,589
loops                      2.05  2.20   99.82% (51)           100%    100%                 0 of 25,683
recurse                    1.75  1.92   99.98% (1)            98.45%  100% (9,600 returns) 0 of 9,986
dense                      1.12  1.75   97.75% (294)          100%    100%                 0 of 15,839
straddle                   2.19  2.22   99.90% (1)            100%    100%                 0 of 2,416
callret                    0.87  0.87   No conditionals       100%    100%                 0 of 1,031
qmac                       2.22  2.25   100.00% (1)           100%    100%                 0 of 4,512
========================== ===== ====== ===================== ======= ==================== ==============

IPC is the instructions per cycle delivered to decode. ``make perf`` compares the accuracy target
with every run at ``CTRL`` 0x3FF that has conditional branches after the warmup, the throughput
runs included. A run below it is listed as a target not met, which fails the target only with
``PERF_STRICT=1``. ``shortloop`` runs each of its 96 loops once. ``ubtbloop`` delivers 4.00
instructions per cycle after the warmup, which is the figure compared with the target for loops
resident in the micro-BTB, and so does ``tenloop``, a loop of a 16-parcel block of nine
instructions and a block holding only its closing branch. ``lockloop`` and ``tenloop`` deliver
4.00 instructions per cycle while the loop buffer delivers, and 86.7% and 96.5% of their
instructions come from the loop buffer.

For each program ``make perf`` also lists the ten conditional branches with the most misses after
the warmup, with their function and source line.

Accuracy bound
--------------

``make perf-bound`` runs the model's predictor code over each program's committed path, trained
at once, at the design's sizes and at an idealized size (six 64K-entry tables, 16-bit tags and
histories up to 640 bits). You run ``make perf`` first, because the target prints its figures
beside the trace runs. The runs below the accuracy target give these figures. The figures of
every program, and the configurations that you can name, are in the Accuracy bound section of the
verification document.

========= ============== ============= ============= ================================================
Program   ``make perf``   Trace run,    Trace run,    Worst branches
                          design sizes  idealized
========= ============== ============= ============= ================================================
tree      83.70%         83.62%        84.03%        ``find`` (tree.c:74), the left or right step
                                                     on a random key, 42.9% of the misses, then the
                                                     key compares of ``insert`` and ``height``
sort      83.28%         83.21%        83.81%        The partition scans of ``quick_sort``
                                                     (sort.c:33 to 38) and the swap compare of
                                                     ``bubble_sort`` (sort.c:56) on random data
hash      92.01%         92.04%        92.02%        The probe loop of ``probe`` (hash.c:39 and 40),
                                                     whose chain length follows random keys
shortloop 95.36%         96.88%        96.88%        The closing branches of its loops
                                                     (shortloop.S:52), 6 misses in 128 runs each
========= ============== ============= ============= ================================================

Tree, sort and hash lose less than 0.6 point to the design's sizes, and their worst branches
compare random keys and data. Candidate changes measured in the trace run (allocating in two
tables, an adaptive use-alt-on-new counter, other hashes, a fixed corrector threshold, more rows)
each move them by less than 0.6 point. Allocating in two tables raised dense by 4.2 points in the
trace run, and it is not built. The trace run is 1.8 points worse than the design on dense and
0.4 on loops, for a reason not yet found, so it is no bound for those two programs.

``shortloop`` is measured in its throughput run and runs each of its 96 loops of 128 iterations
once, so its misses are cold misses. After the warmup it runs 25 whole loops, the exit of the loop
in progress at the warmup and a final result check, which give its 152 misses. Counted by
iteration (in a run of the harness changed to print every miss, a change that is not kept), the
closing branch of each of the 25 loops misses on iterations 1 to 5 and on iteration 128. The
trace run, which trains at once, misses on iterations 1, 2, 3 and 128:

- Iterations 1 and 2 are the first runs of the branch in the two blocks that hold it, the block
  that enters the loop and the block at the loop head, and the BTB holds neither yet.
- Iteration 3 meets the bimodal counter at its reset value, weakly not taken.
- Iteration 128 is the exit, which the loop predictor cannot learn from one run of the loop.

The design also misses iterations 4 and 5, which costs 50 misses or 1.5 points, because it trains
at commit and the next iteration is predicted before the mispredicted block retires. In the debug
trace of the first loop after the warmup (the ``perf_ipc`` run on seed 1 with
``+debug_from=21180`` and ``+debug_to=21340``), the back-end redirect of iteration 2 arrives in
cycle 21272, S1 predicts iteration 3 from the loop head in cycle 21275, and the block of
iteration 2 retires in cycle 21276. The BTB allocation made from iteration 2 therefore lands after
iteration 3 has been predicted, iteration 3 still finds no slot, and the first bimodal training
comes from iteration 4. Its update in turn lands after iteration 5 has been predicted. A trace run
that trains two blocks after the prediction gives the same 95.36% (152 misses), which you can
repeat with ``make perf-bound BOUND_PROGRAMS=shortloop BOUND_CONFIGS="design ideal design+delay=2"``.
Removing these two misses would take training from the back-end redirect instead of from commit,
which the design does not do.

Array reads
-----------

``make perf`` divides the sum of the ``*_READS`` counters by ``COMMIT_INSNS`` on the fixed-point
loop kernels, with every feature enabled (``CTRL`` 0x3FF) and with the loop buffer and lookup
filtering off (``CTRL`` 0x27F). Misses are conditional misses after the warmup.

======= ====================== ====================== =========== =================
Program Reads, 0x27F           Reads, 0x3FF           Fewer reads Misses, 0x27F and
                                                                  0x3FF
======= ====================== ====================== =========== =================
qmac    2.384                  0.435                  81.8%       1 and 1
fir     2.381                  0.990                  58.4%       134 and 136
======= ====================== ====================== =========== =================

The target asks for the same misses in both settings. On fir the setting with the loop buffer
and filtering on has two misses more. Replayed blocks leave the tagged tables untrained, which
is why the counts differ. Two changes were tried. Queuing the updates of replayed blocks was
measured and not adopted, because reads rose and no miss was saved (finding L9 of the design
review document gives its figures). Holding off a lock while a back-end redirect is pending is
built, and it took fir from 138 to 133 misses.

Way prediction lowers the BTB reads per predicted block from 3.983 to 0.016 on ``straight`` and
from 1.336 to 0.015 on ``dense`` (``CTRL`` 0x1FF against 0x3FF), with no way miss.
``make test-filter`` runs 21 programs with lookup filtering on and off, with way prediction off
and on, and all 42 pairs give the same stream, misses, S1 cycles and training writes.

Verification
------------

Simulation
^^^^^^^^^^

In ``make test`` the reference model matches every prediction, override, flush, update, training
write, silent completion, loop count, corrector threshold, loop-buffer replay and way-miss hold
bit for bit, and the delivered stream equals the recorded path, in 68 random runs (17 programs,
4 seeds) and 85 directed runs. Six directed runs fail as known issues and do not fail the target:
``loop_trip`` on ``loopexit_short``, ``lpbuf_mid_redirect`` on ``qmac_short``, ``lpbuf_fencei``
on ``lpfence_short``, ``lpbuf_loop_override`` on ``lockloop_short``, ``tage_flush_aging`` on
``aging_short``, and ``random`` on ``qmac_short`` with seed 3. In runs without fetch faults the model also requires every replayed block of a
kept capture to be served. The unit tests of ``ol_btb``, ``ol_ftq``, ``ol_ittage``,
``ol_pred_lpbuf``, ``ol_lpbuf``, ``ol_pred_s2``, ``ol_predec``, ``ol_ras`` with ``ol_hist``,
``ol_update``, ``ol_tage``, ``ol_sc_loop``, the boundary registers (with one run each of illegal
back-end traffic that ``CommitNotRemoved_A`` and ``RedirectNotCommitted_A`` must stop) and the context
reclaim pass, and so does the model's own self-test.

Formal proofs
^^^^^^^^^^^^^

``make formal`` passes its 26 SymbiYosys tasks. Ten are complete by induction, thirteen are
bounded and three reach cover points. They prove:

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
- the loop records' ``S3SlotFree_A`` at full size, complete by induction, under order rules of the
  FTQ and the prediction pipeline that every top-level test asserts and no proof covers;
- the progress bound of 22 cycles for each array of the update engine, bounded at 28 cycles from
  reset.

The Formal proofs section of the verification document lists every task with its method and time.

Planted test bugs
^^^^^^^^^^^^^^^^^

``make mutants`` runs the deliberate one-line test bugs of ``dv/mutants/mutants.tsv`` and repeats
the proof of every equivalent row in the same run. Of the 59 rows, 50 are killed and 9 are proved
equivalent, and none is waived or open. 52 rows are in control logic and 7 in data paths, as the
Planted test bugs section of the verification document sorts them.

=================== ======================================================================
Rows                Proof
=================== ======================================================================
m017 and m018       SymbiYosys proofs of ``ol_ras`` from reset with the first cycle after a
                    reset idle, which a Yosys check of the whole design proves
m020 and m044       Yosys equivalence of ``ol_ras`` and ``ol_ibuf`` against the mutant
m043, m048 and m051 SymbiYosys proofs from reset
m059                eqy
m062                SymbiYosys proof from reset under ``S3SlotFree_A``, which ``make formal``
                    proves only under order rules of the FTQ and the prediction pipeline
                    that every top-level test asserts and no proof covers
=================== ======================================================================

m006 and m044 had left the table as survivors and are back with their original faults. m006 sits
on the line that now sets the loop predictor's clock enable and is killed by
``reset_first_access`` on ``loops_short``, and m044 is proved. Rows m054 to m059 were drawn from the rewritten FTQ files and m060 to m065 from the rewritten
``ol_ras``, ``ol_loop``, ``ol_pred`` and ``ol_btb``. m055 is killed by the FTQ unit test's
replayed-block scenario. Where a row's old text stands more than once in its file, the run edits
the copy nearest the recorded line (m001 and m003, m009 and m014, m022 and m025, m058).

Coverage
^^^^^^^^

``make coverage`` gives 97.6% of lines and 98.3% of branches, against the goal of 90%, with the
reason of every exclusion in ``dv/coverage/exclusions``. 37 of the 40 cover points are hit.
``DecodeRule5_C`` (decode rule 5 at the top level) is not reached by any run and is waived as a
known issue, because no top-level program builds a prediction that ends inside the second half
of a straddling instruction since the BTB tag keeps address bits 21 to 10. ``StraddlingBranch_C`` is excluded because a 32-bit slot at position
15 is never stored, and ``UbtbS3Inval_C`` (a micro-BTB entry invalidated at S3 on a BTB miss) is
excluded because a SymbiYosys induction on ``ol_ubtb`` under the micro-BTB's inclusion rules
proves it unreachable. ``DecodeRule4_C`` is hit by the ``decode_last_parcel`` case on the
``falsehit`` program. The totals count the ``ol_pkg`` functions as measured, although Verilator
counts only the calls that the testbenches make. The Coverage section of the verification
document gives the figures by unit and the uncovered places.

Synthesis
---------

Units
^^^^^

``make synth-units`` synthesizes each unit alone on ASAP7 at a 2,500 ps clock, and times setup at
the slow corner (WC) and hold at the fast corner (BC), before placement with ideal clocks. Each
unit takes the constraints of the whole design, so the 750 ps port delays apply to the unit's own
ports, and All paths includes unit input to unit output paths that in the whole design run
through neighbouring units. The cells are standard cells, without the macros.

============== ====== ====== ====== ============ =================== ========
Unit           Cells  Cells  Macros WC setup,    WC setup, registers BC hold
               before now    now    all paths    and macros
============== ====== ====== ====== ============ =================== ========
``ol_update``  89,475 48,426 18     339.6 ps     1,023.3 ps          5.0 ps
``ol_ftq``     63,165 32,962 23     -464.5 ps    845.8 ps            36.4 ps
``ol_btb``     67,801 47,906 16     -220.6 ps    1,145.7 ps          38.0 ps
``ol_sc_loop`` 39,968 39,579 1      251.6 ps     1,086.5 ps          37.3 ps
``ol_ras``     38,203 39,099 0      224.6 ps     901.8 ps            38.7 ps
``ol_pred``    12,042 26,791 0      218.3 ps     1,614.1 ps          35.8 ps
``ol_ctl``     12,988 13,305 0      580.6 ps     1,596.1 ps          32.1 ps
============== ====== ====== ====== ============ =================== ========

Cells before is the revision before the register-file storage, the BTB and loop-record rework
and the timing structure, and an earlier revision for ``ol_ras``, ``ol_pred`` and ``ol_ctl``. Each
unit was measured on its own changes, and ``ol_pred`` again after the loop-buffer sequencer took the S3 replay flag. The other units were measured by ``make synth-units`` on ``7372a46`` (the RTL of ``88156d6``), as
the netlists of the gate-level check: ``ol_lpbuf`` 60,786, ``ol_ubtb`` 27,057, ``ol_predec``
28,844, ``ol_hist`` 18,116, ``ol_tage`` 7,852, ``ol_ittage`` 2,566 and ``ol_backend_reg`` 801
cells. ``ol_lpbuf`` is above 50,000 cells. An earlier revision gave it 40,261, and that figure
was quoted here until the gate-level check measured it again.

The failing paths of ``ol_ftq`` and ``ol_btb`` are port to port, and they come from the 750 ps
port delays on both ends of a unit run. In ``ol_ftq`` the path runs from the back-end ports
through the redirect flush adder to the flush output, and in ``ol_btb`` from ``rd_pc_i`` to
``read_count_o``. No endpoint on these paths fails in ``make synth`` of the whole design. The
per-unit budgets of ``make budgets`` replace the blanket port delays for ``make pnr``.

The area came down by moving flop queues into register files (``ol_update``, ``ol_ftq``), by
cutting the BTB's read ports of its valid and pseudo-LRU state and expanding only the hit way,
and by a loop-record restore that needs no search of the surviving records.

Whole design
^^^^^^^^^^^^

``make synth`` of the whole design on the RTL of this revision (run on ``a7ff396``, whose RTL it
is), with the clock uncertainty of the block SDCs (20 ps for setup, 10 ps for hold) in
``syn/constraint.sdc`` and Yosys on one thread, gives 433,049 standard cells and 80 macros. The run
took 9,582 s, with a peak of 1.6 GB, on a machine that also ran tests and a layout. The same run on the RTL of ``9ec9744``,
before the boundary changes, gave 428,774 cells, 316.6 ps of WC setup slack (from the FTQ's
metadata register file into the loop predictor) and the same BC hold figure on 534 pins, in
6,719 s.

========================= ========= ===============================================================
Check                     Slack     Worst path
========================= ========= ===============================================================
WC setup                  429.2 ps  The registered back-end redirect into the return stack's
                                    ``below_q``, with no failing endpoint
BC hold                   -11.9 ps  593 endpoints, every one an input pin of a register file driven
                                    straight by a register: 383 in the FTQ, 205 in the history
                                    checkpoints and 5 in the update queue
========================= ========= ===============================================================

The macro models give a flat hold time of 50 ps, against the register's clock-to-output delay of
48.1 ps with ideal clocks, and the hold uncertainty adds 10 ps. No delay is added in the RTL, because the margin depends on the clock
arrival that clock tree synthesis gives the macro, so the hold of these pins is left to the
flow's hold repair after clock tree synthesis, which ``make pnr`` checks. ``make synth-units``
shows 5.0 ps of hold slack in ``ol_update`` for the same kind of pin.

Two earlier runs measured the parts of the rework alone. The earlier override decisions and
return-stack restore gave 470,597 cells and three failing CSR read endpoints of ``ol_ctl`` at
-47.0 ps. The register-file storage alone gave 398,725 cells and 3,043 failing endpoints by up to
-136.7 ps, on paths from the old S4 override compare.

The FTQ register files take their read addresses from the flush select, and an S3 or S4 override
reaches the read enable of the view files through predecode's load. In ``make synth`` these pins
keep 321.6 ps (view read enables) and 620.7 ps (start-file read addresses) of setup slack at WC. A
restructure that takes both off these paths was built and passed the unit and top-level tests,
but it added 2,158 cells and 183 flops to ``ol_ftq`` and ``ol_predec`` (``make synth-units``), so
it was not adopted while the clock is met without it. The read enables cost 2,190 cells and 85 ps
on the unit port-to-port path of ``ol_ftq``.
