Design review

Each finding below gives the failing case, its severity, the fix and the tests or runs that cover
it. The last column was filled in from the tests themselves: a directed case is named with the
events it must reach (in brackets), and a row whose case no test reaches says so.

.. list-table::
   :header-rows: 1
   :widths: 40 8 36 16

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1. Blocks 8 to 20 are in flight. A redirect on block 12 is followed by an older one on block 9. IDs 10 to 13 are reused, and a late resolution of the old block 13 trains the new one.
     - Medium
     - The back end sends nothing for an instruction younger than a redirect it has sent, and a same-cycle younger resolution is dropped. Port assertions check the rule.
     - ``older_redirect`` on interp, dense and sort (at least 20 older redirects after younger ones and 20 dropped younger resolutions each), port assertions in every test
   * - 2. ``fence.i`` or ``sret`` ends block X and commits in the cycle its redirect arrives, so the redirect names a freed block and is lost.
     - High
     - A redirect is sent no later than the commit of its instruction and is processed before a commit of the same cycle.
     - ``serial_end_of_block`` on fencei and ecall (at least 10 serializing redirects in the commit cycle of a block's last instruction each)
   * - 3. A return-stack walk on redirect is overtaken by a new call or abandoned by a second redirect.
     - High
     - Committed stack plus pushes recorded per FTQ entry, restored exactly in one cycle.
     - ``consecutive_redirects`` on tree, recurse and interp (at least 5 redirect pairs after a wrong path with calls or returns each), ``test-unit-ras``
   * - 4. A one-cycle fetch lets predecode deliver a block before S4 reverses it, and decode redirects can name blocks younger than an override.
     - High
     - Predecode holds each response until its block is final, so a decode redirect is always older than any override.
     - ``s3_override`` (at least 50 S3 overrides with one-cycle fetch hits), ``callret_s4`` (at least 50 S4 overrides with one-cycle hits), ``s4_meets_redirect`` (decode redirects with a block in S4), the stream checked against the recorded path, the ``ftq`` task of ``make formal`` (flush priority of back end, decode, S4 and S3)
   * - 5. A queued update or a micro-BTB fill lands after a BTB flush and leaks a target into the next process.
     - High
     - A flush discards the queued updates of its structures and drains the pipeline before its sweep. A BTB flush also clears the micro-BTB.
     - ``flush_btb`` (at least 3 flush commands, each written within two cycles of an update and with S1 firing), model compare of every prediction and write after it
   * - 6. A redirect cuts, and does not flush, the block that holds a loop count, so the count stays one too high.
     - High
     - A redirect rewrites the cut block's loop and return-stack records from the corrected outcome.
     - ``loop_break`` (at least 5 taken branches that cut a block before its conditional slot, loop counts compared in every cycle), ``random`` on loops, ``test-unit-sc-loop`` and ``test-unit-ras`` for the records
   * - 7. Blocks fixed to aligned 32-byte regions thrash on three branches in one region and need two blocks for a loop that crosses a boundary.
     - High
     - Blocks start anywhere, cover at most 32 bytes and two branches, and end at the stored length.
     - ``throughput`` on ``shortloop`` (loops at every parcel of a window) and ``straight`` (at least 3.5 instructions per cycle), the ``dense`` program in ``random`` and ``make perf``
   * - 8. The locked loop buffer predicts the other body branches not taken.
     - Medium
     - A loop is eligible only when every block of its body before the closing block pushes no history bit and has no taken slot, so a locked replay predicts exactly what the arrays would.
     - ``lpbuf_trip_exit``, the conditional-body case of ``test-unit-lpbuf``, conditional misses with the loop buffer and filters on and off in ``make perf``, the sequencer assertions
   * - 9. The corrector sum and threshold do not fit in S4 at 2.5 ns.
     - Medium
     - The corrector read starts in S2 and its sum is registered in S3.
     - ``sc_reversal`` and ``s4_meets_redirect`` for the function. For the timing, ``make synth-paths`` on the netlist of ``make synth`` of 88156d6, whose RTL differs from this revision's only in the loop-buffer sequencer's arming rule, gives 1,962.7 ps of WC setup slack on the worst path from the corrector read data into the S3 sum register (the corrector fields of the S4 stage register, ``s4_q`` bits 701 to 715 in that netlist), and 424.2 ps on the worst path through the S4 threshold compare, from the threshold register through the S4 override into the loop predictor's speculative counts (451.9 ps from the sum register). ``PATHS_FROM`` named ``^u_sc_loop[.]u_sc[.]u_bias[.]``, ``^u_sc_loop[.]u_sc[.]thr_o`` and ``^u_pred[.]u_s4[.]s4_q[[]7(0[1-9]|1[0-5])[]]``. The ``make synth`` report lists only the five worst paths of the design, none of them through the corrector
   * - 10. 18-bit context tags exceed the state budget.
     - Medium
     - A 16-entry context map gives 4-bit context IDs.
     - ``reclaim_trained`` (at least 3 reclaims with the context check on), ``context_reclaim`` (24 address spaces with the model on, no reclaim count required)
   * - 11. Way prediction misses on every block without a BTB entry.
     - Low
     - Per-set valid masks in flops, so empty sets are not read.
     - BTB reads per block and throughput on ``straight`` and ``dense`` in ``make perf``, ``throughput`` on ``straight``
   * - R1. A fetch error past the end of a block, or in the second half of a straddling instruction, faults the wrong instruction, and the fault repeats forever.
     - High
     - The response names its first faulting parcel. Earlier instructions are delivered, and the fault goes to the instruction holding that parcel under its own address.
     - ``fetch_fault_page`` on pagecross (a fault on an instruction that straddles a page) and on straight (at least 5 faults, 3 at a page boundary and 1 inside a block), ``test-unit-predec``
   * - R2. A trap on the first instruction of a block cannot be expressed, so the block never retires and the FTQ hangs. An interrupt before a call pushes the return stack twice.
     - High
     - Redirects carry ``cut_before``, which removes the named instruction with its history and return-stack effects. A block retires once nothing uncommitted remains in it.
     - ``interrupt_before_call`` (at least 10 interrupts before a call), ``loop_restore_retire`` (interrupts that name the first instruction of a block and remove it whole)
   * - R3. Capturing a second loop overwrites the loop buffer while replayed blocks of the first loop still wait for delivery.
     - High
     - The storage is written as predecode takes each captured block for delivery and read as predecode loads each replayed block, both in FTQ order, so a new capture lands only after every older replayed block has been read.
     - ``lpbuf_back_to_back`` (at least 10 locks on a second loop right after a served lock exits), ``random`` on loops with ``CTRL.LPBUF`` set
   * - R4. A partial-tag false hit on a 32-bit instruction at parcel 15 restarts two bytes too late and loses the second half.
     - Medium
     - A block whose last instruction is incomplete and whose successor does not follow it is cut before that instruction (predecode rule 4).
     - ``test-unit-predec``, ``decode_last_parcel`` (at least 20 decode redirects that cut a block at parcel 15)
   * - R5. Training writes of rows saved at prediction time undo the training of other counters in the same row.
     - High
     - Every training write reads the current row in a free port cycle, merges its own fields and writes the row back.
     - Every top-level run, the model comparing every written row
   * - R6. Supervisor code of two processes shares one context, so one process's kernel-mode targets steer another's.
     - High
     - User and supervisor contexts are keyed by privilege and ASID, and machine mode is one context.
     - ``isolation_supervisor``, ``isolation_user`` (at least 500 predictions checked and 100 trained hits each)
   * - T1. A one-block loop reads one bimodal row every cycle, and an update queued before the loop needs another row that prediction never reads and never leaves free. It blocks every later update of that array, the queue fills and the loop's updates are dropped.
     - High
     - When an array's oldest update has waited 8 cycles without a grant, the update engine holds S1 for one cycle.
     - ``test-unit-update`` (starvation phase, with prediction reading other rows in every cycle), the ``progress_*`` tasks of ``make formal`` (every array's oldest update progresses within 22 cycles), update drops per program in ``make perf``
   * - T2. Only the oldest update could take its row, and the responses named no row, so in a loop of P blocks with no free cycle one write completes every P + 1 cycles and P/(P + 1) of the updates are dropped.
     - High
     - Every returned read carries its row, and the four oldest updates of each array take their rows from any read. A tagged table returns one read per cycle.
     - ``test-unit-update`` (tight-loop phase), update drops per program in ``make perf``
   * - T3. An indirect-table row captured before a context sweep is written back afterwards and revives an entry of the reclaimed ID for the next context.
     - High
     - A sweep drops every captured row of its arrays, and sweep reads are not returned.
     - ``test-unit-update`` (random context sweeps of the BTB and indirect tables), ``reclaim_trained``, ``context_reclaim``
   * - T4. The aging pass writes back a row captured before a tagged-table flush and undoes the flush.
     - Medium
     - A tagged-table sweep ends the aging pass and clears the aging count.
     - The aging flush phase of ``test-unit-update`` (four rounds, each with 28 to 71 aging writes before a tagged-table sweep, and no tagged write and no uncleared entry after it). ``tage_flush_aging`` on agefill_short (two ``TAGE`` flushes, in cycles 856,603 and 1,714,861, each two cycles after an aging write, the model comparing every tagged-table write after them) and ``tage_aging`` on agefill_short (at least 500 aging writes, 1,267 in the run), both in ``test-top-directed``. On aging_short neither reaches an aging pass, so ``tage_flush_aging`` there fails as a known issue
   * - T5. A prediction read returns a row in the cycle a training write changes it, and a younger update that captures it writes the old value back.
     - Medium
     - A row returned in the cycle of a write to it is patched with the written data.
     - ``test-unit-update``, every top-level run, the model comparing every written row
   * - T6. A BTB write lands while a block that read the same set is in S2, whose S3 fill then copies the old entry into the micro-BTB. A silent BTB update would never invalidate that copy.
     - Medium
     - A block does not fill the micro-BTB when a BTB write to its set, or a region-table write, was made from its S1 cycle to the cycle before its S3. A BTB write invalidates the copies of every way of its set, and a region write invalidates every copy.
     - ``test-unit-ctx`` (invalidation), ``test-unit-pred-s2`` (fill rule), ``FilteredFillNeedsFreshCopy_A`` in every test, ``test-filter``
   * - T7. A far slot's region entry is reallocated while the BTB row stays the same, so a silent-write check suppresses the region write too.
     - Low
     - BTB writes are never suppressed as silent.
     - ``random`` on far_short (four seeds), which counts no region reallocation
   * - T8. An update that completes silently is invisible to the reference model, which then matches a later write to the wrong update.
     - Low
     - The trace reports every silent completion per array, and the aging pass waits while any queued update still needs its table.
     - Every top-level run, the model taking every silent completion from the trace
   * - P1. A tight loop keeps an indirect-table port busy, and an older update reaches its 8-cycle wait in the cycle a back-end redirect is broadcast. The starvation hold then delays S1 to r + 3 and the first fetch request past r + 3.
     - Medium
     - The latency bound is stated to hold only while prediction is not held, the starvation hold included, and the restart assertion allows for it. The hold itself is not moved off the restart.
     - ``test-top`` restart check, ``BackendRestartNext_A``
   * - P2. The interface said a redirect is accepted during the reset sweep, while every ready output is low then.
     - Low
     - Only flush and reclaim sweeps accept redirects, and the ready rows name the reset sweep.
     - ``reset_first_access`` (transfers offered during the sweep with every ready output low, and accepted in the first cycle after it)
   * - P3. The registered trace reports a threshold of 0 in the first cycle after reset.
     - Low
     - The trace register resets the threshold field to its reset value.
     - Every top-level run, the model comparing ``sc_thr`` in every cycle from the first after reset
   * - P4. A commit lane of a block that a same-cycle redirect removes, and a redirect that names an instruction already committed, pass the port assertions.
     - Low
     - ``ol_ftq`` asserts both rules at its registered back-end ports. A commit lane taken with a back-end redirect must name an instruction older than the redirected one, or that instruction itself without ``cut_before`` (``CommitNotRemoved_A``), and a back-end redirect must name an instruction at or after the commit progress (``RedirectNotCommitted_A``).
     - ``test-unit-boundary`` breaks each rule once after legal commits: a commit of the last two instructions of a block and the first two of the next block beside a redirect that keeps the last instruction, so the next block's lanes are removed, and a redirect of offset 2 after offsets 0 to 7 have committed. Each run passes only when its first error is the named assertion, which stops it, and the same runs with assertions off are rejected. Both assertions are also on in ``test-top-smoke`` and ``test-top``, which make only legal traffic

Lookup filtering, way prediction and the loop buffer
----------------------------------------------------

The rules for lookup filtering, way prediction, the loop buffer and clock gating, and the
loop-exit rule for an exit after zero iterations, were reviewed the same way. Their budgets hold.
The loop predictor needs 32 entries of 41 bits (1,312 bits) besides its records, the loop buffer
64 instructions of 37 bits (2,368 bits) and the recording 8 blocks of 137 bits (1,096 bits), each
below the flow's 4,096-bit limit for a flop array. The predicted-way choice in S1 is a 512-way
select of 7 flop bits and a few gates beside the micro-BTB compare, inside one adder delay, and
the way-miss decision in S2 is one 16-bit compare on a way's read data. The faults found are
these.

.. list-table::
   :header-rows: 1
   :widths: 40 8 36 16

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1. Block B fires in cycle t and misses its predicted way, which is found in cycle t + 1. Nothing stops S1 in t + 1, so block C fires, launches its bimodal and tagged-table reads, and is in S2 with B in t + 2. If S1 is stopped in t + 1 instead, those macros are free and the oldest update may read or write them, and a BTB write to B's predicted way is granted because it names the set that prediction reads. Either way the outputs that B still uses in t + 2 hold another row, so its hit, corrector launch and S3 directions come from data that no rule names.
     - High
     - The way miss is decided from the predicted way's tag compare in the first S2 cycle, and S1 does not fire in that cycle. The bimodal and tagged-table results of the S1 read are registered in ``ol_pred`` at the end of the first S2 cycle, so a training access to those macros in that cycle changes nothing the block uses.
     - ``test-unit-pred-s2`` (way miss, way miss flushed), ``test-unit-btb``, and every top-level run with ``WAYPRED`` set against the model
   * - L2. With way prediction a prediction read enables one way macro, yet it is still returned to ``ol_update`` as the four ways of its set. The three unread outputs hold rows of other sets. An update whose entry sits in an unread way takes that set, finds no tag match, and allocates a second entry or overwrites a way, while the model works from the real set.
     - High
     - The BTB returns a row to the training port only when every valid way of the set was read, so a predicted-way read is returned only when it was the set's only valid way, and a second read is returned joined with the kept first read.
     - ``test-unit-btb`` (returned rows), and every top-level run with ``WAYPRED`` set, the model comparing every BTB write
   * - L3. Two runs of one inner loop, the first shorter than the trip count. Its mispredicted exit retires while the second run is locked, which sets ``trip`` with confidence 0, or invalidates the entry under the new rule when the short run had zero iterations. The next replayed closing block finds the entry not confident at S3, takes TAGE direction 0 and is overridden to not taken. It keeps its replayed mark and sent no fetch request, but its new length runs past the closing branch, where the loop buffer holds no instruction, and its direction is not the one the arrays would give. Clearing ``CTRL.LOOP`` or a ``LOOP`` flush while locked leads to the same override.
     - High
     - A replayed block is served only when its final length equals that of its captured block. When an S3 override reverses its closing branch, the block is not served and raises the decode redirect that removes it whole, so S1 predicts it again from the arrays and it is fetched.
     - ``lpbuf_loop_override`` on qmac_short, seed 1 (6 replayed blocks overridden and 6 decode-redirected), and ``lpbuf_closing_s2`` on qmac_short, seed 1 (8 and 8), in ``make test-top-directed``. On lockloop_short ``lpbuf_loop_override`` fails its minimum as a known issue, because that loop closes at the end of a full block, so reversing it keeps the block's length. Before a replayed block was barred from arming the sequencer, the qmac_short run stopped on ``ReplayMarkAlone_A`` in cycle 11619.
   * - L4. Decode holds ``dec_ready_i`` low while 20 replayed blocks wait in the FTQ. A ``FLUSH`` write naming ``LPBUF`` drains only S2 to S4 and clears the loop buffer in cycle d + 1. The waiting blocks sent no fetch request, so their instructions are gone and the delivered stream stops.
     - High
     - A ``LPBUF`` flush drops the capture. Every replayed block still in flight is then not served and raises the decode redirect that removes it whole and refetches it, so no instruction is lost.
     - ``lpbuf_flush_waiting`` on lockloop and qmac (loop-buffer flushes with decode held and up to 32 replayed blocks waiting, which decode then redirects), the stream against the recorded path with the model on
   * - L5. A two-block loop whose first block ends in a 32-bit instruction at parcel 15. The loop arms, captures and locks, and the capture is found not kept when its blocks are delivered. The first replayed block raises a decode redirect in cycle d, S1 restarts in d + 2, the next two iterations arm and capture again, and the lock is taken in d + 7. The next decode redirect cannot come before d + 9, so the loop runs at most four blocks in nine cycles instead of four, less than half its rate with the buffer off, for as long as it runs.
     - Medium
     - Fixed later. A captured block may end in a 32-bit instruction that crosses its length. Its second parcel is the first parcel of the next captured block, a replayed block delivers the instruction whole from the loop storage, and the next block starts at parcel 1 when the final length of the block before it ends inside the instruction.
     - ``test-unit-predec`` (replays with a straddling instruction at parcel 4 and 15), ``lpbuf_trip_exit`` and ``lpbuf_back_to_back`` on qmac with the model requiring every replayed block of a kept capture to be served, and ``make perf`` on qmac
   * - L6. Block B reads the BTB in cycle t, and its entry has a far slot naming region entry k. In t + 1 a training write to another set reallocates k, which invalidates every micro-BTB entry. B reads the region table in t + 1, before that write lands, and its S3 in t + 2 fills the micro-BTB with the old upper bits. No BTB write touched B's set, so the no-fill rule does not apply. With filtering on, every later hit of B skips the BTB read and predicts a target the BTB no longer gives. The order of a region write and an S3 write of the same cycle is not stated either.
     - Medium
     - A block also does not fill the micro-BTB when a region-table write was made from its S1 cycle up to the cycle before its S3 cycle, and a region-table write invalidates after any S3 write of its cycle.
     - ``test-unit-pred-s2`` (fill), ``test-unit-ctx``, and ``random`` on far_short against the model
   * - L7. A ``FLUSH`` write naming the BTB while the loop buffer is locked holds S1, drains S2 to S4 and sweeps the BTB and micro-BTB. It removes no FTQ block, so the lock survives, and when S1 is released the replayed blocks predict again from recorded descriptions that copy the cleared entries. Clearing ``CTRL.BTB`` while locked likewise leaves the replay predicting from BTB data.
     - Medium
     - Adopted later. Every ``FLUSH`` write that names a structure and every reclaim end the lock and the capture in the clear cycle, and a ``CTRL`` write that clears one of enables 0 to 7 ends them at the end of its acceptance cycle.
     - ``lpbuf_flush_end`` and ``lpbuf_ctrl_end`` on lockloop, ``lpbuf_loop_end`` for the loop predictor's own ``FLUSH`` and ``CTRL`` bits, ``test-unit-lpbuf``, the model self-test
   * - L8. Block B hits micro-BTB entry E (set s, way w) in cycle t with filtering on, so no BTB read is made and a training write to set s is granted in t. The write invalidates E after the hit, and B keeps E's old description, while a BTB read in t would have returned the written row. If the write replaced way w, B's touch marks the new entry most recently used. With way prediction, a way allocated in B's S1 cycle is left out of the second read, and a write in the first S2 cycle is seen by the second read though a full read would not see it. The outcome is defined, but filtering and way prediction then change the prediction.
     - Low
     - Neither filtered read is skipped when, in the S1 cycle, the BTB training port is offered a write to the hit entry's set or a region-table write. The block then reads as on a micro-BTB miss, and the trace carries the offered write for the model.
     - ``random`` and the smoke cases on interp_short against the model, which failed before the rule
   * - L9. An inner loop holds a forward conditional branch that was never taken, so it is not in the BTB and the loop is eligible. It is first taken in a replayed block, and the back-end redirect sets ``new_*``, but a replayed block's update is never queued. The branch is never allocated, while with the loop buffer off it is, and the loop then stops being eligible. Replayed closing branches also leave the bimodal, tagged tables and BTB pseudo-LRU untrained. The outcome is defined, but training differs from the run with the buffer off.
     - Low
     - Not adopted. A replayed block's update is never queued. Queuing it with ``tage_read`` clear was measured: on fir it raised reads per instruction from 0.994 to 1.090 and recovered no conditional miss, because the misses it was meant to save come from the tagged tables, which an update without a read cannot train, and no branch of the test programs is first taken inside a replay.
     - ``make perf`` on fir (figures in the README)
   * - L10. A loop entry is invalidated at the retire of a zero-iteration exit while blocks of the next run that matched it are in flight. They retire with an outcome equal to ``dir``. Training applies while the entry still holds the same key and slot, which an invalid entry still does, so one reading increments ``iter`` of an invalid entry and another does not, and ``LOOP_WRITES`` differs between them.
     - Low
     - Training applies only to a valid entry that holds the same key and slot.
     - ``test-model`` self-test of a zero-iteration exit
   * - L11. The closing block X' is eligible at S3 in cycle t, and a decode redirect of an older block is taken in the same cycle and removes X'. The lock is taken as an S3 override and ends on any other flush, but the order is not stated, so a model may lock on a removed block and fire the first recorded block in t + 1 while the redirect restarts S1 in t + 2.
     - Low
     - The lock is taken only when its S3 override is the flush of that cycle. An older redirect that wins the cycle returns the sequencer to idle.
     - ``random`` on qmac_short seeds 1 and 3 (at least one decode redirect that removes, in its S3 cycle, a block that closed an earlier lock, which gives 2 and 3), model compare of ``s1_replay``. The count does not show that the removed block was eligible in that cycle
   * - L12. Captured blocks are written into the loop buffer as they are delivered, which is usually after the lock is taken, but the clock-gating section says the storage is not clocked outside a capture. Read that way, the writes are lost and replayed blocks deliver stale instructions.
     - Low
     - The loop storage has its own gated clock, opened in every cycle in which a captured block is written.
     - ``lpbuf`` directed cases, with 20% fetch misses

Filtering and training, straddling captures and the end of a lock
------------------------------------------------------------------

Three later changes were reviewed the same way: filtering that changes neither a prediction nor
training, a loop capture that keeps a block ending in a straddling 32-bit instruction, and the end
of a lock on every ``FLUSH`` command and cleared enable. The loop storage stays at 64 parcels of
16 bits (1,024 bits) and the recording at 8 blocks of 138 bits (1,104 bits), one bit more per
block for a start at parcel 1, both below the flow's 4,096-bit limit for a flop array. The way
choice in S1 now follows the micro-BTB compare in series: a 42-bit key compare, a 32-to-1 select of
set and way, a 9-bit compare with the offered set and a 2-to-1 select of the way. The filtered BTB
enable already had this depth, so only the last select is new. A first version let filtered reads claim
their macros like prediction reads. That kept the two settings equal but slowed training with
``CTRL.FILTER`` set (dense went from 333 to 387 conditional misses after the warmup in
``make perf``), so filtered reads now take no part in arbitration and yield to training instead.

.. list-table::
   :header-rows: 1
   :widths: 40 8 36 16

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1. With ``CTRL`` 0x3FF, block A hits micro-BTB entry (set s, way 2) in cycle t and its BTB read is filtered. The clock-gating table opens the BTB clock only for a read, a granted training request or a reclaim, so the pseudo-LRU touch of (s, 2) at the end of t + 1 is lost. With ``FILTER`` clear the read runs the clock and the touch lands, so a later miss in set s predicts another way, takes a way miss, and an allocation there picks another victim.
     - Medium
     - The pseudo-LRU touch of a filtered micro-BTB hit is a BTB access in the clock-gating table.
     - ``test-filter`` with way prediction on
   * - F2. With ``WAYPRED`` set, block A hits the entry (set s, way 2) while a region-table write to another set is offered in its S1 cycle. The filter exception makes A read as a micro-BTB miss (most recently used way 1, a way miss and an S1 hold), while the new way rule exempted only a write to set s (way 2, no hold). With ``FILTER`` clear the two readings also split.
     - Medium
     - A micro-BTB hit predicts the entry's way unless the filter exception, decided the same way in both settings, makes it read. It then predicts its way as a micro-BTB miss does. A hit that predicts the entry's way cannot make a second read and reserves no half.
     - ``test-unit-btb``, ``test-unit-pred-s2``, ``test-filter`` with way prediction on
   * - F3. A run with ``FILTER`` clear writes ``CTRL`` 0x2F7 and then 0x2FF while locked. Read as "any bit written 0", the second write ends the lock, which a run at 0x3FF does not, and the runs then train differently. Clearing ``FILTER`` or ``WAYPRED`` would also end a lock under either reading.
     - Medium
     - The lock ends on a ``CTRL`` write that changes one of bits 0 to 7 from 1 to 0, at the end of the cycle in which the write is accepted. ``FILTER`` and ``WAYPRED`` leave it alone.
     - ``lpbuf_ctrl_end`` (clears of ``FILTER`` and ``WAYPRED``, and writes that set a bit again), model compare of ``s1_replay``
   * - F4. A ``FLUSH`` write accepted in cycle c holds S1 only from c + 1, and the text did not say whether the block that fires in c is replayed, nor the order against a lock taken in c.
     - Low
     - A ``FLUSH`` write or a reclaim ends the lock and the capture at the end of its clear cycle d + 1, while S1 is still held, so a block drained to S3 during the drain cannot arm a capture that outlives the clear. A ``CTRL`` write ends them at the end of its acceptance cycle, whose S1 still follows the lock, and a lock taken in that cycle ends with it.
     - ``lpbuf`` directed cases of the lock end, model compare of ``s1_replay``
   * - F5. Replayed block k - 1 ends in a 32-bit instruction at parcel 15, and an interrupt redirect cuts before it. A straddle mark kept from the recording would start the restarted block at parcel 1 and lose the first half of the instruction.
     - Low
     - The next block starts at parcel 1 exactly when the final length of the block before it ends inside the instruction, as for fetched blocks.
     - ``lpbuf_straddle_cut`` on lpstraddle (at least 5 interrupts before the 32-bit instruction at parcel 15 of a replayed block, with 10 served locks), the stream against the recorded path with the model on
   * - F6. The capture is dropped by a ``LPBUF`` flush while a replayed block is partly delivered. Its offset-0 decode redirect would refetch instructions that decode already took.
     - Low
     - Whether a replayed block is served is decided once, when its first instruction would be delivered, and a served block is delivered whole.
     - ``lpbuf_flush_waiting`` and ``flush_btb`` with ``LPBUF`` in the mask, the stream against the recorded path. No run counts a replayed block partly delivered at the flush
   * - F7. The metadata rule named "bimodal, tagged-table and corrector fields" without ``tage_dir``, and the aging pass was not named among the users of the training port, so the two settings could write different metadata or age in different cycles.
     - Low
     - The zero fields are listed by name, ``tage_dir`` included, and a filtered read takes no part in the arbitration of training or the aging pass.
     - ``test-filter``, model compare of the final metadata
   * - F8. With ``CTRL.FILTER`` set, a filtered read that claims its macro like a prediction read takes a port cycle from training for nearly every block at the corrector and indirect tables, although its result is never used.
     - Medium
     - A filtered read takes no part in arbitration. With ``CTRL.FILTER`` clear it is made only in a cycle in which its array grants no training or aging access, so both settings train alike at the rate of the filtered one (dense back from 387 to 333 misses after the warmup).
     - ``test-filter``, ``test-unit-btb``, ``test-unit-tage``, ``test-unit-sc-loop``, ``make perf`` on dense
   * - F9. An interrupt cuts the last uncommitted instruction of block X (ID 12) in cycle r, and X retires in the flush cycle r + 1. A pending state that starts in r + 2 and ends at the retire of ID 12 would last until the ID is reused.
     - Medium
     - The redirect is pending from the cycle after its flush up to and including the retire of a block with its FTQ ID, and not at all when that block retires in the flush cycle. The FTQ never retires the named block in the flush cycle, which ``ol_pred_lpbuf`` asserts.
     - ``test-unit-lpbuf`` (pending cases), model self-test, ``lpbuf_*`` cases against the model
   * - F10. A ``FLUSH`` write of 0x100 (bit 8 names no structure) while locked. One sentence said a write that names a structure ends the lock, another that a write with a bit set drains and ends it.
     - Medium
     - A ``FLUSH`` write acts exactly when one of bits 0 to 7 is set, and other bits are ignored.
     - model self-test of a ``FLUSH`` write with no bit
   * - F11. The interface still said that with ``CTRL.FILTER`` clear every structure is read for every block and that a training write waits for a prediction read, and the baseline sentence named a macro where the rule names an array.
     - Low
     - The ``FILTER`` row and the table of requests that meet name the exception, and the baseline sentence names the array.
     - ``test-filter`` (read totals of both settings)
   * - F12. 16 bimodal-only updates are queued and ``CTRL.TAGE`` is cleared. A place freed after its last write leaves open when skipped, silent and discarded work frees it.
     - Low
     - An update has finished when its last work ends by a write, a silent completion, a skip or a discard, and skipped writes are all taken in every cycle the bit is clear. Places are freed in queue order after the update has finished.
     - ``make formal`` (drop rule, complete by induction), ``test-unit-update``
   * - F13. The text freed an entry's place in the cycle after its last write, while the queue frees places only from its head, so updates were dropped with fewer than 16 updates still working. The formal drop rule found it at a queue of 4.
     - Medium
     - The text now frees places in queue order, which per-array queue order needs without a collapsing queue.
     - ``make formal`` (drop rule), ``test-unit-update`` (no early drop)

Register-file storage and the timing structure
----------------------------------------------

The move of the FTQ and update-queue storage into one-read, one-write register files, the
loop-record restore from the oldest removed record, and the timing structure of the prediction
pipeline (the S4 override decided from registered inputs, the return stack taking its redirects
ahead of the FTQ's flush select, split event counters) were reviewed the same way, from the
documents alone. The S4 decision, the return-stack priority, the counter read with a carry on its
way, the loop restore across two consecutive flushes and the next-address write port held up in
every case worked through. The faults and gaps found are these.

.. list-table::
   :header-rows: 1
   :widths: 40 8 36 16

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1. A list of the update engine holds exactly five updates, all in flops. The oldest leaves in the cycle a new update for that array arrives, and the text said that every update is written to the register file and the sixth is read from it in that cycle, which returns the row before the write.
     - High as written
     - The text now says that an update whose place after the cycle's completion falls among the five oldest goes straight into the flops and never into the file, so the row read for the sixth was always written at least a cycle earlier. The design already did this.
     - ``test-unit-update`` (full-list phase), ``make formal`` at a queue of 4
   * - S2. A loop entry's older record retires in the cycle a flush removes its younger record. Restoring from the removed record's count before its block gives the count after the retiring block, while the committed count in that cycle is still the one before its training.
     - Medium
     - The text now states that a retire is applied before a flush of the same cycle, so a record whose block retires in the flush cycle is no prior record, and an entry left with no surviving record takes its committed count after that retire's training. The restore is checked against the previous search of the surviving records by an assertion in every simulation.
     - ``loop_restore_retire`` (at least 20 restores with ``CTRL.LOOP`` set and 5 with it clear, counted from the trace, every count compared with the model), ``test-unit-sc-loop``, the assertion in every simulation
   * - S3. While a locked loop replays and no block retires, ten FTQ register files are still read in every cycle although no reader can use the row.
     - Low
     - Every file has a read enable from early terms (request port free with a block waiting, hint pending, the announced view block live and final, next head complete), with assertions that a used row was read.
     - ``test-unit-ftq`` (reads per cycle and read assertions), byte-identical top-level logs
   * - S4. The retire cycle, the cycle each FTQ file is written, the clearing of an entry's outcome flags, the view port's IDs, the read addresses in a flush cycle, and the contents of an unwritten row after reset were not stated, and the FTQ relied on a resolution arriving before its commit, which no back-end rule said.
     - Medium
     - Each is stated in the FTQ storage section. Back-end rule 1 now covers lanes taken in the redirect's cycle and the next, and rule 4 (a resolution arrives before its commit) is added with its assertion. The contiguity check is qualified with a live previous block.
     - ``ResolveBeforeCommit_A`` and the FTQ read assertions in every test
   * - S5. A ``COUNT_CLEAR`` write meets a carry still on its way to the high part of a counter.
     - Low
     - The clear drops the carry with both parts, as the text now says.
     - ``count_clear`` (40 clears 254 to 260 cycles apart, each followed by reads of ``CYCLES`` and ``COMMIT_INSNS``)
   * - S6. In a way miss, a training write lands on the predicted way of the block's set during the first S2 cycle. The second S2 cycle takes the ways it does not read again from the macros' held outputs, which a macro whose output follows a write would change.
     - Low
     - ``ol_sram_sp`` holds its output from one read to the next, through writes, and the BTB keeps in a register only a write that was bypassed into the first read. A new macro behind the wrapper must keep that hold.
     - ``test-unit-btb``, way-miss runs against the model
