Olifants-BPU microarchitecture
==============================

This document gives the algorithms that decide every predicted value, the timing of every state
change that a later prediction can see, and the division into units. A reference model written
from it and from the interface specification predicts every block bit for bit.

Units
-----

================ ========================= ==================================== ==========
Table         History lengths           Fold widths                          Use
============= ========================= ==================================== ==========
TAGE 1 to 6   8, 16, 32, 64, 128, 256   index 9, tag A 9 9 10 10 11 12, tag  direction
              \                         B one less than tag A
ITTAGE 1 to 3 16, 64, 256               index 8, tag 10                      indirect
============= ========================= ==================================== ==========

A checkpoint (``ol_ckpt_t``) is the head, path history and every fold before a block. After
reset and after a sweep the ring, path and folds are zero.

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

A redirect accepted in cycle r is broadcast in cycle r, the checkpoint is read in cycle r and
loaded with X's new bits at the end of cycle r + 1, the return stack is restored by the end of
cycle r + 1, and S1 fires for the target in cycle r + 2.

Predecode
---------

``ol_predec`` takes the responses in order, holds each until its block is final, and finds the
instruction boundaries from the block start, or from parcel 1 when the previous block's last
instruction straddled into it. It walks the instructions in order up to the block's length and
stops at the first of these, which raises a decode redirect naming the instruction:

1. A JAL that is not the predicted taken slot with the same kind and target: taken, kind
   ``BR_JAL`` or ``BR_CALL``, target ``pc + imm``.
2. A return (``BR_RET`` or ``BR_RETCALL``) that is not the predicted taken slot of that kind:
   taken, target from the return stack.
3. The instruction that contains the predicted taken slot position, when it is not a branch of the
   slot kind (or, for a direct kind, its target differs): not taken, kind as decoded (``BR_NONE``
   for a non-branch), target ``pc + size``, unless rule 1 or 2 applies to it.
4. A last instruction that is an incomplete 32-bit instruction while the next block on the path
   does not start right after the block: ``cut_before``, target the instruction's own address.

Rules 1 and 2 also send a decode update to ``ol_update`` with the instruction as the new branch.
The instructions after the named one are not delivered, and the named one is the block's last.

Training
--------

When a block retires (its last instruction commits, or a ``cut_before`` redirect leaves it with no
uncommitted instruction), ``ol_ftq`` forms a commit update (``ol_update_t``) from its final
prediction and outcomes:

* ``cond_valid[s]`` and ``cond_taken[s]``: slot s is a conditional slot of the final prediction
  below the block's final length, and a resolution or redirect gave its outcome.
* ``new_*``: the branch the block was cut at by a back-end redirect, when it was taken and is not
  a slot of the same position and kind, and also an indirect slot whose resolved target differs
  from its predicted target.

An update is queued only when it needs a write: a BTB write when ``new_valid`` is set, a bimodal
write when any ``cond_valid`` is set. A decode update always needs a BTB write. Commit and decode
updates of one cycle are queued in that order, and an update that finds the 16-entry queue full is
dropped and counted. Each array takes its writes in queue order. Each write is a read of the
current row in a cycle where prediction does not use the port, then the write of the merged row in
such a cycle. Prediction reads always win the port.

A BTB write for update U finds the way whose tag and context ID match U's block. If none matches,
it allocates the lowest invalid way, else the pseudo-LRU victim, as an entry of length 16 with no
slots. The new slot N takes U's new branch (offset ``target[20:1]``, far when
``target[38:21]`` differs from ``start[38:21]``, region entry matched by upper bits and context
ID, else allocated round-robin). If N is a 32-bit instruction at position 15, N is not inserted,
the length becomes 15 and slots from position 15 on are removed. Otherwise N replaces the slot at
its position, or is added. With three slots, the two lowest positions are kept and the length
becomes the position of the third. With N past the entry's length, the length becomes 16.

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
``final_valid``, ``final_id``,      A block became final with this prediction, and the
``final_pred``, ``final_ras_ptr``,  return-stack top pointer and value its S3 used
``final_ras_top``
``flush``                           The flush of this cycle (``ol_flush_t``)
``upd_commit_*``, ``upd_decode_*``  An update reached the queue, queued or dropped
``btb_wr_*``                        A BTB write with set, way and entry
``bim_wr_*``                        A bimodal write with row and data
``retire_valid``, ``retire_id``     A block retired
=================================== ==========================================================
