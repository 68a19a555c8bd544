Design review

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
     - ``older_redirect``, port assertions in every test
   * - 2. ``fence.i`` or ``sret`` ends block X and commits in the cycle its redirect arrives, so the redirect names a freed block and is lost.
     - High
     - A redirect is sent no later than the commit of its instruction and is processed before a commit of the same cycle.
     - ``serial_end_of_block``
   * - 3. A return-stack walk on redirect is overtaken by a new call or abandoned by a second redirect.
     - High
     - Committed stack plus pushes recorded per FTQ entry, restored exactly in one cycle.
     - ``consecutive_redirects``, ``test-unit-ras``
   * - 4. A one-cycle fetch lets predecode deliver a block before S4 reverses it, and decode redirects can name blocks younger than an override.
     - High
     - Predecode holds each response until its block is final, so a decode redirect is always older than any override.
     - ``s3_override``
   * - 5. A queued update or a micro-BTB fill lands after a BTB flush and leaks a target into the next process.
     - High
     - A flush discards the queued updates of its structures and drains the pipeline before its sweep. A BTB flush also clears the micro-BTB.
     - ``flush_btb``
   * - 6. A redirect cuts, and does not flush, the block that holds a loop count, so the count stays one too high.
     - High
     - A redirect rewrites the cut block's loop and return-stack records from the corrected outcome.
     - ``loops`` program for the return stack, ``test-unit-sc-loop`` for the loop records
   * - 7. Blocks fixed to aligned 32-byte regions thrash on three branches in one region and need two blocks for a loop that crosses a boundary.
     - High
     - Blocks start anywhere, cover at most 32 bytes and two branches, and end at the stored length.
     - ``throughput`` on ``shortloop`` and ``straight``, ``dense`` program
   * - 8. The locked loop buffer predicts the other body branches not taken.
     - Medium
     - A loop is eligible only when every block of its body before the closing block pushes no history bit and has no taken slot, so a locked replay predicts exactly what the arrays would.
     - ``fir``, ``loops`` and ``shortloop`` with ``CTRL.LPBUF`` set and clear (``s1_replay`` in the trace), the sequencer assertions
   * - 9. The corrector sum and threshold do not fit in S4 at 2.5 ns.
     - Medium
     - The corrector read starts in S2 and its sum is registered in S3.
     - ``sc_reversal`` and ``s4_meets_redirect`` for the function; ``make synth`` not run on this revision
   * - 10. 18-bit context tags exceed the state budget.
     - Medium
     - A 16-entry context map gives 4-bit context IDs.
     - ``context_reclaim`` (24 address spaces, the model flags any target from another context)
   * - 11. Way prediction misses on every block without a BTB entry.
     - Low
     - Per-set valid masks in flops, so empty sets are not read.
     - *planned* (way prediction)
   * - R1. A fetch error past the end of a block, or in the second half of a straddling instruction, faults the wrong instruction, and the fault repeats forever.
     - High
     - The response names its first faulting parcel. Earlier instructions are delivered, and the fault goes to the instruction holding that parcel under its own address.
     - ``fetch_fault_page``, ``test-unit-predec``
   * - R2. A trap on the first instruction of a block cannot be expressed, so the block never retires and the FTQ hangs. An interrupt before a call pushes the return stack twice.
     - High
     - Redirects carry ``cut_before``, which removes the named instruction with its history and return-stack effects. A block retires once nothing uncommitted remains in it.
     - ``interrupt_before_call``
   * - R3. Capturing a second loop overwrites the loop buffer while replayed blocks of the first loop still wait for delivery.
     - High
     - The storage is written as predecode takes each captured block for delivery and read as predecode loads each replayed block, both in FTQ order, so a new capture lands only after every older replayed block has been read.
     - ``loops`` (several loops captured in turn) with ``CTRL.LPBUF`` set, delivered stream against the recorded path
   * - R4. A partial-tag false hit on a 32-bit instruction at parcel 15 restarts two bytes too late and loses the second half.
     - Medium
     - A block whose last instruction is incomplete and whose successor does not follow it is cut before that instruction (predecode rule 4).
     - ``test-unit-predec``
   * - R5. Training writes of rows saved at prediction time undo the training of other counters in the same row.
     - High
     - Every training write reads the current row in a free port cycle, merges its own fields and writes the row back.
     - ``test-top`` (the model compares every written row)
   * - R6. Supervisor code of two processes shares one context, so one process's kernel-mode targets steer another's.
     - High
     - User and supervisor contexts are keyed by privilege and ASID, and machine mode is one context.
     - ``isolation_supervisor``, ``isolation_user``
   * - T1. A one-block loop reads one bimodal row every cycle, and an update queued before the loop needs another row that prediction never reads and never leaves free. It blocks every later update of that array, the queue fills and the loop's updates are dropped.
     - High
     - When an array's oldest update has waited 8 cycles without a grant, the update engine holds S1 for one cycle.
     - ``test-unit-update``, update drops per program in ``make perf``
   * - T2. Only the oldest update could take its row, and the responses named no row, so in a loop of P blocks with no free cycle one write completes every P + 1 cycles and P/(P + 1) of the updates are dropped.
     - High
     - Every returned read carries its row, and the four oldest updates of each array take their rows from any read. A tagged table returns one read per cycle.
     - ``test-unit-update``, update drops per program in ``make perf``
   * - T3. An indirect-table row captured before a context sweep is written back afterwards and revives an entry of the reclaimed ID for the next context.
     - High
     - A sweep drops every captured row of its arrays, and sweep reads are not returned.
     - ``test-unit-update``, ``context_reclaim``
   * - T4. The aging pass writes back a row captured before a tagged-table flush and undoes the flush.
     - Medium
     - A tagged-table sweep ends the aging pass and clears the aging count.
     - ``test-unit-update``
   * - T5. A prediction read returns a row in the cycle a training write changes it, and a younger update that captures it writes the old value back.
     - Medium
     - A row returned in the cycle of a write to it is patched with the written data.
     - ``test-unit-update``, ``test-top`` (the model compares every written row)
   * - T6. A BTB write lands while a block that read the same set is in S2, whose S3 fill then copies the old entry into the micro-BTB. A silent BTB update would never invalidate that copy.
     - Medium
     - BTB writes are never suppressed as silent, so the next BTB update of the block invalidates the copy. The stale fill itself remains, see the known issues.
     - ``test-top``
   * - T7. A far slot's region entry is reallocated while the BTB row stays the same, so a silent-write check suppresses the region write too.
     - Low
     - BTB writes are never suppressed as silent.
     - ``far`` program
   * - T8. An update that completes silently is invisible to the reference model, which then matches a later write to the wrong update.
     - Low
     - The trace reports every silent completion per array, and the aging pass waits while any queued update still needs its table.
     - ``test-top``
   * - P1. A tight loop keeps an indirect-table port busy, and an older update reaches its 8-cycle wait in the cycle a back-end redirect is broadcast. The starvation hold then delays S1 to r + 3 and the first fetch request past r + 3.
     - Medium
     - The latency bound is stated to hold only while prediction is not held, the starvation hold included, and the restart assertion allows for it. The hold itself is not moved off the restart.
     - ``test-top`` restart check, ``BackendRestartNext_A``
   * - P2. The interface said a redirect is accepted during the reset sweep, while every ready output is low then.
     - Low
     - Only flush and reclaim sweeps accept redirects, and the ready rows name the reset sweep.
     - ``reset_first_access``
   * - P3. The registered trace reports a threshold of 0 in the first cycle after reset.
     - Low
     - The trace register resets the threshold field to its reset value.
     - ``test-top``
   * - P4. A commit lane of a block that a same-cycle redirect removes, and a redirect that names an instruction already committed, pass the port assertions.
     - Low
     - None yet. Both are back-end rule violations that the harness never makes, and the assertions that would flag them are listed in the known issues.
     - not covered
