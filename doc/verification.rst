Olifants-BPU verification
=========================

Olifants-BPU is verified at the top level by a C++ testbench on Verilator. The testbench runs
test programs through ``ol_bpu``. Its back-end model walks the committed path of each program,
and its fetch model serves the program image. A transaction-level reference model watches the
same cycles and predicts every block bit for bit. The harness and the model are written from the
interface and microarchitecture specifications only, and where they disagree with the RTL, the
specification decides which side is fixed.

Testbench
---------

The testbench wrapper (``dv/tb/tb_top.sv``) flattens every struct port of ``ol_bpu``, including
the verification trace, into plain signals. The C++ side drives the inputs and samples the outputs
on every rising edge. Because the trace is registered and the back-end ports take effect a cycle
after a transfer, the harness keeps the transfers of the last two cycles. In cycle c it takes the
trace, which reports cycle c - 1, and calls the reference model for cycle c - 1 with the back-end
transfers of cycle c - 2 and the CSR transfer of cycle c - 1. It then checks the port transfers of
cycle c against the blocks in flight at the start of that cycle.

============== ==============================================================================
Part           Function
============== ==============================================================================
Fetch model    Serves the program image with random latency, misses, backpressure, kill and
               fault injection
Back-end model Checks the delivered stream against the recorded path, resolves branches 8 to 40
               cycles after decode out of order, redirects the oldest mispredicted branch, sends
               traps, interrupts and serializing redirects, commits in order, and discards the
               lanes it takes in a redirect cycle and the cycle after it
Restart check  Fails the run when the first fetch request of a redirect's new path is not
               offered within three cycles, under the conditions of the latency rule. The
               bound is waived while the model holds a training update that has waited 8
               cycles. ``+restart_check=0`` turns the check off for debugging
Context check  Mirrors the BTB tags and context IDs from the trace's BTB writes and reads
               ``STATUS`` after every context switch for the current context ID. A block may
               receive a BTB or micro-BTB entry only when its own ID trained it, must use one that
               its ID trained and still holds, and two recent contexts never hold one ID. A
               replayed block is not checked, and under way prediction a block need not find a
               way written in its S1 cycle
Model check    Calls ``OlModel::step`` every cycle and fails the run at the first mismatch
============== ==============================================================================

The committed path of each program is recorded by QEMU's riscv64 user-mode emulator with one
instruction per translation block, because Spike is not served by the package registries that the
project installs from.

Reference model
---------------

The model (``dv/model/ol_model.h``, ``dv/model/ol_model.cpp``) holds its own copy of the
micro-BTB, the BTB with its valid bits, pseudo-LRU trees and region table, the bimodal table, the
return stack with per-block records, the global history ring, the path history, the context map,
the loop-buffer sequencer with its recording, and a mirror of the FTQ. The direction and target predictors (``dv/model/ol_predictors.h``,
``dv/model/ol_predictors.cpp``) add the six tagged tables, the loop table with the per-block loop
records, the corrector array and threshold, and the three indirect tables. The model takes from the
trace only the facts that depend on fetch and decode timing: the cycle and ID of each S1, the
decode redirects, the cycle of each training write, the BTB write offered to the training port in
each cycle, and which updates were dropped at a full queue. Everything else it computes and
compares. The RTL trace does not carry the offered write yet (``btb_offer_*`` in the model's
``Trace``), so the harness leaves it clear and the lookup filter sees only granted writes. The
model cannot see fetch faults, so it accepts the decode redirect of the first replayed block of a
lock whenever it comes. When a run has ``fault_rate`` 0 and no unmapped page, the harness tells the
model that no fault can occur, and the model then refuses that redirect, because every capture is
kept. It always accepts the redirect of a replayed block that was in flight when the capture was
dropped, and requires one for a replayed block whose final length differs from that of its
captured block.

Each training write is applied in the cycle the trace reports it, before the prediction reads of
that cycle. The model keeps one queue per array (the BTB, the bimodal, each tagged table, the
corrector and each indirect table) holding the queued updates that have work on it, in queue order. A
write must belong to the update at the front of its array's queue, and it must change the row,
except in the BTB, where every update ends in a write. A silent completion (``*_silent``) retires
the update at the front of its array's queue, and that update's new row must equal the current
row. When an array has both a silent completion and a write in one cycle, the silent completion
is taken first if the front update is silent, and after the write otherwise.

========================== ======================================================================
Trace event                Checks
========================== ======================================================================
``s1_*``                   S1 does not fire in a flush cycle, in the cycle after a back-end or
                           decode redirect, in a way-miss hold, with 32 blocks in flight or
                           while a flush command holds prediction. The block ID follows the
                           previous one, the start equals the expected next address, and the
                           micro-BTB hit, replay mark, next address, history bits, 256 newest
                           history bits and path history match the model.
``s2_way_hold``            Raised exactly in the first S2 cycle of a block whose predicted BTB
                           way missed while the set held other valid ways, unless a flush of
                           that cycle removes the block.
``final_*``                Every surviving block is final exactly three cycles after its S1, or
                           four after a way miss. The whole prediction, the return-stack pointer
                           and the top value used by its S3 match.
``flush``                  A back-end redirect gives a flush in the same cycle whose cut,
                           ``whole``, next address, history bits, path bits, return-stack
                           operation and ``fencei`` match. An S3 override is raised exactly when
                           the main prediction differs from S1, with the S3 fields, and when the
                           loop buffer locks. A decode redirect is checked against the predecode
                           rules applied to the program image, and one that names a replayed
                           block must be the first of its lock, removed whole and restarted at
                           its own start. No other flush appears.
``retire_*``               Blocks retire oldest first, once each, after their last instruction
                           committed or was cut away, and the oldest block retires within 64
                           cycles of being done.
``upd_commit_*``           Each retired block that needs a write and was not replayed by the
                           loop buffer gives exactly one update, with the slots of its final
                           prediction, the conditional outcomes below its length, the new branch
                           and the prediction metadata.
``upd_decode_*``           Each decode redirect of an unpredicted jump, call or return gives one
                           update with that instruction as the new branch.
``btb_wr_*``               Each write belongs to the oldest queued update that needs the BTB. Its
                           set, way (hit, lowest invalid or pseudo-LRU victim) and merged entry
                           match.
``bim_wr_*``               Each write belongs to the oldest queued update that needs the bimodal
                           table. Its row and both data words match the trained counters.
``final_meta``             The metadata of every final block matches, with the fields listed
                           below. The metadata in ``upd_commit`` and ``upd_decode`` is compared
                           the same way, and so are ``ind_valid``, ``ind_pos`` and
                           ``ind_target``.
``flush`` (S4)             An S4 override is raised exactly when the final prediction differs
                           from S3 in next address, history bits or path bits, ahead of an S3
                           override of the same cycle.
``tage_wr_*``              A training write has the row and line that the front update computes
                           from the current line. An aging write comes only after the aging count
                           has wrapped, its rows rise within a pass of each table, it is not
                           silent, and it equals the current line with both ``u`` fields shifted
                           right by one.
``sc_wr_*``, ``itt_wr_*``  The row and data that the front update computes from the current row.
``*_silent``               Each pulse belongs to the front update of its array, whose new row
                           equals the current row.
``btb_wr_*``, ``itt_wr_*``  No write from cycle d + 2 to d + 513 of a context reclaim, and no S1
(reclaim)                  before d + 514.
``sc_thr``                 Equal to the model's threshold at the start of every cycle.
``loop_spec``              Equal to the speculative count of every valid loop entry at the start
                           of every cycle.
========================== ======================================================================

A mismatch stops the run and prints the cycle, what differed, and the expected and seen values.
A prediction or metadata mismatch names the block ID and start address, and a field list such as
``tage.ctr1.3`` (slot 1, table 3). A training-write mismatch names the block ID and start address
of the update the write belongs to. A flush mismatch also prints the metadata of the blocks in S3
and S4. ``OlModel::set_checks`` turns off the metadata checks (``kCheckMeta``) or the threshold and
loop-count checks (``kCheckPredictorState``), and the harness passes its ``+model_checks`` knob
(the group bits) to it. Every group is on by default.

The metadata fields are compared as follows.

=========================== =====================================================================
Field                       Compared
=========================== =====================================================================
``tage.row``, ``tage.tag``  When ``tage_read`` is set
``tage.hit``, ``ctr``,      Always, for every slot and table, as read whether or not the table
``u``                       hit (zero when not read), because allocation uses ``u`` of tables
                            that missed
``tage_dir``                For valid conditional slots of the final prediction
``loop.idx``, ``slot``,     When ``loop.hit`` is set
``iter``
``sc.row``                  When ``sc.read`` is set
``sc.sc_dir``               For slots with ``sc.used`` set
``itt.row``, ``tag``,       When ``itt.read`` is set
``hit``, ``u``
Every other field           Always
=========================== =====================================================================

Where the specification leaves a detail open, the model takes the readings below.

============================================ ===================================================
Detail                                       Reading
============================================ ===================================================
Invalid slots in a prediction or BTB entry   Only their valid bit is compared
Direction bit of an invalid slot             Not compared
History and path bits past ``hist_cnt`` or   Not compared
without ``path_push``
``ras_push`` without a push                  Not compared in a flush, compared as
                                             ``predict_block`` gives it in a prediction
``next`` of a flush with ``next_from_ras``   Not compared, the next S1 start is checked
                                             against the value the return pops
Update metadata                              Hit index and way only on a hit, bimodal bits as
                                             read in S1 for both slots, zero when not read
Commit update slots                          The slots of the final prediction, unchanged by a
                                             later cut
Target of a decode update for a return       The value the return pops
Slot moved down after a far slot is dropped  Slot 0 in every respect, so it reads and trains
                                             the bimodal entry of slot 0
Restart at the start of a block removed      Read from parcel 1 again when the removed block
whole                                        started inside the previous block's last
                                             instruction
Writes queued when ``CTRL.BTB``,             Dropped when the bit clears, so none is written
``CTRL.TAGE``, ``CTRL.SC`` or                after the bit is set again
``CTRL.ITTAGE`` clears
``CTRL`` bits of the predictor reads         Sampled in the cycle the read is launched (S1
                                             for the bimodal and tagged tables and the BTB, S2
                                             for the loop table, corrector, indirect tables
                                             and the second BTB read of a way miss), and a
                                             result is used at S3 or S4 whatever ``CTRL``
                                             holds by then
Aging count                                  Counted when the update reaches the queue, so the
                                             aging check allows a pass from then on
============================================ ===================================================

The model does not yet check the fetch and prefetch requests, the kill, the decode lanes, the CSR
responses and counters, or the loop buffer. It counts the loop entries that each cycle changes,
which the harness compares with ``LOOP_WRITES`` in ``loop_writes_full``. The harness checks the delivered stream against the
recorded path. The model forms the folded histories from its own history ring when it needs a row
or tag, and checks the ring through the 256 history bits that the trace reports at S1. The aging
pass is checked only for its order and data, because the cycles it takes depend on the waiting
training writes.

Tests
-----

============================= ==================================================== ==========
Test                          Purpose                                              Result
============================= ==================================================== ==========
``test-model``                Model self-test: hand-written event sequences,       Pass
                              planted faults that the model must catch, and
                              hand-worked cases of every predictor
``random``                    Every program on fixed seeds with random timing,     Pass
                              faults, interrupts and context switches, with the
                              context check
``older_redirect``            Older redirect after a younger one with same-cycle   Pass
                              resolutions
``serial_end_of_block``       ``fence.i`` and ``ecall`` ending a block, redirect   Pass
                              in the commit cycle
``consecutive_redirects``     Redirects in consecutive cycles after a wrong path   Pass
                              with calls and returns
``s3_override``               One-cycle fetch hits with overrides of every taken   Pass
                              branch that misses the micro-BTB
``flush_btb``                 BTB flush command with the update queue loaded and   Pass
                              a fill in flight
``throughput``                Short loops at every alignment and straight-line     Pass
                              code (at least 3.5 instructions per cycle)
``fetch_fault_page``          Fetch error at a page boundary inside a block and in Pass
                              a straddling instruction
``interrupt_before_call``     Interrupt before a call, return stack compared after Pass
``context_reclaim``           More contexts than context IDs, so IDs are reclaimed Pass
``reset_mid_traffic``         Reset in mid-traffic, then the program again         Pass
``reset_first_access``        Transfers offered in the first cycle after the sweep Pass
``test-unit-boundary``        Eight back-end redirects on ``ol_bpu``, each with    Pass
                              its flush at r + 1, S1 at r + 2 and first fetch
                              request by r + 3
``test-unit-boundary``,       Commit lanes of a block that a same-cycle redirect   Pass
illegal traffic               removes, and a redirect of a committed
                              instruction, each in a run of its own that must
                              stop first on ``CommitNotRemoved_A`` or
                              ``RedirectNotCommitted_A``. Both runs with
                              assertions off must be rejected
``isolation_user``            The same code trained under one user ASID and run    Pass
                              under another, switched at every ``ecall``, with a
                              return that pops an entry of the old context
``isolation_supervisor``      As ``isolation_user`` in supervisor mode             Pass
``switch_in_flight``          ASID switch with older branches of the old context   Pass
                              unresolved, which train with their own ID
``reclaim_trained``           20 contexts in turn around one home context, so IDs  Pass
                              are reclaimed while the home context stays trained
``machine_context``           Machine mode under changing ASIDs keeps one context  Pass
                              and its training
``loop_trip``                 A 300-iteration loop whose exit only the loop        Known
                              predictor predicts, at most 2 misses after the
                              warmup
``loop_break``                A break taken from inside the block that holds the   Pass
                              loop's closing branch
``sc_reversal``               Random branches with a strong bias, reversed by the  Pass
                              corrector at S4
``s4_meets_redirect``         S4 overrides in the cycle of a decode redirect and   Pass
                              of an older back-end redirect
``indirect_dispatch``         Interpreter dispatch through twelve targets, with    Pass
                              indirect-table hits and the BTB fallback
``tage_aging``                Random branches with at least 1,024 tagged-table     Pass
                              writes. The run makes no aging write, so the aging
                              pass is tested on agefill and by
                              ``test-unit-update`` below
``tage_flush_aging``          A ``TAGE`` flush right after an aging write, twice,  Known
                              so that the flush ends a running aging pass
``tage_aging`` on agefill     Branches that only the 256-bit tagged table          Pass
                              predicts, in more contexts than it holds, with at
                              least 500 aging writes
``tage_flush_aging`` on       As ``tage_flush_aging`` above, on agefill            Pass
agefill
``test-unit-update``, aging   Four aging passes started from reset with every      Pass
flush phase                   tagged entry useful, each ended by a discard and a
                              256-row sweep of the tagged tables after 20 to 100
                              aging writes (59, 28, 71 and 37, with 2,967 to
                              3,010 rows left). The phase fails unless the pass
                              ran and had rows left at the flush, and unless no
                              tagged-table row is written after it and every
                              entry reads as swept
``callret_s4``                Indirect call and return in one 32-byte window with  Pass
                              S4 overrides of the call target
``near_return``               Returns within two blocks of their call, and a       Pass
                              return straight into a return, all from the
                              micro-BTB, with no S3 override after the warmup
``loop_meets_decode``         S3 overrides from a loop direction in the cycle of   Pass
                              a decode redirect, at least 20, with fixed and
                              random timing
``loop_clear_retire``         Loop trainings at retire lost to a ``LOOP`` flush    Pass
                              in their cycle, at least 20
``decode_last_parcel``        A partial-tag false hit that predicts a 16-bit jump  Pass
                              at parcel 15 of a block whose parcel 15 starts a
                              32-bit instruction, cut there by predecode rule 4
``btb_same_set``              Two functions of one 512 KiB region whose entry      Pass
                              blocks share BTB set 282, called in turn, with no
                              decode redirect of a block that hit the micro-BTB
                              or BTB after the warmup
``indirect_correct``          An indirect jump to three targets in turn, which     Pass
                              the indirect tables predict, with no commit update
                              after the warmup that gives it a new branch
``loop_writes_full``          ``LOOP_WRITES`` against the model's count of         Pass
                              changed loop entries, with at least 5 cycles that
                              change all 32, from aging with a full table and
                              from ``LOOP`` flushes while every entry is valid
``ctrl_at_lock``              ``CTRL`` writes of 0x3FE accepted in the S3 cycle    Pass
                              in which the loop buffer locks, at least 3, with
                              assertions on
``loop_restore_retire``       A flush that drops every younger record of a loop    Pass
                              entry in the cycle in which its older record
                              retires, with ``CTRL.LOOP`` set and clear
``count_clear``               40 ``COUNT_CLEAR`` writes 254 to 260 cycles apart,   Pass
                              so that some meet the carry of ``CYCLES`` into its
                              high part, each followed by reads of ``CYCLES``
                              and ``COMMIT_INSNS``
``perf``, ``perf_ipc``        Accuracy, return targets, update drops and           Pass
                              throughput figures, array reads per retired
                              instruction and BTB reads per block
``lpbuf_older_exit``          A loop-buffer exit while a random branch before the  Pass
                              loop is unresolved, whose redirect removes the
                              replay and the exit
``lpbuf_trip_exit``           Exits at the trip count of two fixed-point loops,    Pass
                              at most 2 conditional misses after the warmup
``lpbuf_mid_redirect``        Interrupts that name a replayed block while locked,  Pass
                              on the full qmac (on qmac_short: Known)
``lpbuf_back_to_back``        A second loop locked right after the first exits     Pass
``lpbuf_fencei``              ``fence.i`` redirects that remove replayed blocks,   Pass
                              on fencelock (on lpfence: Known)
``lpbuf_reset``               Reset while locked, then locks again after the sweep Pass
``lpbuf_off``                 No block replayed while ``CTRL.LPBUF`` is clear      Pass
``lpbuf_flush_end``           ``FLUSH`` writes naming other structures end the     Pass
                              lock
``lpbuf_ctrl_end``            ``CTRL`` writes that clear an enable end the lock,   Pass
                              and ``FILTER`` and ``WAYPRED`` leave it
``lpbuf_loop_end``            A ``LOOP`` flush and a ``CTRL.LOOP`` clear end the   Pass
                              lock, at least twice each, on the full lockloop
``lpbuf_loop_override``       ``CTRL.LOOP`` cleared for three cycles at a random   Pass
                              point of a served replay, so that replayed blocks
                              reach S3 with the bit clear and are overridden, on
                              qmac_short (on lockloop_short: Known)
``lpbuf_closing_s2``          ``CTRL.LOOP``, or ``CTRL.RAS``, cleared for three    Pass
                              cycles in the S2 cycle of a replayed closing block,
                              at least 10 times, and on qmac_short at least 5
                              times with a replayed block already at S1 (on
                              qmac_short, seed 1: Known)
``lpbuf_flush_waiting``       ``LPBUF`` flushes while decode is held and at least  Pass
                              8 replayed blocks wait in the FTQ, each of which
                              decode must then redirect
``lpbuf_straddle_cut``        Interrupts before the 32-bit instruction at parcel   Pass
                              15 of a replayed block, at least 5, on a two-block
                              loop whose first block ends inside it
``random`` on qmac_short      At least one decode redirect that removes, in its    Pass
                              S3 cycle, a block that closed an earlier lock, on
                              seed 3 (on seed 1: Known)
``throughput`` on lockloop    At least 10,000 instructions delivered from the      Pass
                              loop buffer
``throughput`` on tenloop     A loop of a 16-parcel block of nine instructions     Pass
                              and a block of its 16-bit closing branch, fetch
                              latency 2, at least 3.5 instructions per cycle
                              with ``CTRL.LPBUF`` clear and, with it set, while
                              the loop buffer delivers
``lpbuf_body``                Loops of 33, 63 and 64 32-bit instructions (66,      Pass
                              126 and 128 parcels in five, eight and eight
                              blocks), at least 20 served locks and 30,000
                              instructions from the loop buffer
``filter_equiv``              Every program with ``CTRL.FILTER`` set and clear,    Pass
                              with way prediction off and on, the same stream,
                              misses, S1 cycles and training writes
============================= ==================================================== ==========

``btb_same_set`` runs ``sameset``, whose two functions start at 0x83ABE0 and 0x87E5C6. Their
entry blocks share a set, and their tags differ only through address bits 10 to 18. The warmup is
4,000 committed instructions, and the back end makes no wrong-path misprediction, so no redirect
lands inside a function. A decode redirect counts against the test only when its block hit the
micro-BTB or BTB, because a block that missed is cold code, such as the wrong path after the last
``ecall``. ``indirect_correct`` runs ``ijump``, whose jump goes to its targets in the order 0, 1,
2, which the global and path histories tell apart, and it fails on any commit update after the
warmup of 4,000 instructions with an indirect jump or call as its new branch.

``loop_writes_full`` runs ``loopfill``, 48 branches on random bits, each in a block of its own, so
the loop predictor allocates often and fills its table. The model counts, in each cycle, the loop
entries whose contents differ at the end of the cycle from the start, and the harness compares
``LOOP_WRITES`` with that count as it does the other counters. No other test compares
``LOOP_WRITES``. When the model holds 32 valid entries, the harness writes ``FLUSH`` with bit 4,
three times at least 2,000 cycles apart. A run needs at least 5 cycles that change all 32 entries
(``min_loop_full_changes``) and 2 such flushes (``min_loop_full_flushes``). Seed 1 gives 175 of
those cycles.

``ctrl_at_lock`` runs ``lockctrl``, a loop of two blocks with a trip count of 40. When the model
has armed a capture and the trace shows S1 firing the block with the armed start, the harness
offers a ``CTRL`` write of 0x3FE in the next cycle, which is that block's S3 cycle. A loop of one
block locks a cycle before such a write can be offered, so the program uses two. The write counts
when the model took the lock in the cycle the write was accepted, and ``CTRL`` is set back to
0x3FF 16 cycles later. A run needs 3 such writes (``min_ctrl_at_lock``), and seed 1 places 57.
The results of these four tests come from ``make test-top-directed``.

``loop_restore_retire`` runs ``looprestore``, a loop of one block per iteration, so every block in
flight holds a record of one loop entry. In the cycle after the last instruction of a block
commits, the back end interrupts the oldest instruction with a probability of 30%
(``irq_after_block``). The commit takes effect in the next cycle and the block retires in the
cycle after that, which is the cycle in which the interrupt is processed, so its flush and the
retire fall in one cycle. The harness clears ``CTRL.LOOP`` for 60 of every 460 cycles
(``loop_off_every``, ``loop_off_for``), so some records made with the bit set retire while it is
clear. The loop buffer is off (``CTRL`` 0x37F), because a lock that meets a ``CTRL.LOOP`` clear
is the subject of ``lpbuf_loop_override``.

The harness follows the loop record of every final block through the trace and counts a restore
when, in one cycle, the oldest block retires with a record of entry e and the flush drops every
younger record of e. A restore within two cycles of a ``CTRL`` write is not counted. For the first
three restores of each kind the log prints the count after the retiring block and the speculative
count of the next cycle, which the model compares in every cycle. A run needs at least 20
restores with ``CTRL.LOOP`` set and 5 with it clear (``min_restores_at_retire_set``,
``min_restores_at_retire_clear``). Seed 1 gives 394 and 54 and seed 2 gives 414 and 51. With the
bit clear the restored count is the committed count, which the retire left untrained, in every
restore of both seeds. A ``CTRL.LOOP`` clear accepted in the S2 cycle of a block leaves that
block's loop direction, because the bit is sampled when the search is launched. Seed 1 with
``+irq_after_block=0`` meets such a write in the S2 cycle of block 21, which keeps loop ``used``
in its final metadata, and the model agrees with the design through that run.

``near_return`` runs leafret with fetch hitting in two cycles, decode always ready and ``CTRL``
0x3FF. Each pass calls two leaf functions of one block in turn with ``JAL x1``, then a chain three
deep whose return points each hold a return. S1 therefore predicts a leaf's return while its call
is in S2, and the third return of the chain while the two returns before it are in S2 and S3, so
S1 reads the value two below the top. After a warmup of 4,000 instructions no S3 override is
allowed (``max_s3_overrides_warm``). The model counts the S1 returns whose top comes from an
operation still pending in S2 or S3, and a run needs 1,000 of them and 200 with two pops pending
(``min_s1_returns_pending``, ``min_s1_returns_two_pops``), so a run in which S1 never meets the
case fails.

The same-cycle paths that cross block boundaries (Physical design, Boundary timing) are
exercised only when the events at their two ends meet in one cycle. Every run prints a
``boundary meetings`` line with the counts below, and a test can require each one with the knob
named. The model counts the events whose state it holds, and the harness counts those that only
the ports show. Predecode takes a block at a cycle that no port shows, so the harness counts a
flush in the first cycle in which predecode could take the next block. That is the oldest block
in flight that was not ready before, where a block is ready from the cycle after it became final
and, unless it is replayed, after its response was taken.

=================================== ===================================================== =====
Meeting                             Counted when                                          Knob
=================================== ===================================================== =====
S3 override from a loop direction   The S3 prediction differs from S1 and a confident     (1)
with a redirect                     loop entry gave its direction, in the cycle of a
                                    back-end or decode redirect
Flush at a take                     An override or a redirect in the cycle predecode      (2)
                                    could take a block, a captured or a replayed one
Loop training with a lookup         A retire changes a loop entry in more than its age    (3)
                                    in the cycle in which S2 searches it or S3 reads it
Loop training with a replacement    The change allocates or invalidates such an entry,    (3)
                                    or allocates the key that S2 searches
Loop training with a flush          A flush of the same cycle removes or rewrites a       (3)
                                    record of the entry
Loop training with a record         S3 writes a record of the entry in the same cycle     (3)
Loop training with a clear          A ``LOOP`` flush clears the table in the same cycle   (3)
=================================== ===================================================== =====

The knobs are (1) ``min_s3_loop_with_backend`` and ``min_s3_loop_with_decode``, (2)
``min_override_at_take``, ``min_redirect_at_take``, ``min_flush_at_capture`` and
``min_flush_at_replay``, and (3) ``min_loop_train_lookup``, ``min_loop_train_replace``,
``min_loop_train_flush``, ``min_loop_train_record`` and ``min_loop_train_clear``. The totals over
every case of ``make test-top`` and ``make test-top-directed`` are these, before and after the
two tests below were added:

=============================================== ============ ============
Meeting                                         Before       After
=============================================== ============ ============
S3 loop override with a back-end redirect       431          435
S3 loop override with a decode redirect         9            651
Override at a take (captured, replayed)         150,302      160,246
                                                (287, 10,287) (526, 11,275)
Redirect at a take (captured, replayed)         71,726       74,957
                                                (693, 13,985) (885, 13,988)
Loop training with a lookup                     1,274,404    1,277,697
Loop training with a replacement                2,320        2,583
Loop training with a flush                      9,060        9,275
Loop training with a record                     1,073,736    1,076,481
Loop training with a clear                      2            54
=============================================== ============ ============

``loop_meets_decode`` runs jumploop, whose six functions start with a jump in one BTB set, so
called in turn they keep evicting one another and predecode redirects most of the jumps. The
prediction has meanwhile run on past the jump into a counted loop placed right behind it, and
the loop of function d exits after d iterations, so the S3 override at its exit comes at a
different distance behind the jump in each function. The test runs with fetch hitting in one
cycle, where seeds 1 to 3 each give 494 such overrides in the cycle of the decode redirect, and
as ``random`` on seed 2, which gives 148. Both need 20. ``loop_clear_retire`` runs randtrip, a
one-block loop whose trip counts of 1 to 32 are drawn at random, so the tagged tables miss many
exits and the loop entry is allocated again soon after each clear. The harness writes ``FLUSH``
with bit 4 every 200 cycles while four blocks in flight hold loop records
(``loop_flush_every``), with fetch, decode and commit at full rate, and seed 1 gives 52 trainings
lost to the clear of their cycle, where the test needs 20. The three cases take 16 s, 27 s and
13 s.

The results are those of ``make test`` on the current sources. Six cases are listed as known
issues, each in ``KNOWN_ISSUE_CASES`` of ``dv/tb/top.mk`` with the problem lines that its run must
end with, where ``*`` stands for the figure the run reached, so an entry names the minimum that is
missed and its threshold. ``dv/tb/run_cases.sh`` reports such a case as known only when the
harness exits with a FAIL verdict after a complete run and prints exactly those problems, so every
model, stream and assertion check of the run still counts. A run stopped by a check, a crash, a
simulator message or any other problem fails the target. A listed case that passes is reported as
such, and its entry and README line must then be removed.

``loop_trip`` on ``loopexit_short`` runs one loop branch with two trip counts in turn, which the
specified loop predictor cannot follow. ``lpbuf_mid_redirect`` on ``qmac_short`` sees no back-end
redirect of a replayed block while a served lock holds, where it needs 5, because the short run
gives too few interrupts while a served lock holds. Since a closing block is not eligible while a
back-end redirect is pending, ``lpbuf_fencei`` on ``lpfence`` sees no ``fence.i`` over a served
replay, because each of its ``fence.i`` instructions follows a mispredicted branch of its own
block. The same two tests pass on the full qmac and on fencelock. ``random`` on ``qmac_short``
with ``+min_decode_over_closing=1`` needs a decode redirect that removes a block that closed an
earlier lock, in that block's S3 cycle. The event comes from the random timing of interrupts and
redirects, and the test does not place it. Seed 1 sees it, and seed 3 does not.

``lpbuf_loop_override`` agrees with the model through the whole run on lockloop_short, seed 1,
and overrides 14 replayed blocks, but no replayed block is decode-redirected where the test needs
one. The loop of lockloop closes at parcels 14 and 15 of a full block, so an override that
reverses the closing branch leaves the block's length, and the replayed block is still served.
On qmac_short, seed 1, the ``CTRL`` write 0x3EF was once accepted in cycle 11617, the S2 cycle of
replayed block 29. Block 29 kept its loop direction and armed the sequencer at S3, and block 30,
which S1 had already fired from the lock, reached S3 while the capture recorded, so the assertion
``ReplayMarkAlone_A`` of ``ol_ftq`` failed in cycle 11619. Since a replayed block never arms the
sequencer (Loop buffer section of the microarchitecture specification), the case passes.

``lpbuf_closing_s2`` places such a write on purpose. The harness knows the closing block of the
lock from the replayed blocks at S1, and queues the write in the cycle in which the closing block
is due at S1, that is, after the block before it has fired and while the FTQ has a free entry.
The write clears ``CTRL.LOOP`` (``CTRL.RAS`` with ``+lpbuf_end_bit=6``) for three cycles, after 1
to 12 replayed blocks of a lock. With ``CTRL.RAS`` cleared, the replayed block behind the closing
block keeps its loop direction and comes back to the armed closing slot, so a capture armed by the
replayed closing block would lock on it. A run needs at least 10 such writes, and on qmac_short at
least 5 with a replayed block at S1 in the write cycle (``min_lpbuf_closing_s2``,
``min_lpbuf_closing_s2_behind``). ``make test-top-directed`` gives 52 (2 with a replayed block
behind) on qmac_short, seed 1, 229 (21) on qmac_short, seed 2, with ``CTRL.RAS``, and 80 (1) on
lockloop_short, seed 1, whose FTQ stays full while it replays, so S1 fires only after a retire and
seldom right behind the closing block. The count with a replayed block behind depends on timing.
On qmac_short it is 3 to 9 over seeds 3 to 6, so seed 1, with 2, is a known issue. With the design and the model from before the rule, the two qmac_short runs stop on
``ReplayMarkAlone_A`` in cycles 5802 and 4652.

``tage_flush_aging`` on aging_short fails because no aging write is made, neither there nor on
the full aging (3,453,457 cycles), so the aging count never wraps in these runs. Its random
outcomes leave no tagged entry useful for long, so an allocation always finds a table with ``u``
at 0. The flush of a running pass is also tested in ``test-unit-update``. The ``perf`` figures are
in the Measured results document.

agefill is written to make allocations fail. Each round branches on four random bits, pushes 132
history bits that never change, and branches on the same four bits again. Each copy finds its
source between 128 and 256 history bits back, so only the 256-bit table can predict it, and an
entry there that predicts it while the shorter tables guess wrong becomes useful. Its contexts
(the four bits of the round and the copies of the last round) number 256 per copy, 1,024 in all,
which overfill the table, so a copy that misses often finds a useful entry in its row and the
aging count grows. On agefill_short (6,000 rounds) ``tage_aging`` makes 1,267 aging writes in
1,997,271 cycles, and ``tage_flush_aging`` flushes the tagged tables two cycles after an aging
write in cycles 856,603 and 1,714,861. They are the longest directed cases. In one run
of ``test-top-directed`` with ``JOBS=2`` (744 s) they took 401 s and 392 s.

Loop buffer and lookup filtering
--------------------------------

The harness follows the loop buffer through the trace. A block whose S1 reports ``s1_replay`` is
a replayed block, and the first replayed block after any other S1 or a flush starts a lock. When
S1 then fires a block that is not replayed with no flush in between, the lock ended at the trip
count. The harness fails a run that sends a fetch request for a replayed block, and it counts
every instruction that decode takes from a replayed block, which ``LPBUF_INSNS`` must equal. A run
with ``CTRL.LPBUF`` clear must replay no block, and a run with ``CTRL.WAYPRED`` clear must report
no way miss (``s2_way_hold``). Each
``lpbuf_*`` test needs a minimum number of locks and of its own event, so a run in which the loop
buffer never locks fails.

``lpbuf_body`` runs the short variants of lpbody33, lpbody63 and lpbody64, each of which calls a
loop of 32-bit instructions 30 times with a trip count of 60. The loop starts a block and its only
branch closes it, so the 64-instruction body fills the 128 parcels of the loop-buffer storage
exactly.

=========================== ==================================================================
Event                       Counted when
=========================== ==================================================================
Lock                        The first replayed S1 after a flush or a block that was not
                            replayed
Exit at the trip count      A block that is not replayed follows a replayed one at S1
Exit over an older branch   A back-end redirect names a block that was not replayed and
                            removes replayed blocks and the exit block after them
Redirect inside a replay    A back-end redirect names a replayed block while locked
Back-to-back loops          A lock on another loop after an exit at the trip count, with no
                            back-end redirect in between
``fence.i`` over a replay   A ``fence.i`` flush while locked or removing replayed blocks
Override of a replayed      An S3 or S4 override names a replayed block
block
Flush over waiting replays  A ``FLUSH`` write naming ``LPBUF`` is accepted with at least 8
                            replayed blocks in flight
Decode redirect over a      A decode redirect removes, two cycles after its S1, a block whose
closing block               start is that of a block whose S3 override took an earlier lock
Reset while locked          ``reset_in_replay`` asserts reset while locked, after that many
                            replayed blocks
Clear at a replayed closing A ``CTRL`` write that clears one of bits 0 to 7 is accepted in the
block                       cycle after S1 fired a replayed closing block, and no flush comes
                            in that cycle. It counts as one with a replayed block behind when
                            S1 fires a replayed block in that cycle
=========================== ==================================================================

``make test-filter`` runs every program as two pairs on the same seed, with ``CTRL`` at 0x1FF and
0x0FF (way prediction off) and at 0x3FF and 0x2FF (way prediction on), so only ``FILTER`` differs
within a pair. The timing knobs are fixed (no fetch misses, decode always ready, fixed execution
and resolution latencies, no wrong-path mispredictions, interrupts or faults), so the harness
draws the same outcomes in both runs. The two runs of a pair must deliver the same stream,
wrong-path lanes included, commit every instruction with the same predicted taken bit and target,
and give the same misses, way-miss holds, S1 cycles, training writes with their cycles, and every
counter except the ``*_READS`` counters. The target prints the read totals of both runs per
program. A program whose pairs differ as a known issue is listed in ``FILTER_KNOWN_ISSUES`` of
``dv/tb/top.mk`` with every field in which they differ, and a pair that differs in any other set
of fields fails. No program is listed.

``make perf`` measures the targets below. A target that is not met is printed as not met, and
fails the target only with ``PERF_STRICT=1``.

================================================ ==========================================
Target                                           Measurement
================================================ ==========================================
Array reads per retired instruction at least 30% Sum of the ``*_READS`` counters over
lower on the fixed-point loop kernels, at the    ``COMMIT_INSNS`` on ``fir`` and ``qmac``,
same conditional misses after the warmup         ``CTRL`` 0x27F against 0x3FF
3.5 instructions per cycle to decode             ``perf_ipc`` on ``straight``, on
                                                 ``shortloop`` away from redirects, and on
                                                 ``lockloop`` and ``tenloop`` away from
                                                 redirects and while the loop buffer delivers
3.5 instructions per cycle to decode on loops    ``perf_ipc`` on ``ubtbloop`` and ``tenloop``
resident in the micro-BTB                        over the whole run after the warmup,
                                                 ``CTRL`` 0x37F
BTB reads per block lower with way prediction    ``BTB_READS`` over the predicted blocks on
                                                 ``straight`` and ``dense``, ``CTRL`` 0x3FF
                                                 against 0x1FF
================================================ ==========================================

For every program, ``make perf`` also lists the ten conditional branches with the most misses
after the warmup in its run at ``CTRL`` 0x3FF, or in its one run for ``ubtbloop``. Each line
gives the address, the misses, their share of the program's misses, the executions and the
function and source line that ``addr2line`` reads from the ELF. The programs are compiled with
``-g`` for this, which leaves their code unchanged.

``ubtbloop`` runs eight loops of 4 to 8 instructions, starting at different parcels, 120 times
over. The program has 28 block starts that hold a branch, so its loops stay in the micro-BTB, and
after a few passes the loop predictor predicts every exit. It runs with the loop buffer off, and
its rate counts the correct-path instructions delivered from the cycle in which the 50,000th
instruction commits to the last delivery. Its short variant is one of the random programs.

``tenloop`` calls one loop 200 times with a trip count of 274, and its short variant, which
``throughput`` runs, calls it 40 times. The loop head starts a block of 16 parcels that holds seven
32-bit and two 16-bit instructions, and the next block holds only the 16-bit branch that closes the
loop, so decode is fed at 3.5 instructions per cycle only when predecode takes instructions from
more than one block in a cycle. Both of its runs fetch with a latency of 2 cycles
(``+hit_latency=2``). At ``CTRL`` 0x3FF the loop predictor learns the trip count and the loop
buffer locks the loop on every call after the first few.

Accuracy bound
--------------

``make perf-bound`` runs outside CI. It prints the conditional accuracy after the warmup of the
last ``make perf`` beside a trace-driven run of the same programs (``dv/model/ol_bound.cpp``), so
you run ``make perf`` first. The run walks the committed path, which is the same for every seed,
block by block. Blocks are formed as a warm BTB of unlimited size would form them, with the slot
merge rules of the microarchitecture specification, and a block ends at its first taken or
mispredicted branch. Each block is predicted with the model's TAGE pick, loop predictor and
corrector rules and trained at once, so no training is delayed, dropped or filtered. The history
receives the bits that the design's flush would leave.

============== ===================================================================================
Configuration  Sizes
============== ===================================================================================
``design``     The design's tables and hashes. The rows and tags of the first 20,000 blocks are
               checked against the model's hash functions.
``ideal``      Six tagged tables of 64K entries (32K rows of two slots) with 16-bit tags and
               histories of 8, 19, 46, 111, 266 and 640 bits, a bimodal of 64K blocks with its own
               hysteresis, a corrector of 64K rows, and the 32-entry loop predictor
============== ===================================================================================

``BOUND_CONFIGS`` names other configurations as a base followed by modifiers, for example
``make perf-bound BOUND_CONFIGS="design design+alloc=2"``. The modifiers are ``delay=N`` (train
N blocks after the prediction), ``rows=N`` (2^N rows per table), ``tags=N``, ``hist=N``
(geometric histories from 8 to N bits), ``designtags``, ``designhist``, ``nosc``, ``noloop``,
``scthr=N`` (a fixed corrector threshold), ``alt=N`` (N adaptive use-alt-on-new counters in place
of the fixed rule), ``path`` (path history in the row hash), ``tagskew`` (tag folds apart from the
row fold), ``alloc=N`` (up to N entries allocated on a misprediction) and ``aging=N``. After the
table the target lists, for each program below 98%, the ten branches with the most misses in
``make perf`` with their misses in each configuration.

The last run gave the figures below (conditional accuracy after the warmup, misses in brackets).
At the design's sizes the trace-driven run is within 0.1 point of ``make perf`` on tree, sort, hash
and interp. It predicts dense 1.8 points and loops 0.4 points worse than the design. Both depend
on which table each misprediction allocates in: with two allocations per misprediction
(``design+alloc=2``) the run gives 99.82% on dense and 99.86% on loops. The ``ideal`` figure is
therefore no upper bound for these two programs.

=========== ================= ================= =================
Program     ``make perf``     ``design``        ``ideal``
=========== ================= ================= =================
shortloop   95.36% (152)      96.88% (102)      96.88% (102)
lockloop    99.99% (1)        99.99% (1)        99.99% (1)
interp      98.51% (225)      98.53% (222)      98.51% (225)
tree        83.70% (6,134)    83.62% (6,161)    84.03% (6,010)
sort        83.28% (8,796)    83.21% (8,832)    83.81% (8,518)
fir         99.45% (133)      99.56% (107)      99.59% (99)
hash        92.01% (3,062)    92.04% (3,050)    92.02% (3,058)
loops       99.83% (48)       99.44% (158)      99.86% (40)
recurse     99.98% (1)        99.98% (1)        99.98% (1)
dense       97.45% (333)      95.61% (574)      95.30% (615)
straddle    99.90% (1)        99.90% (1)        99.90% (1)
qmac        100.00% (1)       100.00% (1)       100.00% (1)
=========== ================= ================= =================

Loop buffer sequencer testbench
-------------------------------

The sequencer in ``ol_pred`` (``ol_pred_lpbuf``) has a directed testbench
(``dv/unit/lpbuf/tb_pred_lpbuf.sv``, ``make test-unit-lpbuf``). It presents blocks at S3 as the
pipeline would, answers a lock request with its own S3 override, fires S1 and compares the lock
request, the capture marks and every replayed prediction with values worked out by hand from the
Loop buffer section of the microarchitecture specification.

=============================================== ===============================================
Case                                            Expected
=============================================== ===============================================
Two-block loop, count 3 after the lock, trip 6  Lock on the second closing block, then A and B
                                                replayed three times, A once more, and B
                                                predicted by the arrays
Lock with the count already at the trip count   A replayed once, no closing block replayed
Not-taken conditional in the body               Never arms
Body of 66 parcels in five blocks (33 32-bit   Captured and locked in the second round, first
instructions), or of 128 parcels in eight       block replayed
blocks
Body of 129 parcels in eight blocks (32-bit     Never arms
closing branch at parcel 15), or of nine blocks
Back-end flush during a capture                 Idle, the next closing block arms again after
                                                the named block retires
Back-end redirect pending                       Never arms until the named block retires,
                                                including in its retire cycle, then locks
Second back-end redirect before the first       Still waits after the first block and an ID
block retires                                   with the second's index in the other wrap
                                                retire, and locks after the second retires
Reset with a back-end redirect pending          Locks with no retire
S3 override of a replayed block                 Lock ends
``CTRL.LPBUF`` clear                            Never arms
Taken on the exit of an entry that continues    Not a closing branch
on not taken
``CTRL`` write clearing ``UBTB`` accepted in    Lock requested, then idle with no replay
the cycle of the lock
``CTRL`` write clearing ``LOOP`` or ``TAGE``    Lock ends, the replayed closing block does not
in the S2 cycle of a replayed closing block     arm and the replayed block behind it is not
                                                captured. With ``TAGE`` cleared the closing
                                                block fired after the lock arms and locks again
=============================================== ===============================================

The top-level loop buffer runs compare every replay with the model. The harness summary gives the
blocks replayed and the runs of them.

Loop predictor and corrector testbench
--------------------------------------

``ol_sc_loop`` has a testbench of its own (``dv/unit/sc_loop/tb_sc_loop.sv``), because its
records and speculative counts are hard to reach from programs. Its model is written from the
Loop predictor and Statistical corrector sections of the microarchitecture specification. It
keeps one record per block in flight and finds every speculative count by the definition, as the
youngest surviving record or else the committed count. The design keeps the counts in registers.

The stimulus is a synthetic program of block starts with one or two slots. Each start has a loop
with its own trip count and continue direction, and its other conditional slots are random.
Blocks enter S2 and pass S3 and S4 in order, and S3 predicts with the loop direction when the
model's entry is confident. Random S3 and S4 overrides change the prediction. A block's outcomes
are fixed when it becomes final, and a mispredicted block is redirected at its first wrong slot
before it retires. Random traps cut a block before an instruction, or remove it whole at offset
0, and random redirects name a taken branch that no slot holds. The oldest block retires with
its commit update, and its corrector metadata is random. The corrector port sees random
prediction reads and held training requests, many of them to the row being read. Sweeps follow
every reset, and some runs add corrector flushes, sweeps of other structures, enable changes and
``LOOP`` flushes with S2 to S4 empty. Every run resets the unit once in mid-traffic, and the
first cycle after each reset makes a loop lookup.

A directed run comes first. It retires a cold loop branch eight times taken while TAGE predicts
it not taken, so every miss allocates an entry whose ``dir`` is not taken. The next outcome is
an exit after zero iterations, which must invalidate the entry, and no entry may ever gain
confidence.

Every cycle the testbench compares ``loop_rsp_o``, all 32 ``loop_spec_o`` counts, the loop table,
the threshold, the corrector read data with ``rdata_valid`` and ``rdata_row``, the grant, the write
trace and every event output with the model.

================== ========================================================= ======
Run                Emphasis                                                  Result
================== ========================================================= ======
cold loop branch   Entry allocated with the wrong ``dir`` and invalidated    Pass
few loops          Six starts, confident loops and exit predictions          Pass
override storm     One S3 or S4 override in four cycles, corrector flushes   Pass
table pressure     64 starts, replacement and age decrements                 Pass
long loops         A confident loop that passes 1,023 iterations and is      Pass
                   invalidated, read at S3 after its invalidation
enables and clears ``CTRL.LOOP`` and ``CTRL.SC`` changes, ``LOOP`` flushes   Pass
full queue         32 blocks in flight most of the time                      Pass
================== ========================================================= ======

You run it with ``make test-unit-sc-loop``. Each run prints its checks, errors and event counts,
and the first mismatches with the expected and seen values.

Prediction stage S2 testbench
-----------------------------

``dv/unit/pred_s2`` drives ``ol_pred_s2`` alone with directed blocks, because way misses with
flushes in the same cycle are rare at the top level. Its expected values come from Lookup
filtering and way prediction in the microarchitecture specification.

===================== ==========================================================================
Sequence              Checks
===================== ==========================================================================
plain                 BTB description at S3, loop and corrector launches, no indirect launch
way miss              Second S2 cycle, launches only in it, no block into S3, direction of the
                      S1 read kept while the direction input changes
way miss flushed      A flush in the first cycle removes the block and its launches
filtered              Micro-BTB description, set and way at S3, pseudo-LRU touch, filter off
fill                  BTB writes to the set and region writes from S1 to the cycle before S3
                      stop the fill, later writes and other sets do not
===================== ==========================================================================

You run it with ``make test-unit-pred-s2``. The micro-BTB inclusion rules and the touch port of
``ol_btb`` are checked in ``make test-unit-ctx``.
BTB testbench
-------------

``ol_btb`` has a testbench of its own (``dv/unit/btb/tb_btb.sv``) for way prediction, whose
second reads, holds and joined rows are rare at the top level. Its model is written from the BTB,
Training ports and Lookup filtering and way prediction sections of the microarchitecture
specification. It keeps the array contents, the valid bits and the pseudo-LRU trees, and the
block in S2 with the data each of its reads returned.

The stimulus uses eight sets, four in each half, with six block starts each, so ways are
replaced and blocks miss the predicted way. One read in ten is of a random start, most often in
an empty set. The testbench never fires S1 while it expects a hold, and it ends one way miss in
five with ``hold_cancel_i``. Training requests are reads and writes of the pool sets, often of the
set that S1 reads or that a held block reads again, with allocations to free ways and to the tree
victim. Every set is written once before the runs, so that unread macros hold stale rows.

Every cycle the testbench compares ``rsp_o``, ``way_hold_o``, the grant, ``read_count_o``, the
way macros enabled for a read, the write trace and the returned row (``rdata_valid``, ``rdata_set``, ``rvalid`` and every valid way)
with the model, and after every cycle it compares the valid bits and trees of all 512 sets. It
fails when any of its listed cases, such as a read of the lowest valid way, a hit in a second
read or a write into a second read, was never reached. After the runs it checks that 1,000 random
pairs of different block starts in one set and one 4 MiB region (bits 38 to 22 equal), and the
byte addresses 0x87E5C6 and 0x83ABE0, have different tags.

======================= ========================================================= ======
Run                     Emphasis                                                  Result
======================= ========================================================= ======
way prediction off      Every way read, the behaviour without ``CTRL.WAYPRED``    Pass
way prediction on       Predicted-way reads, way misses and second reads          Pass
way prediction toggled  ``waypred_i`` random in every cycle                       Pass
writes to the read set  Training writes into first and second reads               Pass
sparse sets             Reads of empty sets, allocations, clears                  Pass
clears and resets       BTB clears and resets in mid-traffic, a read in the       Pass
                        first cycle after each reset
context sweeps          Ways of context IDs 1 and 0 swept out in turn, so the     Pass
                        most recently used way can be invalid
======================= ========================================================= ======

You run it with ``make test-unit-btb``. It prints each run, its errors and the count of every
case it reached.

Indirect-table testbench
------------------------

``ol_ittage`` has a testbench of its own (``dv/unit/ittage/tb_ittage.sv``), because the contents
of swept entries reach the top level only through rare training orders. Its model of the three
tables is written from the Indirect predictor, Training ports and Flush commands and contexts
sections of the microarchitecture specification. A full sweep (reset or ``FLUSH``) writes every
entry 0, and a context sweep clears the valid bit of every entry that carries the reclaimed ID
and keeps its other fields. The testbench drives sweeps as ``ol_ctl`` does, one row per cycle for
a full sweep and a read and a write cycle per row for a context sweep, with ``mask.btb`` also set.

Every cycle it compares the grant of each training port, the write trace, ``read_count_o`` and
``write_count_o``, and in the next cycle ``rdata_valid``, ``rdata_row`` and ``rdata`` of each table
and the S3 result (``hit``, ``target`` and the metadata) with the model. Rows and tags of prediction
reads come from ``itt_row_of`` and ``itt_tag_of`` of the package, which the specification names.
Training requests often name the row that prediction reads, so same-row writes merge with the read.
Each run starts from reset, fills every row with random entries (some of them invalid with other
fields set), runs traffic with flushes, context sweeps, other sweeps and resets among it, and ends
with a context sweep and a flush, each followed by a read of every row. A run fails when it saw no
hit, no merged write, no entry cleared by a context sweep, or no invalid entry read back with its
other fields.

======================= ========================================================= ======
Run                     Emphasis                                                  Result
======================= ========================================================= ======
mixed                   Prediction reads, training reads and writes               Pass
same-row writes         Writes merged with the prediction read of their row       Pass
sweeps                  Flushes, context sweeps and sweeps of other structures    Pass
filtered reads          Filtered reads with ``CTRL.FILTER`` set and clear         Pass
resets and enables      Resets in mid-traffic, ``CTRL.ITTAGE`` cleared            Pass
======================= ========================================================= ======

You run it with ``make test-unit-ittage``. Each profile runs on two seeds, and each run prints its
checks, errors and event counts.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal`` on the update queue, its progress
bound, the FTQ, the instruction buffer and the loop predictor records, ``FORMAL_JOBS`` at a
time (``JOBS`` by default), and writes one row per task to ``build/formal/summary.txt``. A task
fails when it finds a counterexample, leaves a cover point
unreached, times out (after 300 seconds, or 900 for the instruction buffer tasks) or ends undecided, and ``make formal`` then fails. Each
checker states its properties twice: as immediate assertions or clocked assertions of one
expression, which Yosys reads, and as concurrent SVA, which Verilator runs in the unit or
top-level test named below.

Update queue
^^^^^^^^^^^^

The update queue proof runs on ``ol_update`` with a queue of 4 updates (``update_queue`` of the
configuration, the one size that the unit reads from it), the other sizes as built. A checker
(``dv/formal/ol_update_checker.sv``), bound into ``ol_update``, follows the queue at its ports.
It keeps one list per array of the queued updates that have work on it, in queue order, and one
place per queued update, held until the update and every older one have finished. Every other
input of the proof is free except for the port rules below, which are assumed:

* a reset in the first cycle (later resets are free);
* every granted training read returns its row in the next cycle;
* a decode update carries ``new_valid``.

The macros are otherwise free: grants, returned prediction reads and their rows, data, sweeps,
enables and discards can come in any cycle. Each silent decision is left free, so that a proof
covers both outcomes of every merge.

============ ============================================================================
Property     Rule
============ ============================================================================
Need         A commit update has work on exactly the arrays that Training writes names
Owner        A write or silent completion of an array belongs to a queued update that
             still has work on it
Order        Every write carries the row of the oldest update that has work on the array
Once         An array takes at most one completion per cycle, and none in a cycle that
             discards its work
Aging        An aging write is made only while no queued update needs that table
Requests     While the oldest update of an array has work, no own read in flight and no
             returning row, the array requests its port, and every request names the
             oldest update's row
Capture      When the oldest update's granted read returns, the next cycle brings its
             write request or its completion
Hold         When the oldest update of an array has had 8 requests refused, ``hold_o``
             is high in the next cycle
Drops        A commit update is dropped exactly when every place is held at the start
             of the cycle, and a decode update exactly when no place is left after an
             accepted commit update. An arrival is placed where no place is held
Contexts     The context of every queued update is reported in ``ctx_in_use_o``
Progress     The oldest update of an array completes within 22 cycles, counted while
             every free macro grants its request
============ ============================================================================

The per-array properties are Owner, Order, Once, Requests, Capture and Hold. The tasks of
``dv/formal/ol_update.sby`` are listed below with the times of one ``make formal`` run. A task
fails when it finds a counterexample, times out after 300 seconds or ends undecided, and
``make formal`` then fails. A task proved by induction is complete. The per-array tasks prove, as
lemmas, that the checker's lists equal the port engine's queue, head, rows and starvation count,
and they leave the outputs of the other engines free, which only adds behaviour. They also prove
that the completion each engine reports to the queue is the one seen at its port and names the
oldest queue entry with work on the array. The ``queue`` task takes these two facts as
assumptions, leaves every engine's outputs free, and proves that the checker's places, their
order and their entries match the queue positions, so that a place the queue uses is always one
the checker holds free.

With a queue of 4, the list of every array fits in the five places that each training port keeps
in flops, so the proofs never read a port's register file. The register-file reads are checked at
full size by ``make test-unit-update``, whose full-lists phase fills the queue with updates that
need nearly every array.

============ ============================== ===================================== ======= ======
Task         Properties                     Method                                Result  Time
============ ============================== ===================================== ======= ======
``rules``    Need                           Induction of depth 1, complete        Pass    11 s
``queue``    Drops, Contexts                Induction of depth 4, complete        Pass    17 s
``btb``      Per-array properties           Induction of depth 4, complete        Pass    13 s
``bim``      Per-array properties           Induction of depth 4, complete        Pass    13 s
``sc``       Per-array properties           Induction of depth 4, complete        Pass    13 s
``tage``     Per-array properties and       Induction of depth 4, complete        Pass    34 s
             Aging, for the six tables
``itt``      Per-array properties, for the  Induction of depth 4, complete        Pass    14 s
             three tables
============ ============================== ===================================== ======= ======

Progress is not proved by induction, because it needs more than 22 cycles from reset. It
follows from Requests, Capture and Hold together with the rule that a macro left free by the
hold grants a waiting request: the oldest update's read and its write each wait at most 8
refused requests, the hold cycle and the free cycle, and the read's row is taken in the cycle
it returns. A bounded proof of it is described under Training progress. Progress runs as a
concurrent assertion, with every other property, in
``make test-unit-update``, where the checker is bound into the full-size queue. That test also
prints its count of drops made while a place was free, and fails unless the count is 0 (0 of its
22,385 drops).

Training progress
^^^^^^^^^^^^^^^^^

A second checker (``dv/formal/ol_progress_checker.sv``, bound into ``ol_update`` by
``dv/formal/ol_progress_bind.sv``) times the wait of the oldest update of each array. It counts
the queued updates with work on each array from the arrivals that are not dropped and the
completions seen at the ports, and it counts the cycles since the oldest of them became the
oldest. The arrays that an arriving commit update needs come from ``commit_need``, the one
internal name of ``ol_update`` that it reads. A completion, a discard, a cleared enable or a sweep of the array restarts the count.
Property WaitWithinBound holds when no count passes 22.

The bound rests on two port rules, which the proof assumes: every granted training read returns
its row in the next cycle, and a macro that the starvation hold leaves free grants the oldest
update's request. The free cycles are those of Training ports in the microarchitecture document:

================================ ==========================================================
Arrays                           Cycle the hold leaves the macro free
================================ ==========================================================
BTB                              A cycle with ``hold_o`` high that follows another one, or any
                                 cycle with ``hold_o`` high while ``CTRL.WAYPRED`` is clear
Bimodal, tagged tables           A cycle with ``hold_o`` high
Corrector, indirect tables       The cycle after a cycle with ``hold_o`` high
================================ ==========================================================

The proof is bounded. It checks every trace of 28 cycles from reset with a queue of 4. A wait
of 23 cycles is seen at the earliest in cycle 26, so the proof covers the wait of every update
that becomes the oldest of its array in the first two cycles in which an update can arrive, and
waits that start later are not covered. Each task of ``dv/formal/ol_progress.sby`` checks one
array, or one table of the tagged or indirect tables, and leaves the outputs of the other
engines and tables free, as the per-array tasks above do. The tasks run ``abc bmc3``. A run of
``progress_sc`` with the bound lowered to 12 fails in cycle 16, which shows that the assumptions
leave long waits reachable. That run was made by hand and is not part of ``make formal``. In
``make test-unit-update`` the same property runs as a concurrent assertion on the full-size
queue, where a cycle that breaks one of the two port rules restarts the count instead of being
excluded.

Fetch target queue
^^^^^^^^^^^^^^^^^^

The FTQ proof runs on ``ol_ftq`` with 4 entries. The FTQ takes the width of its block IDs from
the package, so ``make formal`` writes a copy of ``rtl/ol_pkg.sv`` with ``ftq_entries`` set to 4
(3-bit block IDs) to ``build/formal/src`` and proves against it. A checker (``dv/formal/ol_ftq_checker.sv``, bound into
``ol_ftq`` by ``dv/formal/ol_ftq_bind.sv``) follows the queue at its ports. It keeps the expected
oldest block ID and next block ID, and for each entry whether it is held, made final, owed a
fetch response, answered and replayed.

================== ==========================================================================
Property           Rule
================== ==========================================================================
AllocInOrder       An allocation takes the next block ID, one after the last allocated block
                   or the tail that the last flush left
AllocFree          An allocation takes an entry that is not held
ReadyWhenFree      ``alloc_ready_o`` is high exactly when fewer than all entries are held
CountInRange       The held count never passes the number of entries
LiveMatches        The held entries are exactly those from the oldest block to the tail
HeadShown          ``head_o`` names the oldest held block
RetireOldest       A retirement names the oldest held block
RetireFinal        A retired block was made final after its allocation
RetireNotFlushed   No retirement names a block that a flush of the same cycle removes
UpdateOnRetire     A commit update leaves only in a retirement cycle
FlushPriority      The flush is the back-end redirect when one is taken, else the decode
                   redirect, else the S4 override, else the S3 override, with its block and
                   whole flag
RequestLive        A fetch request names a held block that the flush of its cycle keeps
RequestInOrder     Accepted requests follow block ID order until a kill or until their block
                   leaves
RequestOnce        A request is accepted once per block and never for a replayed block
ResponseInOrder    A response is taken for the oldest block whose request is owed one
KillExact          ``fetch_kill_o`` is high exactly when a flush removes a block whose request
                   is owed a response
KillQuiet          No request is offered in a kill cycle
================== ==========================================================================

Together these give the requirement that every FTQ entry is updated once or discarded: an entry
leaves either by one retirement, at the head, with at most one update, or by a flush, and an
entry is allocated again only after it has left. Whether the retiring entry needs its update is
property UpdateNeed, below, which task ``ftq`` does not prove.

The proof assumes the port rules that the prediction pipeline, predecode and the back end keep:

* a reset in the first cycle;
* S1 allocates only while ``alloc_ready_o`` is high and no flush is broadcast;
* S3 and S4 write, mark and override only held blocks that are not yet final, overrides never
  remove their block, and the S3 mark never sets the replay flag;
* a redirect names a held final block whose response was taken (or a replayed block that the
  response pointer has passed) and that does not retire in that cycle;
* commit lanes are contiguous from lane 0 and name held final blocks whose response was taken,
  none younger than a back-end redirect of the same cycle;
* a fetch response is taken only while a request is owed one, and never in a kill cycle.

Resolutions, predictions, metadata and the views for predecode are free. The induction needs
lemmas that tie the checker to these internal names of ``ol_ftq``: ``head_q``, ``tail_q``,
``final_q``, ``done``, ``cut_q``, ``replay_mask``, and ``u_fetch.fetch_q`` and ``u_fetch.rsp_q``.
Task ``ftq`` proves the properties by induction of depth 2, which is complete. Task
``ftq_cover`` reaches, within 7 cycles from reset, a full queue, a retirement with an update, the
retirement of a replayed block, a back-end and a decode redirect in one cycle, a whole-block
flush, a kill, and a response in a retirement cycle, which shows that the assumptions leave them
open. The checker also runs as concurrent SVA in ``make test-unit-ftq`` with 32 entries and in
every top-level test.

Property UpdateNeed states that a retirement gives a commit update exactly when its entry needs
one, by the rules of Training and of Metadata and the commit update in the microarchitecture
document. For each entry the checker records the slots, length, indirect-table read bit and
predicted indirect target (``meta.itt.target``) of the final write, sets the length to the cut of
every back-end or decode redirect of the block, and notes the conditional slots whose outcome a
resolution or back-end redirect gave, the branch that the last back-end redirect cut the block at,
and the last indirect target that a resolution or back-end redirect gave. The retiring entry needs an update when one of these holds:

* a conditional slot below the final length has an outcome;
* the cut branch was taken, matches no slot of its position and kind, and starts below the final
  length;
* the indirect target given for a slot below the final length differs from the predicted indirect
  target;
* an indirect target was given, or the cut branch is an indirect jump or call, and the indirect
  tables were read for the block.

Task ``ftq_need`` checks UpdateNeed on every trace of 10 cycles from reset with ``abc bmc3``, so
the proof is bounded. A retirement can come in cycle 4 at the earliest, so the task covers the
retirements in cycles 4 to 9 of a trace. It reads the checker and harness with
``OL_FORMAL_NEED`` defined, which adds these port rules to the assumptions above:

* a resolution names a final block in flight whose response was taken, and never in the cycle
  in which the last instruction of its block commits or in the cycle before;
* a redirect names an instruction that starts inside its block as cut so far, and a block that a
  redirect has cut is never cut past that cut again;
* a later back-end redirect of a block names the same instruction with the same kind and size,
  or an older instruction that ends at or before it;
* no decode redirect names a block that the back end has redirected;
* every target (redirect, resolution, final slot and predicted indirect target) has zero above
  its two low bits, because the need rule only compares targets for equality.

Three bounded runs with fewer of these rules failed, each on a trace that the back end and
predecode of the interface specification cannot produce: a resolution in the cycle in which the
last instruction of its block committed, two back-end redirects that gave one instruction two
different kinds, and a decode redirect that lengthened a block that a back-end redirect had cut.
In the second trace the branch row of ``ol_ftq``, which holds both the cut branch and a redirected
indirect target of the block, held the later redirect while the entry still took its indirect
target from that row. The RTL is unchanged. Runs by hand with the same assumptions reached, in
cycle 5, a retirement for each of the four reasons above and one that needs no update.

UpdateNeed is not proved by induction. At retirement ``ol_ftq`` reads the slots, the metadata,
the cut branch and the indirect targets of the entry from register files in the cycle before, so
an induction needs lemmas on the contents of those files and on their read ahead of the head, and
these have not been written. A run of the task with ``abc pdr`` in place of ``abc bmc3``, before
the targets were narrowed, gave no result within 7 minutes. The bounded check grows steeply with
its depth. With the narrow targets a run by hand at a depth of 11 took 100 s on the loaded
machine, against 30 to 45 s at a depth of 10, and before the targets were narrowed a depth of 10
took 175 s. The depth is therefore held at 10, to keep ``make formal`` within about five minutes.
UpdateNeed runs as a concurrent assertion in ``make test-unit-ftq`` with 32 entries and in every
top-level test.

Loop predictor records
^^^^^^^^^^^^^^^^^^^^^^

``dv/formal/ol_loop.sby`` proves the design's assertion ``S3SlotFree_A`` on ``ol_loop`` at full
size, with 32 records: when S3 writes the record of its block, the record at that block's FTQ
index is not valid. The harness (``dv/formal/ol_loop_formal.sv``) leaves every input free except
for a reset in the first cycle and the order rules of ``dv/formal/ol_loop_rules.sv``, which the
FTQ and the prediction pipeline keep and the proof assumes:

* a retirement names the FTQ head, a block that has passed S3, and no flush of the same cycle
  removes that block whole;
* blocks reach S3 in block ID order, each one after the youngest block that passed S3 or after
  the block the last flush kept, and the block at S3 holds an FTQ entry, so it is fewer than 32
  blocks ahead of the head;
* an S3 override names the block at S3 and keeps it;
* every other flush names a block that has passed S3.

Task ``slot_free`` proves ``S3SlotFree_A`` by induction of depth 1, which is complete, with two
lemmas: at most 32 blocks have passed S3 and not retired, and every valid record belongs to one of
them. Task ``slot_free_cover`` reaches, within 8 cycles from reset, an S3 write beside two valid
records, an S3 override that writes its block's record, an S3 write in a retirement cycle and a
flush in a retirement cycle, which shows that the rules leave these cases open.

The rules themselves are not proved, because they are properties of ``ol_pred`` and ``ol_ftq``
together, and no proof covers the two. ``dv/formal/ol_loop_bind.sv`` binds the same module into
``ol_loop`` in every top-level test, where the rules run as concurrent assertions on the loop
predictor's own clock. On the FTQ side, the FTQ proof above also shows at 4 entries that a
retirement names the oldest block, which is final, and that no flush of its cycle removes it.

Instruction buffer
^^^^^^^^^^^^^^^^^^

A checker of the 24-instruction buffer (``dv/formal/ol_ibuf_checker.sv``, bound into
``ol_ibuf`` by ``dv/formal/ol_ibuf_bind.sv``) keeps the expected contents as a ring filled by
the accepted input lanes, emptied by the lanes decode takes, and cut by every flush, which
removes each instruction not taken in its cycle whose block is younger than the flushed block
or which lies in that block at or past the cut (all of it with ``whole``).

====================== ======================================================================
Property               Rule
====================== ======================================================================
LanesMatch             Every shown decode lane is the expected instruction at its place, in
                       order from the oldest, and the shown lanes are contiguous
CountInRange           The expected count never passes 24
NoOverflow             An accepted beat fits in the buffer
ReadyWhenRoom          A beat is accepted whenever 8 instructions fit and no flush is under way
ShownWhenHeld          Decode lane 0 is valid exactly while the buffer holds an instruction
RefillAfterTransfer    After decode takes the lanes, the next cycle shows four lanes, or all
                       the buffer holds when that is fewer
LanesHold              Lanes that decode does not take hold, unchanged, unless a flush comes
FlushRemovesSuffix     A flush removes only the youngest instructions
====================== ======================================================================

The checker runs as concurrent SVA, with the full decode fields, in every top-level test
(``make test-top-smoke``, ``make test-top`` and the others built from ``dv/tb/top.mk``).

The proof (``dv/formal/ol_ibuf.sby``, harness ``dv/formal/ol_ibuf_formal.sv``) runs on
``ol_ibuf`` at its full size of 24 instructions, with two reductions of the data that it moves:

* The instruction type is a proof type of block ID, offset and one payload bit. The buffer reads
  only the block ID and offset of an instruction and moves the rest whole, so one bit is enough to
  tell the instructions of two places apart.
* The block IDs come from the proof package of the FTQ proof, so they have 3 bits instead of 6,
  and the buffered instructions belong to at most 4 blocks in flight.

The harness assumes these port rules:

* a reset in the first cycle;
* the input lanes are contiguous from lane 0, each lane follows the one before it in program
  order, and lane 0 follows the youngest buffered instruction;
* every input lane and every flush names a block in flight (its age from ``head_i`` is below the
  number of FTQ entries);
* ``head_i`` advances by at most one block per cycle and never past a block that still has an
  instruction in the buffer;
* a valid registered back-end redirect comes with a flush of its block, with the cut and
  ``whole`` flag that ``ol_ftq_redirect`` forms from it;
* a flush without a back-end redirect removes no buffered instruction, because decode redirects
  and overrides name blocks that predecode still holds. ``DropDecodesAgree_A`` in ``ol_ibuf``
  checks this in every simulation.

Decode backpressure and the fields of the back-end redirect are otherwise free. The checker sees
a beat as accepted when the ready output is set in a cycle without a flush, as predecode does
through the mask in ``ol_bpu``. Task ``ibuf`` proves every property of the table above by induction of
depth 1, which is complete. The induction rests on lemmas that tie the checker's ring to
``head_q``, ``count_q``, ``entry_q``, ``drop`` and ``drop_count`` of ``ol_ibuf``, keep
``shown_q`` at 4 or below, and keep the expected instructions in program order and in flight.
Task ``ibuf_cover`` reaches, within 6 cycles of reset, a full buffer, a flush that removes part of
the buffer and a transfer of four lanes, which shows that the assumptions leave them open.

The proof was slow because of the width of its state, not because of a missing lemma. With 6-bit
block IDs and a 4-bit payload, the 24 entries of the buffer and the 24 of the checker's ring held
672 bits, and every lane check and lemma compares the two rings entry by entry. A bounded check
from reset with ``smtbmc yices`` then spent about 85 seconds on cycle 2 alone, and earlier runs
with yices and boolector through ``smtbmc``, ``abc bmc3`` and ``abc pdr`` finished neither the
induction step nor a bounded check past cycle 3 within 300 seconds. With the two reductions, task
``ibuf`` passes in 60 to 150 seconds with ``smtbmc bitwuzla`` on the loaded machine, and with
``smtbmc yices`` its induction step did not finish within 400 seconds. The script runs the full ``opt`` and ``wreduce`` before the
proof, because with ``opt -fast`` alone one run of the step passed the 300-second limit. A run by
hand with the shipped 6-bit block IDs and the one-bit payload also passed by induction, in 309
seconds, which is past the time limit of ``make formal``.

Three faults were planted by hand in copies of the instruction buffer, while it was still part
of ``rtl/ol_lpbuf.sv`` and before the flush drop was formed from the back-end redirect, and none
of them passed the harness of that time. A flush that spares the first instruction behind the lanes decode takes, and a ready
that admits a beat with room for 7 instructions only, each fail a bounded check of 8 cycles from
reset. A ring index that wraps one entry late first shows after more than 8 cycles, and it fails
the induction step of task ``ibuf``. These runs are not part of ``make formal``.

Run times
^^^^^^^^^

``.ci/run`` on a clean clone of ``8ff6725`` with an empty ``HOME`` and ``CI=true``, on the 8-core
machine with no other work (load about 4 at the start), passed in 1,267 s over its stages with
these times:

=================== ========== ========== ===================================================
Stage               Result     Time       Longest items
=================== ========== ========== ===================================================
``make lint``       Pass       36 s       Verilator 35 s, slang 1 s
``make test``       Pass       470 s      Harness group 470 s (its build and 5 targets),
                                          ``tage_flush_aging`` on agefill_short 294 s,
                                          ``tage_aging`` on agefill_short 288 s
``make elab``       Pass       14 s       One Yosys run
``make formal``     Pass       55 s       ``ibuf`` 55 s, ``ftq_need`` 34 s,
                                          ``slot_free_cover`` 30 s (26 tasks)
``make mutants``    Pass       685 s      Proofs of m017 139 s, m044 138 s and m018 132 s
                                          (59 rows, 9 proofs)
``make coverage``   Pass       7 s        Merge, report and two SymbiYosys tasks
=================== ========== ========== ===================================================

Lint, test and elab took 520 s, within the ten-minute aim, and the whole run 21 minutes, within
the half hour. On ``3c6854c``, with a whole-design synthesis running beside it, the stages took
32 s, 546 s, 22 s, 87 s, 899 s and 8 s (1,594 s), and the coverage stage failed on the decode
rule 5 cover point, which ``dv/coverage/exclusions`` now waives. ``make coverage`` on that run's
data passes with the waiver. The test stage cannot end before the harness build and one agefill_short case,
which run one after the other. No run with ``JOBS=2`` on two cores (``taskset -c 0,1``) has been
made, so the two-core figure, whose aim is 100 minutes, is not known.
