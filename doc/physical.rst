Olifants-BPU physical design
============================

Olifants-BPU is laid out hierarchically on ASAP7 with the stock OpenROAD flow, at the 2,500 ps
core clock. The whole design synthesizes to 433,049 standard cells and 80 macros (``make synth``),
more than one layout can take in the memory of one machine (about 60,000 cells need 18 GB, and
about 30,000 cells route in an hour). Every unit of ``ol_bpu`` except ``ol_backend_reg`` is
therefore hardened alone into a block of at most 50,000 cells, with its SRAM and register-file
macros inside it, and the top is then laid out with those blocks as macros.

Partition
---------

Each block has its own flow configuration, ``syn/<block>/config.mk``, which sets the core
utilization and includes the shared settings of ``syn/unit.mk``, and its own constraints,
``syn/<block>/constraint.sdc``, which ``make budgets`` writes. The flow's block feature finds these
files beside the top configuration ``syn/config.mk``, builds each block and its abstract (LEF and
a timing model for each corner), places the blocks in the top as macros and merges their GDS at
the end. The top holds the blocks, ``ol_backend_reg`` and the glue logic of ``ol_bpu``.

Every block is one unit. Two neighbouring units may share a block when their common boundary
carries tight same-cycle paths and together they stay within 50,000 cells, but the hierarchical
timing below gives no pair a reason to:

- Most paths that fall short of the 375 ps that a boundary path must keep are chains through three
  to seven blocks (see Boundary timing), so joining any two neighbours leaves the rest of the
  chain across boundaries.
- The pairs that the chains cross most often are too large together: ``ol_pred`` with ``ol_ftq``
  (60,133 cells), ``ol_btb`` or ``ol_ras``, ``ol_btb`` with ``ol_update``, ``ol_ctl`` with
  ``ol_ras`` (51,929), ``ol_ftq`` with ``ol_predec``, and ``ol_pred`` with ``ol_ubtb`` (53,357, so
  the S1 loop crosses a boundary).
- The pairs that would fit (``ol_pred`` with ``ol_tage``, ``ol_ittage`` or ``ol_ctl``, and
  ``ol_ctl`` with ``ol_tage``, ``ol_ubtb`` or ``ol_ftq``) lie on chains that cross three to seven
  boundaries. Joining one of them would take 150 ps of allowance off such a chain but leave its
  logic and slack as they are, so the chain would still be below 375 ps.

Short paths are therefore fixed in the RTL, in the order that the architecture gives: register
the signal on the driving side, use it only as the last select, decode it again in the receiver,
and only then join two units.

The buffers to decode were split for the same limit into two units, ``ol_ibuf`` (the
24-instruction buffer) and ``ol_lpbuf`` (the loop buffer), each of which is a block.

``ol_backend_reg`` (about 800 cells, no macros) stays flat in the top. It registers the back-end
ports of ``ol_bpu`` and fans out to four units, so as a block it would add a boundary on both
sides of one register stage.

Each block takes the free-running clock on its ``clk_i`` pin and instances its own clock gates,
so that every register and macro of a block hangs from the one clock tree that its layout builds
and checks. The gate enables from ``ol_ctl`` enter as ordinary inputs (``clk_en_i``, and
``loop_clk_en_i``, ``sc_clk_en_i`` and ``store_clk_en_i`` in ``ol_sc_loop`` and ``ol_lpbuf``)
and are budgeted like any other input, and every block's SDC defines one clock, on ``clk_i``.

The figures below come from ``make budgets`` and ``make pnr-synth-<block>`` on the RTL of
``af8785d``, the RTL of this revision. Cells and macros are those of the block's own synthesis. The
Boundary WC column is the worst WC setup slack of any path through a pin of the block in the
hierarchical run (``make budgets``). The next columns time the block's netlist alone against its
own SDC before placement (``make pnr-synth-<block>``): the worst setup slack at WC and at BC, the
worst WC setup slack between its registers and macros, and the worst BC hold slack. The last
column is the WC setup slack of the same run on the RTL of ``b891ba5``, before the boundary
changes described below. Slacks are in ps. The constraint check of every block's run found every
data port bit with both delays, no port named that the block lacks and no unconstrained endpoint.

============== ====== ====== =========== ======== ======== =========== ======= ======
Block          Cells  Macros Boundary WC WC setup BC setup WC internal BC hold Before
============== ====== ====== =========== ======== ======== =========== ======= ======
``ol_ittage``  2,445  3      508.2       -10.6    -11.6    1,879.5     6.2     -17.6
``ol_tage``    7,426  14     609.4       -84.2    -55.6    2,020.1     5.8     -64.1
``ol_ctl``     15,345 0      521.9       -44.6    3.4      1,623.1     9.1     -94.5
``ol_ubtb``    26,031 0      571.7       -173.6   -58.5    1,294.9     16.7    -295.4
``ol_pred``    29,485 0      405.1       -49.7    -94.1    1,569.3     -16.8   -199.6
``ol_hist``    33,119 6      636.3       2.1      28.4     1,399.8     1.4     -101.4
``ol_predec``  35,588 0      308.4       -74.7    -133.2   617.9       1.4     -123.9
``ol_lpbuf``   37,818 0      821.8       37.9     10.1     1,650.2     5.9     -271.1
``ol_ftq``     39,081 23     240.8       -77.3    -84.7    812.8       -4.8    -269.8
``ol_ras``     40,477 0      539.7       -17.0    40.1     829.1       5.2     -68.2
``ol_ibuf``    41,897 0      533.4       34.3     67.6     1,053.3     24.2    17.7
``ol_sc_loop`` 43,609 1      452.4       -117.6   -31.0    1,070.0     3.6     -248.7
``ol_update``  45,935 18     432.0       -140.5   -89.8    1,040.7     -5.0    -190.9
``ol_btb``     48,116 16     432.0       -45.4    -92.7    1,178.1     4.5     -171.9
============== ====== ====== =========== ======== ======== =========== ======= ======

``ol_hist``, ``ol_lpbuf`` and ``ol_ibuf`` meet their SDCs before placement at both corners. Every
other block still fails its SDC before placement. A path that crosses several boundaries must keep
150 ps of slack for each of them before its blocks get positive shares, and the paths through
these blocks keep less than that, although every path across a boundary outside two groups keeps more
than the 375 ps that the architecture asks of the RTL (see Boundary timing). The paths between
registers and macros inside every block keep at least 617.9 ps. The small negative BC hold slacks
are shares of the BC hold slack of the hierarchical run, which the layouts repair.

Boundary timing
---------------

Port budgets are timed on the netlists that the layouts start from. ``make budgets`` does the
following:

#. Each block of ``PNR_UNITS`` is synthesized by its own flow run from ``syn/<block>/config.mk``,
   in ``build/hier``. Its netlist depends only on the RTL and the clock period, so a new SDC does
   not change it.
#. ``syn/block_lib.py`` writes a Liberty view of each block with its pins and no timing, and the
   top is synthesized from ``syn/config.mk`` with ``HARDENED_UNITS`` set, so that every block is
   a black box bound to that view.
#. ``syn/budget.tcl``, run by OpenSTA once per corner, reads the top netlist with every block
   netlist instanced under it, unflattened, so that every bit of every block pin keeps its name.
   Each block's clock tree is modelled as a latency on its clock pin, 200 ps at WC and 100 ps at
   BC, which the top's own registers also get. The clock uncertainty is 20 ps for setup and
   10 ps for hold. The top's ports are timed as ``syn/constraint.sdc`` times them, but
   ``rst_ni`` is ideal, because before placement one input buffer drives its 18,000 pins.
#. For every bit of every block pin, the script takes the worst path through it and splits its
   slack as described below. It writes every block's SDC (``syn/<block>/constraint.sdc``, which is
   generated and committed) and the list of short paths.

A path that crosses block boundaries first has 150 ps held back for each crossing, for the top's
wires and repeaters and the clock skew between blocks. Entering a block is one crossing, and so
is ending in the top. The rest of its slack is shared once over every block on the path, in
proportion to the block's logic delay on it plus 25 ps. The extra 25 ps gives a block that only
passes the signal on a share of its own. Because every block's own run subtracts the clock
uncertainty again, the share is increased by that amount for every block but one. The figure at
a pin is the arrival there plus the shares of the blocks before it and the allowances of the
crossings before it. An input pin's figure includes the allowance of the crossing into its
block. The figure is the input delay of the block that receives the signal, and the period less
the figure is the output delay of the block that drives it, so the driving block must deliver
150 ps before the receiving block expects the signal.

Minimum delays come from the BC run in the same way, without an allowance, and the hold slack
is shared by the blocks' minimum logic delays. The minimum output delay is minus the figure.

Delays are rounded to 1 ps towards the stricter side. A bit that the script cannot time makes
``make budgets`` fail. A bit whose far side has no load, or which is driven by a constant, is
named as such in a comment of the SDC and left untimed. An input that ``ol_bpu`` ties to a
constant gets ``set_case_analysis`` with its value.

``make budgets`` also writes ``build/hier/budget/short_paths.txt``, which lists every path across
a boundary with less than 375 ps of WC setup slack, grouped by bus, with the block pins it
crosses and the logic delay in each block, and ``WC_worst.txt`` and ``BC_worst.txt``, the worst
slack through the pins of each block. The hierarchical run takes about 3 minutes and 1.8 GB per
corner. The block syntheses take from about a minute (``ol_ittage``) to 30 minutes on an idle
machine and 46 minutes on a loaded one (``ol_btb``, most of it in ABC), and about 0.4 GB each.

On the RTL of ``b891ba5`` the list held 22 groups of paths below 375 ps, from -6.0 ps to
374.8 ps. Most of them were chains of same-cycle logic from the loop predictor's response
(``loop_rsp_o`` of ``ol_sc_loop``, 294 ps of logic) through the S3 override of ``ol_pred``
(``ovr_s3_o``, 716 ps) and the flush select of ``ol_ftq`` (``flush_o``, 358 ps) into the capture
of ``ol_predec`` (274 ps) and the replay read of ``ol_lpbuf`` (840 ps), crossing up to five
boundaries, and the commit outputs of ``ol_ftq`` into the loop table (1,257 ps and 1,201 ps of
logic, one crossing). The RTL was then changed in six units so that a late input only makes the
last pick between values that the unit prepares from its registers, with no cycle moved:

- ``ol_sc_loop`` drives ``loop_rsp_o`` and ``sc_thr_o`` straight from registers and prepares
  every state that training can leave in the looked-up loop entry, so the commit, retire and
  flush inputs only pick one.
- ``ol_pred`` prepares its S3 prediction and override for each direction that the loop entry can
  give, and the loop response picks one. S1 lookups start under the flush that ``ol_pred``
  decodes itself.
- ``ol_ftq`` gives the flush valid its own gate, reads the retiring entry through a one-hot head
  and registers the target source of the next head.
- ``ol_predec`` takes the buffer space before the flush mask for its take, capture and view step,
  and keeps the next load ID in a register.
- ``ol_lpbuf`` reads the replay window with and without the captured parcels, and the capture
  valid picks one at the output.
- ``ol_ubtb`` forms its next replacement tree, fill entry and valid bits with and without an S1
  lookup, and ``ol_btb`` its training grant, macro enables and read count for each outcome of the
  S1 read, and the S1 valid picks one. Synthesis merges the picks of ``ol_btb`` back ahead of
  the grant, so its grant into ``ol_update`` became slower (254.9 ps in a run with this change
  alone, 349.9 ps before).

Assertions check most of the prepared picks against the former formula. On the RTL of ``af8785d`` the list
holds 2 groups, both from a redirect (``redir_i`` and ``dec_redir_i``) through 1,048 ps to 1,098 ps
of logic in ``ol_ftq`` to its fetch kill and the top's ``fetch_rsp_ready_o`` (240.8 ps and
308.4 ps, two crossings). The worst WC slack through the pins of each block is now 240.8 ps
(``ol_ftq``) to 821.8 ps (``ol_lpbuf``), against -6.0 ps to 572.4 ps before.

``make hier-netlist`` builds the block and top netlists alone and leaves a copy of each in
``build/hier/netlist`` (``ol_bpu.v`` and ``<block>.v``), which together form the hierarchical
netlist that the gate-level top-level run simulates.

Flow settings
-------------

The settings shared by every run are in ``syn/flow.mk``: slang as the front end, ``-noabc -nofsm``
for Yosys, no adder map, the six macros and their Liberty files, corners WC and BC, and a macro
halo of 2 um. Every layout, block or top, repairs hold to a margin of 20 ps
(``HOLD_SLACK_MARGIN``), because the repair before routing works on estimated parasitics and
left -4.8 ps of WC hold slack in a trial layout. A hardened unit adds the following in
``syn/unit.mk``.

======================== ============ ==============================================================
Setting                  Value        Reason
======================== ============ ==============================================================
``MIN_ROUTING_LAYER``    M2
``MAX_ROUTING_LAYER``    M5           M6 and M7 are left to the top, which lays its power stripes
                                      on M6 over the blocks and routes across them
``IO_PLACER_H``/``_V``   M4 and M5    Pins on M2 and M3 left hundreds of end-of-line violations
                                      beside the cell rails
``PDN_TCL``              Own script   ``syn/unit_pdn.tcl`` lays rails on M1 and M2, an M4 and M5
                                      ring and M5 stripes as the block's power pins, with a macro
                                      grid that reaches the M4 supply pins of the SRAM and
                                      register-file macros
``CORE_UTILIZATION``     25 to 40 %   Set in each unit's ``config.mk``, lower for units with
                                      macros
``PLACE_DENSITY``        0.55
======================== ============ ==============================================================

``ol_tage`` places its macros with its own script, ``syn/ol_tage/macro_placement.tcl``, instead of
the macro placer. The 14 macros stand in seven columns of two, away from every edge of the core.
A macro blocks M2 to M4 and has all its pins on one long side, so the two columns of a table pair
stand back to back with their pins facing open channels, and the gap between the two macros of a
column and the strips above and below the columns carry the horizontal routes. The macro placer
had put the macros against the left and bottom edges with 4 um channels between them, and global
routing overflowed where the ports and macro pins behind them had to escape. Rows are cut 2 um
around every macro by the platform's tap cell script, so the halos hold with either placement.

``ol_pred`` and ``ol_hist`` set ``TNS_END_PERCENT`` to 5, so that the setup repair of floorplan,
clock tree synthesis and global routing works on the worst 5% of the failing endpoints instead of
all of them. Their port paths fail their budgets before placement by far more than resizing and
buffering recover. The ``ol_pred`` layout of ``7372a46`` spent 40 minutes in the three
repairs, on up to 3,136 endpoints, and none of them improved the worst slack by more than 23 ps.
The ``ol_hist`` layout of ``ea7f9fe`` was stopped after 80 minutes in the repair of clock tree
synthesis. Hold repair is unchanged, and the timing report still lists every failing path. No
layout has run with this setting yet.

The top uses the platform's block power grid (``BLOCKS_grid_strategy.tcl``), which the platform
selects when ``BLOCKS`` is set, and a halo of 4 um around each block. Its corner libraries name
the WC and BC timing models of every block explicitly. The flow's block rule expects a
``<unit>_typ.lib`` that the abstract does not write when corners are defined, so
``make pnr-unit-<unit>`` links it to the unit's WC model.

Running the flow
----------------

Every target reads ``FLOW_HOME`` and runs each flow step on ``JOBS`` cores. Use ``JOBS=2`` when the
machine is shared, and run at most two units at a time.

``make pnr`` hardens the units in ``PNR_PARALLEL`` queues (2 by default) that run side by side,
each unit on ``JOBS`` divided by ``PNR_PARALLEL`` cores. The units are sorted by size, largest
first, and cut into queues of neighbouring sizes, so that the first queue holds the seven largest
blocks and the second the seven smallest. A block of 45,000 cells peaked at 12.8 GB in detailed
routing, so two of the largest would not fit in 24 GB side by side, while one of each does. A unit
that fails does not stop its queue. When every unit has left an abstract, even one whose own
timing failed, the top is laid out, so one run lays out every block and the top. The target then
prints the table of every report and fails if any layout failed, naming each.

Every flow run starts Yosys on one thread (``YOSYS_MAX_THREADS`` in ``syn/flow.mk``). The threaded
optimization passes of the installed Yosys stopped the synthesis of the whole design with a
segmentation fault in one run and ran for more than 9 minutes in one pass without finishing in
another, and its threaded ABC pass makes the netlist depend on the order in which its threads
finish. On one thread the block netlists of ``make budgets`` and of the layouts are the same
netlist, which the budgets need.

============================= ====================================================================
Command                       What it does
============================= ====================================================================
``make synth``                Synthesizes and times the whole design flat
``make hier-netlist``         Synthesizes every block of ``PNR_UNITS`` and the top with the blocks
                              as black boxes, and copies the netlists to ``build/hier/netlist``
``make budgets``              Does the same, times the hierarchical design at WC and BC and
                              writes ``syn/<block>/constraint.sdc`` for every block
``make pnr-synth-<block>``    Times the block's netlist of ``make budgets`` against its SDC at WC
                              and BC before placement, with the budgets' insertion delay on every
                              register and macro, in ``build/pnr_synth``
``make pnr-unit-<unit>``      Synthesizes one unit and checks its SDC against the netlist, then
                              hardens it to a routed block with its abstract, times it at both
                              corners and writes ``build/pnr/<unit>.txt``
``make pnr-top``              Lays out ``ol_bpu`` with the hardened units as blocks
``make pnr``                  Hardens every unit of ``PNR_UNITS``, then lays out the top and
                              prints the table
``make pnr-table``            Tabulates the reports of the layouts named in ``PNR_TABLE``
============================= ====================================================================

A layout passes when it has no unrouted net, no violation left by detailed routing, and
non-negative worst setup and hold slack at both corners after routing, with propagated clocks
and extracted parasitics. ``syn/timing.tcl`` writes these figures, and the layout fails
when any is missed. The report also groups the failing setup and hold endpoints of each corner
by the bus or register array at each end of their worst path (``flush_i -> rsp_q``, for example)
and lists the 12 worst groups. Hold is repaired by the flow during clock tree synthesis and after
routing, and no hold path is waived.

Every timing run (``make synth``, ``make synth-units``, ``make pnr-synth-<block>``, the layouts
and the netlist check that starts ``make pnr-unit-<unit>``) first checks the design's SDC against
the design and fails at any stage when one of the following is found:

- a data port bit without a minimum and a maximum delay for both edges, unless the SDC holds it
  constant or lists it in its comment of untimed ports (no load or a constant on the far side)
- a port that the SDC names, in a delay, a constant or the untimed list, which the design lacks
- an endpoint that OpenSTA reports as unconstrained (``check_setup -unconstrained_endpoints``),
  other than an untimed output

The delays are read back from the timer with ``write_sdc``, so a delay counts only where it
applied. The report's Constraints section gives each miss by bus. A block SDC that is older than
the RTL therefore stops ``make pnr-unit-<unit>`` before placement and fails
``make pnr-synth-<block>``, and you regenerate it with ``make budgets``.

The whole-design SDC, ``syn/constraint.sdc``, which ``make synth``, ``make synth-units`` and
``make pnr-top`` use, sets the same clock uncertainty as the budgets and every block SDC, 20 ps
for setup and 10 ps for hold.

``scripts/pnr_table.py`` reads, for every layout, the timing report, the revision the layout ran
on, the flow's final metrics and the log of every step. It fails on a missing report, a missing
section or a line it cannot parse, and prints one row per layout:

============ ===============================================================================
Column       Source
============ ===============================================================================
Cells        Standard cells without fill and tap cells, from the timing report
Macros       Macros, and blocks in the top
Core um2     Core area, from the flow's final metrics
Util %       Instance utilization of the core, from the same metrics
WC WNS ps    Worst setup slack at WC
WC TNS ps    Sum of the negative setup slacks at WC
WC hold ps   Worst hold slack at WC
BC hold ps   Worst hold slack at BC
Unrouted     Nets with more than one pin and no wire
DRC          Violations in the detailed router's report
Peak GB      Largest peak memory over the flow steps
Time s       Wall time of the make target
============ ===============================================================================

Gate-level check
----------------

``make gate`` (outside CI) simulates the netlist of ``make synth-units`` for every unit of
``GATE_UNITS``, which defaults to every unit in the table below except ``bpu``, and
``make gate-<unit>`` checks one unit. A unit without a netlist is synthesized first. Each unit
goes through two checks:

#. An Icarus testbench, written by ``dv/gate/reset_tb.py`` from the netlist's ports, starts every
   register from unknown and holds the inputs at zero with reset asserted. It checks that every
   control output is known before the first clock edge, which fails a register that lost its
   asynchronous reset, then runs four clock cycles in reset and checks every control output in
   each of the 16 cycles after reset. The data outputs listed in ``dv/gate/gate.mk`` are only
   printed. The cell models are the RVT files and ``empty.v`` of the platform's
   ``verilog/stdcell`` folder.
#. Yosys maps the netlist onto the cell functions of the Liberty files and flattens it, and the
   unit testbench runs on it in Verilator. The same testbench runs on the RTL, and the two runs
   must pass and print the same lines. Both views run with seeds 1 and 2 (``GATE_SEEDS``), which
   start their registers from other random values. A register that synthesis left without its
   reset value then starts differently in the two views. A unit testbench that also drives a
   neighbouring unit runs with that unit's RTL beside the netlist.

The SRAM and register-file macros have their own models in ``dv/gate/models``, because the
platform's Verilog for them is a black box or has other ports. A read returns the row one clock
after it is requested. The output is unknown after a cycle without a read, after a write to the
SRAM and after a register-file read of the row written in the same cycle, so that a design that
relies on any of these fails the check. Yosys keeps the macros as instances, and Verilator
compiles the models as written. The clock gate cell has no function in the Liberty files, so
``dv/gate/icg.v`` models it as a latch and an AND gate.

The netlist view is built at ``-O0`` with small functions and files (``GATE_NETLIST_OPT`` and
``GATE_NETLIST_FLAGS``), and each phase prints its time.

=============== ================== ================== ============== ===============================
Unit            Module             Testbench          RTL beside it  Data outputs allowed to stay
                                                                     unknown after reset
=============== ================== ================== ============== ===============================
``ctl``         ``ol_ctl``         ``tb_ctx``         ``ol_btb``,    ``csr_rsp_o``,
                                                      ``ol_ubtb``,   ``reclaim_ctx_o``
                                                      ``ol_ras``
``tage``        ``ol_tage``        ``tb_tage``        None           Read data and rows of every
                                                                     response and write port, but
                                                                     not the grant and read-valid
                                                                     bits
``ittage``      ``ol_ittage``      ``tb_ittage``      None           Read data of ``upd_rsp_o``
``hist``        ``ol_hist``        ``tb_ras``         ``ol_ras``     None
``ras``         ``ol_ras``         ``tb_ras``         ``ol_hist``    None
``predec``      ``ol_predec``      ``tb_predec``      ``ol_ibuf``,   The payload of each valid
                                                      ``ol_lpbuf``   output, and ``rep_len_o``
``lpbuf``       ``ol_lpbuf``       ``tb_lpbuf_store`` None           ``rep_load_data_o``
``ibuf``        ``ol_ibuf``        ``tb_predec``      ``ol_predec``, ``dec_o``
                                                      ``ol_lpbuf``
``update``      ``ol_update``      ``tb_update``      None           ``region_upper_o``,
                                                                     ``region_ctx_o``
``ubtb``        ``ol_ubtb``        None               None           None
``sc_loop``     ``ol_sc_loop``     None               None           Read data of ``sc_upd_rsp_o``
``btb``         ``ol_btb``         None               None           Entries read by ``upd_rsp_o``
``ftq``         ``ol_ftq``         None               None           None
``pred``        ``ol_pred``        None               None           The payload of each valid
                                                                     output, the override fields
                                                                     below their valid bits and
                                                                     ``hist_stage_ckpt_o``
``backend_reg`` ``ol_backend_reg`` None               None           ``redir_o``, ``resolve_o``,
                                                                     ``commit_o``
``bpu``         ``ol_bpu``         None               None           ``fetch_req_o``,
                                                                     ``prefetch_o``, ``dec_o``,
                                                                     ``csr_rsp_o``, ``trace_o``
=============== ================== ================== ============== ===============================

``tb_ctx``, ``tb_sc_loop``, ``tb_btb`` and ``tb_ftq`` read internal registers of ``ol_ubtb``,
``ol_sc_loop``, ``ol_btb`` and ``ol_ftq`` by hierarchical name, which the netlists do not keep,
and ``ol_pred`` and ``ol_backend_reg`` have no unit testbench. These six units take the reset
check only. On the netlist of ``ol_update``, ``tb_update`` runs without its queue checkers,
because they are bound to internal signals, and the summary line that they print on the RTL is
left out of the comparison (``GATE_update_IGNORE``).

Whole design
^^^^^^^^^^^^

``make gate-top`` and ``make gate-bpu`` (outside CI) run a netlist of the whole design in which
every block is an instance of its own netlist, so every block pin keeps its name. Both first run
``make gate-netlist``, which writes it to ``build/gate/top``. Yosys flattens each block onto the
cell functions as above and writes the top around the blocks. By default the blocks are the units
of ``SYNTH_UNITS`` from ``make synth-units``, and the top is the glue of ``ol_bpu`` (the clock
gates, the logic between the units and the trace register), elaborated by Yosys from the RTL
without the units and left unmapped. To run the hierarchical netlist of the layout flow instead,
you set ``GATE_TOP_NETLIST`` to its top, ``GATE_TOP_BLOCK_NETLIST`` to the path of a block netlist
with ``%`` for the block's module, and ``GATE_TOP_UNITS`` to the blocks::

   make gate-top GATE_TOP_NETLIST=<top netlist> \
     GATE_TOP_BLOCK_NETLIST=build/pnr/results/asap7/ol_bpu_%/base/1_2_yosys.v \
     GATE_TOP_UNITS="ol_ctl ol_pred ..."

``make gate-top`` builds the top-level harness on that netlist and runs the cases of
``GATE_TOP_CASES`` on it, by default the one case ``random/callret_short/1`` (random back-end
timing, fetch faults, interrupts and context switches). Each case then runs on the RTL harness.
Both runs must pass, and their verdicts, statistics and model check counts must be equal. The
C++ harness reads only the ports of ``ol_bpu``, the trace port among them, so every check that it
makes also runs on the netlist: the delivered stream against the recorded path, and the fetch
requests, decode lanes and trace against the reference model, which covers the histories, loop
counts and return stack after every redirect. Synthesis keeps no internal names, so the netlist
run leaves out these checks of the RTL harness:

* the FTQ checker, bound into ``ol_ftq`` (``dv/formal/ol_ftq_checker.sv``);
* the instruction buffer checker, bound into ``ol_lpbuf`` (``dv/formal/ol_lpbuf_checker.sv``);
* the loop predictor record order rules, bound into ``ol_loop`` (``dv/formal/ol_loop_rules.sv``);
* the concurrent assertions of every unit and of ``ol_bpu``, the back-end rules among them,
  because synthesis and the elaboration of the glue drop them.

``make gate-bpu`` runs the reset check above in Icarus on the same top and blocks, for 300 cycles
after reset so that it passes the reset sweep. It reads each block netlist as the flow wrote it,
on the platform's cell models. Flattened onto the cell functions, every register of a block is a
process in the block's scope, and Icarus's code generator looks up the target of each process
among all the nets of that scope, which did not finish in 7 minutes. The data outputs are
``fetch_req_o``, ``prefetch_o``, ``dec_o``, ``csr_rsp_o`` and all of ``trace_o``, because the
check cannot yet tell the trace's valid bits from its fields. The netlist run of ``make gate-top``
reads those valid bits in every cycle against the model.

Results
-------

Layouts on the hierarchical budgets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The layouts below ran ``make pnr-unit-<unit>`` on the RTL of ``9ec9744`` (``af000dd`` changes only
the flow settings) with the SDCs that ``make budgets`` wrote from that RTL, which the hierarchical
run of ``af000dd`` wrote again unchanged. Two or three ran side by side with ``JOBS`` of 2 or 3, on
a machine that also ran synthesis and tests. The figures are those of ``make pnr-table``. The
boundary changes that came after them (see Boundary timing) were not laid out, so these are the
figures of the RTL before those changes, but for the last row. That one ran ``ol_ittage``, whose
RTL did not change, on this revision's SDC. ``ol_btb`` on ``af000dd`` was stopped in global
routing after 3.3 hours, to leave the machine to the runs of this revision.

============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======
Unit          Revision    Cells  Macros Core um2 Util % WC WNS   WC TNS     WC hold BC hold Unrouted DRC Peak GB Time s
============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======
``ol_ittage`` ``af000dd`` 4,044  3      8,108    32.2   -17.9    -73.8      -129.9  -25.2   0        0   3.7     1,839
``ol_ctl``    ``af000dd`` 17,898 0      5,525    44.0   -120.1   -2,208.4   30.7    10.4    0        0   5.8     7,285
``ol_ibuf``   ``9ec9744`` 45,377 0      13,013   38.8   -42.3    -35,379.0  53.7    41.7    0        0   12.8    7,896
``ol_ittage`` ``af8785d`` 4,030  3      8,108    32.2   -15.4    -40.2      -125.9  -24.0   0        0   3.5     2,802
============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======

Each of them routed with no unrouted net and no DRC violation, and each misses on paths that
start at an input port, where its budget leaves it less time than the routed wires and buffers
take:

- ``ol_ittage`` on ``af000dd`` misses setup at WC by 17.9 ps on 9 endpoints from ``upd_req_i`` into the write
  data of its macros and on one from ``rd_filtered_i`` to ``upd_rsp_o``, and hold at WC by
  129.9 ps on 208 endpoints from ``upd_req_i`` into the macro write data and ``bypass_q``
  (-25.2 ps on 89 endpoints at BC). The SDC has one minimum input delay per port, taken from the
  BC run, and the layout checks hold against it at both corners, although at WC the block's own
  clock tree is slower. Paths from the same input also fail setup at WC. On this revision's SDC
  the same groups fail by -15.4 ps of setup on 7 endpoints and by -125.9 ps of WC hold and
  -24.0 ps of BC hold.
- ``ol_ctl`` misses setup at WC by 120.1 ps on 43 endpoints, 39 of them from ``events_i`` into
  the event counters (``count_low_q``, ``carry_q``) and 2 from ``pred_idle_i`` to ``discard_o``,
  and at BC by 31.9 ps on 9 endpoints of the same groups.
- ``ol_ibuf``, which met its SDC before placement (17.7 ps), misses setup at WC by 42.3 ps on
  2,258 endpoints from ``in_i`` into the 24 buffer entries (``entry_q``). Its BC setup and both
  hold figures are met.

The earlier layouts
^^^^^^^^^^^^^^^^^^^

Each figure below comes from ``make pnr-unit-<unit>`` with ``JOBS=2`` on a machine shared with
other jobs (wall times are long for that reason), read by ``make pnr-table``, and names the
revision it ran on. Cells are standard cells without fill and tap cells, slacks are in
picoseconds, and times are the wall time of the target. Every layout below ran with budgets
measured on the flattened netlist of ``make synth`` by the former ``make budgets``, which split
the slack separately at each pin: the runs on ``88156d6`` in proportion to the delay on either
side, and the runs on ``ea7f9fe`` and later with each side padded by 250 ps and capped for the
bits that the flattened netlist could not time. No block has been laid out on the budgets of the
hierarchical run.

============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======
Unit          Revision    Cells  Macros Core um2 Util % WC WNS   WC TNS     WC hold BC hold Unrouted DRC Peak GB Time s
============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======
``ol_ittage`` ``da73f73`` 3,558  3      8,147    31.9   -442.1   -16,406.3  45.7    47.4    0        0   3.9     2,908
``ol_ittage`` ``88156d6`` 3,476  3      8,147    31.9   -1,098.3 -180,968.8 40.4    32.4    0        0   4.0     3,622
``ol_ctl``    ``88156d6`` 15,838 0      5,050    44.2   -829.5   -6,150.9   -31.3   26.8    0        0   5.3     5,696
``ol_ittage`` ``ea7f9fe`` 3,477  3      8,147    31.5   30.8     0.0        30.2    32.9    0        0   3.5     1,744
``ol_tage``   ``230ad5d`` 11,655 14     20,594   32.7   -1,410.9 -419,017.0 -47.7   -10.8   0        0   7.5     6,407
``ol_predec`` ``7372a46`` 29,710 0      9,416    37.4   -513.1   -732,446.3 65.1    5.1     0        0   9.3     9,066
============= =========== ====== ====== ======== ====== ======== ========== ======= ======= ======== === ======= ======

``ol_ittage`` on ``ea7f9fe`` meets every check. Its worst WC setup paths are the write data that
passes straight from ``upd_req_i`` to ``wr_data_o`` (30.8 ps), its paths between registers and
macros have 1,645.4 ps of slack at WC, and its BC setup slack is 116.3 ps. Its three macros are
placed 4 um apart with no standard cell within 2 um of any of them, which was read from the final
database with a separate OpenROAD query and is not checked by ``make pnr-unit-ol_ittage``.

Every other layout above routed with no unrouted net and no DRC violation, and every miss is on
paths that start at an input port:

- ``ol_ittage`` on ``da73f73`` (midpoint budgets) failed on 141 paths from ``upd_req_i`` to
  ``write_count_o``, ``read_count_o`` and ``wr_valid_o``. Half of the slack at each boundary
  leaves a unit that passes a bit straight through with none, and the count outputs took the
  default budget.
- ``ol_ittage`` on ``88156d6`` failed on 468 endpoints, all reached from ``upd_req_i``: 161
  outputs (worst -1,098.3 ps, ``upd_req_i[46]`` to ``write_count_o[0]``) and 307 macro and
  register inputs (worst -561.9 ps). The proportional rule gave ``upd_req_i`` up to 2,435 ps of
  input delay, and ``write_count_o`` the default of 750 ps, so the 448 ps of logic between them
  had no time at all. Paths between registers and macros have 1,706.2 ps of slack.
- ``ol_ctl`` on ``88156d6`` failed setup on 8 paths from ``access_i`` to ``clk_en_o`` (worst
  -829.5 ps), with 2,650 ps of input delay and the default output delay, and on 3 register inputs
  behind ``access_i`` and ``csr_rsp_ready_i`` (worst -47.5 ps), whose input delays of 2,535 ps
  and 2,650 ps come within 140 ps of the clock at those registers (about 170 ps after the edge). Its WC hold miss of -31.3 ps is on ``access_i`` to the
  ``access_q`` registers, 4 endpoints that the hold repair left unfixed, because the same paths
  fail setup. Paths between registers have 1,175.9 ps of slack.

``ol_tage`` on ``230ad5d`` is its third layout, after the two trial layouts listed below. It ran on
the budgets of ``c6cdc33``, before the halfway limit, with the macro placement script and 30% core
utilization. Global routing finished with no overflow at 11.6% average use, and detailed routing
left no violation. Every failing endpoint starts at the update request ports ``tage_upd_req_i`` and
``upd_req_i``. At WC, 321 of them are output ports (worst -1,410.9 ps, at ``tage_read_count_o``) and
926 are registers and macro pins (worst -508.5 ps). The outputs are the training write fields that
the unit passes straight from the request (``tage_wr_data_o``, ``wr_pred_o`` and their neighbours)
and the read and write counts, which it computes from the request and the grant. None of these
outputs could be timed in the whole design, so they take the default 750 ps output delay, while the
request bits were given boundaries up to 2,370 ps. The hold violations (-47.7 ps at WC, -10.8 ps at
BC) lie on paths from the same inputs, where the repair cannot add delay without making the failing
setup paths worse. Paths between registers and macros have 1,975.9 ps of slack at WC. Timed before
placement on the netlist of this layout, the budgets of ``88156d6`` still fail its port-to-port
paths by 608.2 ps, so these outputs need a budget of their own (for example timed on the net of the
input they are wired to, with an allowance for the wire through the block) or a register in the RTL.

``ol_predec`` on ``7372a46``, with the budgets of ``d0be1e2``, routed with no unrouted net and no
DRC violation, and its hold slack is positive at both corners, but it misses setup at both corners.
Global routing left no overflow at 28.0% average use, and detailed routing took 105 minutes at
up to 9.3 GB, in passes of 29, 31 and 22 minutes that left 10,453, 1,814 and 1,631 violations,
then short passes down to none. At WC, 2,061 register endpoints (worst -513.1 ps) and 7 output
ports (worst -491.5 ps, ``view_next_id_o``) fail, and paths between registers have 249.7 ps of
slack. At BC the worst setup slack is -222.0 ps, from ``flush_i[101]`` to ``view_next_id_o[5]``.
The twelve worst groups of failing endpoints all start at ``flush_i``, as did every failing path
before placement, and the figures are close to those before placement. ``flush_i[87]`` (the
whole-block flag) has an input delay of 2,280 ps with the insertion delay and is followed by
868 ps of logic in the synthesized netlist, which compares the queued block IDs with the flushed
one, counts the kept responses and decodes the write index of ``rsp_q``, so the 1,044 bits of
``rsp_q`` and the 24 of ``rsp_id_q`` fail by about 500 ps. The unit cannot pass with these budgets
and this netlist, whatever the layout does.

``ol_ubtb`` on ``88156d6``, with the budgets of ``c6cdc33``, was stopped at the start of detailed
routing after 74 minutes, when the machine had 2 GB of memory left. After global routing it had no
overflow at 28.4% average use, no hold violation and -125.9 ps of WC setup slack at 32 endpoints,
all of them ``valid_q`` registers reached from ``inval_valid_i``. The boundary of that input was
2,390 ps, which left 110 ps for about 300 ps of logic, and a halfway limit (no boundary later
than halfway from its arrival to the end of the period) was tried for this case on ``1f62c6f``.
The committed rule pads both sides of each boundary instead, which gave ``ol_ittage`` its passing
layout, and the layouts of ``07c15f0`` ran with the halfway limit. The budgets of ``88156d6`` move it to 1,900 ps, but the path from ``pending_set_i`` to the
untimed output ``lookup_stale_o`` still fails by 169.4 ps before placement, for the same reason as
the outputs of ``ol_tage``.

``ol_ras`` and ``ol_lpbuf`` were started on ``07c15f0`` with the budgets of ``88156d6`` and had not
finished when they were stopped. ``ol_ras`` was in the first pass of detailed routing after
69 minutes. After global routing it had no overflow at 30.3% average use, no hold violation and
-53.6 ps of WC setup slack at 38 endpoints, all of them paths from registers to the untimed output
``restore_pc_o``. Its clock tree reaches about 300 ps at WC, 100 ps more than the insertion delay
that the budgets allow for. ``ol_lpbuf`` was in the setup repair of clock tree synthesis after
51 minutes, with -432.7 ps left at 285 endpoints, the worst at ``shown_q`` on the path from
``flush_i`` that fails its budget before placement.

Earlier trial layouts that found the flow settings above:

- ``ol_ittage`` on ``b433f3b`` with the pin layers of ``e8378dd`` not yet committed, the former
  blanket constraints (750 ps maximum and 125 ps minimum port delay, no insertion delay) and no
  hold margin: routed with no unrouted net and no
  DRC violation, 3,366 cells, 8,147 um2 of core at 31.3%, 294.5 ps WC setup slack, -4.8 ps WC hold
  slack, 18.2 ps BC hold slack, 4.0 GB peak and 2,087 s. With pins on M2 and M3 as well, detailed
  routing had left about 600 violations after two iterations, and the run was stopped.
- ``ol_tage`` on ``1629ccc`` with the blanket constraints stopped in clock tree synthesis, where
  hold repair found 1,169 failing endpoints (up to -288 ps), inserted 2,350 buffers and reached the
  flow's buffer limit with -148.9 ps left (1,415 s).
- ``ol_tage`` on ``da73f73`` with midpoint budgets stopped in global routing with congestion
  (351 overflows over M2 to M5 at 13.6% average use, 2,546 s, 0.9 GB peak). After clock tree
  synthesis its worst setup slack was -752.8 ps, on the path to the ``tage_read_count_o`` port, and
  its worst hold slack -45.1 ps.

Of the layouts on the padded budgets, these did not finish in the time given to them:

- ``ol_ctl`` on ``304b21b`` (the budgets of ``ea7f9fe``) was in detailed routing. After global
  routing its worst WC setup slack was -160.6 ps (-539.5 ps TNS), and the failing paths are the 6
  from ``access_i`` to ``clk_en_o`` whose budgets leave between -35 ps and 90 ps for a path through
  an input buffer, one to three gates and an output buffer. One hold endpoint, an
  ``access_q`` register behind ``access_i``, was still failing.
- ``ol_hist`` on ``ea7f9fe`` was stopped after 80 minutes in the setup repair of clock tree
  synthesis, at -848 ps over 1,045 endpoints (-957.1 ps WNS and -818,668.8 ps TNS after detailed placement). In the unit's
  netlist before placement every failing path starts at ``flush_i``, which reaches ``ghist_o``,
  ``cur_o`` and the history ring through about 680 ps of logic from an input delay of up to
  2,580 ps. The flush valid bit has 152 ps after its boundary in the whole design, so the rule
  places that boundary late.
- ``ol_pred`` on ``7372a46`` (the budgets of ``d0be1e2``) was stopped 76 minutes after it
  started, 2 minutes into the first pass of detailed routing, when the available memory of the
  machine fell to 3.0 GB while ``ol_predec`` was routing at 8.6 GB. After global routing it had
  no overflow at 29.7% average use, 33.8 ps of estimated WC hold slack and -926.4 ps of WC setup
  slack (-808.7 ns TNS) at 3,168 endpoints. Its detailed routing was started again from that
  global routing on ``eb1e4f3``, whose only change for the unit is ``TNS_END_PERCENT``, which no
  step after global routing reads. It was stopped 20% into the first pass at 6.0 GB, when the
  available memory fell to 2.5 GB, and there was no time left to route it after ``ol_predec``.
  The failing paths are those of its netlist before placement. Two paths from ``sc_thr_i`` to
  ``ftq_final_meta_o`` and eight to ``ftq_final_pred_o`` fail by up to 832.6 ps before placement,
  because the input boundary of ``sc_thr_i[2]`` (930 ps) and the output boundary of
  ``ftq_final_meta_o[100]`` (385 ps) are placed on different paths of the whole design and leave
  -545 ps for 288 ps of logic. The 25 bits from ``hist_cur_i`` to ``dir_rd_ckpt_o`` pass through
  one buffer, but ``hist_cur_i`` could not be timed and takes the default 750 ps, while
  ``dir_rd_ckpt_o`` was timed at 310 ps. ``flush_i[101]`` reaches ``ftq_final_valid_o`` through
  192 ps of logic, from an input boundary at 2,115 ps to an output boundary at 1,880 ps. Behind
  ``flush_i`` there are also 2,541 failing register endpoints in the loop buffer and the second
  stage, with up to 477 ps of logic after an input delay of up to 2,315 ps.

``ol_backend_reg`` stays flat in the top and has no layout of its own. ``ol_btb``, ``ol_ftq``,
``ol_sc_loop`` and ``ol_update`` have not been laid out, and ``ol_ubtb`` and ``ol_ras`` have not
been laid out on the budgets of ``d0be1e2``.

The budgets that these layouts ran with came from the flattened netlist of ``make synth``, which
``make budgets`` no longer writes. Timed before placement against those budgets with the
``make pnr-synth-<unit>`` of that time, every unit but ``ol_ittage`` failed them, from -70.7 ps
(``ol_tage``) to -1,127.1 ps (``ol_update``), on paths from its ports. The timing of every block
against the budgets of the hierarchical run is in the block table under Partition.

``ol_lpbuf`` comes out of the flow's synthesis with 60,786 cells, above the size that one block
can be routed in on this machine, against the 40,261 cells of ``make synth-units`` on an earlier
revision.

``make gate`` ran once on ``9ddceb5`` (the RTL of ``7372a46``), over every unit of the table
below from ``ittage`` to ``backend_reg``, each on its netlist of ``make synth-units`` from that
RTL. It passed in 1,149 s. Every control output was known before the first clock edge in reset
and in each of the 16 cycles after reset, and each unit testbench printed the same lines on the
RTL and on the netlist with seeds 1 and 2. ``make gate-btb`` and ``make gate-ftq`` then passed
on ``c720fe0``, whose changes from ``9ddceb5`` are their data outputs and ``ol_pred``'s removal
from the default units. ``make gate-pred`` passed on the RTL of ``5cf5c35``. Of its 36 outputs
that are unknown in reset or after it, the six S1 outputs (the micro-BTB, BTB and direction read
addresses, the allocated prediction and the S1 trace address and next address) are unknown only
in reset before the first clock edge. Each of the 36 is the payload of a valid output of the same
interface, or the fields below the valid bit of an override (``ovr_s3_o[100:0]`` and
``ovr_s4_o[100:0]``), or the stage checkpoint that the history loads on an override. Every other
output, 37 in all with the two override valid bits, is known in every cycle checked.

=============== ======= ====== ======== ===================================== ====== ======
Unit            Cells   Macros Control  Result at each seed                   Time s First
                               outputs                                               run s
=============== ======= ====== ======== ===================================== ====== ======
``ittage``      2,566   3      7        ``tb_ittage``, 10 runs passed         12     50
``hist``        18,116  6      2        ``tb_ras``, 12 runs passed            108    302
``ras``         38,239  0      3        ``tb_ras``, 12 runs passed            225    560
``ubtb``        27,057  0      6        Reset check only                      5      10
``predec``      28,844  0      12       ``tb_predec``, 22 runs passed         189    564
``sc_loop``     39,579  1      12       Reset check only                      11     16
``lpbuf``       60,786  0      4        ``tb_lpbuf_store``, 6 checks passed   135    349
``ctl``         13,305  0      12       ``tb_ctx``, 647 checks passed         156    332
``tage``        7,852   14     9        ``tb_tage``, 12 runs passed           76     310
``update``      48,426  18     14       ``tb_update``, 2,234,043 and          231
                                        2,237,373 checks passed
``backend_reg`` 801     0      6        Reset check only                      1      1
``btb``         47,906  16     12       Reset check only                      22     22
``ftq``         33,121  23     23       Reset check only                      9      9
``pred``        26,791  0      37       Reset check only                      7      7
=============== ======= ====== ======== ===================================== ====== ======

The time is the wall time of ``make gate-<unit>`` on the shared machine, with the netlist present
and, for the units with a testbench, the C++ objects of earlier runs in the compiler cache. The
first run is the first one with the current build settings. The first runs of ``ittage``,
``hist``, ``ras`` and ``predec`` had seed 1 only, and the first netlist build of ``ol_update``
took 147 s. In every first run the longest phase was the Verilator build of the netlist, from
36 s (``ol_ittage``) to 398 s (``ol_ras``). ``hist`` and ``ras`` build both views at ``-O1``,
because ``tb_ras`` runs about ten times longer without optimization.

Before the macro models were kept as instances, Yosys flattened them with the cells, and the loop
of each model that clears its array on an unknown access became one write port per row. The
flattened ``ol_tage`` was then 18.4 MB of Verilog, from which Verilator wrote 275 MB of C++,
against 3.5 MB and 10.9 MB now, and ``make gate-tage`` took about 100 minutes on the RTL of an
earlier revision, against 310 s (112 s for the netlist build) now. ``ol_ittage`` took 99 s to
build and 181 s to run its netlist then, and 36 s and 5 s now.

A netlist of ``ol_ittage`` with the asynchronous reset of one read-valid register tied off was
run to see that the check catches a dropped reset. The reset check in its earlier form passed it,
because the first clock edge in reset cleared the register, and ``tb_ittage`` failed on the
netlist in its test of a reset in mid-traffic. The reset check now also samples the outputs
before that edge, and it fails the same netlist.

``make gate-top`` and ``make gate-bpu`` ran on the RTL of ``5cf5c35``, with the 14 units of
``SYNTH_UNITS`` from ``make synth-units`` of that RTL as blocks (393,389 standard cells and 81
macros) and ``JOBS=2``. Flattening the blocks the first time took about 30 s each, and
``make gate-netlist`` then took 57 s to 109 s, most of it to read the block netlists for the
glue, with a peak of 2.4 GB in Yosys.

============================ ======================================== ====== ====== =======
Run                          Result                                   Build  Run s  Peak GB
                                                                      s
============================ ======================================== ====== ====== =======
``make gate-top``            ``random/callret_short/1`` passed in     1,207  5      5.7
                             3,689 cycles, the same lines as the RTL
``make gate-top`` with the   Each passed and printed the same lines   0      595    2.4
18 cases of                  as the RTL, 594,795 cycles in all
``TOP_SMOKE_CASES``
``make gate-bpu``            Every control output known in reset and  67     139    4.3
                             in each of the 300 cycles after it
============================ ======================================== ====== ====== =======

The build is the Verilator build of the netlist harness or the Icarus build, and the run is the
sum of the netlist runs. The peak memory is that of the whole target, which is the Verilator or
Icarus build where there is one and otherwise Yosys in ``make gate-netlist``. The second
``make gate-top`` found its Verilator output up to date. The netlist harness runs about ten times
slower than the RTL harness (595 s against 56 s for the 18 cases). No fault was planted in the
whole-design netlist to show that these runs catch one. After the 300 cycles of the reset check,
``fetch_req_o`` and ``prefetch_o`` were known as well, and 182 bits of ``trace_o`` were still
unknown.

Before the blocks were read on the cell models, Icarus ran the same check on the flattened blocks
that ``make gate-top`` uses, and its code generator was stopped after 7 minutes in the lookup
described above, with 3.2 GB in use. The flat netlist of ``make synth`` had stopped in the same
place after 15 minutes.

Top trial
---------

You can lay out the top before its units are routed, with blocks taken from an early stage of
each unit's own flow. Set ``PNR_BLOCK_STAGE`` to ``floorplan`` or ``place`` on
``make pnr-unit-<unit>``, ``make pnr-top`` and ``make pnr``. Each unit then runs only to that
stage, and its abstract (LEF and WC and BC timing models) is written from there with the flow's
``ABSTRACT_SOURCE``. The results go to ``build/pnr-trial`` instead of ``build/pnr``, and
``make pnr-top`` refuses a block that was made at another stage, so trial and routed blocks never
mix.

============= ================== ==================================================================
Stage         Abstract from      Contents of the block
============= ================== ==================================================================
``floorplan`` ``3_2_place_iop``  Macros, power grid and pins. The flow places the pins only after
                                 a first global placement, so the block is taken just after that
``place``     ``3_place``        Placed and resized cells, no clock tree
============= ================== ==================================================================

The timing model of a trial block is written with ideal clocks and placement parasitics. The
block is not timed alone, so ``make pnr-unit-<unit>`` writes no report for it. The setup repair
of the floorplan step is skipped for trial blocks, because it ran for more than ten minutes on
``ol_hist``, whose port paths fail their budgets. The flow removes the synthesis buffers instead.

A trial top stops after routing and the flow's final report, which extracts the parasitics,
because the GDS merge needs the GDS of every block. It is timed there by ``syn/timing.tcl`` as a
routed top would be, and its report ends with a line that names the stage of its blocks.
``make pnr-table PNR_DIR=build/pnr-trial PNR_TABLE=ol_bpu`` reads it, and the Result column of a
trial row says that the blocks were trial blocks. A missing report or section, or a line that the
script cannot read, still fails the table.

The top with blocks differs from a flat run in three settings of ``syn/config.mk``, all of which
the first trial needed:

- The RTL file of every block is left out of the top's synthesis, and each instance binds to the
  block's Liberty cell. Slang refuses to black-box a module with type parameters, which every
  unit with a request or response struct has. The parameters that ``ol_bpu`` passes to a block
  are then ignored with a warning.
- The core is sized at 55% utilization. The utilization counts the area of every block, and the
  25% of a flat run with macros would spread the blocks over four times their own area.
- ``syn/top_macro_placement.tcl`` places the blocks in rows, largest first, and shares the free
  width and height evenly as channels between them. The macro placer stopped after about eight minutes
  at 55% utilization because it found no balanced partitioning of the 13 blocks.

The first trial ran every unit of ``PNR_UNITS`` to its floorplan block with ``JOBS=2``, on the
RTL of ``7372a46`` (the revisions up to ``d80e2e3`` changed only the flow files). No unit step
took more than 0.83 GB. The units ran two to four at a time on the shared machine, and took
between 143 s (``ol_ittage``) and 41 minutes (``ol_sc_loop``, most of it in ABC), much of it in
the writing of the two timing models. The blocks range from 75.2 um (``ol_ctl``) to 244.1 um
(``ol_btb``) square.

``make pnr-top PNR_BLOCK_STAGE=floorplan JOBS=2`` then ran four times, each run going on from
the results of the one before. The first stopped in the macro placer and the second in
timing-driven global placement, which led to the block placement script and
``GPL_TIMING_DRIVEN = 0``. The third, on ``5b81c8d``, stopped in clock tree synthesis, when the
setup repair that follows it failed with an internal error of OpenROAD (``RSZ-2008``, no wire
step while it rebuffered a long net). The fourth, on the same revision with
``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1``, built the clock tree in 78 s and was
still in the first of up to 30 extra iterations of global routing, which remove overflow, when
it was stopped after 14 minutes, 12 of them in global routing, to keep to the time given to the
trial. The figures below come from the flow's metrics and logs of these runs, as
``make pnr-table`` has no report to read before the final report of a routed top.

======================================== ====================================================
Figure                                   Value
======================================== ====================================================
Standard cells in the floorplan          10,530 and 13 blocks (7,294 cells after synthesis,
                                         3,238 tie cells added in the floorplan)
Core area                                435,584 um2, of which the blocks take 238,179 um2
Utilization                              55.1%
Buffers added in placement               4,489 on the block and top ports, and 12,030 on
                                         2,553 long nets by the repair after placement
WC setup after placement                 -187,999 ps worst, -125,585,000 ps total
WC hold after placement                  14.4 ps
Clock tree                               Path depth 13 to 14, 589 um average wire to a sink
Peak memory                              2.7 GB of the steps up to clock tree synthesis (global
                                         placement), and 4.1 GB resident in global routing
                                         when it was stopped
======================================== ====================================================

The setup figures are not a timing result of the top. A block taken from its floorplan has not
been buffered, so every port that fans out inside the block is one unbuffered net in its timing
model. The ``clear_i`` input of ``ol_btb`` loads its driver with 2,374 fF and its ``rst_ni`` with
3,875 fF, and ``ol_ctl``'s ``clk_i`` with 1,036 fF. The repair after placement cannot buffer
inside a block, so the worst paths end at such pins. After clock tree synthesis in the third run
the worst endpoint was ``clear_i`` of ``ol_btb`` (-181,225 ps), which ``clear_o`` of ``ol_ctl``
drives. ``rst_ni`` of the top drives
3,241 pins, most of them the trace registers of ``ol_bpu``, and is not buffered until placement.
The whole design, synthesized flat, has 259.5 ps of WC setup slack before placement (see Port
budgets), so these numbers measure the missing buffers and not the paths between the blocks.

The trial showed that the following parts of the top flow work: synthesis of the top with every
unit as a Liberty cell, the block placement with channels of at least 15 um, the platform's block
power grid (M5 and M6 stripes and an M5 and M6 ring in the top, and a grid for every block that
joins the M6 stripes to its M5 pins) and the pin placement and placement of the top. A separate
OpenROAD query of the floorplan database found between 442 (``ol_ctl``) and 4,648 (``ol_btb``)
vias of each supply net inside every block. The power grid step also removed 144 via stacks
between M2 and M5 next to the blocks, with a warning. It does not show the following:

- Routing across the blocks and pin access at the block edges. Pin access of the 22,611 pins
  finished, and the first pass of global routing on M2 to M7 left overflow, but its size was not
  reported before the run was stopped.
- Timing between the blocks. Blocks taken after placement (``PNR_BLOCK_STAGE=place``), whose
  inputs and outputs are buffered by the flow, are needed for that.
- Timing inside the blocks, which are not routed and have no clock tree.

Known limits
------------

- The top has been laid out only with trial blocks from the units' floorplans (see Top trial).
  Its synthesis with the blocks as Liberty cells, the block placement, its power grid and its
  placement ran, but routing across the blocks on M6 and M7, pin access at the block edges and
  timing between the blocks have not. ``make pnr-top`` has not run with routed blocks, because
  no run of ``make pnr`` has hardened every unit: ``ol_update``, ``ol_ftq``, ``ol_sc_loop``,
  ``ol_ras``, ``ol_predec``, ``ol_lpbuf``, ``ol_hist``, ``ol_pred``, ``ol_ubtb`` and ``ol_tage``
  have no routed block on the current budgets.
- The setup repair of OpenROAD stops with an internal error on the top with floorplan blocks, in
  timing-driven global placement (a logger error) and after clock tree synthesis
  (``RSZ-2008``). Both happened while it rebuffered long nets between the blocks, whose driving
  pins have no buffer in a floorplan block. The top is placed without timing, and the trial top
  passed clock tree synthesis with ``SKIP_CTS_REPAIR_TIMING=1`` and ``SKIP_INCREMENTAL_REPAIR=1``.
- On the RTL of ``af8785d`` 2 groups of boundary paths keep less than 375 ps of WC setup slack
  in the hierarchical run (240.8 ps and 308.4 ps, from a redirect through the fetch kill of
  ``ol_ftq`` to ``fetch_rsp_ready_o``), and 11 of the 14 blocks still fail their SDCs before
  placement (-10.6 ps to -173.6 ps at WC), because paths that cross three to five boundaries keep
  less than 150 ps per crossing (see Partition). The blocks can be laid out to pass only after
  further RTL changes on those chains, followed by ``make budgets``.
- The SDC of a block has one minimum delay per port, taken from the BC run, and a routed layout
  is checked for hold against it at WC as well, where the block's clock tree is slower. The
  ``ol_ittage`` layout fails hold at WC by 129.9 ps on its update request inputs for this reason
  (see Results).
- Each pin is budgeted from its own worst path. An output that feeds several blocks takes its
  figure from the worst of them, and each receiving input from its own worst path, so the 150 ps
  between the two figures is certain only on the output's worst path.
- The logic delay of a block on a path is summed from the worse of the rise and fall delays of
  each edge, so the shares are close to, but not exactly, those of the path that STA reports. The
  slack that is shared is STA's.
- The insertion delay is one figure for every block (200 ps at WC, 100 ps at BC). A block whose
  clock tree is much deeper or shallower sees its port paths as too loose or too tight by the
  difference after clock tree synthesis.
- Minimum delays come from the BC run, so ``make pnr-synth-<block>`` reports hold against them at
  BC. Its WC hold figure compares them with the WC insertion delay and is not used.
- The gate-level check of each unit gives ``ol_pred``, ``ol_ubtb``, ``ol_sc_loop``, ``ol_btb``,
  ``ol_ftq`` and ``ol_backend_reg`` the reset check only. The whole design has run as a netlist
  only with the units' netlists of ``make synth-units`` as blocks, under a glue elaborated from the
  RTL, and not yet as the hierarchical netlist of the layout flow. The netlist harness runs without
  the bound checkers and the design's own assertions, and the reset check of the whole design
  takes all of ``trace_o`` as data (see Gate-level check).
