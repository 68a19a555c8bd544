Olifants-BPU interface specification
=====================================

Olifants-BPU predicts the fetch path of a 4-wide RV64GC core. Every cycle it can predict one fetch
block, request that block from the instruction cache, predecode the returned bytes and hand up to
four instructions to decode. The back end reports branch outcomes, redirects and commits, and the
block trains its predictors at commit. This document specifies everything that is visible at the
ports of the top level, ``ol_bpu``, and in its registers. The internal algorithms that decide the
predicted values are specified in the microarchitecture document, which is part of the
specification.

Conventions
-----------

The block has one clock, ``clk_i``, and one active-low asynchronous reset, ``rst_ni``. Every port
is sampled on the rising edge of ``clk_i``. Every address is a Sv39 virtual address held as bits
38 to 1 (type ``pc_t``, 38 bits), because every instruction starts on a 2-byte parcel. A 64-bit
address is formed by sign-extending bit 38. Port types are packed structs from ``ol_pkg``. Each
struct table below lists the fields from the most significant end down, with the bit range of
each field. In a port that carries several lanes (a packed array of structs), lane 0 sits in the
least significant bits.

Every port uses the usual valid/ready rule. A transfer happens in a cycle where both valid and
ready are high. A source that raises valid keeps valid high and the payload stable until the
transfer, except where a port below says otherwise. No ready output of the block depends on a
valid input in the same cycle, and no valid output depends on a ready input, so the cache, decode
and CSR requester may drive ready from valid. A payload output is defined only in a cycle where its
valid is high.

Fetch blocks
------------

A fetch block starts at any parcel and covers at most 16 parcels (32 bytes) from its start. It may
cross any aligned boundary, including a cache line or a page. It holds at most two branches that
the predictor knows about, and it ends at the first branch predicted taken, at the end recorded
for it in the predictor, or after 16 parcels. The number of parcels a block covers is its length.

Every block in flight has a block ID (``ftq_id_t``, 6 bits): the index of its fetch target queue
(FTQ) entry in bits 4 to 0 and a wrap bit in bit 5. IDs are handed out in program order and wrap
modulo 64, so a younger block has the larger ID modulo 64, and at most 32 blocks are in flight.
An instruction is named by its block ID and its parcel offset from the block start (``off``, 4
bits).

A 32-bit instruction that starts at the last parcel of a block belongs to that block. Its second
parcel is the first parcel of the next block in address order. If the next block on the predicted
path does not start there, the block is cut before that instruction and the instruction is
fetched again at the start of the next block.

A block that the loop buffer replays is delivered from the loop buffer's own storage. It gets no
fetch request and no prefetch hint, and it is otherwise handled like any other block at every
port. A replayed block never starts a new loop-buffer capture, even when the lock ends while the
block is still being predicted, so the next capture starts only at a block that was not replayed.

Parameters
----------

``ol_bpu`` has one configuration parameter and eight type parameters. The design is built and
verified only with the defaults below, and several units stop elaboration when a size in ``Cfg``
differs from the constants of ``ol_pkg``.

========================= ===================== ==============================================
Parameter                 Default               Meaning
========================= ===================== ==============================================
``Cfg``                   ``ol_pkg::OL_CFG``    The one build configuration (``ol_cfg_t``)
``fetch_req_t``           ``ol_fetch_req_t``    Fetch request payload
``fetch_rsp_t``           ``ol_fetch_rsp_t``    Fetch response payload
``redirect_t``            ``ol_redirect_t``     Back-end redirect payload
``resolve_t``             ``ol_resolve_t``      Resolution payload
``commit_t``              ``ol_commit_t``       Commit lane payload
``decode_t``              ``ol_decode_t``       Decode lane payload
``csr_req_t``             ``ol_csr_req_t``      CSR request payload
``csr_rsp_t``             ``ol_csr_rsp_t``      CSR response payload
========================= ===================== ==============================================

``OL_CFG`` holds these values:

==================== ====== =======================================================================
Field                Value  Meaning
==================== ====== =======================================================================
``vaddr_bits``       39     Virtual address width (Sv39)
``block_parcels``    16     Parcels per fetch block (32 bytes)
``ftq_entries``      32     FTQ entries, the blocks in flight
``ubtb_entries``     32     Micro-BTB entries
``btb_sets``         512    BTB sets
``btb_ways``         4      BTB ways, one block entry with two branch slots each
``btb_tag_bits``     12     BTB partial tag width
``btb_offset_bits``  20     BTB target offset width (address bits 20 to 1)
``region_entries``   16     Region table entries for far targets
``bim_entries``      8192   Bimodal prediction bits
``bim_hyst_entries`` 2048   Bimodal hysteresis bits
``tage_tables``      6      Tagged TAGE tables
``tage_rows``        512    Rows per tagged table, each with two entries (1,024 entries)
``ittage_tables``    3      Tagged indirect-target tables
``ittage_entries``   256    Entries per indirect-target table
``loop_entries``     32     Loop predictor entries
``ras_entries``      32     Return stack entries
``ghist_ring_bits``  512    Global history ring
``ghist_used_bits``  256    Longest history that a table uses
``path_bits``        16     Path history
``ctx_ids``          16     Context IDs
``update_queue``     16     Update queue entries
``ibuf_insns``       24     Instruction buffer entries in front of decode
``lpbuf_parcels``    128    Loop buffer body, in parcels
``lpbuf_blocks``     8      Blocks of a loop buffer body
``decode_width``     4      Decode lanes
``predec_width``     8      Instructions per cycle from predecode into the instruction buffer
``commit_width``     4      Commit lanes
``resolve_ports``    2      Resolution lanes
``sram_rows``        256    Rows of every SRAM macro, and the length of a sweep
==================== ====== =======================================================================

Top-level ports
---------------

The Reset column gives the value of an output while ``rst_ni`` is low. The valid, ready and kill
outputs keep it during the reset sweep (see Reset). A dash marks an input or a payload that is not
defined there.

Clock, reset and start
^^^^^^^^^^^^^^^^^^^^^^

=================== === ======= ===== =================================================
Port                Dir Width   Reset Description
=================== === ======= ===== =================================================
``clk_i``           in  1       -     Core clock
``rst_ni``          in  1       -     Asynchronous reset, active low, released
                                      synchronously
``reset_pc_i``      in  38      -     First fetch address. It must be stable while
                                      ``rst_ni`` is low and in the first cycle after
                                      ``rst_ni`` rises, where it is sampled
=================== === ======= ===== =================================================

Back-end redirect
^^^^^^^^^^^^^^^^^

=================== === ======= ===== =================================================
Port                Dir Width   Reset Description
=================== === ======= ===== =================================================
``redir_valid_i``   in  1       -     A redirect is offered
``redir_ready_o``   out 1       0     High in every cycle after the reset sweep
``redir_i``         in  74      -     Redirect payload (``ol_redirect_t``)
=================== === ======= ===== =================================================

``ol_redirect_t`` fields:

============== ======== ===== ======================================================================
Field          Bits     Width Meaning
============== ======== ===== ======================================================================
``id``         73:68    6     Block ID of the named instruction
``off``        67:64    4     Parcel offset of the named instruction in its block
``rvc``        63       1     The named instruction is 16 bits long
``kind``       62:60    3     Branch kind of the named instruction (``br_kind_t``), ``BR_NONE`` if
                              it is not a branch
``taken``      59       1     The named branch was taken (0 for a non-branch)
``cut_before`` 58       1     The named instruction itself is removed (trap, interrupt)
``target``     57:20    38    Address of the next instruction to execute
``cause``      19:18    2     ``redirect_cause_t``: ``CAUSE_BRANCH`` (0), ``CAUSE_FENCEI`` (1),
                              ``CAUSE_TRAP`` (2) or ``CAUSE_SERIAL`` (3)
``ctx.priv``   17:16    2     Privilege of the code at ``target``: user (0), supervisor (1) or
                              machine (3)
``ctx.asid``   15:0     16    ASID of the code at ``target``
============== ======== ===== ======================================================================

A redirect keeps the named instruction and everything older, removes everything younger, and
restarts prediction at ``target``. With ``cut_before`` set, the named instruction is removed too,
together with its history, return-stack and loop effects, and it is never committed. A trap or
interrupt is sent as a redirect with ``cut_before`` set that names the oldest instruction that did
not commit. A trap return (``sret``, ``mret``) and a CSR write that changes the translation are
sent as a redirect without ``cut_before`` that names the instruction itself, with cause
``CAUSE_TRAP`` or ``CAUSE_SERIAL``. A ``fence.i`` is sent with cause ``CAUSE_FENCEI`` and
``target`` equal to the next instruction. A mispredicted branch is sent with cause
``CAUSE_BRANCH``. The redirect of a branch also counts as its resolution. The cause only selects
the ``fence.i`` actions and the misprediction counters. A redirect may name any instruction that
has not committed, also one that was predicted correctly. A redirect accepted in cycle r takes
effect in cycle r + 1.

Branch kinds (``br_kind_t``):

=============== ===== ========================================================================
Kind            Value Instructions
=============== ===== ========================================================================
``BR_COND``     0     Conditional branch
``BR_JAL``      1     JAL with rd not x1 or x5
``BR_CALL``     2     JAL with rd x1 or x5
``BR_IJMP``     3     JALR that is neither call nor return
``BR_ICALL``    4     JALR with rd x1 or x5, and rs1 not a link register or equal to rd
``BR_RET``      5     JALR with rd x0 (or any non-link rd) and rs1 x1 or x5
``BR_RETCALL``  6     JALR with rd and rs1 both link registers and different
``BR_NONE``     7     Not a branch
=============== ===== ========================================================================

Resolutions
^^^^^^^^^^^

===================== === ======= ===== ===================================================
Port                  Dir Width   Reset Description
===================== === ======= ===== ===================================================
``resolve_valid_i``   in  2       -     One valid bit per resolution lane, bit l for lane l
``resolve_ready_o``   out 1       0     High in every cycle after the reset sweep, for both
                                        lanes
``resolve_i``         in  2 x 53  -     Outcome of an executed branch per lane
                                        (``ol_resolve_t``), lane l in bits 53l + 52 to 53l
===================== === ======= ===== ===================================================

``ol_resolve_t`` fields:

========== ======== ===== ==========================================================================
Field      Bits     Width Meaning
========== ======== ===== ==========================================================================
``id``     52:47    6     Block ID of the branch
``off``    46:43    4     Parcel offset of the branch in its block
``rvc``    42       1     The branch is 16 bits long
``kind``   41:39    3     Branch kind (``br_kind_t``)
``taken``  38       1     The branch was taken
``target`` 37:0     38    Address of the next instruction to execute after the branch
========== ======== ===== ==========================================================================

The back end sends a resolution for every conditional branch, indirect jump and indirect call
(``BR_COND``, ``BR_IJMP``, ``BR_ICALL``) that it executes, in any order and under back-end rule 4.
A resolution trains a branch only when the final prediction of its block holds a slot at the same
offset with the same kind. Every other resolution, of a JAL or a return for example, is allowed
and has no effect. A resolution accepted in cycle r takes effect in cycle r + 1. The two lanes are
independent and may name the same block.

Commit
^^^^^^

===================== === ======= ===== ===================================================
Port                  Dir Width   Reset Description
===================== === ======= ===== ===================================================
``commit_valid_i``    in  4       -     Lane valid bits, contiguous from lane 0
``commit_ready_o``    out 1       0     High in every cycle after the reset sweep, for every
                                        lane
``commit_i``          in  4 x 13  -     Committed instructions in program order, lane 0
                                        oldest (``ol_commit_t``), lane l in bits 13l + 12 to
                                        13l
===================== === ======= ===== ===================================================

``ol_commit_t`` fields:

========== ======== ===== ==========================================================================
Field      Bits     Width Meaning
========== ======== ===== ==========================================================================
``id``     12:7     6     Block ID of the instruction
``off``    6:3      4     Parcel offset of the instruction in its block
``rvc``    2        1     The instruction is 16 bits long
``branch`` 1        1     The instruction is a branch
``last``   0        1     Copied from the decode lane of the instruction
========== ======== ===== ==========================================================================

Every instruction that decode took and that a redirect has not removed is committed exactly once,
in program order. At most two lanes of a cycle have ``branch`` set, which an assertion checks, and
the field has no other effect. A commit accepted in cycle r takes effect in cycle r + 1. Commit
never stalls, so ``commit_ready_o`` does not depend on the queue state.

Fetch
^^^^^

======================== === ===== ===== ================================================
Port                     Dir Width Reset Description
======================== === ===== ===== ================================================
``fetch_req_valid_o``    out 1     0     A fetch request is offered
``fetch_req_ready_i``    in  1     -     The instruction cache accepts it
``fetch_req_o``          out 44    -     Request payload (``ol_fetch_req_t``)
``fetch_kill_o``         out 1     0     Discard every outstanding request
``fetch_rsp_valid_i``    in  1     -     A response is offered
``fetch_rsp_ready_o``    out 1     0     The block accepts the response
``fetch_rsp_i``          in  261   -     Response payload (``ol_fetch_rsp_t``)
``prefetch_valid_o``     out 1     0     A prefetch hint is offered
``prefetch_ready_i``     in  1     -     The cache accepts the hint
``prefetch_o``           out 38    -     Hint payload (``ol_prefetch_req_t``)
======================== === ===== ===== ================================================

Fetch payload fields:

================================= ======== ===== ============================================
Field                             Bits     Width Meaning
================================= ======== ===== ============================================
``ol_fetch_req_t.pc``             43:6     38    Block start
``ol_fetch_req_t.id``             5:0      6     Block ID
``ol_fetch_rsp_t.parcels``        260:5    256   16 parcels, parcel i in bits 16i + 20 to
                                                 16i + 5
``ol_fetch_rsp_t.err``            4        1     The response carries a fault
``ol_fetch_rsp_t.err_parcel``     3:0      4     First faulting parcel, when ``err`` is set
``ol_prefetch_req_t.pc``          37:0     38    Start of the block to prefetch
================================= ======== ===== ============================================

A fetch request asks for the 16 parcels from ``pc`` to ``pc`` + 30. Parcel ``i`` of the response
is the halfword at ``pc`` + 2i. Responses return in request order, each from the cycle after its request
transfer, after any number of cycles. A response with ``err`` set marks a fault at parcel ``err_parcel`` (the first parcel whose
address could not be translated or read). Parcels below ``err_parcel`` are valid, and the others
are not. The requests leave one per cycle at most, in block ID order, one per block. A request for
a block may leave from the cycle after the block's FTQ entry is allocated.

``fetch_kill_o`` is high for one cycle when a flush removes a block whose request has been
accepted and whose response has not yet been taken. The cache then discards every request
accepted before that cycle, including one whose response it offers in that cycle. In a kill cycle
``fetch_req_valid_o`` and ``fetch_rsp_ready_o`` are low. After the kill, the FTQ requests again
every surviving block whose response it had not yet taken, in order. The fetch request port may
withdraw ``fetch_req_valid_o`` only in a cycle where a flush removes the offered block, which
every kill cycle does, and a request that stays offered keeps its payload.

A prefetch hint, when it is first offered, names a block two or more blocks ahead of the block at
the fetch pointer, which can be a replayed block that gets no request. Each block is hinted at most once. A hint may be withdrawn when its block is
removed by a flush or when the fetch pointer reaches that block before the hint was accepted, and
otherwise it stays offered with its payload. A hint has no response.

Decode
^^^^^^

===================== === ======= ===== ===================================================
Port                  Dir Width   Reset Description
===================== === ======= ===== ===================================================
``dec_valid_o``       out 4       0     Lane valid bits, contiguous from lane 0
``dec_ready_i``       in  1       -     Decode takes every valid lane of this cycle
``dec_o``             out 4 x 122 -     Instructions in program order, lane 0 oldest
                                        (``ol_decode_t``), lane k in bits 122k + 121 to
                                        122k
===================== === ======= ===== ===================================================

``ol_decode_t`` fields:

================ ======== ===== =====================================================================
Field            Bits     Width Meaning
================ ======== ===== =====================================================================
``insn``         121:90   32    Instruction bits, a compressed instruction in bits 15 to 0 with bits
                                31 to 16 zero
``pc``           89:52    38    Instruction address
``id``           51:46    6     Block ID
``off``          45:42    4     Parcel offset of the instruction start in its block
``rvc``          41       1     16-bit instruction
``last``         40       1     Last instruction delivered for this block
``pred_taken``   39       1     The block ends at this instruction with a taken prediction
``pred_target``  38:1     38    Predicted address of the next instruction, ``pc`` + size unless the
                                instruction ends its block with a taken prediction
``fault``        0        1     The instruction could not be fetched, ``insn`` is zero
================ ======== ===== =====================================================================

The delivered stream follows the predicted path exactly: every block in block ID order, each from
its first instruction to its last, and a block is delivered only after its prediction is final.
For an instruction named by a decode redirect, ``pred_taken`` and ``pred_target`` are the
redirect's outcome and target. After the reset sweep up to four instructions leave per cycle.
While ``dec_valid_o`` is nonzero and ``dec_ready_i`` is low, the lanes hold, except that a flush
clears the lanes of the instructions it removes, which are always the highest valid lanes. For a
back-end redirect accepted in cycle r, those lanes are still offered in cycle r + 1 and are low
from cycle r + 2, so decode can take lanes of the removed path in cycles r and r + 1 (back-end
rule 1).

A block whose response carries an error delivers its instructions normally up to the instruction
that contains parcel ``err_parcel``. That instruction is delivered with ``fault`` set and ``last``
set, ``pred_taken`` clear and ``pred_target`` equal to ``pc`` + size, and the rest of the block is
dropped. A faulting parcel that lies in no instruction of the block has no effect. A 32-bit
instruction that starts at the block's last parcel is faulted by its second parcel too. That
parcel comes from the block's own response below parcel 15, and from parcel 0 of the next block's
response at parcel 15. The instruction is delivered with ``fault`` set under its own address and
block. After a fault-marked instruction, no younger instruction is delivered until a redirect
removes the younger blocks.

CSR port
^^^^^^^^

====================== === ======= ===== ==================================================
Port                   Dir Width   Reset Description
====================== === ======= ===== ==================================================
``csr_req_valid_i``    in  1       -     A register access is offered
``csr_req_ready_o``    out 1       0     High while no flush command, reclaim or reset
                                         sweep runs and no response is waiting
``csr_req_i``          in  77      -     Request payload (``ol_csr_req_t``)
``csr_rsp_valid_o``    out 1       0     The response, from the cycle after the request
``csr_rsp_ready_i``    in  1       -     The requester takes the response
``csr_rsp_o``          out 65      0     Response payload (``ol_csr_rsp_t``)
====================== === ======= ===== ==================================================

CSR payload fields:

=========================== ======== ===== ==================================================
Field                       Bits     Width Meaning
=========================== ======== ===== ==================================================
``ol_csr_req_t.write``      76       1     Write (1) or read (0)
``ol_csr_req_t.addr``       75:64    12    Byte address
``ol_csr_req_t.wdata``      63:0     64    Write data
``ol_csr_rsp_t.rdata``      64:1     64    Read data, 0 for a write or an error
``ol_csr_rsp_t.err``        0        1     The access was refused, with no side effect
=========================== ======== ===== ==================================================

A request accepted in cycle t is answered from cycle t + 1, and the response holds until
``csr_rsp_ready_i`` is high. A read returns the register as it stands in cycle t, and a write
takes effect at the end of cycle t. Because ``csr_req_ready_o`` stays low while a response is
waiting, one access is in flight at a time, and the next request can be accepted at the earliest
in the cycle after the response transfer. The registers are listed under Registers.

Verification trace
^^^^^^^^^^^^^^^^^^

=================== === ======= ===== ===================================================
Port                Dir Width   Reset Description
=================== === ======= ===== ===================================================
``trace_o``         out 3221    0     Internal events for the testbench (``ol_trace_t``),
                                      with ``sc_thr`` 16 in reset
=================== === ======= ===== ===================================================

``trace_o`` reports internal events for the testbench and its reference model. It is registered,
so in cycle t + 1 it reports what happened in cycle t. It has no handshake. A field with a valid
bit is defined only in a cycle where that bit is high, and ``sc_thr`` and ``loop_spec`` are defined
in every cycle. Its layout is the packed struct ``ol_trace_t``
of ``ol_pkg`` and its fields are described in the microarchitecture document. An integrator leaves
it unconnected.

Back-end rules
--------------

The back end must follow four rules. The block checks them with assertions where it can see them.

1. After it has sent a redirect in cycle r that names instruction X, the back end sends no
   resolution, redirect or commit for an instruction younger than X (or X itself when
   ``cut_before`` was set) that decode took in cycle r + 1 or earlier. This includes the lanes
   taken in cycles r and r + 1, which still belong to the removed path. A later redirect of X's
   block therefore never names an instruction past the earlier cut.
2. The back end sends the redirect of an instruction no later than the commit of that
   instruction. In a cycle with both, the redirect is processed first, so the redirect of the last
   instruction of a block is never lost.
3. In one cycle the back end may send a redirect and resolutions. A resolution that names an
   instruction younger than the redirected one is dropped.
4. The back end sends the resolution of a conditional or indirect branch (``BR_COND``,
   ``BR_IJMP``, ``BR_ICALL``) in a cycle before the commit of that branch, never in the same cycle
   or later.

The assertions see a message that breaks rule 1 when it names a block that is no longer in
flight, an instruction past its block's cut, or a block that is not yet final. They cannot see
one that names a block ID already given to a final block of the new path.

Under these rules an older redirect that arrives after a younger one always names a block that is
still in flight, and it is taken.

Where requests meet
-------------------

================================================ ===============================================
Requests in one cycle                            Outcome
================================================ ===============================================
Back-end redirect and commit of the same block   Redirect processed first, then the commit
Back-end redirect and resolutions                Resolutions of younger instructions dropped,
                                                 others applied
Back-end redirect accepted in cycle r and a      The decode redirect or override of cycle r is
decode redirect or an override                   taken in cycle r, and the back-end redirect in
                                                 cycle r + 1, where it wins over the decode
                                                 redirects and overrides of that cycle
Back-end redirect accepted in cycle r and decode The lanes are younger than the redirected
lanes taken in cycle r or r + 1                  instruction, and the back end discards them
Decode redirect and an S3 or S4 override         The decode redirect is taken
S4 override and S3 override                      The S4 override is taken
Training write and prediction read of one array  The prediction read is done. A write to the
                                                 row being read is done in the same cycle and
                                                 seen by that read, and any other write waits in
                                                 the update queue
Training access and a read that filtering skips  The training access is granted, and with
                                                 ``CTRL.FILTER`` clear the read is skipped
Update arriving at a full update queue           Dropped and counted in ``UPDATE_DROPS``, commit
                                                 does not stall
Two resolutions of one block                     Both applied
Outcomes of one branch from both resolution      The branch keeps the last outcome. In one
lanes, the back-end redirect, or several cycles  cycle the redirect's outcome wins over lane 1,
                                                 and lane 1 over lane 0
Redirect during a flush or reclaim sweep         Accepted, prediction restarts after the sweep
CSR flush and a queued update of that structure  The update is discarded
``COUNT_CLEAR`` write and a counted event        The event is not counted, and every counter
                                                 reads 0 afterwards
================================================ ===============================================

Latency
-------

============================================================= ==========================
Path                                                          Cycles
============================================================= ==========================
Back-end or decode redirect accepted to first fetch request   at most 3
Back-end redirect, resolution or commit to its effect         1
Back-end redirect to new prediction in S1                     2
S3 override (main predictor differs from the micro-BTB)       2 bubbles
S4 override (indirect predictor or corrector)                 3 bubbles
Taken branch that hits the micro-BTB                          0 bubbles
CSR request to response                                       1
============================================================= ==========================

A redirect accepted in cycle r offers the first fetch request of its new path by cycle r + 3. The
bound holds while the FTQ has a free entry and prediction is held neither for a sweep, nor for a
new context that waits for a context ID, nor by the training engine's starvation hold (see the
microarchitecture document), and the request
waits longer only while the request port still owes an older block its request (after a kill, or
under backpressure). For a decode redirect, r is the cycle in which it is taken.

Reset
-----

The block has one clock domain, so a reset always resets the whole block. While ``rst_ni`` is low
every output has the reset value of the port tables, so every valid and ready output is low and
``fetch_kill_o`` is low. After ``rst_ni`` rises, the block clears every array by a sweep of 256
cycles, with the current context set to machine mode, ASID 0. During the sweep every valid and
ready output and ``fetch_kill_o`` stay low. Every port accepts a transfer in the first cycle after the sweep, and the first
fetch request, for the block at ``reset_pc_i``, may leave within four cycles after it. A reset
asserted in mid-traffic discards every block in flight, every queued update, every outstanding
fetch and a CSR access in flight, and the cache must discard its outstanding requests as for a
kill. The event counters start from zero, and ``CYCLES`` counts the sweep.

Registers
---------

Registers are 64 bits wide at 8-byte aligned byte addresses. A read of an unmapped address, a
write to an unmapped or read-only (RO) address, and an access not aligned to 8 bytes return
``err`` with no side effect. A read of a write-only (WO) register returns 0 without ``err``. Bits
that a register does not define read as 0 and are ignored on a write. Counters are 64 bits, count
from zero after reset and wrap.

========= ================= ====== ============ ====================================================
Address   Name              Access Reset        Description
========= ================= ====== ============ ====================================================
0x000     ``CTRL``          RW     0x3FF        Structure and feature enables, bits 9 to 0
0x008     ``FLUSH``         WO     0            Write 1 to a bit to flush that structure, bits 7
                                                to 0
0x010     ``STATUS``        RO     0            Bit 0 ``BUSY``, bits 7 to 4 current context ID
0x018     ``COUNT_CLEAR``   WO     0            Write 1 to bit 0 to clear every counter
0x100     ``UBTB_READS``    RO     0            Micro-BTB lookups
0x108     ``UBTB_WRITES``   RO     0            Micro-BTB entry writes
0x110     ``BTB_READS``     RO     0            BTB macro reads (one per way macro)
0x118     ``BTB_WRITES``    RO     0            BTB entry writes
0x120     ``BIM_READS``     RO     0            Bimodal macro reads (prediction and hysteresis)
0x128     ``BIM_WRITES``    RO     0            Bimodal macro writes
0x130     ``TAGE_READS``    RO     0            Tagged-table macro reads
0x138     ``TAGE_WRITES``   RO     0            Tagged-table macro writes
0x140     ``SC_READS``      RO     0            Corrector macro reads
0x148     ``SC_WRITES``     RO     0            Corrector macro writes
0x150     ``LOOP_READS``    RO     0            Loop predictor lookups
0x158     ``LOOP_WRITES``   RO     0            Loop predictor entry writes
0x160     ``ITTAGE_READS``  RO     0            Indirect-table macro reads
0x168     ``ITTAGE_WRITES`` RO     0            Indirect-table macro writes
0x170     ``FETCH_REQS``    RO     0            Fetch requests accepted
0x178     ``LPBUF_INSNS``   RO     0            Instructions delivered from the loop buffer
0x180     ``OVERRIDE_S3``   RO     0            S3 overrides taken
0x188     ``OVERRIDE_S4``   RO     0            S4 overrides taken
0x190     ``MISP_DECODE``   RO     0            Decode redirects taken
0x198     ``MISP_COND``     RO     0            Back-end branch redirects of kind ``BR_COND``
0x1A0     ``MISP_INDIRECT`` RO     0            Back-end branch redirects of ``BR_IJMP`` or
                                                ``BR_ICALL``
0x1A8     ``MISP_RETURN``   RO     0            Back-end branch redirects of ``BR_RET`` or
                                                ``BR_RETCALL``
0x1B0     ``MISP_OTHER``    RO     0            Other back-end redirects with ``CAUSE_BRANCH``
0x1B8     ``UPDATE_DROPS``  RO     0            Updates dropped at a full update queue
0x1C0     ``COMMIT_INSNS``  RO     0            Instructions committed
0x1C8     ``CYCLES``        RO     0            Cycles out of reset, the reset sweep included
========= ================= ====== ============ ====================================================

``CTRL`` and ``FLUSH`` bits:

=== ============ =================================================================================
Bit Name         Effect of ``CTRL`` bit cleared (``FLUSH`` bit written 1: clear the structure)
=== ============ =================================================================================
0   ``UBTB``     Micro-BTB neither read nor filled, S1 predicts 32 bytes sequential
1   ``BTB``      BTB neither read nor written, the micro-BTB is not read either
2   ``TAGE``     Bimodal and tagged tables neither read nor written, and the corrector not read.
                 A conditional branch predicts not taken unless a confident loop predictor entry
                 gives its direction
3   ``SC``       Corrector neither read nor written
4   ``LOOP``     Loop predictor neither read nor written
5   ``ITTAGE``   Indirect tables neither read nor written, indirect targets from the BTB
6   ``RAS``      Return stack neither pushed nor popped, returns predict its current top
7   ``LPBUF``    Loop buffer never locks (``FLUSH``: loop buffer cleared)
8   ``FILTER``   Lookup filtering off, every enabled structure is read for every block, except that a
                 read the filter would skip yields to a training or aging access of its array.
                 Predictions, training and the delivered stream are the same either way, and only
                 the read counters differ
9   ``WAYPRED``  Way prediction off, every BTB way of the set is read
=== ============ =================================================================================

A ``CTRL`` write takes effect from the cycle after it is accepted. Clearing a ``CTRL`` bit keeps
the contents of the structure and stops its clock (the per-block records of the loop predictor
and return stack still follow flushes and retires), except that clearing ``UBTB`` or ``BTB``
invalidates every micro-BTB entry, so the micro-BTB never holds an entry that the BTB lost
meanwhile. A ``CTRL`` write that clears one of bits 0 to 7 ends a loop-buffer lock in the cycle it
is accepted.

A write to ``FLUSH`` with one of bits 0 to 7 set (other bits are ignored, and a write with none
of them set has no effect) first stops prediction at S1 and lets the blocks in S2 to S4 complete,
discards the queued updates and pending allocations of the named structures, and then clears them.
The flop structures clear in one cycle, the arrays in a sweep of 256 cycles. A BTB flush also
clears the micro-BTB and the region table. Every such write ends a loop-buffer lock, whatever it
names. ``csr_req_ready_o`` stays low until prediction resumes. The cycles are given in the
microarchitecture document.

A ``COUNT_CLEAR`` write with bit 0 set zeroes every counter at the end of the cycle in which it is
accepted, and an event of that cycle is not counted. A counter read accepted in cycle t returns
the events of every cycle before t since reset or the last clear. A back-end redirect and a commit
lane accepted in cycle r are counted in cycle r + 1. ``STATUS.BUSY`` is 1 while a
reset sweep, a flush command or a context reclaim runs, and while a new context waits for a
context ID. Because the CSR port accepts no request during the first three, a read sees ``BUSY``
set only while a new context waits because no ID can be reclaimed yet, or in the cycle in which a
reclaim is decided. ``STATUS`` reads the current context ID in bits 7 to 4, which is 0 after reset.

Contexts
--------

The context of the code being predicted is its privilege level together with, in user and
supervisor mode, its ASID. Machine mode is one context whatever the ASID. The unused privilege
value 2 is keyed with its ASID, as user and supervisor mode are. Every back-end redirect
carries the context of the code at its target, and the block takes it as the current context from
that redirect on. Each context is mapped to one of 16 context IDs. The micro-BTB, BTB, region
table, indirect tables and return-stack entries store the ID that trained them, and an entry whose
ID differs from the current one never supplies a target. Blocks predicted before the change still
train with the ID they were predicted under. The direction predictors are not tagged.

When a new context finds all 16 IDs mapped, the least recently used ID is reclaimed, where an ID
is used by every back-end redirect whose context maps to it. The current
ID and any ID that a block in flight or a queued update carries are never reclaimed. Only the
entries that carry the reclaimed ID are invalidated, so every other context keeps its training.
Prediction stops for the reclaim, which takes 514 cycles after the blocks in S2 to S4 have
completed. ``csr_req_ready_o`` stays low until prediction resumes in the new context. A back-end
redirect accepted during a reclaim is taken, and prediction restarts at its target, in its
context, after the reclaim.
