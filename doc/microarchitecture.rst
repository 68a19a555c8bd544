Olifants-BPU microarchitecture
==============================

This document gives the algorithms that decide every predicted value, the timing of every state
change that a later prediction can see, and the division into units. A reference model written
from it and from the interface specification predicts every block bit for bit.

Units
-----

=================== ========================================================================
Unit                Contents
=================== ========================================================================
``ol_bpu``          Top level, connects the units by name
``ol_pred``         Prediction stages S1 and S3, next-block selection, stalls, overrides
``ol_pred_s2``      Stage S2 inside ``ol_pred``: S2 description, way-miss hold, S2 reads
``ol_pred_s4``      Stage S4 inside ``ol_pred``: corrector reversal, indirect target, override
``ol_pred_lpbuf``   Loop-buffer sequencer inside ``ol_pred``: capture, lock, replay
``ol_ubtb``         32-entry fully associative micro-BTB
``ol_btb``          512-set, 4-way BTB with partial tags and pseudo-LRU, and its region table
                    (``ol_btb_region``)
``ol_tage``         Bimodal base with shared hysteresis, tagged tables (``ol_tage_table``)
``ol_sc_loop``      Loop predictor with its per-block records (``ol_loop``) and statistical
                    corrector (``ol_sc``)
``ol_ittage``       Three tagged indirect-target tables
``ol_ras``          Return stack with per-block records and one-cycle restore
``ol_hist``         Global and path history, folded histories, checkpoint array
``ol_ftq``          Fetch target queue with its fetch and hint pointers (``ol_ftq_fetch``),
                    redirect cut (``ol_ftq_redirect``), outcomes and commit update
                    (``ol_ftq_outcome``) and commit progress (``ol_ftq_commit``)
``ol_backend_reg``  Registers of the back-end redirect, resolution and commit ports
``ol_predec``       Response alignment, instruction boundaries (``ol_predec_scan``,
                    ``ol_predec_insn``), decode-time checks, lanes (``ol_predec_lanes``)
``ol_ibuf``         24-instruction buffer and decode port
``ol_lpbuf``        Loop buffer storage and the read of replayed blocks
``ol_update``       Update queue and the training writes, one engine per array
                    (``ol_update_btb``, ``ol_update_bim``, ``ol_update_tage``,
                    ``ol_update_sc``, ``ol_update_itt``), each with its own list of queued
                    updates (``ol_update_port``)
``ol_ctl``          CSR registers, enables, sweeps, contexts, clock enables, event counters
                    (``ol_ctl_counters``)
=================== ========================================================================

Arrays sit behind ``ol_sram_sp`` (one port, no write mask, read data in the next cycle) and
``ol_regfile`` (one read port with read data in the next cycle, one write port), and gated clocks
behind ``ol_clock_gate``.

Prediction pipeline
-------------------

A block enters S1 in the cycle its FTQ entry is allocated (S1 fires). It is in S2 one cycle later,
S3 two cycles later and S4 three cycles later, and it becomes final at the end of its S4 cycle.
A way miss keeps a block in S2 for a second cycle (Lookup filtering and way prediction), which
moves its S3 and S4 one cycle later. S3 and S4 advance every cycle. S1 does not fire in the first
cycle after reset, while the FTQ has no free entry, while ``ol_ctl`` holds prediction (a sweep, a
flush command, a reclaim, or a context lookup after a back-end redirect), while the update engine
raises its starvation hold (Training ports), in a cycle where a flush is broadcast, in the cycle
after a decode redirect, and in the first S2 cycle of a way miss. It may fire in the cycle after
the flush of a back-end redirect, because the registered redirect was read a cycle before its
flush.

In the cycle S1 fires for a block that starts at ``start``:

1. The micro-BTB is searched with ``start`` and the current context ID. On a hit, the S1
   prediction is ``predict_block(start, entry.desc, {ctr[1][1], ctr[0][1]}, s1_ras_top)``, with
   ``s1_ras_top`` as given below. On a miss it is a block of 16 parcels with no slots and
   ``next = start + 16`` parcels.
2. The BTB read and the bimodal and tagged-table reads are launched, when enabled and not
   skipped by Lookup filtering and way prediction. A replayed block makes none of them (Loop
   buffer).
3. The S1 prediction's history bits and path bits are pushed, and the history before the push is
   written to the checkpoint array at the block's ID and carried with the block through S2 to S4.
4. The FTQ entry is allocated and holds the S1 prediction.
5. The next cycle's S1 start is ``next`` of the S1 prediction.

``predict_block`` is the function of that name in ``ol_pkg``. The slots of a description are in
position order, and slot 1 is valid only when slot 0 is. The first valid slot that is a
non-conditional branch or a conditional predicted taken ends the block. The block then has
``len = pos + size`` and ``next`` equal to the slot target, or to ``ras_top`` for ``BR_RET`` and
``BR_RETCALL``. Without a taken slot the block has the description's length and
``next = start + len``. Every valid conditional slot up to and including the taken slot pushes one
history bit, its direction, in slot order. A taken slot pushes path bits ``(start + pos)[2:1]``.
The return-stack operation is a push of ``start + len`` for ``BR_CALL`` and ``BR_ICALL``, a pop
for ``BR_RET``, and a pop then a push for ``BR_RETCALL``.

``s1_ras_top`` is the value at the top of the return stack after the return-stack operations of
the S1 predictions of the blocks in S2 and S3 are applied, oldest first, to the stack as it stands
at the start of the cycle. Those blocks have not yet applied any operation, because a block applies
its operation at its own S3. The operation of a block's S1 prediction is the one that
``predict_block`` gives it. A value pushed under another context ID reads as zero, as on the stack
itself. While ``CTRL.RAS`` is clear no operation is applied, so ``s1_ras_top`` is the top of the
stack. A flush or override leaves no block in S2 or S3, so the first S1 after it reads the stack
as restored. For example, a call predicted at S1 in cycle t is in S2 in cycle t + 1, and a return
predicted at S1 in that cycle takes the address that the call pushes, although the push reaches
the stack only at the end of cycle t + 2.

In S2 the BTB, bimodal and tagged-table data arrive and are compared. S3 forms the main
prediction ``predict_block(start, desc, dir, ras_top)`` where ``desc`` is the BTB hit entry with
its targets expanded (or the miss description above, the micro-BTB copy of a filtered hit, or the
recorded description of a replayed block), ``dir[s]`` is the TAGE direction of slot ``s`` or the
loop predictor's (see Direction and target predictors; 0 when the slot is not conditional, and the
TAGE direction is 0 when ``CTRL.TAGE`` is clear) and ``ras_top`` is the return-stack top at the
start of the S3 cycle. S3 applies the block's return-stack operation, writes the block's loop
record and the FTQ entry, and forms the corrector sums. If ``next``, ``hist_cnt``, ``hist_bits``,
``path_push`` or ``path_bits`` differ from the S1 prediction, S3 requests an override. S4 applies
the corrector and the indirect tables, writes the final prediction and its metadata to the FTQ,
and requests an override when the final prediction differs from S3 in the same fields.

In S2 the loop predictor, the corrector and the indirect tables are read for the block, under the
conditions of Reads and what they see. A block in S2 makes these reads even in a cycle where a
flush removes it, which keeps the flush decision off the macro enables.

An S3 override of block X in cycle t flushes the blocks in S1 and S2, restores the history to X's
carried checkpoint and pushes X's S3 bits, and S1 fires for X's S3 ``next`` in cycle t + 1.

Micro-BTB
^^^^^^^^^

The micro-BTB has 32 entries in flops, each valid with a key (``start``, context ID), the BTB set
and way it was copied from, a block description with expanded targets, and a 2-bit counter per
slot. A lookup hits an entry whose key matches. Replacement is a tree pseudo-LRU over the 32
entries (31 bits) in heap order from the root, where a bit of 0 puts the victim in the lower
half, as in the BTB. A hit at S1 touches the hit entry at the end of that cycle.

In every S3 cycle of a block that was not flushed in that cycle, with ``CTRL.UBTB`` and
``CTRL.BTB`` set:

* BTB hit: the entry whose key equals the block's key is rewritten, or, if none, a victim is
  filled (the lowest invalid entry, else the pseudo-LRU victim). The entry takes the BTB set, way
  and description. Its counters become ``step(ctr[s], dir[s])`` when the key was present and
  ``dir[s] ? 2 : 1`` when it was not. ``step`` counts up on 1 and down on 0, saturating at 0 and
  3. The written entry is touched.
* BTB miss: an entry whose key equals the block's key is invalidated.

The S3 write lands at the end of the cycle, after the S1 touch of that cycle, and a victim is
picked from the tree with that touch applied. The lowest invalid entry is found
from the valid bits at the start of the cycle. The tree state is cleared with the entries. BTB and
region-table writes invalidate entries as the inclusion rules of Lookup filtering and way
prediction give, and those rules also decide when an S3 may not write. ``fence.i``, a micro-BTB
flush and a BTB flush invalidate every entry.

BTB
^^^

The BTB has 512 sets of 4 ways. A way holds one block entry (``btb_entry_t``: 12-bit tag, 4-bit
context ID, 5-bit length, two slots). A slot (``btb_slot_t``) holds valid, position, kind, RVC bit,
20-bit target offset, far bit (``far_target``) and region index. The set is ``btb_set_of(start)`` and the tag
``btb_tag_of(start)``. Valid bits (4 per set) and the pseudo-LRU state (3 bits per set) sit in
flops, because way prediction reads them for the S1 set, and a training write for its own set, in
the cycle of the access. A register file would need the S1 set a cycle ahead, at the end of the
S1 loop. The S2 compare and the row returned to the update engine use copies of the valid bits of
their set, which take every write to that set. A way hits when it is valid and its tag and context
ID match. With several hits the lowest way is taken.

The target of a slot is ``{start[38:21], offset}`` for a near slot and
``{region[index].upper, offset}`` for a far slot. A far slot whose region entry holds a different
context ID is treated as not valid, and when that leaves slot 1 alone, slot 1 moves to slot 0. The region table has 16 entries (18 upper bits and a context
ID) in flops. Reset and a BTB flush leave every entry with upper bits 0 and context ID 0, and such
an entry is used like any other. An entry invalidated by a context reclaim matches no region
lookup of a training write, and a far slot that names it is treated as not valid, until a training
write replaces it.

The pseudo-LRU state of a set is a 3-bit tree: bit 0 chooses between ways 0 and 1 (0) or 2 and 3
(1) as the victim side, bit 1 the victim within ways 0 and 1, bit 2 the victim within ways 2 and
3. Touching way w points every bit on its path away from w. A prediction read in cycle t that hits
touches the hit way at the end of cycle t + 1, or at the end of cycle t + 2 after a way miss. A
write touches the written way at the end of its cycle, after the prediction touch of that cycle.

A training write that allocates picks its victim after the prediction touch of the same cycle.
The region table is read in S2, so a region entry written in the S1 cycle of a block is already
used for that block's targets.

The arrays are eight ``ol_sram_sp`` instances of 256 rows, one per way and half of the sets. The
half is set bit 8 and the row is set bits 7 to 0. A prediction read enables the four macros of
its half, or fewer while ``CTRL.WAYPRED`` is set (see Lookup filtering and way prediction).

Bimodal
^^^^^^^

The bimodal has 8,192 prediction bits and 2,048 hysteresis bits. Slot ``s`` of a block uses index
``i = {bim_block_of(start), s}`` (13 bits). Its prediction bit is bit ``i[4:0]`` of row
``i[12:5]`` of the prediction macro (256 x 32), and its hysteresis bit is bit ``i[4:2]`` of row
``i[12:5]`` of the hysteresis macro (256 x 8), so four entries share a hysteresis bit. Both
macros are read with one row address. A counter is ``{prediction, hysteresis}``. Training with
outcome ``taken`` sets it to ``min(c + 1, 3)`` when taken and ``max(c - 1, 0)`` when not taken.
The sweep writes prediction 0 and hysteresis 1 (weakly not taken).

Return stack
^^^^^^^^^^^^

The return stack is a circular 32-entry stack with a 5-bit top pointer. A push writes position
``top + 1`` and moves the top there, a pop moves the top down by one, and ``BR_RETCALL`` pops and
then pushes. The value at the top is the predicted return address (zero after reset). The
committed stack holds the values of committed pushes. The speculative value at a position is the
value of the youngest surviving block that pushed there, or else the committed value. The block's
record (top pointer before its operation, operation, pushed value and context ID) is kept per
block ID. A flush that keeps block X up to a cut restores the top to X's pointer before its
operation and applies X's rewritten operation, and removes every younger record. Each retired
block's push writes the committed stack. Entries pushed under another context ID read as zero.

``ol_ras`` keeps the top pointer, the value at the top and the values one and two below it in
registers, and ``ol_pred`` forms ``s1_ras_top`` from these three values and the pushes of its S2
and S3 blocks. The pick between them depends only on the registered S1 operations of the S2 and
S3 blocks, so the stack values pass one level of selection on the S1 loop. A pop loads the new
value two below the top from a search of the records for the position three below the top. A
restore searches the three positions below the restored pointer, starting one position lower
when the restored block pops, and the view kept for an S4 override holds the value three below
the top as well.

History
^^^^^^^

The global history is a 512-bit ring with a head pointer. ``h[k]`` is the k-th most recent bit
(``h[0]`` newest). A push writes the bit at the head and advances it. The path history is 16 bits
and a path push shifts two bits in at the bottom. For every table with history length L and fold
width W, the folded history is ``f[j] = XOR of h[k] for k < L and k mod W = j``. The folds are:

.. list-table::
   :header-rows: 1

   * - Tables
     - History lengths
     - Fold widths
   * - TAGE 1 to 6
     - 8, 16, 32, 64, 128, 256
     - index 9, tag A 9, 9, 10, 10, 11, 12, tag B one less than tag A
   * - ITTAGE 1 to 3
     - 16, 64, 256
     - index 8, tag 10

A checkpoint (``ol_ckpt_t``) is the head, path history and every fold before a block. After
reset the ring, path and folds are zero. A ``FLUSH`` command leaves the history alone.

Flushes and redirects
---------------------

``ol_ftq`` takes at most one flush per cycle, by priority: back-end redirect, decode redirect, S4
override, S3 override. A flush keeps block X up to its cut and removes every younger block.

For a back-end or decode redirect that names offset ``off`` of block X, with ``size`` the
instruction's parcels:

* X's length becomes ``off`` with ``cut_before`` and ``off + size`` without it, and X ends there.
* X's history bits become one 0 for every conditional slot of X's final prediction with position
  below ``off``, followed, when the named instruction is ``BR_COND`` and ``cut_before`` is clear,
  by its ``taken`` bit. At most two bits are kept, and a third is not pushed.
* X pushes path bits ``(pc)[2:1]`` of the named instruction when it is a taken branch and
  ``cut_before`` is clear.
* X's return-stack operation becomes that of the named instruction when it is a taken call or
  return and ``cut_before`` is clear, otherwise none. The pushed value is ``pc + size``.
* The next block starts at the redirect target. For a decode redirect of an unpredicted return,
  the target is the value the return pops.

A back-end or decode redirect with ``cut_before`` at offset 0 leaves nothing of X, so it removes
X as well.
Its flush has ``whole`` set, the tail returns to X's ID, X never retires, and the history and
return stack are restored to the state before X with nothing pushed. Every other flush has
``whole`` clear and keeps X with length ``cut``. An S3 or S4 override keeps its block with its new
prediction and carries that prediction's history bits and return-stack operation.

The back-end redirect, resolution and commit ports are registered at the boundary. A back-end
redirect accepted in cycle r is processed in cycle r + 1: it is broadcast in cycle r + 1, ahead of
any decode redirect or override of that cycle, X's checkpoint (read in cycle r with the ID on the
port) is loaded with X's new bits at the end of cycle r + 1, the return stack is restored by the
end of cycle r + 1, and S1 fires for the target in cycle r + 2. S1 may fire in cycle r, and a
decode redirect or override of cycle r is taken in cycle r. Resolutions and commit lanes accepted
in cycle r take effect in cycle r + 1, after the redirect accepted in cycle r, and a resolution of
cycle r younger than the redirect of cycle r is dropped. A decode redirect accepted in cycle d is
broadcast in cycle d, its checkpoint read in cycle d and loaded at the end of cycle d + 1, the
return stack is restored at the end of cycle d + 1, and S1 fires for its target in cycle d + 2. When a back-end redirect arrives on the port in cycle d, the
checkpoint read of cycle d is the back-end redirect's, because its flush in cycle d + 1 replaces
the decode redirect's restore.

Fetch target queue storage
--------------------------

``ol_ftq`` keeps each field of an entry where its readers can reach it. A field that is read in
the cycle its block ID arrives on a port (a redirect, a resolution or a commit lane), or that is
read for every entry at once, is held in flops. A field whose reader knows its entry a cycle ahead
is held in an ``ol_regfile`` of 32 rows, one file per reader, and the reader addresses the file
with the entry it will read in the next cycle. A write to the row being read in the same cycle
is forwarded from a register, because the file returns the row as it was before the write.

======================== ============================== ================================ ====================================
Field                    Storage                        Written                          Read
======================== ============================== ================================ ====================================
Start                    Flops                          Allocation                       Redirect flush (path bits, pushed
                                                                                         return address)
Start                    Five register files            Allocation                       Fetch request, prefetch hint,
                                                                                         ``view_next_start_o``, contiguity
                                                                                         of the next allocation
Length, taken slot       Flops                          Allocation (length), S3, S4,     Commit lanes, redirect, retirement,
                                                        redirect                         view
Slot valid, position,    Flops                          S4                               Redirect, resolutions
kind
Context ID, loop-buffer  Flops                          Allocation, S3 (mark)            In-use mask, fetch skip, view,
mark                                                                                     retirement (mark)
Start, slots             View register file             S4                               View
Next address             Register file                  S4, redirect, return-stack fix   View
Start, context ID,       Metadata register file         S4                               Retirement
slots, metadata
Outcomes and their flags Flops                          Resolutions, back-end redirect   Retirement
Resolved target          One register file per          Resolution                       Retirement
                         resolution lane
Cut branch or            Register file                  Back-end redirect                Retirement
redirected target
======================== ============================== ================================ ====================================

An entry is written in these cycles: the allocation in the cycle S1 fires for its block, the S3
write in the block's S3 cycle, the final write in its S4 cycle, a decode redirect in the cycle it is
taken, the return-stack fix in the cycle after that, and a back-end redirect, resolution or commit
lane accepted on its port in cycle r in cycle r + 1. An entry is done from the cycle after the
commit lane or redirect that leaves it nothing to commit takes effect, and the oldest entry retires
in the first cycle in which it is done, at most one entry per cycle. The retirement files are read
at the next head in the cycle before the retirement, so they return every write made up to the cycle
before that read. For example, when a resolution is accepted in cycle c - 1 and the commit of the
block's last branch in cycle c, the resolution is written in cycle c, the head is read in cycle
c + 1 and the block retires with the resolved target in cycle c + 2. A resolution accepted in the
same cycle as the commit of its branch would miss that read, which back-end rule 4 of the interface
specification forbids.

The start files, the view and next-address files and the retirement files each have a read
enable. A file is read only in a cycle where its reader can use the row in the next cycle, and
otherwise its output keeps the row it last read. The enables of the start and retirement files
are formed from registered state, the registered back-end ports, the decode redirect valid, the
fetch and hint readies and the S3 and S4 stage valids, never from the S3 or S4 override decision.
The view and next-address files are enabled from ``view_next_id_i``, which an override reaches
through predecode (see below). Assertions check that every row a port or an allocation uses was
read for it.

=================== ============================= ============================================
File                Read address                  Read enable
=================== ============================= ============================================
Start, fetch        Next fetch pointer            A block from the oldest unanswered request
                                                  to the tail is not replayed, or a block that
                                                  is not replayed can be allocated, except
                                                  while a request that came from the file
                                                  waits for the port with nothing outstanding
Start, hint and     Next hint pointer, and the    As for the fetch file, with at least two
hint ahead          block two after the next      blocks from the oldest unanswered request to
                    fetch pointer                 the tail, or a hint waits for the port
Start, view next    The block after               That block is in flight or is the tail, or
                    ``view_next_id_i``            ``view_next_id_i`` is neither the viewed block
                                                  nor the one after it
Start, previous     Entry before the next tail    A back-end or decode redirect that removes
                                                  its block whole is offered
View, next address  ``view_next_id_i``            That block is final (a final write to it is
                                                  forwarded), or it is neither the viewed block
                                                  nor the one after it
Resolution lanes,   Next head                     The head or the entry after it names the
redirect                                          file in its flags, and the entry after the
                                                  head is done or a commit lane, back-end
                                                  redirect or decode redirect is offered
Metadata            Next head                     The head moves, or an S4 write hits the row
=================== ============================= ============================================

The start files are read at the next fetch and hint pointers and at the tail after this cycle's
flush and kill, so a flush that moves a pointer changes the row read in its own cycle. The flush
removes blocks per source, each decided from the source's early block ID, and the override valid
only selects among these results on the way to the read address. After a kill the fetch pointer
returns to the oldest unanswered request, which is read in the kill cycle, so the reissued request
can leave in the next cycle. After an S3 override of block X, S1 fires in the next cycle and its
allocation compares with X's start, which the override cycle loads from the S3 prediction into the
register described below, so no read is needed. For a back-end redirect accepted in cycle r, the
first block of the new path is allocated in cycle r + 2, its start is forwarded to the fetch file
output, and its request leaves in cycle r + 3. A hint is either the held hint pointer or the block
two after the fetch pointer, so both rows are read and the hint rule picks one in the next cycle,
which keeps the hint rule out of the read address.

``ol_predec`` drives ``view_id_i`` and ``view_next_id_i`` from its load pointer, for replayed blocks
as for fetched ones, and both are 0 after reset. ``view_id_i`` names the next block that predecode
will take, and ``view_next_id_i`` is its value in the next cycle, so the view and next-address files
are read at ``view_next_id_i``. It is one more than ``view_id_i`` in a cycle where predecode takes
the viewed final block, and otherwise equal to it. A flush that removes the viewed block moves it to
the new tail, which is the removed block's own ID after a whole flush, so the ID repeats, and the
cut block plus one after a cut older than the viewed block. An S3 or S4 override never removes the
viewed block, because it removes only blocks that are not final. Predecode takes no block in any
flush cycle, though, so in an override cycle ``view_next_id_i`` equals ``view_id_i``, and the
override valid reaches the view read address and enable through that hold.

The enable terms hold for these reasons. A flush either keeps the fetch pointer, moves it to the new
tail where no block waits, or kills and rewinds it to a block counted in its enable. A held request
keeps its row in the file output, because a live row is written only at its allocation. The start of
the block before the tail is kept in a register, loaded by every allocation and by every flush that
keeps its block (from the S3 or S4 prediction or from the start flops the redirect reads anyway), so
the file is needed only after a whole flush and then keeps its row until the next allocation. An
entry can only be done after a commit lane or a redirect. A resolution written in the cycle of the
read never meets the next retirement (back-end rule 4), and a redirect written then is forwarded, so
the flags at the start of the cycle choose the target files. In ``make test-unit-ftq`` the ten files
make 4.74 reads per cycle, against 10 with every read enabled.

The contiguity of a new block is noted only when the block before it is in flight. The row before
the tail of an empty queue may never have been written since reset (row 31 at the first allocation,
or a row after a whole flush of the first blocks), and it never reaches the contiguity flag. The
file outputs hold no defined value after reset. Every reader qualifies them with control state that
is reset (a live block, a final flag, a done flag, a valid flag), so no control state takes its
value from an unwritten row.

The next-address file has one write port. A redirect takes it ahead of an S4 write, whose block
the same flush removes. The return-stack fix comes in the cycle after a decode redirect, which has
emptied S2 to S4, so it never meets an S4 write. A redirect in that cycle names the fixed block or
an older one and takes the port.

A resolved indirect target can come from either resolution lane and from the back-end redirect in
one cycle, so each writer has its own file, and a field per entry names the file written last. The
outcome flags of an entry (conditional outcomes, target and cut branch) are cleared when the entry
is allocated, never at retirement, and the field naming the target file is read only while the
target flag is set. A back-end redirect with ``cut_before`` at offset 0 removes its block whole. It
sets no outcome flag, a resolution of the same instruction in its cycle is dropped, and any flags
set earlier stay in the removed entry, unread, until the entry is allocated again. The branch a
back-end redirect cuts a block at and a target the redirect resolves share the redirect's row. A
later redirect of the same block names an instruction no younger than the earlier one (back-end rule
1), so a target it overwrites lies past the cut and is never used. The resolution files are not
forwarded, because a resolution arrives in a cycle before the commit of its branch (back-end rule
4). The redirect file is forwarded, because a redirect and the commit of its block can share a
cycle.

Some fields are held more than once, one copy per reader: the start in flops, in the five start
files, in the view file and in the metadata file, the slots in flops, in the view file and in the
metadata file, and the context ID in flops and in the metadata file. Each file copy replaces a
read port of 32 flop entries.

Predecode
---------

``ol_predec`` takes the responses in order, holds each until its block is final, and finds the
instruction boundaries from the block start, or from parcel 1 when the previous block's last
instruction straddled into it. It walks the instructions in order up to the block's length and
stops at the first instruction to which one of these rules applies. The rule with the lowest
number is applied, and it raises a decode redirect naming the instruction. Every response holds
16 parcels, so an instruction that crosses the predicted length is still complete for rules 1 to
3 unless it starts at parcel 15. Such an instruction is complete for rules 1 to 3 when the next
block on the path starts right after the block, with its second parcel from that block's
response. The rules are:

1. A JAL that is not the predicted taken slot with the same kind and target: taken, kind
   ``BR_JAL`` or ``BR_CALL``, target ``pc + imm``.
2. A return (``BR_RET`` or ``BR_RETCALL``) that is not the predicted taken slot of that kind:
   taken, target from the return stack.
3. The instruction that contains the predicted taken slot position, when it does not start there
   as a branch of the slot kind and size (or, for a direct kind, its target differs): not taken, kind as decoded (``BR_NONE``
   for a non-branch), target ``pc + size``, unless rule 1 or 2 applies to it.
4. A last instruction that is an incomplete 32-bit instruction while the next block on the path
   does not start right after the block: ``cut_before``, target the instruction's own address.
5. A block that starts with the second half of the previous block's last instruction and whose
   prediction ends inside that half (length 1, or a taken slot at position 0): ``cut_before`` at
   offset 0, kind ``BR_NONE``, target the block start plus one parcel. The block holds no
   instruction of its own, so it is removed whole.

Rules 1 and 2 also send a decode update to ``ol_update`` with the instruction as the new branch,
the block's final slots, no conditional outcomes and zero metadata.
The instructions after the named one are not delivered, and the named one is the block's last.

Predecode takes at most one block per cycle for delivery, in FTQ order, into two stages. Stage 0
holds the block in delivery. It raises the block's decode redirect, completes a straddling
instruction from the next block's first parcel, and holds the block's last instruction until
both are done. Stage 1 holds the next block of the path, already scanned. Every cycle up to eight
instructions (``predec_width``) go to the instruction buffer, those of stage 0 first. When stage 0
delivers the rest of its block and leaves lanes free, the lanes run on into the block in stage 1
in the same cycle, which then moves to stage 0 unless it is finished too. Stage 1 holds back its
last instruction when a rule names it or it waits for its second half, so that every decode
redirect is raised from stage 0. The instruction buffer takes a beat only whole and only when it
has room for eight instructions.

The second half of a straddling instruction in stage 0 is read from the response at the head of
the queue, or from stage 1 once the next block is there. If that parcel faults, the block in
stage 1 is dropped and no block is taken, because the trap of the fault removes every younger
block.

Training
--------

When a block retires (its last instruction commits, or a ``cut_before`` redirect leaves it with no
uncommitted instruction), ``ol_ftq`` forms a commit update (``ol_update_t``) from its final
prediction and outcomes:

* ``cond_valid[s]`` and ``cond_taken[s]``: slot s is a conditional slot of the final prediction
  below the block's final length, and a resolution or redirect gave its outcome.
* ``new_*``: the branch the block was cut at by a back-end redirect, when it was taken and is not
  a slot of the same position and kind. Without such a branch, an indirect slot below the final
  length whose resolved target differs from its predicted target (``meta.itt.target``, the final
  ``next``). The new branch of such an indirect slot has the slot's kind and the size and target
  of its outcome. An update carries at most one new branch, and the cut branch comes first.

An update is queued only when it needs a write (see Metadata and the commit update). A decode
update always needs a BTB write. Commit and decode updates of one cycle are queued in that order.
A decode update reaches the queue in the cycle after its decode redirect is taken. An update that finds the 16-entry queue full is dropped and counted. Each array takes its
writes in queue order, with the port rules of Training ports. Prediction reads always win the
port.

A BTB write for update U finds the way whose tag and context ID match U's block. If none matches,
it allocates the lowest invalid way, else the pseudo-LRU victim, as an entry of length 16 with no
slots. The new slot N takes U's new branch (offset ``target[20:1]``, far when
``target[38:21]`` differs from ``start[38:21]``, region entry matched by upper bits and context
ID, else allocated round-robin). If N is a 32-bit instruction at position 15, N is not inserted
and takes no region entry, the length becomes 15 and slots from position 15 on are removed. A return slot (``BR_RET``,
``BR_RETCALL``) stores offset 0 as a near slot and takes no region entry. Otherwise N replaces the slot at
its position, or is added. With three slots, the two lowest positions are kept and the length
becomes the position of the third. With N past the entry's length, the length becomes 16. A far N
takes or allocates its region entry even when it is the third slot and is not kept.

While ``CTRL.BTB`` or ``CTRL.TAGE`` is clear, the writes of that array are skipped, including
those already queued, all in every cycle the bit is clear. The same holds for ``CTRL.SC`` and
``CTRL.ITTAGE``, and a ``FLUSH`` discard skips the writes of its arrays in the same way. An update
has finished in the cycle in which its last work ends, by a write, a silent completion, a skip or a
discard, on every array it needs. The queue decides a drop on its occupancy at the start of the
cycle. Places are freed in queue order: an entry's place is free from the cycle after it has
finished when every older entry's place is free by then, and otherwise together with the last of
them. An entry that has finished can therefore still hold its place behind an older entry that
waits for a port.

A bimodal write trains, in slot order, the counter of every slot with ``cond_valid`` set.

Verification trace
------------------

=================================== ==========================================================
Field                               Meaning
=================================== ==========================================================
``s1_valid``, ``s1_id``, ``s1_pc``  S1 fired for a block
``s1_ubtb_hit``, ``s1_next``        Micro-BTB hit and the S1 next address
``s1_hist_cnt``, ``s1_hist_bits``   History bits pushed at S1
``s1_ghist``, ``s1_path``           The 256 newest history bits (bit 0 newest) and the path
                                    history before the block
``s1_replay``                        The S1 block is replayed by the loop buffer
``s2_way_hold``                     The block in S2 stays for a second cycle (way miss), clear
                                    when a flush of that cycle removes it
``final_valid``, ``final_id``,      A block became final with this prediction, and the
``final_pred``, ``final_ras_ptr``,  return-stack top pointer and value its S3 used
``final_ras_top``
``flush``                           The flush of this cycle (``ol_flush_t``)
``upd_commit_*``, ``upd_decode_*``  An update reached the queue, queued or dropped
``btb_wr_*``                        A BTB write with set, way and entry
``btb_offer_*``                     A write offered to the BTB training port (``valid`` and
                                    ``write``), granted or not, with its set and region flag
``bim_wr_*``                        A bimodal write with row and data
``retire_valid``, ``retire_id``     A block retired
``final_meta``                      Metadata of the block in ``final_*``
``tage_wr_*``, ``sc_wr_*``,         Tagged-table, corrector and indirect-table writes with row
``itt_wr_*``                        and data, ``tage_wr_aging`` for an aging write
``sc_thr``                          Corrector threshold at the start of the cycle
``loop_spec``                       Speculative count of every loop entry at the start of the
                                    cycle
``*_silent``                        An update completed its work on that array with no write
                                    (bimodal, each tagged table, corrector, each indirect table)
=================================== ==========================================================

Flush commands and contexts
---------------------------

A ``FLUSH`` write accepted in cycle c holds S1 from cycle c + 1 when one of bits 0 to 7 is set.
Other bits are ignored, and a write with none of bits 0 to 7 set has no effect. In the first cycle d after c in
which S2 to S4 are empty, the queued updates of the named structures are discarded, together with
those that reach the queue up to and including cycle d. The structures are cleared in cycle d + 1,
and the arrays among them are swept over the following 256 cycles before S1 is released.

The return-stack clear in cycle d + 1 zeroes the committed stack, the top pointer and every value
pushed by a block in flight, after the restore and the retire of that cycle. The pointers recorded
for the blocks in flight are kept, so a later redirect of such a block restores its pointer, and
the values it finds are zero unless pushed after the clear. A decode redirect taken in cycle
d + 1 finds the stack already clear: the pointer is zero afterwards, and a return that it names
pops zero. A back-end redirect accepted in cycle d restores the stack in cycle d + 1 ahead of the
clear, so the pointer is zero afterwards too. One accepted in cycle d + 1 restores its pointer in
cycle d + 2 like any later redirect.

The loop table with the loop records of the blocks in flight, and the corrector threshold, are
likewise cleared at the end of cycle d + 1, after the retire of that cycle, so a loop or threshold
training of that retire is lost. A ``TAGE`` flush also clears the aging count and ends an aging
pass that is running.

The context of a back-end redirect accepted in cycle r is looked up in cycle r + 1, when the
redirect is processed, so the blocks that S1 predicts from cycle r + 2 carry the new context ID. The map gives a
context already in it its ID, and a new context the lowest free ID. When no ID is free, the least
recently used ID is reclaimed, leaving out the current ID and every ID that a block in flight or a
queued update carries. While no ID qualifies, the lookup is repeated every cycle with S1 held.
A lookup that finds its context in the map or a free ID completes in its cycle, even when a
``FLUSH`` write with one of bits 0 to 7 is accepted in that cycle. A lookup that needs a reclaim
and such a write in the same cycle take the flush first, and the lookup is repeated after it.
A back-end redirect accepted during a flush command is processed as usual, and its context is
looked up in the first cycle in which the command would let S1 fire, with S1 held in that cycle.

A reclaim invalidates only the entries that carry the ID, so every other context keeps its
training. A reclaim decided in lookup cycle l holds S1 from cycle l. In the first cycle d after l
in which S2 to S4 are empty, nothing is discarded, because no queued update carries the ID. In
cycle d + 1 these entries are invalidated:

* every micro-BTB entry with the ID (the replacement tree is kept),
* every region-table entry with the ID,
* every committed return-stack value pushed under the ID, which becomes zero. A committed push in
  the same cycle is written as usual.

From cycle d + 2 the BTB and the indirect tables are swept for 512 cycles (``ol_sweep_t`` with
``ctx_only`` set, ``ctx`` the reclaimed ID and ``mask`` naming the BTB and the indirect tables).
Row r is held in cycle d + 2 + 2r with ``phase`` 0 and in cycle d + 3 + 2r with ``phase`` 1. In
phase 0 the BTB reads row r of both halves (sets r and r + 256), and in phase 1 it clears the
valid bit of every way whose stored context ID is the reclaimed one. The indirect tables read row
r in phase 0 and in phase 1 write it back with the valid bit cleared in every entry that carries
the ID. No training
write of the BTB or the indirect tables is granted from cycle d + 2 to d + 513, so every training
write lands either before its set is read or after the sweep. In cycle d + 513 the ID is given to
the new context, and S1 may fire again from cycle d + 514. The direction predictors and the loop
predictor are not tagged and keep their contents.

A back-end redirect accepted during a reclaim is processed as usual, and its context is looked up
in the first cycle after the reclaim, with S1 held until then. The CSR port accepts no request
during a reclaim, so a ``FLUSH`` write waits until it ends. A reset abandons a reclaim, and the
reset sweep clears every structure and the map.

Direction and target predictors
-------------------------------

This section gives the tagged TAGE tables, the loop predictor, the statistical corrector (SC) and
the indirect predictor (ITTAGE), how they change the prediction at S3 and S4, and how they are
trained. Hashes, entry layouts and the TAGE pick are functions and types of ``ol_pkg``, which
every unit uses, and the reference model implements the same functions under the same names.

Index and tag hashes
^^^^^^^^^^^^^^^^^^^^

Every hash is an XOR of bits of the block start ``s``, numbered as address bits (``s[9:1]`` is
address bits 9 to 1), and, where named, of the folds and path history in the checkpoint before
the block (``ol_ckpt_t``, see History). The tagged-table tag keeps only the low 9 to 12 bits of the
result, as the table's tag width gives.

=========================== ======================== =============================================
Hash                        Function                 Value
=========================== ======================== =============================================
BTB set                     ``btb_set_of``           ``s[9:1] ^ s[18:10]``
BTB tag                     ``btb_tag_of``           ``s[21:10] ^ s[33:22] ^ {7'b0, s[38:34]}``
Bimodal block               ``bim_block_of``         ``s[12:1] ^ s[24:13]``
Tagged row, table t         ``tage_row_of``          ``s[9:1] ^ s[18:10] ^ tage_idx[t]``
Tagged tag, table t         ``tage_tag_of``          ``s[12:1] ^ s[24:13] ^ tage_tag_a[t] ^
                                                     {tage_tag_b[t], 1'b0}``
Loop key                    ``loop_tag_of``          ``s[14:1] ^ s[28:15]``
Corrector row               ``sc_row_of``            ``s[8:1] ^ s[16:9] ^ s[24:17]``
Indirect row, table j       ``itt_row_of``           ``s[8:1] ^ s[16:9] ^ itt_idx[j] ^ path[7:0]``
Indirect tag, table j       ``itt_tag_of``           ``s[10:1] ^ s[20:11] ^ itt_tag[j]``
=========================== ======================== =============================================

Two different block starts share a BTB set and tag only when they differ in bits 38 to 22,
because the set and tag together keep bits 21 to 1.

Reads and what they see
^^^^^^^^^^^^^^^^^^^^^^^

================== ============= ========================================= =======================
Structure          Read launched Condition                                 Result used
================== ============= ========================================= =======================
Bimodal, tagged    S1            ``CTRL.TAGE``                             S3
tables
Loop predictor     S2            ``CTRL.LOOP``                             S3
Corrector          S2            ``CTRL.SC``, the block's S1 launched or   S4
                                 filtered the bimodal and tagged-table
                                 read, and ``CTRL.FILTER`` clear or a
                                 conditional slot of the S2 description
                                 with ``low_conf``
Indirect tables    S2            ``CTRL.ITTAGE``, not a replayed block,    S4
                                 and ``CTRL.FILTER`` clear or a valid
                                 ``BR_IJMP`` or ``BR_ICALL`` slot in the
                                 S2 description
================== ============= ========================================= =======================

The S2 description is the one S3 uses: the BTB hit entry, or the miss description. A read skipped
by the filter is one whose result would not be used, so the filter never changes a prediction.
The ``CTRL`` bits are sampled when the read is launched, and a result is used only by the block
that launched the read. A structure that was not read for a block counts as missing (no loop
match, no corrector use, no indirect hit). A read that the filter skips, or would skip, counts as
not read for the metadata and the training port whatever ``CTRL.FILTER`` holds (Filtering and
training).

A training write to a macro in cycle t is seen by every prediction read of that macro launched in
cycle t or later. A loop-table change made at a retire in cycle t is seen from cycle t + 1. The
corrector threshold is likewise updated at the end of the retire cycle.

Tagged tables
^^^^^^^^^^^^^

There are six tables, t = 0 to 5, with history lengths 8, 16, 32, 64, 128 and 256 and tag widths
9, 9, 10, 10, 11 and 12 bits. Each has 512 rows of two entries (``tage_line_t``), entry s for slot
s. An entry (``tage_entry_t``) holds a tag, a 3-bit counter ``ctr`` and a 2-bit useful counter
``u``. Tags narrower than 12 bits sit in the low bits and the rest are zero. There is no valid
bit. The reset sweep and a ``FLUSH`` write every entry with tag 0, ``ctr`` 3 and ``u`` 0.

For a block with start ``start`` and checkpoint ``ckpt`` (the history before the block), table t
is read at row ``tage_row_of(start, ckpt, t)`` and compared with ``tage_tag_of(start, ckpt, t)``.
Row bit 8 selects one of the table's two macros (256 x 34), and bits 7 to 0 the macro row, so a
prediction read enables one macro per table. Entry s of table t hits when its tag equals the tag.

``tage_pick`` gives, for slot s, the provider (the hitting table with the longest history, or the
bimodal when none hits), the alternate (the next hitting table below the provider, or the
bimodal), and the TAGE direction. The provider's direction is ``ctr[2]``. When the provider is a
table entry with ``ctr`` 3 or 4 and ``u`` 0, it is treated as newly allocated and the alternate's
direction is used instead. ``low_conf`` is set when the provider's ``ctr`` is 2 to 5, or, with no
hitting table, when the bimodal counter is weak (prediction and hysteresis bits differ).

Loop predictor
^^^^^^^^^^^^^^

The loop predictor has 32 entries in flops (``loop_entry_t``): valid, a 14-bit key
``loop_tag_of(start)``, the slot, the direction ``dir`` that continues the loop, the trip count
``trip``, the committed iteration count ``iter``, a 2-bit confidence and a 2-bit age. It follows
one conditional slot of one block start. An entry is confident when its confidence is 3.

In S2 the entries are searched for a valid entry whose key equals the block's key. If several
match, the lowest slot, and then the lowest entry, is taken. The match is used at S3 only when its
slot is a valid ``BR_COND`` slot of the S2 description. The search sees the entries as they stand
at the start of the S2 cycle. The matched entry's valid bit, confidence, ``dir`` and ``trip`` are
read at the start of the S3 cycle, like its speculative count, so a retire in the S2 cycle that
changes the entry is already seen, and an entry that is no longer valid is not confident.

Each block in flight with a loop match has a loop record: the entry index, the slot's position and
the number of conditional slots before it, whether the slot is kept, the speculative count before
the block, and the ID of the next older kept record of its entry (its prior record). The count after
the block is not stored, because it equals the count before of the next younger kept record, or, for
the youngest, the entry's speculative count. The speculative count of entry e is the count after the
block of the youngest surviving block whose kept record names e, or else the committed ``iter`` of
e. The counts of every entry are kept in flops and updated in the cycle of each record write, retire
and flush. At a flush, an entry whose records the flush removes or rewrites takes the count before
the oldest of those blocks, or the committed ``iter`` (after the training of a retire in the same
cycle) when that record has no prior record left, so no surviving record is searched. A retire is
applied before a flush of the same cycle. A record whose block retires in the flush cycle is
therefore no prior record, and an entry left with no surviving record takes its committed
``iter`` after that retire's training, which is unchanged while ``CTRL.LOOP`` is clear. A
rewritten record that stays kept then sets its entry as any record write does.

At S3, the count ``spec`` of the matched entry is read as it stands at the start of the S3 cycle.
The loop direction is ``!dir`` when ``spec`` equals ``trip``, else ``dir``. When the entry is
confident, the loop direction replaces the TAGE direction of the slot (loop ``used``). The block
has a match only when ``CTRL.LOOP`` was set in its S2 cycle, where the search is launched, so a
``CTRL`` write accepted in that cycle or later does not change the block's loop direction.

The record of a block is written at its S3 when its match slot is a valid ``BR_COND`` slot of the
S3 description, and a block without such a match has no record. Let p be the slot's position and
k the number of valid conditional slots before it. The slot is kept when ``p < len`` and
``k < hist_cnt``, where ``len``, ``hist_cnt`` and ``hist_bits`` are those of the block's S3
prediction or of the flush. Its outcome o is then ``hist_bits[k]``, and the count after the block
is ``before + 1`` (saturating at 1,023) when o equals ``dir``, and 0 otherwise. A record whose
slot is not kept takes no part in the speculative counts and is nobody's prior record.

Every flush that keeps the block (overrides and redirects) decides again whether the slot is kept,
from the flush's length and history bits. The match, the count before, p and k stay as the S3
wrote them while the block is in flight, so a later flush that keeps the slot (an S4 override that
reverses an earlier taken slot, for example) makes the record count again. The ``dir`` compared
with o is the entry's at the start of the cycle of the S3 or of the flush. A flush with ``whole``
set removes the record with the block. A ``LOOP`` flush clears every entry and every record.
A record is removed when its block retires. While ``CTRL.LOOP`` is clear no lookup is made and no
entry is trained, but flushes and retires still rewrite and remove the records, so the
speculative counts are correct when the bit is set again.

Training happens at retire, in the retire cycle, from the commit update of the block, whether the
update queue takes the update or drops it. For the slot s of the block's loop match, with
``cond_valid[s]`` set and outcome o, and only while the entry is valid and still holds the same key
and slot:

* o equal to ``dir``: ``iter`` increments; an entry that would pass 1,023 is invalidated.
* o different from ``dir`` after no iteration (``iter`` 0): the entry is invalidated, because
  its ``dir`` does not continue a loop. A cold loop branch first mispredicted taken allocates such
  an entry, and would otherwise gain confidence with ``trip`` 0 on every taken outcome.
* o different from ``dir`` (an exit) with ``iter`` above 0: when ``iter`` equals ``trip``, the confidence increments
  (saturating) and the age becomes 3; otherwise ``trip`` takes ``iter`` and the confidence becomes
  0. ``iter`` then becomes 0.

A block without a match, in the lowest slot s with ``cond_valid[s]`` set whose TAGE direction
(``tage_dir[s]``) differs from o, allocates an entry: the lowest invalid entry, else the lowest
entry with age 0. The new entry has the block's key, slot s, ``dir`` equal to ``!o``, ``trip`` and
``iter`` 0, confidence 0 and age 3. When no entry is free, every valid entry's age decrements
instead (saturating at 0).

A ``LOOP`` flush in the cycle of a retire clears the entries after that retire's training, so
the training is lost. ``LOOP_WRITES`` counts, in each cycle, the entries whose contents change.

The commit update, the retire and the flushes reach ``ol_sc_loop`` late in their cycle, so the
loop predictor uses them only to pick among values formed from its own flops. The S2 match is read
from the entries as they stand. Beside it, every state that the training of the same cycle can
leave in the entry (unchanged, counted, exited, newly allocated or cleared) is formed, and each
count that the S3 ``spec`` can take is compared with the trip count of each of those states.
Training decodes the entry index, compares the key in every entry and forms both outcomes of every
entry, so that no late field selects a whole entry. The S3 response has flops of its own, which
hold zero without a match, and ``loop_rsp_o`` is driven from them with no logic in between.

Statistical corrector
^^^^^^^^^^^^^^^^^^^^^

The corrector is one 256 x 32 macro of bias counters. Row ``sc_row_of(start)`` holds four 8-bit
fields (``sc_line_t``), field 2s + d for slot s and TAGE direction d. Each field is a two's
complement counter from -32 to +31. A 6-bit threshold ``thr`` in flops starts at 16 after reset
and after a ``SC`` flush, which also writes every field 0.

Slot s is corrected (``used``) when the corrector was read, the slot is a valid conditional slot
of the S3 description, its pick has ``low_conf``, and the loop predictor was not used for it.
With c the field for its TAGE direction, the sum is ``2c + 1``, the corrector direction is its
sign (``c >= 0`` is taken), and the slot is reversed when the corrector direction differs from the
TAGE direction and ``|2c + 1| >= thr``. The sum is formed in S3 and the threshold compared in S4
with the threshold at the start of the S4 cycle.

At retire, for every slot s with ``cond_valid[s]``, ``used[s]`` and ``reversed[s]`` set, slot 0
first: an outcome equal to the corrector direction lowers ``thr`` by one (not below 6), and a
different outcome raises it by one (not above 63). A slot that was not reversed leaves ``thr``
alone, and nothing changes it while ``CTRL.SC`` is clear. Every cycle of a sweep of the corrector
(the reset sweep or a ``SC`` flush) sets ``thr`` to 16, whatever retires in that cycle. The
field is trained through the update queue: it counts up on a taken outcome and down on a
not-taken one, saturating.

``SC_READS`` and ``SC_WRITES`` count the operations the macro performs. A training write granted
in the cycle of a prediction read of the same row is one write and no read, and the sweep writes
are not counted.

Indirect predictor
^^^^^^^^^^^^^^^^^^

There are three tables, j = 0 to 2, of 256 entries (``itt_entry_t``: valid, 10-bit tag, context
ID, target bits 25 to 1, 2-bit confidence, useful bit), one 256 x 64 macro each, with history
lengths 16, 64 and 256. Table j is read at row ``itt_row_of(start, ckpt, j)``, and entry j hits
when it is valid, its tag equals ``itt_tag_of(start, ckpt, j)`` and its context ID is the block's.
The provider is the hitting table with the longest history. Its target is the block start's bits
38 to 26 joined to the entry's 25 target bits. The reset sweep and a flush write every entry 0.

S4 prediction and override
^^^^^^^^^^^^^^^^^^^^^^^^^^

S4 takes the S3 directions, reverses the slots the corrector reverses, and forms
``predict_block(start, desc, dir, ras_top)`` again with the same description and the return-stack
top that the block's S3 used. When the taken slot of the result is ``BR_IJMP`` or ``BR_ICALL`` and
an indirect table hits, the result's ``next`` is the provider's target. This is the final
prediction. When its ``next``, ``hist_cnt``, ``hist_bits``, ``path_push`` or ``path_bits`` differ
from the S3 prediction, S4 requests an override, which works as an S3 override does: the blocks in
S1 to S3 are flushed, the history is restored to the block's checkpoint and the new bits pushed,
the return-stack and loop records are rewritten from the flush, and S1 fires for ``next`` in the
next cycle.

Metadata and the commit update
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The final prediction's metadata (``ol_meta_t``) is written to the FTQ at S4 and returned in the
commit update. Besides the micro-BTB, BTB and bimodal fields it holds:

================ ================================================================================
Field            Contents
================ ================================================================================
``tage_read``    The tagged tables were read for the block
``tage``         Rows and tags of the six tables, and per slot and table the hit bit, ``ctr`` and
                 ``u`` as read (zero when not read)
``tage_dir``     TAGE direction of each valid conditional slot of the S2 description (before
                 loop predictor and corrector), 0 for other slots and when the tables were not
                 read
``loop``         Match, entry index, slot, ``used``, and the speculative count before the block
                 (all zero without a match)
``sc``           Corrector read and row (zero when not read), and per slot ``used``, corrector
                 direction (zero when not used) and reversal
``itt``          Indirect read, rows, tags, hit and useful bits of the three tables (all zero when
                 not read, and ``u`` zero for an entry that is not valid), ``used`` (the target
                 came from a table) and the predicted target of the indirect slot (the final
                 ``next`` when the final prediction ends at a ``BR_IJMP`` or ``BR_ICALL`` slot,
                 else zero)
================ ================================================================================

A loop match is the search result of the loop predictor (lowest slot, then lowest entry, with the
block's key) when its slot is a valid ``BR_COND`` slot of the S2 description. The useful bit
of a table is the one stored in the row that was read, whether or not the entry hits, and 0 for
an indirect entry that is not valid. The
predicted target is the final ``next`` when the final taken slot is ``BR_IJMP`` or ``BR_ICALL``,
and zero otherwise.

The commit update also carries ``ind_valid``, ``ind_pos`` and ``ind_target``: the block's taken
``BR_IJMP`` or ``BR_ICALL`` slot, when a resolution or redirect gave its target, with that target,
or the indirect jump or call that a back-end redirect cut the block at.

An update is queued when ``new_valid`` is set (it needs the BTB), when any ``cond_valid`` is set (it
needs the bimodal, and the tagged tables and corrector that Training writes names), or when
``ind_valid`` and ``meta.itt.read`` are set (it needs the indirect tables that Training writes
names). A queued update that needs no array has finished from the next cycle on, and its place is freed
in queue order as for any other.

Training writes
^^^^^^^^^^^^^^^

Each array takes the writes of the queued updates in queue order. The new row is computed from the
array's current row, so nothing written since the block was predicted is lost, and from the
update's fields and metadata. A write whose new row equals the current row is not issued (a silent
write, except in the BTB) and still completes the update's work on that array. While a ``CTRL`` bit of an array is
clear, its writes are skipped, including those already queued.

Bimodal. Every slot with ``cond_valid`` set trains its counter, as before.

Tagged tables. For each slot s with ``cond_valid[s]`` set, in slot order, with outcome o and the
pick P of the slot computed from the metadata (only when ``tage_read`` is set):

1. When P has a table provider, the provider entry is trained when its current tag still equals
   the block's tag: ``ctr`` counts towards o (saturating at 0 and 7), and when the provider and
   alternate directions differ, ``u`` increments when the provider direction equals o and
   decrements otherwise (saturating).
2. When the alternate was used and is a table entry, the alternate entry's ``ctr`` counts towards
   o in the same way, under the same tag check.
3. When the TAGE direction differs from o and the provider is not table 5, the lowest table above
   the provider whose metadata ``u`` for slot s is 0 takes a new entry for slot s: the block's tag,
   ``ctr`` 4 for taken or 3 for not taken, and ``u`` 0. When every table above the provider has a
   nonzero ``u``, the current ``u`` of slot s in each of those tables decrements instead, and the
   aging count increments.

All changes to one table for one update go to its one row in a single write. An update needs a
tagged table only when one of these rules names that table for one of its slots (as provider, as
the alternate used, or as the table that allocates or decrements ``u``). A table that no rule
names could not change, so the update has no work on it, takes no row of it and reports no silent
completion for it.

The aging count is a 10-bit counter in ``ol_update``. It grows when an update enters the queue
while ``CTRL.TAGE`` is set and the tagged tables are not being discarded, by one for every slot
that found no table to allocate in. When it wraps to 0, an aging pass starts unless one is
running: every row of every tagged table, in row order, is rewritten with the ``u`` of both
entries shifted right by one bit. The pass of a table uses only cycles in which no queued update
still needs that table, it skips silent rows, and it pauses while ``CTRL.TAGE`` is clear. The
pass is running until every table has passed its last row. Aging writes are not updates, so they
report no silent completion and do not count towards the hold below.

Corrector. For each slot s with ``cond_valid[s]`` and ``sc.used[s]`` set, the field of the slot's
TAGE direction (``meta.tage_dir[s]``) counts towards the outcome. An update with no such slot has
no corrector work.

Indirect tables. For an update with ``ind_valid`` and ``meta.itt.read`` set, with actual target
a and the provider P from the metadata hit bits:

1. When P exists, the provider entry is trained when it is still valid with the block's tag and
   context ID: a target equal to a's bits 25 to 1 raises the confidence (saturating) and sets
   ``u``; otherwise a confidence of 0 replaces the target with a's, and a nonzero one decrements.
2. When the predicted target (``meta.itt.target``) differs from a, a's bits 38 to 26 equal the
   block start's, and P is not table 2, the lowest table above P whose metadata ``u`` is 0 takes a
   new entry (valid, the block's tag and context ID, a's target bits, confidence 0, ``u`` 0). When
   there is none, ``u`` of each table above P is cleared instead.

As for the tagged tables, an update needs an indirect table only when one of these rules names it.

Training ports
^^^^^^^^^^^^^^

Every macro gives priority to the sweep, then to prediction reads, then to training. A training
write needs the current row. Every read of a macro other than a sweep read, prediction reads
included, returns its data to ``ol_update`` one cycle later with the row number (``rdata_valid``,
``rdata_row`` or ``rdata_set``, ``rdata``). For each array, the four oldest updates that still
need it take their rows from any returned read of those rows, and the oldest takes its row with a
read of its own in a cycle where prediction leaves the macro free. A tagged table returns one read
per cycle: when a training read of one half and a prediction read of the other half fall in one
cycle, the next cycle returns the training read's row.

The oldest update of an array writes its new row in a cycle where the macro is free, or where
prediction reads that same row. In the latter case the macro performs the write and the
prediction read returns the written row, which is the data a read after the write would give. Such an access is
counted as a macro write and not as a read. A
tagged table's two macros are separate ports for writes, so a row in one half is written while
prediction reads the other half.

A captured row stays current because ``ol_update`` is the only writer: every write to a row also
updates every captured copy of that row, and a row returned in the cycle of a write to it is
patched with the written data. Because the bimodal, tagged-table, corrector and indirect-table
writes carry the whole row, a write (or a silent completion) also gives its row to every update of
those four that still waits for that row, so a run of updates to one row writes once per cycle. In
the cycle the oldest update finishes, the fifth-oldest joins the four and can take its row in that
cycle. A BTB write does not patch: it drops the captured copies of its set, because an allocation
picks its way inside the BTB, and those updates take the set again from a later read. A sweep
(reset, ``FLUSH`` or context) drops every captured row of its arrays, and a sweep of the tagged
tables also ends a running aging pass and clears the aging count.

The BTB can make a training read in one half while prediction reads the other. Its port then
returns the training read.

When the oldest update of an array has requested its port in 8 cycles without a grant,
``ol_update`` holds S1 for one cycle (``hold_o``, registered), so that the prediction reads leave
the macros free, and again after each further 8 such cycles. A cycle in which the oldest update
waits for its own read to return is not counted, and a grant or the end of its work starts the
count again. This bounds the wait of an update whose row prediction never reads, for example one
older than a tight loop that reads other rows every cycle. The corrector and indirect tables are
read at S2, so their macros are free in the cycle after the hold. While ``CTRL.WAYPRED`` is set, a
hold raised for the BTB lasts two cycles. The block that S1 fired just before the hold may make
its second read, or reserve its half for one, in the first cycle, so only the second cycle is
certain to leave the BTB macros free.

Silent writes are suppressed in the bimodal, tagged tables, corrector and indirect tables. A BTB
write is always issued, because it also invalidates the micro-BTB copies of its set and way and
may allocate a region entry. The trace reports each update that completes silently, per array.

For the BTB the row is a set. A prediction read uses the four way macros of its half, so a
training request is granted when it names the other half, when no prediction read is launched,
or when it is a write to the set that prediction reads in that cycle. One cycle after every
prediction or training read, ``rdata_valid`` is high, ``rdata_set`` names the set, ``rdata`` holds
its four ways (with a write of the read cycle in its way) and ``rvalid`` holds its valid bits at
the start of the response cycle. When a training read and a prediction read of the other half
fall in one cycle, the response carries the training read. Sweep reads are not returned.

While ``CTRL.WAYPRED`` is set, only a prediction read that returns every valid way of its set is
returned, because the update engine captures whole rows. A predicted-way read is returned when
the predicted way was the only valid way at the start of the S1 cycle, and a read of an empty set
is not made and not returned. The response to a second read joins it with the first read. It
holds the ways of the second read, the way of a write in either read cycle, and the first read's data
for the other ways. The macros of those other ways still hold their first read, because a macro
keeps its output until its next read, and only a write bypassed into the first read is kept in a
register. Such a row holds the current data of every way valid at the start of the response
cycle. A context
sweep only clears valid bits of an ID that no queued update carries, so a row captured before it
stays usable after it.

Queue storage
^^^^^^^^^^^^^

Each array keeps its own list of the queued updates that still need it, in queue order. The five
oldest updates of each list are compared with the returned row in every cycle, so they are held in
flops, except that the fifth can also stand in the read data of the register file. An update whose
place in the list, counted after the cycle's completion, falls among those five is written straight
into the flops and never into the register file. Every later update writes its row of that array,
the fields that the array's merge uses and its queue slot into the array's own register file
(``ol_regfile``) at its list position. When the oldest leaves, the other four move up, and if the
list held more than five the sixth is read from the register file in that cycle. It is compared
from the next cycle on straight from the file's read data, which keeps it until the next such read,
and it moves into the flops when the oldest leaves again. That row was written at least one cycle
earlier, because an update that arrives in the cycle the oldest leaves with five in the list takes
the fifth place in flops. The storage does not change the cycle in which an update is granted,
written or completed.

=============================================== ============ =================================
Storage per array                               Entries      Kept in
=============================================== ============ =================================
Row, merge fields and queue slot of each update 16           Register file
Five oldest updates of the list                 5            Flops, the fifth also in the
                                                             register file's read data
Captured rows with their valid bits             4            Flops
Head, count, own read and starvation count      1            Flops
=============================================== ============ =================================

The BTB can take two updates in one cycle, so its register file is split into two banks of 8 by
the parity of the list position. Each indirect table keeps its own copy of the update's context
ID and actual target in its file. The bimodal and corrector files hold fewer than 512 bits, which
the ASAP7 wrapper keeps in flops. The shared queue keeps the context ID of each slot, the pending
mask of each array, its head and its count in flops.

Lookup filtering and way prediction
-----------------------------------

While ``CTRL.FILTER`` is set, reads whose result cannot change the prediction are skipped. The
bits are sampled when the read would be launched, and a skipped read counts as no access.

* A block that hits the micro-BTB at S1 makes no BTB read. Its S2 description is the micro-BTB
  entry's description, its BTB hit, set and way (for the metadata) are those stored in the entry,
  and the entry's set and way are touched in the BTB pseudo-LRU state at the end of the block's S2
  cycle, as a read that hit would touch them. The inclusion rules of the micro-BTB make this
  exactly the result the BTB read would have given.
* A block that hits the micro-BTB with no valid ``BR_COND`` slot in the entry makes no bimodal
  and no tagged-table read. It therefore makes no corrector read either.
* Neither read is skipped when, in the S1 cycle, the BTB training port is offered a write
  (``valid`` and ``write`` set) whose set is the hit entry's set or which writes a region entry.
  The block then reads the BTB, bimodal and tagged tables as a block that missed the micro-BTB,
  and its S2 description comes from the BTB. A granted write of that cycle is seen by the BTB
  read, while the micro-BTB entry is invalidated only at the end of the cycle, so the entry could
  differ from what the read returns. The S1 prediction still comes from the hit entry.
* The loop predictor is searched only for a block whose S2 description has a valid ``BR_COND``
  slot.
* The corrector and indirect-table filters are those of Reads and what they see.

Filtering and training
^^^^^^^^^^^^^^^^^^^^^^

Filtering changes neither a prediction nor training. A run with ``CTRL.FILTER`` set gives the
same predictions, the same training writes in the same cycles and the same delivered stream as a
run with it clear, and only the read counters and the clock enables differ. A read that the
rules above skip while ``CTRL.FILTER`` is set is a filtered read, whatever ``CTRL.FILTER`` holds.
It is the same set of reads in both settings because every rule is decided from the micro-BTB
hit, the S2 description and the TAGE confidence, never from the bit itself. Three rules follow.

* A filtered read takes no part in the arbitration of its macro. The training port and the aging
  pass see the macro as free in its cycle, so training runs exactly as fast as while
  ``CTRL.FILTER`` is set. While the bit is set the read is not made. While it is clear the read is
  made only in a cycle in which its array (the BTB, the bimodal table, one tagged table, the
  corrector or one indirect table) grants no training or aging access, and skipped otherwise.
* A filtered read returns no row to ``ol_update``, whether it was made or not.
* The prediction never uses a filtered read's result, and the metadata records it as not made, in
  both settings. A block that hits the micro-BTB takes its S2 description and its BTB fields from
  the entry, which the inclusion rules make equal to what a read returns. A block that hits the
  micro-BTB with no valid ``BR_COND`` slot has ``tage_read`` clear and zero ``bim_pred``,
  ``bim_hyst``, ``tage``, ``tage_dir`` and ``sc`` fields, a block with no low-confidence
  ``BR_COND`` slot in its S2 description has zero corrector fields, and a block with no
  ``BR_IJMP`` or ``BR_ICALL`` slot in its S2 description has zero indirect fields.

With ``CTRL.FILTER`` clear, every enabled structure is therefore read for every block except in a
cycle where its array grants a training or aging access. That run is the baseline against which the read counters
measure filtering.

Way prediction below also picks the way of a micro-BTB hit from the entry in both settings, so a
filtered BTB read never makes a second read, and S1 holds in the same cycles. The pseudo-LRU
touch of a filtered hit runs the BTB clock like a read (Clock gating).

The micro-BTB is inclusive of the BTB under these rules, whatever ``CTRL.FILTER`` holds:

* Every BTB write invalidates, in its cycle and after any S3 write, every micro-BTB entry copied
  from the written set, whichever way it came from.
* Every region-table write invalidates every micro-BTB entry, after any S3 write of its cycle.
* A block does not fill the micro-BTB at its S3 when a BTB write to its set, or any region-table
  write, was made in any cycle from its S1 cycle up to the cycle before its S3 cycle. Its S3 then
  neither writes nor invalidates a micro-BTB entry. The region write is included because the
  region table is read in S2, so a far target expanded before the write would otherwise be
  copied into the micro-BTB after the write emptied it.

While ``CTRL.WAYPRED`` is set, a BTB prediction read enables only the predicted way of the set.
The valid bits and pseudo-LRU state at the start of the S1 cycle decide it. The most recently used
way is the way on the tree path opposite every bit (side ``!lru[0]``, then ``!lru[1]`` within ways
0 and 1 or ``!lru[2]`` within ways 2 and 3). The predicted way is that way when it is valid, else
the lowest valid way. A block that hits the micro-BTB predicts the entry's way instead, which the
inclusion rules keep valid and holding the block's tag, unless the exception above (a BTB write
to its set or a region-table write offered in its S1 cycle) makes it read. That is decided the
same way whatever ``CTRL.FILTER`` holds, and a block the exception makes read predicts its way as
a micro-BTB miss does. A block that predicts the entry's way cannot make a second read, so its
half is not reserved in its S2 cycle. A set with no valid way is not read, and the block misses the BTB
with no further read.

When the predicted way does not hit and the set held other valid ways at the start of the S1
cycle, the block makes a second read in its S2 cycle, of those other valid ways, and stays in S2
for one more cycle (a way miss). In the first S2 cycle S1 does not fire, and at its end no block
enters S3. The hit is
decided in the second S2 cycle from the second read together with the first, the pseudo-LRU touch
of a hit lands at the end of that cycle, and the loop search and the corrector and indirect-table
launches of S2 are made in that cycle only. The bimodal and tagged-table results of the S1 read
are kept in ``ol_pred`` for the second cycle, because a training access may use those macros in
the first. A flush in the first S2 cycle that
removes the block ends the way miss. The second read is still made in that cycle and counted, but
the block gets no second S2 cycle and touches no pseudo-LRU state. A flush in the second S2 cycle
does not stop the touch, as for a flush in the S2 cycle of any block. A block whose first S2
cycle finds ``CTRL.BTB`` clear makes no second read and misses.

The hit is decided over the ways the block read, and each way takes the data of the read that
covered it. A way hits when it is also valid at the start of the cycle that decides the hit. A
training write to the set in the cycle of a read is seen by that read only in a way the read
covers, so a block whose S1 read found the set empty misses even when a write fills a way in that
cycle, and the predicted way keeps its first-read data when a write lands on it during the second
read. The targets of a hit in the second S2 cycle are expanded with the region table of that
cycle.

The update engine treats both cycles as prediction reads of the block's half, so training writes
of that half wait as for any prediction read. A way-predicted read gives the update engine the
row of its set only when every valid way of the set was read. The half is reserved in the first S2 cycle of every
block that may make a second read (its set held other valid ways at the start of its S1 cycle),
whether or not the predicted way then hits. This keeps the tag compare off the training grant. In
that cycle a training request of the half is granted only when it is a write to the block's set.
When the predicted way hit and the block in S1 reads the same half, the write must also be to the
S1 block's set.

``BTB_READS`` counts the way macros read, one for a predicted-way read and one per way of a second
read. A way macro that a training write takes in the cycle of a prediction read counts as a write
and not as a read, as for a read of every way.

Loop buffer
-----------

The loop buffer replays one loop whose body is a short run of fall-through blocks closed by a
confident backward conditional branch. Every decision is made at S3 from the S3 prediction, so
the loop buffer never depends on fetch timing. While ``CTRL.LPBUF`` is clear it stays idle.

A block at S3 is a closing block when its S3 prediction has a taken ``BR_COND`` slot whose loop
predictor entry is used and confident, with ``dir`` taken, ``hist_cnt`` is 1, its target is not
above the slot's address, and the body from the target to the block end (``start + len``) spans
at most 128 parcels (``lpbuf_parcels``). The run of a block is the sequence of blocks at S3 since
the last taken block before it. A run is clean when every block in it before the closing block has ``hist_cnt`` 0 and
no taken slot, and the blocks are contiguous (each starts at the previous ``start + len``). A
closing block is eligible when its run is clean, starts at its target and holds at most 8 blocks
including itself, and no back-end redirect is pending. A flush other than an S3 override ends the
run, so the next block at S3 starts a new one. Replayed blocks take part in runs like any other
block.

A back-end redirect whose flush is in cycle f is pending from cycle f + 1 up to and including the
cycle in which a block with the FTQ ID it names retires. That is the named block, or, when the
flush removes it whole, the next block allocated in its place. It is not pending at all when that
block retires in cycle f. A later back-end flush replaces the ID, and a reset clears the state. A loop
entry is retrained only when the block that mispredicted its branch retires, so without this rule
an entry that still looks confident after a mispredicted exit could lock the loop again, and the
replayed blocks would leave the tagged tables untrained while the entry is wrong.

The sequencer in ``ol_pred`` has three states.

* Idle. An eligible closing block X at S3 that was not fired as a replay arms the sequencer with
  X's closing slot address, the target and X's loop entry. A replayed block never arms it, because
  a lock can end while replayed blocks are still in S1 to S3, and the blocks behind a replayed
  block may already have fired as replays.
* Capture. Every following block at S3 is recorded with its start and S3 description, up to 8
  blocks, and its FTQ entry is marked as captured with its index in the capture. A taken block that
  ends the capture is recorded and marked too. When the block
  that comes back to the same closing slot address is eligible, the capture is complete and the
  sequencer locks. A taken block that is not that closing block, a ninth block, or a closing
  block that is not eligible returns the sequencer to idle.
* Locked. The lock is taken in the S3 cycle of the closing block X' as an S3 override of X' with
  its own S3 prediction (S1 and S2 are flushed, ``src`` is ``SRC_S3``), and S1 fires for the
  first recorded block in the next cycle. The count ``c`` starts at X''s loop count after the
  block, and the sequencer keeps the entry's ``trip`` as X''s S3 read it.

While locked, S1 takes each block from the recording in order, and after the closing block starts
again at the first. Before the closing block fires, the sequencer compares ``c`` with the entry's
``trip``. When they are equal the lock ends and S1 predicts that block as usual, so the exit comes
from the arrays. Otherwise the block fires as a replayed block, with the S1 prediction
``predict_block(start, desc, dir, ras_top)`` of the recorded description, ``dir`` set only for the
closing slot, and ``c`` increments. A replayed block makes no micro-BTB, BTB, bimodal,
tagged-table, corrector or indirect-table read, touches no pseudo-LRU state and does not fill the
micro-BTB. It is searched in the loop predictor as usual, and S3 uses the recorded description
in place of the BTB result, with TAGE directions 0. S3 and S4 then work as for any block, so any
difference from the S1 prediction becomes an override. Its metadata is zero apart from the loop
fields: no micro-BTB or BTB hit, index, set and way 0, and no tagged-table, corrector or indirect
read.

The lock ends, and the sequencer returns to idle, at the exit above, on any flush other than the
one that takes the lock (an S3 override of a replayed block included), on every ``FLUSH``
command whatever structures it names, on a context reclaim, on ``fence.i`` and on every ``CTRL``
write that changes one of bits 0 to 7 from 1 to 0. A flush or a cleared enable of another
structure could otherwise leave the replay predicting from recorded descriptions that the arrays
no longer give. ``FILTER`` and ``WAYPRED`` change no prediction, so they leave the lock alone.
Every ``FLUSH`` write with one of bits 0 to 7 set, whatever it names, and every reclaim end the lock and the capture at the
end of cycle d + 1 of Flush commands and contexts, while S1 is still held, so no block drained
to S3 meanwhile can arm a capture that outlives the clear. A ``CTRL`` write ends them at the end
of the cycle in which it is accepted, whose S1 still follows the lock, and a lock taken in that
cycle ends with it. Capture ends on the same events, except that an S3 override leaves it alone, because it
removes only blocks the sequencer has not seen.

A replayed block's FTQ entry is marked as replayed with its index in the recording. It sends no
fetch or prefetch request, and predecode makes no check of it. The fetch pointer steps over a
replayed block only in a cycle with no request outstanding, so that every response still names
the oldest requested block. When a replayed block retires it trains the loop predictor as any
block does, and its update is never queued, so it writes no other array and the trace shows no
commit update for it.

``ol_lpbuf`` keeps the body of the capture in 128 parcels, with the offset and length of every
captured block. That holds every body of up to 64 instructions of any size, and up to 128
compressed ones. It writes each captured block as predecode takes it for delivery, which follows
FTQ order and comes after every older block, so a new capture never overwrites instructions that
an older replayed block still needs. A replayed block is delivered in its FTQ order from these
instructions, with its own block ID and the predicted taken bit and target of its closing branch.

A block of the capture may end in a 32-bit instruction that crosses its length. Its second
parcel is the first parcel of the next captured block, which is contiguous and always present,
because the closing block ends at its taken branch. A replayed block delivers such an instruction
whole from the storage, exactly as predecode delivers it from a fetched block. As for fetched
blocks, the next block on the path, replayed or fetched, starts its instructions at parcel 1
exactly when the final length of the block before it ends inside that instruction. A redirect
that cuts the block before the instruction leaves the next block starting at parcel 0. A capture is not kept when one of its
blocks was cut by a decode redirect, holds a faulted instruction, or does not fit in the 128
parcels. A ``LPBUF`` flush, ``fence.i`` and every cycle with ``CTRL.LPBUF`` clear also drop the
capture. A drop applies to the capture held in the storage at that time, and a capture whose
first block predecode takes after the drop starts kept. Whether a replayed block is served is decided once, when its first instruction would be
delivered, and a served block is delivered whole even if the capture is dropped meanwhile. A
replayed block is served only from a kept capture and when its final length equals the
length of the captured block with its index (an S3 override that reverses its closing branch can
lengthen it). A replayed block that is not served is not delivered. It raises a decode redirect
with ``cut_before`` at offset 0, kind ``BR_NONE`` and target its own start, which removes it
whole, ends the lock, and restarts prediction at that block as usual. ``LPBUF_INSNS`` counts the
instructions that decode takes from replayed blocks.

Clock gating
------------

``ol_ctl`` drives one clock enable per structure, and each unit that holds a gated structure
places its own ``ol_clock_gate`` on the free clock ``clk_i`` with that enable (``clk_en_i``, or
``loop_clk_en_i`` and ``sc_clk_en_i`` in ``ol_sc_loop`` and ``store_clk_en_i`` in the loop
buffer). Every register and macro of a unit therefore hangs from the one clock pin of the unit. A
structure's clock runs in a cycle only when the structure is read, written, swept, cleared or has state to update
in that cycle. A disabled structure, a structure not read because of a filter or the loop buffer,
and the loop buffer storage outside a capture are therefore not clocked. Gating never changes
what a structure holds or returns.

Each unit forms the accesses of its structure from its own ports and opens its gate in the cycle of
an access and, where its stage and response registers settle after it, in the one or two cycles
that follow. The settling registers of a unit run on the free clock. ``ol_ctl`` drives the enable
from its own registers alone. It opens every clock while the reset sweep lasts and, for the
structures named by a ``FLUSH`` command or a context reclaim, from the drain to the end of the
sweep. The accesses are decided late in their cycles, and this split keeps them inside the unit
whose gate they open, so that no access event crosses a block boundary on its way to a gate.

=============== ================================================================== ==========
Structure       Accesses                                                           Settling
=============== ================================================================== ==========
Micro-BTB       Lookup while enabled, S3 write or invalidation, invalidation by a  none
                BTB or region-table write, clear, ``fence.i``, reclaim, and the
                first cycle after ``UBTB`` or ``BTB`` is cleared
BTB             Prediction read while enabled, pseudo-LRU touch of a filtered      2 cycles
                micro-BTB hit, granted training request, reclaim
Bimodal, tagged Prediction read while enabled, granted training request of any     1 cycle
tables          table
Corrector       Prediction read while enabled, granted training request, retire     1 cycle
                with an update while enabled
Loop predictor  Lookup while enabled, S3 record, flush, retire                     1 cycle
Indirect tables Prediction read while enabled, granted training request of any     1 cycle
                table
Return stack    S3 record, flush, retire, reclaim                                  2 cycles
Loop storage    Write of a captured block                                          none
=============== ================================================================== ==========

The loop predictor and return stack keep their per-block records while disabled, so their clocks
follow the flushes and retires whatever ``CTRL`` holds. The return stack takes a flush from its
own decode of the back-end redirect, the decode redirect and the S4 request, because an S3
override changes nothing there that its S3 operation does not. The BTB, and the bimodal, tagged
tables and indirect tables while enabled, count a training request as an access, granted or not.
A request without a grant meets a prediction read, a sweep or (in the BTB) the settling cycle
after a read, which open the clock in any case, so the gating is the same as with the grants and
the grants stay off the enables. The BTB settles for two cycles because its
pseudo-LRU touch lands one cycle after the read, and the return stack because a restore or
deferred retire one cycle after a flush changes the view that an S4 override reads in the cycle
after that. Only the parcels, offsets and lengths of the loop storage run on its gated clock.
The sequencer and the flags that say whether a capture is kept stay on the free clock, because
``CTRL.LPBUF``, a ``LPBUF`` flush and ``fence.i`` change them in cycles without a capture.

The FTQ and its register files run on the free clock. Instead of a gated clock, each FTQ register
file has a read enable that is set only when its reader can use the row in the next cycle, as
given in Fetch target queue storage.

Storage
-------

The predictor state is what training leaves for later predictions: the trained tables with their
valid, tag, counter, useful, hysteresis, pseudo-LRU and confidence bits. The speculative and queue
state describes blocks and updates in flight, and it holds nothing that a later prediction needs
once they have retired and trained. The table counts both from the sizes in ``ol_pkg`` and the
storage of each unit, with every array at the word width and depth that its unit gives
``ol_sram_sp`` or ``ol_regfile``. A KiB is 8,192 bits.

=========================================== ============ ======================================= =====
Structure                                   Entries      Bits per entry                          KiB
=========================================== ============ ======================================= =====
Micro-BTB                                   32           157, and a 31-bit pseudo-LRU tree       0.62
BTB ways                                    2,048        89                                      22.25
BTB valid bits and pseudo-LRU               512 sets     7                                       0.44
Region table                                16           23, and a 4-bit fill pointer            0.05
Bimodal                                     8,192        1.25                                    1.25
Tagged tables                               6 x 1,024    17, and a 10-bit aging count            12.75
Loop predictor                              32           41                                      0.16
Corrector                                   1,024        8, and a 6-bit threshold                1.00
Indirect tables                             3 x 256      43                                      4.03
Return stack, committed values              32           42                                      0.16
Context map                                 16           35                                      0.07
**Predictor state**                                      350,419 in all                          42.78
FTQ                                         32           1,090                                   4.26
Update queue                                16           about 908, over the lists of all        1.77
                                                         arrays
History ring and checkpoints                32           271, and 783 bits of ring and current   1.15
                                                         folds
Loop records and speculative counts         32 and 32    30 and 10                               0.16
Return-stack records                        32           55, and 304 bits of top pointer and     0.25
                                                         registered top values
Instruction buffer                          24           123                                     0.36
Loop buffer                                 128 parcels, 16 per parcel, 12 per block, and 231    0.49
                                            8 blocks     per block record of the sequencer
Predecode response queue                    4            267                                     0.13
**Speculative and queue state**                          70,211 in all                           8.57
=========================================== ============ ======================================= =====

The BTB ways, bimodal, tagged tables, corrector and indirect tables are macros, and the rest are
flops, except that the FTQ, update queue and checkpoints keep most of their fields in register
files. A BTB way holds the 12-bit tag, the context ID, the 5-bit length and two 34-bit slots. A
micro-BTB entry holds its key (start and context ID), the BTB set and way it copies, the block
description with 38-bit targets, two 2-bit counters and a valid bit. A region entry holds 18
upper target bits, the context ID and the live bit. A bimodal entry has its own prediction bit
and shares a hysteresis bit with three others. A tagged entry holds a 12-bit tag field, the 3-bit
counter and the 2-bit useful count. A loop entry holds valid, a 14-bit tag, slot, direction, the
10-bit trip and iteration counts, 2-bit confidence and 2-bit age. An indirect entry holds valid, a
10-bit tag, the context ID, a 25-bit target, 2-bit confidence and a useful bit. A return-stack
value carries the context ID that pushed it, and a context-map entry holds a valid bit, the
18-bit privilege and ASID key and its row of the 16 by 16 age matrix.

Tagged tables 1 to 5 use 9, 9, 10, 10 and 11 bits of their 12-bit tag field and keep the rest at
zero. Without these 11,264 bits the predictor state is 339,155 bits (41.40 KiB). The macros hold
more than the state they store, because a BTB way uses 89 bits of a 96-bit pair of words, an
indirect entry 43 of 64 bits and the hysteresis row 8 of 32 bits. The 34 predictor macros have
374,784 bits for 338,176 bits of array state.

The FTQ row counts the fields of an entry as synthesized. The fifth start-address file
(``view_next_start_o``) is read only by an assertion in ``ol_predec``, so elaboration and synthesis
remove it, while simulation keeps its 1,216 bits.

You can check the totals with a Yosys elaboration of ``ol_bpu`` (``read_slang`` with
``--ignore-assertions``, then ``proc`` and ``memory -nomap``), which lists every memory and
register with its width. Summed over the storage named in the table it gives 350,419 bits of
predictor state. For the second group it gives 70,211 bits once the FTQ pointers and the eight
rows that it adds to the 24-entry instruction buffer are left out. Those rows are never written,
and synthesis removes them. The whole-design netlist of ``make synth`` has the 34 predictor macros
(16 for the BTB, 12 for the tagged tables, two for the bimodal, one for the corrector and three
for the indirect tables) and 46 register-file macros for the FTQ, update queue and checkpoints.

Synthesis and timing
--------------------

The design is synthesized with the OpenROAD flow on ASAP7, from ``syn/config.mk`` and
``syn/constraint.sdc``. The clock ``clk_i`` has a period of 2,500 ps with an uncertainty of 20 ps
for setup and 10 ps for hold, which every block SDC also takes. Every input and output has
a maximum delay of 750 ps and a minimum delay of 125 ps against ``clk_i``. Setup is checked at
the slow corner (WC) and hold at the fast corner (BC), before placement with ideal clocks, and
recovery and removal of the reset are left to the placed design.

``make synth`` synthesizes the whole design flat and writes ``report.txt`` with the worst paths
per corner, the failing endpoints by unit, and registers and macros by unit. Technology mapping
keeps unit names only on registers and macros, so for cells by unit you run ``make synth-units``.
It synthesizes each unit of ``SYNTH_UNITS`` alone with the same configuration and constraints and
writes a summary of standard cells, macros and worst slack by unit. Note that in a unit run the
port delays apply to the unit's own ports, so a path from a unit input to a unit output is timed
against 1,000 ps.

``make synth-units`` gives these figures for the units changed by the register-file storage, the
BTB and loop-record rework and the timing structure below, each measured on its own changes.

============== ====== ====== =================== ============================== ==========
Unit           Cells  Macros WC setup, all paths WC setup, registers and macros BC hold
============== ====== ====== =================== ============================== ==========
``ol_update``  44,867 18     244.2 ps            982.7 ps                       3.4 ps
``ol_ftq``     32,962 23     -464.5 ps           845.8 ps                       36.4 ps
``ol_btb``     47,906 16     -220.6 ps           1,145.7 ps                     38.0 ps
``ol_sc_loop`` 39,579 1      251.6 ps            1,086.5 ps                     37.3 ps
``ol_ctl``     13,305 0      580.6 ps            1,596.1 ps                     32.1 ps
``ol_pred``    26,791 0      218.3 ps            1,614.1 ps                     35.8 ps
``ol_ras``     39,099 0      224.6 ps            901.8 ps                       38.7 ps
============== ====== ====== =================== ============================== ==========

The negative figures of ``ol_ftq`` and ``ol_btb`` are unit input to unit output paths timed
against 1,000 ps.

The instruction buffer and the loop buffer storage were one unit of 60,590 cells, above the
50,000 cells of a block, and are now two. ``make synth-units SYNTH_UNITS="ol_ibuf ol_lpbuf"``
gives these figures.

============== ====== ====== =================== ============================== ==========
Unit           Cells  Macros WC setup, all paths WC setup, registers and macros BC hold
============== ====== ====== =================== ============================== ==========
``ol_ibuf``    41,897 0      407.9 ps            1,073.3 ps                     51.1 ps
``ol_lpbuf``   37,818 0      146.0 ps            1,650.2 ps                     29.9 ps
============== ====== ====== =================== ============================== ==========

No path runs between the two units. The logic behind ``flush_i``, read from these netlists
with ``report_checks`` in OpenSTA at WC, is 177 ps into ``count_q`` and 309 ps into ``shown_q``
of ``ol_ibuf``, against 1,131 ps and 1,187 ps in the single unit before. ``flush_i`` no longer
reaches the entry registers or the ready output.

Predecode delivers from two stages (see Predecode). ``make synth-units`` gives these figures
for ``ol_predec``, and the ``ol_ibuf`` row above for the instruction buffer with one replay bit
per lane.

============== ====== ====== =================== ============================== ==========
Unit           Cells  Macros WC setup, all paths WC setup, registers and macros BC hold
============== ====== ====== =================== ============================== ==========
``ol_predec``  35,813 0      71.0 ps             696.3 ps                       37.7 ps
============== ====== ====== =================== ============================== ==========

The worst path of ``ol_predec`` runs from the decode redirect state of stage 0 through the lane
packing to ``out_o``, which ends in the entry registers of ``ol_ibuf``.

``make synth`` of the whole design, on the revision before this timing structure, gives 473,049
standard cells and 54 macros. Its worst setup slack is 15.0 ps at WC with no failing endpoint, on
the path from the S4 override decision through the FTQ's flush select into the return-stack
restore, and its worst hold slack is -1.6 ps at BC, from the S4 metadata register into the FTQ
metadata macro.

``make synth`` with the timing structure alone, before the register-file storage, the BTB and
loop-record rework and the last change to the counter read, took 4,659 s and gives 470,597
standard cells and 54 macros. The worst setup slack between registers and macros at WC rises to
370.1 ps (inside ``ol_update``). Three endpoints fail at WC, by up to -47.0 ps (-64.9 ps in
total), on the CSR read of a counter from ``csr_req_i`` into the response register of ``ol_ctl``,
where the high part was incremented after the counter select. The counter read now selects a high
part whose carry is already added, which that run did not include. The worst setup slack at BC is
884.2 ps and the worst hold slack at BC is -1.6 ps, on the same path into the FTQ metadata macro
as before.

``make synth`` with the register-file storage of ``ol_ftq`` and ``ol_update`` but without the
timing structure gives 398,725 standard cells and 80 macros, and 3,043 failing endpoints at WC, by
up to -136.7 ps, all on paths that start at the S4 override compare and run through the flush. Its
worst hold slack at BC is -1.9 ps. The whole design with all of these changes has not been through
``make synth``.

Before clock tree synthesis, a register that drives a macro input with no logic between shows a hold
violation at BC (-1.6 ps in the first two runs above). The macro models give a flat hold time of 50
ps, and a register's clock-to-output delay at BC is 48.4 ps with ideal clocks. No delay is added in
the RTL for it, because the hold margin at a macro depends on the clock arrival that clock tree
synthesis gives it. It is left to the hold repair that the flow runs after clock tree synthesis, and
``make pnr`` checks hold on the routed design. ``make synth`` reports the figure as measured and
counts it as a failed check.

Timing structure
^^^^^^^^^^^^^^^^

The S3 and S4 overrides are decided late in their cycles, and every flush waits for them in the
FTQ's flush select. The decisions are therefore formed from compare results made in parallel
with the direction logic, and the units that restore state on a flush take the sources that
outrank the overrides directly.

* Each candidate next address of S3 is compared with S1's ahead of the direction logic, and the
  taken slot then picks one result. The fall-through sum and both slot targets are compared at
  the end of S2, where the description is final, and the return-stack top is compared in S3.
  The fall-through sum is checked without a carry chain, because ``a + b`` equals ``c`` exactly
  when no carry enters bit 0 and every bit of ``a ^ b ^ c`` is the carry out of the bit below.
* The loop predictor's response arrives late in the S3 cycle. S3 therefore predicts the block
  from its registers for each of the three endings (fall-through, slot 1 taken, slot 0 taken) and
  prepares the prediction and the override decision (without the return-stack compare) for the
  TAGE directions and for each slot and direction that a loop entry can give. The slot and
  direction of the response pick one of the loop candidates, and a confident hit is the last
  select. The return-stack top is taken from ``ras_top_value_i`` and ``ras_top_ctx_i`` with the
  context check against the block's own context ID, which equals ``ctx_i`` while the block is in
  S3. Assertions check the pick against one prediction with the final directions, and the
  decision against the full compare.
* S4 prepares the prediction of each pair of corrector compare outcomes, and the compares with
  ``sc_thr_i`` drive one one-hot select.
* S4 requests an override when the corrector reverses a conditional slot that the S3 prediction
  reached, or when the S3 prediction ends in a taken indirect slot and an indirect table hits
  with a target other than the S3 ``next``. Reversing a reached slot always flips its history
  bit, and reversing any other slot changes no compared field, so this is the comparison of S4
  prediction and override.
* The loop buffer checks the body start, the body length and the armed address for both slots
  in parallel. A lock needs a taken conditional slot that is the only conditional slot the
  prediction reaches, which is slot 0, or slot 1 when slot 0 is empty. Each slot's lock condition
  is therefore formed from the description, and the loop response's slot picks one. An assertion
  checks this against the lock condition on the S3 prediction.
* S1 launches its lookups and allocates its block under the flush decoded in ``ol_pred`` from the
  front flush and both override requests, not under the flush broadcast of ``ol_ftq``. The two are
  equal, which an assertion checks.
* A block at S3 survives unless a back-end redirect, a decode redirect or the S4 override is
  taken. ``ol_bpu`` forms the redirect term from the registered back-end redirect and the decode
  redirect, ahead of the flush select.
* ``ol_ras`` applies the flush priority itself to the back-end redirect, the decode redirect and
  the S4 request. An S3 override leaves the stack as the block's S3 operation does, so the stack
  treats it as that operation. The back-end restore, which searches the records in its own
  cycle, is formed from the registered redirect alone, and the flush broadcast gives only the
  address that a redirected call pushes. ``restore_pc_o`` is the value a decode redirect pops,
  in the cycle after it. It is searched in the redirect's own cycle from the registered decode
  redirect, with the records that the redirect removes masked and a reclaim applied, and held in
  a register. The retire of a block that a redirect of the same cycle names waits a cycle, and
  that match leaves out the S4 request, because an S4 block is never final and so never retires.
* ``ol_ftq`` forms the flush of the back-end redirect and that of the decode redirect apart, each
  from its own redirect and its own read of the named entry, and ``ready_i`` only picks one of
  the two. It offers the picked flush on its own (``redir_flush``, valid when the redirect is
  taken). The flush broadcast takes the S3 override valid last, as the select between the S3
  flush and the flush of the earlier sources, which is empty when none of them is taken. Its
  valid bit is a separate OR of the S3 override valid and the earlier takes, so that it does not
  wait for the buffering of the field select. The top holds predecode in a flush cycle from the
  same terms (the redirect take and both override valids) rather than from the broadcast, so the
  S3 override valid reaches predecode without crossing ``ol_ftq``, and an assertion checks the
  two against each other.
  ``ol_predec``, ``ol_hist`` and ``ol_sc_loop`` pick among it, the S4 override and the S3
  override in the FTQ's order themselves, and read the flush broadcast only in assertions that
  check the pick against it. Assertions in ``ol_ftq`` check the picked flush against one formed
  from the picked redirect, and the broadcast against the flush priority.
* The fetch pointers of ``ol_ftq`` prepare the kill and the request valid without the S3
  override, and its valid then only adds the S3 kill or masks the request. The read enables of
  the next-address, view and view-next start files are judged from registers for the viewed block
  and the block after it, so the announced block ID from predecode only passes through two
  comparisons with ``view_id_i``. Any other announced block, which predecode gives only after a
  flush that removes the viewed block, is read without a check. Assertions check both enables
  against the full decode of the announced ID.
* The retirement of ``ol_ftq`` reads the done flag, length and replay mark of the oldest entry
  through a one-hot head pointer, and the occupancy check comes from a register loaded with the
  next head and tail, so ``retire_valid_o`` is a 32-way AND-OR of registers. The target source of
  the next head is registered as one-hot selects of the three target files, taken after the
  writes of the cycle, so the target compare of the commit update starts at the file outputs.
  Assertions check the one-hot head, the occupancy flag and the registered source against the
  binary head and the source flags.
* ``ol_predec`` compares every held block ID (response queue, view, latched block, both delivery
  stages, carry, fault hold) with the ID of each of the three sources, and the override valids
  only pick a result. A response on the port is written behind the queued ones whether or not a
  flush removes it, because responses arrive in block order: a flush that keeps the response keeps
  the whole queue, and one that removes it leaves the slot uncounted. Only the count waits for the
  pick.
* ``ol_predec`` keeps with each delivery stage the count of its remaining instructions and the
  mask of its last kept instruction, both registered when the block enters. The packer of stage 1
  starts at the lane given by the count of stage 0 and works beside the packer of stage 0, and the
  select between them comes from the same registers, so only one 2:1 select per lane bit follows
  the packers. The finish of each stage is formed from the counts, not from the packed lanes,
  which keeps the packers off the path to the FTQ view.
* ``ol_predec`` takes the next block for delivery on the space of ``ol_ibuf`` (``out_space_i``)
  and not on its ready input, which ``ol_bpu`` masks with the flush broadcast. The two differ only
  in a flush cycle, where the local flush pick masks every use of the take. The capture into the
  loop storage therefore waits only for the valids of the three flush sources, with the S3
  override valid as its last gate, and the step of the FTQ view waits only for the view's final
  flag, which picks between the next ID, kept in a register of its own, and the current one. The
  take counts on lane 0 of stage 0 from the registered count and hold terms, because stage 0 offers
  that lane whenever it has an instruction left that it does not hold back. Assertions check the
  ready input against the space and the local pick, the finish against the packed lanes, and the
  capture against the flush-masked take.
* ``ol_hist`` forms three next states (ring, head, path and folds) and picks one last: the state
  of the cases that do not depend on an override (S1 push, back-end restore, decode restore, no
  change) and the state of an S4 and of an S3 override. The back-end and decode restores rotate
  the ring by the checkpoint head read in the cycle before. ``ol_hist`` keeps the head of each
  block's checkpoint in a table of its own, written at S1, so the heads of the blocks in S3 and
  S4 come from their IDs rather than from the stage checkpoint. The checkpoint of a block in S3
  or S4 lies at most six bits behind the current head (three blocks of two bits), so the bits
  that leave its fold windows are read from the current window at that lag. The stage checkpoint
  from ``ol_pred`` feeds only the folds and the path. ``ghist_o`` is rotated by the current head
  alone, which is the history S1 sees whenever it fires.
* ``ol_sc_loop`` takes the redirect flush and both overrides apart. An S3 override names the
  block in S3, which is younger than every loop record and has no record of its own, so it
  removes and restores nothing. Its valid therefore only picks which settled S3 record is
  written: the one for the S3 prediction, for an earlier flush that keeps the block, or for the
  S3 override. Every other record, restore and count term is formed from the redirect and S4
  flushes. The link of a new S3 record to the youngest kept record of its entry is found with
  and without the retiring record, and the retire valid picks one. Assertions check the local
  pick against the flush broadcast and the link against the search it replaces.
* ``ol_ibuf`` takes the flush only as the last select of its occupancy and shown-lane registers.
  Only a back-end redirect can remove buffered instructions, because predecode holds each block
  until it is final and delivers nothing past an instruction that it names. The buffer therefore
  marks the removed instructions from the registered back-end redirect (the redirect of
  ``ol_backend_reg`` and ``backend_take``), and prepares the next occupancy and shown lanes both
  for a flush and for a cycle without one. Its ready output leaves the flush out, and
  ``ol_bpu`` masks it with the flush on the way to predecode, so the flush does not pass through
  the buffer. Predecode also takes the unmasked output as its buffer space. A beat offered in a flush cycle is still written behind the occupancy, where it is
  never shown and is written over by the next beat. Assertions check that the registered
  redirect is the flush of its cycle and that the instructions it removes are those that the
  flush itself names.
* ``ol_lpbuf`` forms two reads of the replayed block without the capture valid
  (``cap_valid_i``), which comes from the flush through predecode and only picks one of them at
  the output. One read takes the parcels at the block's stored offset, and the other forwards the
  parcels of the block captured in the same cycle. A capture beside a replay load of its own
  index is always block 0 of a one-block loop, because a replay of block 0 follows the last
  captured block. It forwards its parcels and reads the rest of the window from the start of the
  body. For any other index the rest is read at the stored offset instead of the fill point,
  which saves a second set of body multiplexers, and predecode never takes such a load.
* ``ol_update`` keeps its queue as a tail pointer and a head register that trails the queue head
  by one step. Each cycle a search of the registered pending masks finds the leading entries
  whose work was done by the last clock, and the queue head and count follow from it. A
  completion clears its pending bit in its own cycle, so the late grants and the arrivals reach
  only the pending masks and the tail, never the search. The head, count, drops and context
  report are those of a search in the cycle of each completion, and an assertion checks the head
  against that search.
* Each training port (``ol_update_port``) prepares its window, captured-row slots, head and
  count both for a head item that stays and for one that completes, and the completion picks
  one. The window places behind the queue take the arriving fields whether an update arrives or
  not, so the late arrival valids reach only the count, the captured-row valids and the entry
  file, and a place is read only once an arrival has filled it.
* ``ol_update_tage`` forms the aging count plus zero, one and two aging steps from the
  registered count, and the steps of the arriving commit update only pick one of them.
* Each 64-bit event counter adds its events into an 8-bit low part, whose carry reaches the
  56-bit high part in the next cycle. A read returns the high part with a carry still on its way
  already added, so it gives the value of a single 64-bit counter, and the CSR address only drives
  the select. A ``COUNT_CLEAR`` write clears a carry on its way together with both parts, so a
  counter reads zero until its next event.
* ``ol_btb``, ``ol_tage`` and ``ol_ittage`` register their read and write counts, because the
  counts depend on the same-cycle grants of the training requests. ``ol_tage`` and ``ol_ittage``
  do so on their gated clocks, where every count comes with an access and the settling cycle
  after it clocks in the zero, and ``ol_btb`` on the free clock. ``ol_ctl`` adds these counts one
  cycle late, drops the ones of the cycle of a ``COUNT_CLEAR``, and adds the counts still on their
  way to a read of ``BTB_READS``, ``BTB_WRITES``, ``BIM_READS``, ``BIM_WRITES``, ``TAGE_READS``,
  ``TAGE_WRITES``, ``ITTAGE_READS`` or ``ITTAGE_WRITES``. Every CSR read therefore returns the
  same value, in the same cycle, as with unregistered counts. The low part has just wrapped when a
  carry is on its way, so the two never meet and one increment of the high part suffices.
* The training writes in the trace are formed in ``ol_bpu`` from the requests and grants, and the
  set and entry of a BTB write from its request, so that no request passes through a unit to an
  output. ``ol_btb`` registers the way that a write chose, and the trace takes it from there
  without a second register.

Assertions check each early decision against the full comparison in every simulation.

Block boundaries of the prediction units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``ol_pred``, ``ol_ubtb`` and ``ol_ras`` are hardened as separate blocks, so the S1 loop and every
flush, override and restore path between them crosses a block boundary. The flush broadcast
comes back from the FTQ's flush select late in the cycle, so these units keep it, and other late
inputs, to the last select before a register or output:

* ``ol_pred`` decodes the flush for its own registers from ``flush_front_i`` and its S4 and S3
  requests, in the FTQ's priority order, instead of waiting for the broadcast. Only the S1
  outputs and the next start address (``flush_i.next``) still come from the broadcast.
* The S2 stage registers of ``ol_pred`` load from every S1 block that would fire without the
  flush term, and only the S2 valid bits see the flush. A dropped block never becomes valid.
* The loop-buffer sequencer writes the recording, the run fields and the armed address from every
  S3 block, whether or not it survives. A block that does not survive comes with a flush that
  ends the capture and starts a new run, so these values are never used. A lock is taken from
  the sequencer's own S3 request, which is the flush taken whenever the S3 block survives.
* S4 forms the three ways the block can end (fall-through, slot 1 taken, slot 0 taken), each with
  its indirect target, from its stage registers, and picks the ending for each outcome of the
  two threshold compares in advance. The compares with ``sc_thr`` then select the final
  prediction and metadata. S4 takes the back-end and decode flush from ``flush_front_i``.
* S3 compares the return-stack top as stored (``ras_top_value_i``) with S1's next address, and
  applies the context check (``ras_top_ctx_i`` against ``ctx_i``) as the last select, where a
  top of another context reads as zero. The context check in ``ol_ras`` is then off the S3
  override, which no longer crosses ``ol_ras``.
* The history checkpoint for an override restore (``hist_stage_ckpt_o``) is picked by the S4
  request instead of the flush source. The two agree whenever an override is the flush taken.
* The checkpoint of the direction read comes from ``ol_hist`` through ``ol_bpu`` and no longer
  passes through ``ol_pred``.
* ``ol_ubtb`` forms the valid bits with and without the BTB write's invalidation, and the write
  (``inval_valid_i``), a region write and a clear only pick one. The clear carries ``fence.i``
  from the flush broadcast and is left off the payload write enables, because a cleared entry's
  payload is never read. The stale flag compares the offered write's set with the set of the
  selected entry, because the offered write arrives from the update queue after the key compare
  has settled.
* ``ol_ubtb`` also forms its next tree, fill entry and valid bits both for a cycle with an S1
  lookup, whose hit touches the tree before a victim is chosen, and for one without. The lookup
  valid (``lookup_valid_i``), which comes from the flush select, only picks one of them, ahead of
  the BTB write's invalidation.
* ``ol_btb`` forms its training grant, macro enables, addresses and write enables and its read
  count for three outcomes of the S1 read: none, a compared read and a filtered read. The filtered
  flag and then the S1 valid (``rd_valid_i``) pick one. The valid-bit copies of the S2 and
  reported sets are formed for each candidate set before the grant is known, and the granted
  training write is added last.

Assertions check the flush decoded in ``ol_pred`` and in its sequencer against the broadcast, the S4
pick against one prediction with the final directions, the return-stack compare against the top that
``ol_ras`` shows, the stale flag against a search of every entry's set, the micro-BTB fill entry
against a victim chosen after the lookup's touch, and the registered restore address against the
search made in the cycle after the redirect.

Timed alone at WC from an ideal input, the block netlists of ``make budgets`` give the S1 valid
360.5 ps to the BTB macro enables and 366.2 ps to the training grant, and the micro-BTB lookup
valid 358.5 ps to its registers. In the hierarchical run before these changes the same ports had
782 ps, 279 ps and 783 ps of logic behind them. Synthesis merges the outcome picks of ``ol_btb``
back into one read term ahead of the grant, because it does not know that the S1 valid arrives
late, so the grant into ``ol_update`` is slower than before.

``make synth-units`` gives these logic delays at WC behind each port, that is the arrival at the
endpoint less the 750 ps input delay, before and after these changes.

=========== ================== ========================== ========== ==========
Unit        From               To                         Before     After
=========== ================== ========================== ========== ==========
``ol_pred`` ``sc_thr_i``       ``ftq_final_pred_o``       761.7 ps   630.5 ps
``ol_pred`` ``sc_thr_i``       ``ftq_final_meta_o``       709.5 ps   523.7 ps
``ol_pred`` ``sc_thr_i``       ``ovr_s4_o``               761.7 ps   684.0 ps
``ol_pred`` ``sc_thr_i``       registers (2,001, then 76) 682.6 ps   577.8 ps
``ol_pred`` ``flush_i``        registers (2,542, then 47) 490.7 ps   197.8 ps
``ol_pred`` ``flush_i``        ``ftq_final_valid_o``      238.9 ps   none
``ol_pred`` ``hist_cur_i``     ``dir_rd_ckpt_o``          41.4 ps    removed
``ol_pred`` ``ras_top_i``      ``ovr_s3_o.valid``         407.5 ps   none
``ol_pred`` ``ras_top_ctx_i``  ``ovr_s3_o.valid``         none       408.5 ps
``ol_ras``  ``ctx_i``          top compared by S3         332.6 ps   none
``ol_ubtb`` ``inval_valid_i``  valid bits                 310.4 ps   217.4 ps
``ol_ubtb`` ``pending_set_i``  ``lookup_stale_o``         468.4 ps   177.4 ps
``ol_ubtb`` ``lookup_pc_i``    ``lookup_stale_o``         625.9 ps   781.7 ps
``ol_ras``  registers          ``restore_pc_o``           1,520.3 ps 387.6 ps
``ol_ras``  ``retire_valid_i`` committed stack            492.5 ps   499.6 ps
``ol_ras``  ``decode_redir_i`` restore address register   none       1,422.6 ps
=========== ================== ========================== ========== ==========

The register figures count the register endpoints that the port reaches. The register to
``restore_pc_o`` figures include the clock-to-output delay. Synthesis maps the S4 pick back into the
direct form of compare, reversal and ending select, because it does not know that the threshold
arrives from another block, so the threshold paths gain less than the structure allows. The key
compare to the stale flag is longer by the set compare after the entry select, which is the cost of
taking the offered set late. The retire into the committed stack is left as it was, because the
retire valid must reach the write enable of every position. It arrives at about 970 ps in the
budgets of ``make budgets``, which leaves that path well inside the period. ``make synth`` of the
whole design has not been run on these changes.
