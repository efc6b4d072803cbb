Physical implementation
=======================

The design is implemented in ASAP7 at 400 MHz (2500 ps) with the RVT cells.
Two flows run outside the regression. ``make synth`` synthesizes the full-size
build (ROWS=32, DCOLS=32, SPM_KIB=512, AW=40) block by block with Yosys and
times every block with OpenSTA at the slow corner. ``make pnr`` takes each
unit of the reduced build (ROWS=8, DCOLS=8, SPM_KIB=64) through the OpenROAD
flow and reports it at the slow (WC) and fast (BC) corners. Both flows read
the RTL from a commit (``HEAD`` unless you set ``MLD_REV``), so edits in your
work tree cannot reach a running job.

Constraints
-----------

Every block and unit is constrained by ``syn/pnr/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2500 ps, 50 ps setup and 20 ps hold uncertainty
   * - Input delay, every port except ``clk``
     - 500 ps maximum, 50 ps minimum, from the clock at a register clock pin of the block
   * - Output delay, every port
     - 500 ps maximum, -50 ps minimum, from the clock at a register clock pin of the block
   * - Input drive
     - BUFx2_ASAP7_75t_R
   * - Output load
     - 3.898 fF

The port delays are given from the clock arrival at one register clock pin
of the block (``-reference_pin``), because the neighbouring units hang on the
same clock tree and their flops see about the same insertion delay. Before
clock tree synthesis that arrival is zero, so synthesis and placement are
timed as before. After it, the launch of every input and the capture of every
output move with the clock tree, and the hold check of an input sees only the
skew between two flops of the tree, 50 ps of neighbour clock-to-output and
wire, and the 20 ps uncertainty. With the delays taken from the ideal clock
edge, every input that reaches a flop through a few gates missed hold by about
the insertion delay. A block without registers falls back to the clock edge.

Before placement the reset net is not buffered, so ``make synth`` sets a
false path from ``rst_n`` and times data pins only. After placement the flow
buffers the reset and times it like any other input. ``make synth-time-top``
times every unit reset as an ideal net from the synchronizer (Joined
top-level timing).

Memories over 4,096 bits are mapped to the ASAP7 fakeram macros through
``rtl/common/mld_ram_sp.v`` with ``MLD_ASAP7_MACROS`` defined.

Full-size synthesis
-------------------

Run ``make synth``. Each block is synthesized flat by ``syn/synth/synth_block.sh``
and timed against the SS RVT libraries. The mapper is given the port drive
and the flop load, so high-fanout nets are buffered before timing. Resource
sharing is skipped, because it puts muxes in front of shared operators and
did not finish on mld_cse. A flop whose own net carries the ``keep``
attribute is kept, so the replicated selects of mld_acc and mld_chk_lane are
not merged back into one flop. The run fails, after the remaining blocks have
been run, when a block fails to synthesize, when its report lacks a section,
when a block has no results, or when a black box of one block is not
synthesized as a block of its own. A block without registers whose timer
finds no path between its ports is recorded as not timed, because every
path through it ends at a black box. Those paths are timed in the leaf
blocks against the port budgets, and through the block by
``make synth-time-<unit>`` (Joined unit timing). The results are written to
``build/synth/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<block>/cells.rpt``
     - cell count and area by cell type
   * - ``<block>/sta.rpt``
     - worst slack, TNS, ten worst endpoints and the critical path
   * - ``<block>/summary.txt``
     - one line per block, with the commit it was synthesized from
   * - ``summary.txt``
     - all blocks, the per-unit totals and the ten worst endpoints of every unit
   * - ``area.txt``
     - area of the data columns and of the checking logic (Area of the checking logic)

The whole design is too large to synthesize flat on the shared machine, so
it is split at repeated modules. ``syn/synth/blocks.txt`` lists the 27
blocks, their parameters, the modules they leave as black boxes and how many
times each occurs in the design (35 checker lanes, 33 post-processor lanes,
33 window MACs, 32 window checks, 32 checksum chain
stages, 34 weight sum columns, 32 check row lanes, 31 narrow and 4 wide
array columns). The top-level shell holds ``mld_top``
with every unit left as a black box, so the blocks cover the whole design. A
unit shell is the unit with its repeated module left as a black box. Paths
into and out of a black box are not timed in the shell, so they appear only
in the leaf block.

mld_pea builds physical columns ``0 .. DCOLS-2`` narrow and ``DCOLS-1 ..
DCOLS+2`` wide. The parameters ``CAND_USE`` and ``CAND_MAG`` of a column say
which of its four remap selects reach a logical column and which reach the
magnitude column. When no select reaches the magnitude column, synthesis
removes the ``|a|`` path of the column's PEs, so the wide columns are two
blocks. ``pea_col_wide`` has the parameters of column ``DCOLS-1``
(``CAND_USE=15``). ``pea_col_mag`` has those of column ``DCOLS``
(``CAND_USE=15``, ``CAND_MAG=8``) and stands for columns ``DCOLS`` to
``DCOLS+2``, which reach the magnitude column on another select and leave
one or two selects unused. ``pea_col_narrow`` has the default parameters of
columns 2 to ``DCOLS-2`` and stands for columns 0 and 1, which leave two and
one selects unused. These differences are constant inputs of the remap
multiplexer.

mld_cse and the mld_vpu shell are split at their window modules, because
flat they did not finish. Before the depthwise check was rebuilt, the 32
window sum lanes of mld_cse came to about 720,000 cells (22,487 cells each),
and the 32 window checks to about 590,000 cells (18,533 cells each). The
window sums are now one block, mld_cse_win (91,202 cells), and a window
check is 3,176 cells, with its walk shared in mld_vpu_wwalk. The 33 window
MACs would still add about 266,000 cells to the mld_vpu shell. The read
port of mld_cse_win runs straight from its inputs to its outputs, so the
block times it with the full port budgets.

With its window sum lanes as black boxes, the mld_cse shell still did not
finish, because it held 202 FP32 adders: 64 in the weight chains, six that
combine the chains, two four-sum accumulators (mld_cse_acc4) in each of the
34 weight sum columns and in each of the 32 activation lanes. One adder is
1,670 cells and one accumulator 2,623 cells (``make syn-unit`` with
``syn/cse_fadd.f`` and ``syn/cse_acc4.f``), so the
shell came to about 500,000 cells, twice the largest block that had
finished. The chain stage, the weight sum column and the check row lane are
now modules of their own (mld_cse_cstage, mld_cse_wcol, mld_cse_alane), and
each is a block. As for the other black boxes, a path between one of them
and the shell is timed only in the leaf block, against the port budgets.

The mld_vpu shell leaves mld_vpu_lanes, mld_vpu_rchk, mld_vpu_wpar and
mld_vpu_wwalk as black boxes, and mld_vpu_lanes leaves its lanes, window MACs and window
checks as black boxes. The rotating check lane, its compare and the window
stream parity check therefore have figures of their own. mld_vpu_lanes holds
only the input selects of the lanes, so it is the block that is not timed.
The shell came to 495,530 cells, 77,419 of them flops, in 18.6 minutes on
``420f62ea2118``, and to 395,046 cells on ``0e1483ee5063`` with its dump and
result queues in register file macros and the identity walk as a black box. Before this split, with the lanes, window MACs and window checks
as its black boxes, it was 516,537 cells and took 82 minutes on a more
heavily loaded machine.

You can rerun one block with ``make synth-<block>``. Each block copies the
RTL of its commit into ``build/synth/src-<commit>``, so two blocks of
different commits can run at once. Set ``MLD_REV`` to run every block from
the same commit while you commit other work.

The table below was measured block by block with ``make synth-<block>``
(slow corner, 2500 ps). Sixteen blocks are from commit ``0e1483ee5063``:
the window sums (mld_cse_win) and the mld_cse shell, the chain stages,
weight sum columns and check row lanes of mld_cse, every block of mld_vpu,
the mld_chk shell and its lanes, and mld_feed. mld_saf is from
``f4ba7f018a72``, with the store beat queue rebuilt, and mld_cmd from
``b179a4d07970``, with the pixel-run count of the planner mended. The other
nine blocks (mld_rcv, mld_dma, mld_spm, mld_acc, the mld_pea shell, the three
array column blocks and the mld_top shell) are from ``80c3c83a32f3``, and
none of their sources has changed since. On that commit mld_dma carries the
staged beat valid of the W channel.
mld_feed keeps its read data queues in macros (Feed read data queues,
below), and the mld_vpu shell keeps its queues in macros as well. The
earlier row of the mld_chk shell was from ``101592cca7fa``, which is older
than its RTL, because the dump column words moved into macros afterwards
(``15e85f2``). mld_cse_win_lane is no longer a block, because its lanes are
synthesized inside mld_cse_win.

Cells and area are per block, and area includes the macros. Slack is the
worst setup slack of one block. The runtime is the wall time of synthesis
and timing. The blocks of ``80c3c83a32f3`` ran one at a time on a lightly
loaded machine, and the others beside regression runs and layouts, so the
runtimes cannot be compared.

.. list-table::
   :header-rows: 1

   * - Block
     - Count in design
     - Commit
     - Cells
     - Area (um2)
     - WNS (ps)
     - TNS (ps)
     - Runtime (s)
   * - mld_saf
     - 1
     - ``f4ba7f018a72``
     - 20,783
     - 2,895
     - 341
     - 0
     - 28
   * - mld_rcv
     - 1
     - ``80c3c83a32f3``
     - 19,773
     - 2,766
     - 243
     - 0
     - 39
   * - mld_cmd
     - 1
     - ``b179a4d07970``
     - 60,732
     - 8,876
     - 84
     - 0
     - 367
   * - mld_dma
     - 1
     - ``80c3c83a32f3``
     - 58,092
     - 10,129
     - 484
     - 0
     - 37
   * - mld_spm
     - 1
     - ``80c3c83a32f3``
     - 63,616
     - 223,312
     - 633
     - 0
     - 73
   * - mld_feed
     - 1
     - ``0e1483ee5063``
     - 276,541
     - 46,991
     - 636
     - 0
     - 319
   * - mld_acc
     - 1
     - ``80c3c83a32f3``
     - 151,178
     - 54,296
     - 127
     - 0
     - 157
   * - mld_chk shell
     - 1
     - ``0e1483ee5063``
     - 244,981
     - 35,142
     - 110
     - 0
     - 324
   * - mld_chk_lane
     - 35
     - ``0e1483ee5063``
     - 7,115
     - 1,052
     - 344
     - 0
     - 7
   * - mld_cse shell
     - 1
     - ``0e1483ee5063``
     - 80,714
     - 13,032
     - 703
     - 0
     - 58
   * - mld_cse_win
     - 1
     - ``0e1483ee5063``
     - 91,202
     - 16,683
     - 656
     - 0
     - 72
   * - mld_cse_cstage
     - 32
     - ``0e1483ee5063``
     - 3,512
     - 459
     - 536
     - 0
     - 5
   * - mld_cse_wcol
     - 34
     - ``0e1483ee5063``
     - 5,816
     - 819
     - 487
     - 0
     - 7
   * - mld_cse_alane
     - 32
     - ``0e1483ee5063``
     - 6,205
     - 832
     - 367
     - 0
     - 7
   * - mld_vpu shell
     - 1
     - ``0e1483ee5063``
     - 395,046
     - 77,806
     - 362
     - 0
     - 521
   * - mld_vpu_lanes
     - 1
     - ``0e1483ee5063``
     - 16,302
     - 1,512
     - not timed
     - not timed
     - 16
   * - mld_vpu_rchk
     - 1
     - ``0e1483ee5063``
     - 4,099
     - 449
     - 876
     - 0
     - 5
   * - mld_vpu_wpar
     - 1
     - ``0e1483ee5063``
     - 1,406
     - 221
     - 1,559
     - 0
     - 7
   * - mld_vpu_wwalk
     - 1
     - ``0e1483ee5063``
     - 15,033
     - 1,925
     - 27
     - 0
     - 15
   * - mld_vpu_lane
     - 33
     - ``0e1483ee5063``
     - 20,143
     - 2,873
     - 217
     - 0
     - 220
   * - mld_vpu_wmac
     - 33
     - ``0e1483ee5063``
     - 8,063
     - 1,093
     - 337
     - 0
     - 7
   * - mld_vpu_wchk
     - 32
     - ``0e1483ee5063``
     - 3,176
     - 467
     - 458
     - 0
     - 5
   * - mld_pea shell
     - 1
     - ``80c3c83a32f3``
     - 8,297
     - 2,417
     - 1,819
     - 0
     - 8
   * - mld_pea_col, narrow
     - 31
     - ``80c3c83a32f3``
     - 105,406
     - 14,218
     - 242
     - 0
     - 144
   * - mld_pea_col, wide
     - 1
     - ``80c3c83a32f3``
     - 137,991
     - 18,426
     - 40
     - 0
     - 153
   * - mld_pea_col, wide with magnitude select
     - 3
     - ``80c3c83a32f3``
     - 138,422
     - 18,504
     - 41
     - 0
     - 118
   * - mld_top shell
     - 1
     - ``80c3c83a32f3``
     - 20
     - 1
     - 2,321
     - 0
     - 6

With every block multiplied by its count, the 27 blocks come to about 7.12
million cells and 1.26 mm2, or 0.99 mm2 without the 272,745 um2 of fakeram
macros in mld_spm, mld_acc, the store staging of mld_dma, the post-processor
input buffer, the checksum dumps and the dump column words of mld_chk. The
queues of mld_feed and mld_vpu and the window sums add 10,254 um2 of
fakeregfile macros. The array is about 3.83 million cells, mld_vpu 1.46
million, mld_cse 0.68 million and mld_chk 0.49 million. Every block meets
400 MHz before placement. The worst block slack is +27.2 ps in mld_vpu_wwalk,
from the input ``ww_head_mag`` with its 500 ps budget through the threshold
multiply of its compare unit. Timed whole, mld_vpu has +171.5 ps, so that
block figure is pessimistic. The next is +37.5 ps in mld_cmd, from the input
``rcv_rel_tag`` into the job counter ``cnt_dexc``, followed by the wide array
columns (+40 and +41 ps, an activation input through the PE multiplier).

In the netlist of ``make synth-pea_shell``, ``pea_res_valid_dup`` is driven
by the last of the 100 flops of ``row_valid_dup_n_q``, apart from the 100
flops of ``row_valid_q``, so synthesis keeps the duplicate valid pipeline.
This was read from the netlist by hand and is not a check of the flow.

Joined unit timing
------------------

A path from a unit shell into a black box is timed in neither block, only
against the port budgets on each side. Run ``make synth-time-<unit>`` (vpu,
chk or cse) after the unit's blocks to time the unit as a whole.
``syn/synth/time_unit.sh`` reads the netlists of every block of the unit,
links them under the unit's top and times them with the same constraints.
It fails when a block has no netlist, when the blocks come from different
commits, when two blocks are the same module or when a module is left
without a netlist. The results are written to ``build/synth/unit-<unit>/``.
mld_pea cannot be joined, because its narrow and wide columns are blocks of
the one module mld_pea_col, which the netlists cannot tell apart.

Each block was mapped without the load of the pins behind its black boxes,
so a net that crosses into 32 leaf blocks is left unbuffered and its delay is
far too long. The joined figures are therefore pessimistic on such nets, and
they are given for information beside the block figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - WNS (ps)
     - TNS (ps)
     - Worst path
   * - mld_vpu
     - ``0e1483ee5063``
     - 171.5
     - 0
     - ``u_win.column_q`` of the shell into the adder ``u_part`` of every mld_vpu_wchk
   * - mld_chk
     - ``0e1483ee5063``
     - 110.5
     - 0
     - within the shell, as in its block (``derive_role_q`` into ``plan_total_q``)
   * - mld_cse
     - ``0e1483ee5063``
     - 175.1
     - 0
     - ``dl_row[0]`` through the shell into the adder ``u_sum`` of a data-column mld_cse_wcol

The mld_vpu path is the one that gave +129 ps on ``420f62ea2118``. The
mld_cse path is new, where ``fc2f3e8d9c58`` gave +388.9 ps into ``u_abs``
of a data column. It passes 21 cells of the shell and 31 cells of the
column adder, while both blocks still meet their own budgets.

The window sum lanes of mld_cse take their add selects (both read indexes,
both zero flags, the data flag and the valid) from registers of their own.
mld_cse_win forms the selects from the next state of its combine schedule,
one cycle before they are used, so the cycle behaviour at its ports is
unchanged (the retired ``equiv-cse_win``, doc/verification.rst). Every copy carries
the keep attribute, so synthesis keeps one per lane. When the read index
``add_index_a`` was formed in the shell, it drove the read multiplexers of
all 32 lanes from one OAI21x1 cell, which took 1,283 ps, and the unit had
-948 ps (TNS -3,070,464 ps) on commit ``420f62ea2118``. On ``51afed415b71``
``make synth-cse_win_lane``, a target of that commit, gave +716 ps (+425 ps before) and
``make synth-cse`` +658 ps (+742 ps before). An extra OpenSTA query of the
joined netlists, outside the make targets, finds at least +500 ps on every
path through an input of a lane and puts all 256 failing endpoints of the
unit in the data-column mld_cse_wcol blocks.

The tap index of the per-tile weight sums is registered in the same way.
Every data column takes its own copy of ``dl0_index``
(``dl_first[0] ? 0 : tap_index_q``), loaded from the index of the next
cycle, so the column blocks see it in the same cycle as before
(the retired ``equiv-cse``, proved on ``fc2f3e8d9c58``, doc/verification.rst). The 64 flops carry the keep
attribute, and the netlist of ``make synth-cse`` holds all of them. When the
index was formed in the shell, one NOR2x1 cell drove the index inputs of the
32 data columns and took 717 ps, and ``make synth-time-cse`` gave -103 ps
(TNS -14,298 ps) on ``51afed415b71`` and -103.4 ps on ``0d50f8ace339``.
On ``fc2f3e8d9c58`` it gives +388.9 ps with no failing endpoint, and
``make synth-cse`` gives +722 ps for the shell (+658 ps before). The wide
columns take ``out_index``, which drives two columns only.

Before the change, an extra OpenSTA query of the joined netlists of
``0d50f8ace339``, outside the make targets, took the worst path through the
control inputs of the leaf blocks. Only the tap index was within 150 ps of
failing (-103.4 ps on bit 0, +175.0 ps on bit 1), and the next was the first
flag of the columns (``wc_first``, +656.3 ps). After that change the worst
path of the whole unit had +388.9 ps on ``fc2f3e8d9c58``, so no other net of
the shell needed a copy. With the window sums as one block it is the
+175.1 ps path given above. No layout of mld_cse as a whole has been run.

The mld_chk row uses the block netlists of ``0e1483ee5063``, on which the
shell shares the tile-end work of its lanes and keeps the dump column words
in macros. Before the sharing the unit had +41 ps on ``420f62ea2118``.

Joined top-level timing
-----------------------

The port budgets of ``syn/pnr/constraint.sdc`` do not add up across a unit
boundary. A unit may spend about 1,950 ps of logic on an output while the
unit that reads it assumes the value 500 ps after the edge, so a path through
both can pass both unit runs and still take far more than the period. Run
``make synth-time-top`` to time mld_top whole, so that every path between
units is timed from the flop that launches it to the flop that captures it.

``syn/synth/time_top.sh`` synthesizes each of the eleven units at the
parameters that mld_top passes it, from the rows of
``syn/gls/top_units.txt``, with ``syn/gls/gls_unit.sh`` as ``make gls-top``
does (``GLS_NETLIST_ONLY=1``). The mapped ASAP7 netlists are used, not the
netlists written as logic for Verilator. mld_pea is synthesized by its seven
column parameter sets, and each of the eleven column instances of the shell
is bound to the netlist of its set. mld_vpu is synthesized by its parts
(below). mld_top itself is synthesized with its units as black boxes.
OpenSTA links the netlists and times them with the SS RVT libraries at
2,500 ps. The port constraints of ``syn/pnr/constraint.sdc`` apply at the
ports of mld_top only.

A unit netlist is kept for the next run while the RTL files that the unit
elaborates hash the same as when it was synthesized
(``build/gls/top_<unit>/rtl.sha``). The files are found from the module
instances of the unit, so mld_saf is synthesized again when a module of
mld_cmd, mld_dma, mld_feed or mld_rcv that it copies changes. From scratch,
the eleven units took 1,924 s of synthesis on commit ``b8ab59e7ee3c``, 531 s
of it for mld_vpu, beside layouts at a load of 13 to 23. A run that reuses
every unit netlist takes about ten minutes, most of it in the timer.

The run is made at the reduced size (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40).
The timer peaked at 5,629 MB for 1,468,840 instances (Results, below). The
full-size design holds about 7.1 million cells (Full-size synthesis), about
five times as many, and its timing would not fit in the 23 GB of the shared
machine beside the layout runs. Logic that grows with ROWS and DCOLS is
therefore timed at a quarter of its full width (see below).

mld_vpu by its parts
~~~~~~~~~~~~~~~~~~~~

Flat, the reduced mld_vpu does not finish in a usable time. Its nine lanes
(eight main lanes and the rotating check lane), nine window MACs and eight
window checks reach the first ABC pass of ``synth`` as one network of
468,716 generic cells after 8 minutes, and that pass had not ended 32
minutes later, when the run was stopped (commit ``b8ab59e7ee3c``, at a load
of 13 to 23). Synthesized alone, a lane spends 208 s of its 253 s in
ABC, on its four 16-bit multipliers, its 64-bit rounding shift and its FP
adder, and the flat run maps that logic nine times over in one network.

The script therefore writes its own unit table, ``build/time_top/units.txt``,
in which the row ``top_vpu_parts`` keeps mld_vpu_lane, mld_vpu_wmac and
mld_vpu_wchk as black boxes of mld_vpu (the ``+`` entries of
``gls_unit.sh``). The three modules have no parameters, so one netlist of
each serves every instance, and ``time_top.py link`` binds all 26 instances
to them. The rest of mld_vpu, including mld_vpu_lanes, mld_vpu_rchk,
mld_vpu_wpar and mld_vpu_wwalk, is synthesized flat at the reduced
parameters. The three parts are leaf blocks of ``make synth-time-vpu`` at
the full size as well. Synthesis does not optimize across the boundaries of
the parts, so the constant chain inputs of the last window check and the
unused outputs of the rotating check lane's window MAC keep their logic.
The four netlists took 531 s (266 s for the rest of mld_vpu, 253 s for the
lane, 8 s for the window MAC and 4 s for the window check) and come to
431,166 cells as instanced. ``make gls-top`` keeps the flat row of
``syn/gls/top_units.txt``.

Reset tree
~~~~~~~~~~

The synchronizer ``u_rst_sync`` of mld_top drives the asynchronous reset of
every unit. Before placement that net is one unbuffered net with more than
50,000 reset pins, and its delay means nothing. The run therefore treats it as an
ideal network. The units take their reset from a port (``rst_n_tree``) whose
arrival is the clock-to-output of the synchronizer into the load of one unit
input (3.898 fF) and whose slew is 320 ps, the largest transition the
libraries allow. Every recovery and removal check of the units is timed
against that edge. The recovery slack is the insertion delay that the reset
buffer tree built in layout may add beyond the clock tree, and the removal
slack is the margin the tree keeps on the shortest branch. ``rst_n`` itself
is asynchronous, so the path from it into the synchronizer is false.

Checks
~~~~~~

The run stops with its reason in ``build/time_top/summary.txt`` when a unit
has no netlist, when a column instance matches no parameter set, when a
module is left without a netlist, when the timer reports an error or finds no
path, when a report section or figure is missing, and when any setup, hold,
recovery or removal slack is negative. It also stops when less than 3,072 MB
of memory is free before a synthesis (``TIME_TOP_MIN_FREE_MB``). The timer
is paused while less than that is free and stopped after 20 minutes of
pause. The timer needs about 5.6 GB, so start the run when at least 9 GB
are free, because a layout beside it can otherwise keep it paused until it
stops.

.. list-table::
   :header-rows: 1

   * - File in ``build/time_top/``
     - Contents
   * - ``summary.txt``
     - size and commit, unit cell counts (each netlist of mld_pea and mld_vpu counted once), worst slacks, the reset figures and one line per unit pair
   * - ``sta.rpt``
     - the timer report, with the worst path of every pair within 300 ps of failing in full
   * - ``units.txt``
     - the unit table of the run, with the row of mld_vpu by its parts
   * - ``netlists/``, ``top/``
     - the unit netlists as linked and the mld_top netlist

The pairs are found from each unit in turn. From the launching flops and
macros of the unit, the timer takes the worst path to every endpoint through
the unit's output pins, and the endpoint names the unit that captures it. A
path that leaves a unit and comes back into it (from mld_feed through the
scratchpad grant of mld_spm into mld_feed) is a pair of that unit with
itself, and its route names the units it passes.

Results
~~~~~~~

The figures below are from ``make synth-time-top`` on commit
``b8ab59e7ee3c``, with all eleven units. No setup, hold, recovery or removal
check fails.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Instances timed
     - 1,468,840, in 276 s with a peak of 5,629 MB
   * - Worst setup slack of the design
     - +138.4 ps, on the worst path between units, no failing endpoint
   * - Worst setup slack between units
     - +138.4 ps, from the residual job queue of mld_vpu (``u_res_rows.u_jobs.rd_ptr_q``) through the scratchpad grant of mld_spm into the dump line queue of mld_vpu (``u_dump.u_dump.ram_count_q``)
   * - Worst hold slack, ideal clock
     - +20.3 ps
   * - Clock-to-output of the synchronizer
     - 117.5 ps (101.3 ps on the shortest edge)
   * - Recovery, 50,515 reset pins
     - +2,284.4 ps
   * - Removal, 50,515 reset pins
     - +25.3 ps

The worst slack of each pair of units, in ps, with the launching unit in the
rows and the capturing unit in the columns. An empty cell has no path. The
ports are those of mld_top with the budgets of ``syn/pnr/constraint.sdc``.

.. list-table::
   :header-rows: 1
   :stub-columns: 1

   * - From
     - ports
     - cmd
     - dma
     - spm
     - feed
     - cse
     - pea
     - acc
     - chk
     - rcv
     - vpu
     - saf
   * - ports
     - 1,122
     - 1,286
     - 1,154
     -
     -
     -
     -
     -
     -
     -
     -
     - 1,189
   * - cmd
     - 1,517
     - 1,325
     - 1,194
     - 1,987
     - 931
     -
     -
     -
     -
     - 1,424
     - 970
     - 434
   * - dma
     - 1,724
     - 1,648
     - 522
     - 808
     - 925
     -
     -
     -
     -
     -
     - 407
     - 951
   * - spm
     -
     - 1,088
     - 960
     -
     - 1,368
     -
     -
     -
     -
     - 2,159
     - 850
     - 1,535
   * - feed
     -
     - 1,245
     - 535
     - 793
     - 913
     - 909
     - 1,422
     - 1,904
     - 1,848
     - 1,536
     - 386
     - 1,071
   * - cse
     -
     -
     -
     -
     - 1,115
     - 1,582
     -
     -
     - 2,062
     -
     -
     - 1,803
   * - pea
     -
     -
     -
     -
     -
     -
     -
     - 2,260
     -
     -
     -
     - 1,198
   * - acc
     -
     - 1,083
     -
     -
     -
     -
     -
     -
     - 1,785
     -
     - 1,908
     - 1,245
   * - chk
     -
     - 1,491
     -
     -
     -
     -
     -
     -
     -
     - 1,782
     - 2,093
     - 1,732
   * - rcv
     -
     - 454
     -
     -
     - 1,970
     -
     -
     - 1,877
     - 1,785
     - 1,509
     - 861
     - 860
   * - vpu
     -
     -
     - 227
     - 577
     - 663
     - 1,480
     -
     -
     -
     - 1,520
     - 138
     - 816
   * - saf
     - 1,806
     - 1,558
     -
     -
     -
     -
     -
     -
     -
     - 2,039
     -
     - 1,691

These pairs have less than 1,000 ps of slack:

.. list-table::
   :header-rows: 1

   * - Pair
     - Slack (ps)
     - Route
   * - mld_vpu to mld_vpu
     - +138.4
     - residual job queue through the scratchpad grant of mld_spm into the dump line queue
   * - mld_vpu to mld_dma
     - +226.6
     - residual job queue through the grant into the DMA store address generator
   * - mld_feed to mld_vpu
     - +386.1
     - address generator request through the grant into the dump line queue
   * - mld_dma to mld_vpu
     - +406.6
     - store staging request through the grant into the dump line queue
   * - mld_cmd to mld_saf
     - +434.1
     - planner tile issue into the issue shadow
   * - mld_rcv to mld_cmd
     - +454.5
     - release tag into the job counters
   * - mld_dma to mld_dma
     - +522.5
     - store staging request through the grant back into the store address generator
   * - mld_feed to mld_dma
     - +534.8
     - address generator request through the grant into the DMA store address generator
   * - mld_vpu to mld_spm
     - +577.1
     - residual job queue through the grant into the scrubber
   * - mld_vpu to mld_feed
     - +663.4
     - residual job queue through the grant into the window generator state
   * - mld_feed to mld_spm
     - +793.3
     - address generator request through the grant into the scrubber
   * - mld_dma to mld_spm
     - +808.2
     - as above, from the store staging
   * - mld_vpu to mld_saf
     - +816.3
     - residual job queue through the grant and mld_dma into the read beat count of the DMA shadow
   * - mld_spm to mld_vpu
     - +850.3
     - scrubber word into the dump line queue
   * - mld_rcv to mld_saf
     - +860.4
     - fault map into the issue shadow
   * - mld_rcv to mld_vpu
     - +861.3
     - issued tile into the tile table of mld_vpu
   * - mld_feed to mld_cse
     - +908.6
     - issue queue into the lane sums
   * - mld_feed to mld_feed
     - +913.4
     - address generator request through the grant into the window generator state
   * - mld_dma to mld_feed
     - +924.7
     - store staging through the grant into mld_feed
   * - mld_cmd to mld_feed
     - +931.3
     - planner region into the tap index of the sequencer
   * - mld_dma to mld_saf
     - +950.9
     - aborting store slot into the store beat queue
   * - mld_spm to mld_dma
     - +959.8
     - scrubber word into the DMA store address generator
   * - mld_cmd to mld_vpu
     - +970.3
     - planner region into the tile table of mld_vpu

No path between units misses, so no RTL was changed. The combinational
scratchpad grant closes a loop within one cycle, and the post-processor is
now the tightest client on it. The residual read request of mld_vpu leaves
the unit at about 883 ps, the grant comes back from mld_spm at about
1,257 ps, and the count of the dump line queue is ready at 2,276 ps, 138 ps
before the capture. Of that, 412 ps is spent in one NOR2x1 that drives the
read strobe of the dump line queue (``u_dump.u_dump.ram_read``, 16 loads)
unbuffered, because mld_vpu was mapped alone, where the grant arrives at the
clock edge. The address generator of mld_feed and
the store staging of mld_dma see the same grant, with 386 ps and 407 ps to
spare into mld_vpu and 535 ps and 523 ps into the DMA store address
generator.

What the run leaves out
~~~~~~~~~~~~~~~~~~~~~~~

* Wires. The netlists have no placement and no parasitics. Each unit was
  mapped alone against the port drive and load of the constraint file, so a
  net that fans out across a boundary is not buffered for its real load,
  which makes such paths pessimistic, while the wire between two placed
  units makes them optimistic. The pairs above with less than 1,000 ps
  should be checked again after the shells are laid out.
* The clock tree. The clock is ideal, so no skew between units is timed.
* The reset tree, which is ideal as described above. Layout must build a
  tree whose insertion delay beyond the clock tree stays within the
  recovery slack and whose shortest branch keeps the removal slack.
* The full size. Logic that grows with ROWS and DCOLS (the activation and
  weight broadcast from mld_feed into the array columns, the lanes of
  mld_cse, mld_chk and mld_vpu) is timed at a quarter of its width.
* The macros, which are timed from the liberty models of the fakeram
  libraries.

Area of the checking logic
--------------------------

The table sets the 32 data columns of the array beside the logic that checks
them. Every row is a sum of blocks of the table above, each times its count.
``make synth-area`` writes the same table to ``build/synth/area.txt`` from
the part list ``syn/synth/parts.txt``, and ``make synth`` writes it at the
end of its run. The figures below are from ``make synth-area`` on commit
``0e1483ee5063``, with the blocks of that commit and the array columns and
mld_saf of ``80c3c83a32f3``. The last column is the area divided by the 32
data columns.

.. list-table::
   :header-rows: 1

   * - Part
     - Blocks and counts
     - Cells
     - Area (um2)
     - Per data column (um2)
   * - Data columns (physical ``0 .. DCOLS-1``)
     - 31 mld_pea_col narrow, 1 mld_pea_col wide
     - 3,405,577
     - 459,188.8
     - 14,349.7
   * - Checksum, magnitude and spare columns (physical ``DCOLS .. DCOLS+2``)
     - 3 mld_pea_col wide with magnitude select
     - 415,266
     - 55,511.3
     - 1,734.7
   * - mld_cse
     - 1 shell, 32 mld_cse_cstage, 34 mld_cse_wcol, 32 mld_cse_alane
     - 589,402
     - 82,187.9
     - 2,568.4
   * - Window sums
     - 1 mld_cse_win (4,403 um2 of it in 16 fakeregfile_128x64)
     - 91,202
     - 16,682.6
     - 521.3
   * - mld_chk
     - 1 shell, 35 mld_chk_lane
     - 494,006
     - 71,977.1
     - 2,249.3
   * - Window checks of mld_vpu
     - 32 mld_vpu_wchk, 1 mld_vpu_wpar, 1 mld_vpu_wwalk
     - 118,071
     - 17,096.7
     - 534.3
   * - Rotating check lane of mld_vpu
     - 1 mld_vpu_lane, 1 mld_vpu_wmac, 1 mld_vpu_rchk, 1 mld_vpu_lanes
     - 48,607
     - 5,927.5
     - 185.2
   * - mld_saf
     - 1 mld_saf
     - 19,364
     - 2,691.9
     - 84.1
   * - Checking logic
     - the seven parts above
     - 1,775,918
     - 252,075.1
     - 7,877.3

The checking logic takes 0.549 times the area of the 32 data columns. Before
the depthwise check was rebuilt it took 0.86 times (396,464 um2), and before
the tile-end work of the checker was shared 1.14 times (524,572 um2, with
mld_chk at 201,425 um2 on ``420f62ea2118``).

.. list-table::
   :header-rows: 1

   * - Depthwise check
     - Before the rebuild (um2)
     - Now (um2)
   * - Window sums
     - 92,704 (32 mld_cse_win_lane, ``fc2f3e8d9c58``)
     - 16,683
   * - Window checks
     - 84,178 (32 mld_vpu_wchk of ``420f62ea2118``, mld_vpu_wpar)
     - 17,097
   * - Both
     - 176,882
     - 33,779

The depthwise check now takes less area than the 32 window MACs that it
checks (34,989 um2, 1,093 um2 each). The checking logic is still above half
of the data columns. The three largest contributors are listed below with
what it would take to make each smaller. None of them was cut in this
design.

.. list-table::
   :header-rows: 1

   * - Part
     - Per data column (um2)
     - Contents
     - What would make it smaller
   * - mld_cse
     - 2,568
     - the 34 weight sum columns (27,846 um2), the 32 check row lanes (26,630 um2) and the 32 chain stages (14,678 um2), each with its FP32 adders and four-sum accumulators
     - fewer FP32 adders, for example by sharing an adder between columns over several cycles, which lengthens the check rows
   * - mld_chk
     - 2,249
     - 35 lanes (36,834 um2) and the shell with its two tile-end walks and the flop snapshot banks
     - moving the snapshot banks into macros, which their access pattern rules out (Checker and dump queue stores), or fewer tile-end walks
   * - Checksum, magnitude and spare columns
     - 1,735
     - three wide array columns, which the checking scheme needs
     - a narrower wide PE only

The parts are assigned as follows:

* Physical column ``DCOLS-1`` is counted as a data column, because it holds
  logical column ``DCOLS-1`` when no column is excluded. It is wide only so
  that it can take the checksum role after a fault, and it is 4,207 um2
  larger than a narrow column (18,426 against 14,218 um2).
* The mld_pea shell (2,417 um2) broadcasts the activations to all 35
  columns, widens the narrow weights and carries the row valid pipeline and
  its duplicate. It is counted in neither part.
* mld_vpu_lanes holds the 32-to-1 input selects of the check lane and the
  2-to-1 input selects of every lane. The whole block is counted with the
  check lane. mld_vpu_rchk also carries the slot and row of each result row
  beside the lanes, and it is counted with the check lane as well.
* The mld_chk shell includes the two fakeram7_256x32 macros of the checksum
  dump (688 um2) and the three macros of the dump column words (180 um2). On ``420f62ea2118``, before the tile-end work was shared,
  each lane held the magnitude weight comparator. Without it, the lane comes to 33,319
  cells and 4,351 um2 with +367 ps (``MLD_REV=62899e88e753 make
  synth-chk_lane``, the parent of the commit that added it, where the lane
  is otherwise the same). The comparator and its registers therefore add
  5,046 cells and 613 um2 to each lane, 21,444 um2 over the 35 lanes or 670
  um2 per data column.
* The window stream parity formed in mld_feed (one parity tree over the 37
  bits of each lane operand and its register) is inside the mld_feed block
  and is not counted here. mld_vpu_wpar forms the same 32 parity trees again
  and adds the compare, so the mld_feed part should be smaller than that
  block (221 um2). It has not been measured on its own. The check rows that mld_feed generates and mld_acc accumulates,
  and the recovery in mld_rcv, are in the figures of their own units.

Shared tile-end work of the checker
-----------------------------------

Every checker lane used to hold its own tile-end pipeline (five adders and
three comparators, used once per tile). They now sit in two shared tile-end
units that walk the columns of a tile one per cycle (doc/chk.rst, Tile end),
and each lane keeps its per-row state and two snapshot banks. The table gives
the full-size blocks before and after, from ``make synth-chk_lane`` and
``make synth-chk_shell``, and one tile-end unit and one walk from
``make syn-unit`` with ``SYN_FILES=rtl/chk/chk_lane.f`` (zero port delays).
None of these runs used resource sharing, so the lane before is larger than
the earlier figure of ``6ec5a951d8b6``.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
   * - mld_chk_lane, before
     - ``420f62ea2118``
     - 38,365
     - 4,370
     - 4,963
     - 289
   * - mld_chk_lane, before, with the non-finite rule
     - ``10e79c53ce2c``
     - 38,425
     - 4,363
     - 4,961
     - 291
   * - mld_chk shell, before
     - ``420f62ea2118``
     - 184,917
     - 34,560
     - 27,710
     - 41
   * - mld_chk_lane, per-row state and two banks
     - ``e46ebf0d9be6``
     - 7,115
     - 1,411
     - 1,052
     - 344
   * - mld_chk shell with two walks
     - ``e46ebf0d9be6``
     - 255,618
     - 38,610
     - 36,477
     - 156
   * - mld_chk_tend (``SYN_TOP=mld_chk_tend``)
     - ``32a432205c5f``
     - 32,073
     - 3,898
     - 4,222
     - 182
   * - mld_chk_walk, PCOLS 35 (``SYN_TOP=mld_chk_walk SYN_PARAMS="PCOLS=35"``)
     - ``32a432205c5f``
     - 43,349
     - 4,341
     - 5,709
     - 158

With 35 lanes, mld_chk came to 1,527,692 cells (187,510 flops) and
now comes to 504,643 cells (87,995 flops), 67 percent less. The sharing
had to save more than a fifth of mld_chk (305,538 cells) to be made. The
tile-end part of one lane was about 32,000 cells (the lane before less the
lane after, plus one snapshot bank, close to the 32,073 of one tile-end
unit), so 35 of them cost about 1.1 million cells, against about 87,000 for
the two walks. The lane and shell after include the non-finite rule of
doc/numerics.rst, which was merged between the two runs and adds a second
sticky flag per lane and the row magnitude flag in the shell. The lane
before, synthesized again with that rule, differs by 60 cells, so the shell
before was not run again. The tile-end unit and the walk were synthesized from the work tree of ``32a432205c5f``,
before that merge. The shell synthesis took 2,741 s on a machine loaded
about four times over.

Checker and accumulator timing
------------------------------

The checker shell, the checker lane and the accumulator now meet 400 MHz
before placement. The table lists their runs in order. The first three lane
runs used resource sharing, the runs on ``420f62ea2118`` are on the design
with the magnitude weight comparator, and the last checker runs are on the
shared tile-end work.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - WNS (ps)
     - Worst path
   * - mld_chk_lane
     - ``35f276d29724``
     - -266
     - input ``lane_value`` through the first stage of the running adder
   * - mld_chk_lane
     - ``206c45ab4481``
     - -128
     - input ``lane_row`` through the 40-bit INT sum, and the threshold add (-18)
   * - mld_chk_lane
     - ``6ec5a951d8b6``
     - 110
     - first stage of the pair adder
   * - mld_chk shell
     - ``807f61360c4a``
     - 41
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``
   * - mld_acc
     - ``807f61360c4a``
     - 156
     - ``take_sum_lane_p2`` of one lane through its adder's first stage
   * - mld_chk_lane
     - ``420f62ea2118``
     - 289
     - sum of the upper pair adder into the column adder
   * - mld_chk shell
     - ``420f62ea2118``
     - 41
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``
   * - mld_acc
     - ``420f62ea2118``
     - 127
     - the stage 2 row ``new_p2`` through one lane's adder
   * - mld_chk_lane
     - ``e46ebf0d9be6``
     - 344
     - ``operand_q`` through the first stage of the running adder
   * - mld_chk shell
     - ``e46ebf0d9be6``
     - 156
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``
   * - mld_chk shell
     - ``101592cca7fa``
     - 78
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``

The lane registers the row value before its running adder and its 40-bit
sum, and the threshold comparator adds the two terms of its bound over two
stages. That stage moves the verdict by one cycle (doc/chk.rst). In mld_acc
every select that reaches all lanes is kept once per lane, a first-pass row
is forwarded into the stage 2 register so that the adder loop passes a single
2:1 select, and the bank of a read comes from a register loaded from the
incoming tag. The accumulator latencies are unchanged.

Checksum encoder timing
-----------------------

The first run of the mld_cse shell without its FP adders missed 400 MHz.
The table lists the runs in order.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - WNS (ps)
     - Worst path
   * - mld_cse shell
     - ``b79bda779754``
     - -2,468
     - input ``feed_cse_wrow`` through the 32-term integer weight sum into the first delay stage, and ``pass_int_q`` through one buffer to 160 check row outputs (-317)
   * - mld_cse shell
     - ``7ddc33cbb24f``
     - 742
     - the adder that combines the two chain pairs

The integer weight sum of a row is now formed from the registered row in two
stages, four sums of eight columns and then their total, and enters the
delay line at its third stage. The sums leave the delay line in the same
cycle as before, so the latency of the weight rows is unchanged. Every lane
of the check rows has its own copy of the pass format flop, kept apart in
synthesis.

Window sum timing before the register file
------------------------------------------

The window sums are now one block, mld_cse_win (+656 ps, Full-size
synthesis). This section describes the lanes in flops that it replaced.

The read port of mld_cse_win_lane selects a finished sum by tap and returns
it as a wide operand within the cycle, between the port budgets of 500 ps on
each side. An INT8 sum used to be converted to INT16 after the select, which
left 56.5 ps with buffered nets and missed by 5 ps in an earlier run
without the port drive and flop load. The lane now converts the final sum of every tap to
INT16 as the adder writes it and keeps it in 18 registers of 16 bits beside
the FP32 entries, so an INT8 read only selects. The latency is unchanged.
``make syn-unit SYN_TOP=mld_cse_win_lane SYN_FILES=syn/cse_win_lane.f
SYN_SDC=syn/pnr/constraint.sdc`` gives the results below (slow corner,
before placement).

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst slack
     - Read port slack
   * - INT16 conversion after the select
     - 20,729
     - +56.5 ps
     - +56.5 ps
   * - INT16 copy written with the sum
     - 22,487
     - +507.2 ps
     - +844.9 ps

Both runs give the mapper the port drive and flop load. The worst path of
the new lane runs from ``add_index_b`` through an adder's alignment. The add
selects have since moved into registers of the lane (Joined unit timing),
and ``make synth-cse_win_lane``, a target of that commit, gave +716 ps on ``51afed415b71``, with the
worst path inside the adder of the absolute sums.

Window sum and weight stores
----------------------------

The window sums of mld_cse_win are kept in one register file of 128 words
of ``32*DCOLS`` bits (mld_ram_dp, 16 fakeregfile_128x64 at the full size).
A word holds one partial sum of every lane, and its address is the absolute
flag, the tap and ``ox mod 4``, so 72 of the 128 words are used. Every lane
keeps one FP32 adder for the plain and the absolute sums, with the rounding
mode chosen for each add, and adds INT8 sums exactly in 16 bits. The store
serves one read and one write in every cycle, and mld_cse_win places its
accesses so that no cycle needs more (doc/feed.rst, Window sums):

* An FP data beat reads its plain partial sum in one cycle and its absolute
  partial sum in the next, and writes each when it leaves the adder. FP
  beats are therefore taken at most every second cycle.
* An INT8 data beat reads its partial sum, adds it in the 16-bit adder and
  writes it two cycles after the read. The same entry is read again no
  earlier than four beats later, which is after the write.
* The combine after the last data beat of a row reads one partial sum a
  cycle and writes one final sum every four cycles.
* The stream takes a final sum from the adder output as it is written, or
  reads it after the combine. Each lane keeps the sum that the stream holds
  in a register, while the store reads the next one ahead.

mld_cse_win_chk asserts these rules: one read and one write a cycle, no read
of an entry whose update is still in flight, no write without its read, no
open update when the sums are read out, one add a cycle and FP beats at most
every second cycle.

The depthwise weight store (``raw_q`` of mld_vpu_wgt, 18,432 flops) stays in
flops. It takes a response row, and in the same cycle the window stream
reads one tap row and the tap sum adder reads another. The stream read is
combinational, where a macro gives its data one cycle later.

The table compares the storage choices. The flop area counts
DFFHQNx1_ASAP7_75t_R (0.2916 um2) per bit without the write and read
multiplexers. The macro area is the ``area`` of the liberty file. The last
column gives the window sum block as synthesized where it was run.

.. list-table::
   :header-rows: 1

   * - Store
     - Arrangement
     - Storage area (um2)
     - Window sums at the full size (um2)
   * - Window sums, in flops (before)
     - 73,728 flops in the 32 mld_cse_win_lane
     - 21,499
     - 92,704 for the 32 lanes (22,505 cells), without their control in the mld_cse shell, ``make synth-cse_win_lane``, a target of ``fc2f3e8d9c58``
   * - Window sums, single-port macros
     - four copies of 74 fakeram7_64x28 (or 8 fakeram7_64x256), one per access in a cycle
     - 22,273 (48,557)
     - not built
   * - Window sums, plain and absolute sum in one word
     - 36 words of 2,048 bits in 32 fakeregfile_64x64
     - 7,338
     - not built
   * - Window sums, plain and absolute sum in separate words (chosen)
     - 128 words of 1,024 bits in 16 fakeregfile_128x64
     - 4,403
     - 16,683 (91,202 cells, +656 ps), ``make synth-cse_win`` on ``6cf904c``, and 1,089 at DCOLS 2 with one macro from the same script on ``64722f5``
   * - Depthwise weights, 36 rows of 512 bits
     - 18,432 flops, or one copy of 19 fakeram7_64x28 (or 2 fakeram7_64x256) per slot
     - 5,375 in flops, 5,719 (12,139) in macros
     - kept in flops

Plain and absolute sums in separate words fill a macro of 128 words better
than one word of both, and the lanes need only one of the two in a cycle,
because they share one adder. Of the 16,683 um2 of the block, 4,403 um2 are
the macros and 12,280 um2 the 32 lanes with the control, about 384 um2 per
lane. One lane alone, mapped by the same Yosys script outside the make
targets, takes 383.7 um2 (2,843 cells, 383 flops), against 2,897 um2 for
the lane with its sums in flops. The first form, without the final sums
handed to the stream as they are written, took 16,429 um2 (88,440 cells,
+674 ps, ``64722f5``). The mld_cse shell, which now leaves mld_cse_win as
its black box, gives 13,032 um2 (80,714 cells, +703 ps) with
``make synth-cse`` on ``64722f5``, whose shell is that of the landing
design. Most of a lane is its adder with its pipeline registers, and the
registers for the operand, the term, the two held sums of the combine and
the held output sum.

DMA and command unit stores
---------------------------

The DMA store staging buffer is the one large store of mld_dma and mld_cmd
that is placed in macros. It holds 32 beats of 256 bits in two banks of ten
fakeram7_64x28 (even and odd beats), and each bank alternates between a
write cycle and a read cycle in the opposite phase to the other bank, so
one beat is written and one read in every cycle (doc/dma.rst). A four-beat
flop queue in front of the W channel covers the read latency of the
macros. Every other store of the two units stays in flops, because it is
smaller than one macro set, takes more than one access per cycle, or is
read whole in one cycle.

The table lists every store of 320 bits or more at the reduced size
(AW 40, 64 KiB scratchpad, 8 rows by 8 columns for mld_cmd). Sizes were
read from a Yosys elaboration of each unit. Flop and macro areas are
counted as in the table above (DFFHQNx1_ASAP7_75t_R at 0.2916 um2 per bit,
the liberty ``area`` of each fakeram macro) and leave out multiplexers.

.. list-table::
   :header-rows: 1

   * - Store
     - Bits
     - Flop area (um2)
     - Accesses per cycle, read latency
     - Macro choice
     - Macro area (um2)
     - Result
   * - Store staging buffer (mld_dma_stage), 32 beats of 256 bits
     - 8,192
     - 2,389
     - one write from the scratchpad and one read to the W channel, one cycle of latency covered by the flop queue
     - two banks of 10 fakeram7_64x28 (two banks of one fakeram7_64x256: 3,035)
     - 1,505, plus 555 for about 1,900 flops (hold register, flop queue, pointers, output registers of the RAM wrapper)
     - moved to macros
   * - Read beat queue (mld_dma_r ``u_beats``), 4 beats of 284 bits
     - 1,136
     - 331
     - one write and one combinational read
     - 11 fakeram7_64x28
     - 828
     - kept
   * - Read ID table (mld_dma_r), 16 entries of 66 bits
     - 1,056
     - 308
     - an R beat reads and advances the address of its ID while AR allocates another ID, so up to three accesses
     - three copies of 3 fakeram7_64x28
     - 677
     - kept
   * - Transfer queues (mld_dma_xchk ``u_ldq``, ``u_stq``), 2 entries of 416 bits each
     - 1,664
     - 485
     - one write and one combinational read per queue
     - 15 fakeram7_64x28 per queue
     - 2,257
     - kept
   * - Write ID table (mld_dma_b), 8 entries of 42 bits
     - 336
     - 98
     - one write at AW and one read at B
     - 2 fakeram7_64x21
     - 113
     - kept
   * - Descriptor buffer (mld_cmd_fetch ``fet_dsc``), 4 beats of 256 bits
     - 1,024
     - 299
     - written a beat at a time and read whole by the validator in one cycle
     - 37 fakeram7_64x28 for a read of the whole descriptor
     - 2,784
     - kept
   * - Job records (mld_cmd ``job_rec0``, ``job_rec1``), 2 records of 750 bits
     - 1,500
     - 437
     - fields of both records read in parallel by the sequencer, planner and DMA window
     - 27 fakeram7_64x28 per record
     - 4,063
     - kept
   * - Validated job (mld_cmd_val), one record of 750 bits
     - 750
     - 219
     - a single register
     - none
     - none
     - kept
   * - Staging entry table (mld_cmd_plan_store), 8 entries of 173 bits
     - 1,384
     - 404
     - one write at issue and one combinational read for the store transfer
     - 7 fakeram7_64x28
     - 527
     - kept
   * - Load buffer table (mld_cmd_plan_load), 10 entries of 32 bits
     - 320
     - 93
     - every entry compared in the same cycle
     - none
     - none
     - kept

A fakeram macro is 64 words deep at the least, so a store of fewer than
about ten entries costs more in macros than in flops. The staging buffer
uses 16 of the 64 words of each bank. The output register that
``mld_ram_sp`` keeps behind every macro (29 flops per fakeram7_64x28) is
counted in the staging buffer row.

The unit figures below were measured with ``make gls-dma`` (synthesis of
the reduced netlist, ``build/gls/dma/mld_dma_0.cells.rpt``) on commit
``4891269``, and for the flop buffers on commit ``420f62e``. mld_cmd was
not changed, and its figures are those of the gate-level table below
(commit ``1e9488f``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
   * - mld_dma, staging beats in flops
     - 85,838
     - 17,302
     - 12,936
   * - mld_dma, staging beats in macros
     - 56,717 (20 of them macros)
     - 10,896
     - 9,958 (1,505 of it macros)
   * - mld_cmd, unchanged
     - 60,131
     - 10,393
     - not recorded

The DMA rates are unchanged on commit ``4891269``. ``make test-dma_unit``
gives 1.000 beats per cycle for loads and for stores (0.616 with 200-cycle
write responses, 0.970 for the 256-row tile image in 17 bursts), as it does
on commit ``420f62e``, and ``make test-top_perf_256`` gives 18,287 cycles
(89.6% of peak) with check rows, 18,115 and 18,123 cycles without, and
23,008 cycles for the BF16 job. On commit ``a2a4d34`` the same runs give
18,287, 18,115 and 18,123 cycles, and 23,022 for the BF16 job.

Checker and other unit stores
-----------------------------

mld_chk keeps one store in macros at every size, the row words of the dump
(the checksum and magnitude columns at every data row, two ``mld_ram_sp`` of
256 x 32). From 16 columns up the per-column words of the dump are placed in
macros as well. They are
written by the column walk of a dumped tile, one column per cycle, and read
by the dump sequencer one word per cycle into its output register, and
dumped tiles are spaced so that the two never meet (doc/chk.rst, Checksum
dump). Each logical column takes one 64-bit word (recombined checksum row
and magnitude row), held in three ``mld_ram_sp`` of 64 words that are 21, 21
and 25 bits wide, so every slice maps to a fakeram macro. The walked column
is found among the lanes by the column offsets of the tile. An unused lane
keeps offset 0 and can share a physical column with a used lane below it,
so the lowest matching lane is written. Below 16 columns the three macros
are larger than the flops, and the words stay in flops as before.

Every other store of the checker stays in flops. Most of them are read or
written by every lane in the same cycle, or are a few words deep where a
macro is at least 32 words deep. The table lists every store of 320 bits or
more at the reduced size (ROWS 8, DCOLS 8, 11 lanes) and at the full size
(ROWS 32, DCOLS 32, 35 lanes). Sizes were read from a Yosys elaboration of
mld_chk at both sizes on commit ``0d50f8ace339`` (``read_slang``,
``proc``, ``memory -nomap``) and checked against the declarations, because
the elaboration pads the delay lines of mld_chk_row to a power of two. Areas
are counted as in the two tables above and leave out multiplexers. The 1R1W
choice is the fakeregfile_32x46 (82.413 um2, one write and one read port)
behind the 1R1W wrapper ``mld_ram_dp``. Pipeline registers that are written
and read whole in every cycle (the registered row ``data_r0``, the row
register of mld_chk_row and the adder operands of the lanes) are not stores
and are left out.

.. list-table::
   :header-rows: 1

   * - Store
     - Bits, reduced / full
     - Flop area (um2), reduced / full
     - Accesses per cycle, read latency
     - Macro choice
     - Macro area (um2)
     - Result
   * - Dump row words (mld_chk_dump ``u_csum_ram``, ``u_mag_ram``), 2 x 256 words of 32 bits
     - 16,384 / 16,384
     - 4,778 / 4,778
     - one write per data row of a dumped tile, one read per cycle of the dump, never together, read data one cycle later
     - 2 fakeram7_256x32
     - 688
     - already in macros
   * - Dump column words (mld_chk_dump), one 64-bit word per logical column
     - 512 / 2,048
     - 149 / 597
     - one write per walked column, one read per cycle of the dump, never together (``dump_column_free``), read data one cycle later into the output
     - 2 fakeram7_64x21 and 1 fakeram7_64x25
     - 180, plus 70 wrapper flops (20)
     - moved to macros from 16 columns up, kept in flops at 8 columns (149 against 200)
   * - Snapshot banks (mld_chk_lane ``g_bank``), 2 banks of 427 bits in every lane
     - 9,394 / 29,890
     - 2,739 / 8,716
     - every lane writes its bank at the tile's last row, all in one cycle, while the walk of the other bank reads one lane per cycle
     - one word per bank (4,697 / 14,945 bits) in a 1R1W set: 103 / 325 fakeregfile_32x46
     - 8,489 / 26,784
     - kept, 2 words deep
   * - Running column state (mld_chk_lane), 4 partial sums, 6 check row values, the 40-bit sum and 3 flags, 363 bits in every lane
     - 3,993 / 12,705
     - 1,164 / 3,705
     - every lane reads and writes its own partial sum on every data row, and the snapshot reads the whole state of every lane in one cycle
     - none
     - none
     - kept, read whole
   * - Weight sums (mld_chk ``wsum_q``, ``wabs_q``), 4 slots of 2 x (DCOLS + 2) x 32 bits
     - 2,560 / 8,704
     - 747 / 2,538
     - one write per tile from mld_cse, one read per row of the finished slot (a cycle early is possible), and nothing in the checker keeps the two apart
     - 1R1W: 14 / 48 fakeregfile_32x46 (single port: 78 fakeram7_64x28, 5,869 at full size)
     - 1,154 / 3,956
     - kept, 4 words deep
   * - Slot plan and tile table (mld_chk ``plan_*``, ``tile_*``), 4 slots of 183 / 423 bits
     - 732 / 1,692
     - 214 / 493
     - written at issue and plan, read at up to six slots in one cycle (plan, incoming row, registered row, verdict, walked column of the dump, dump start), and the tile fields of all slots read whole by the mld_saf shadow
     - none
     - none
     - kept, read whole
   * - Row sum carry (mld_chk_row ``carry_q``), 8 / 20 stages of 118 bits
     - 944 / 2,360
     - 275 / 688
     - a delay line, one write and one read per cycle at a known distance, so a read may be issued a cycle early. The 16 sideband bits hold the valid and end flags, which are reset and stay in flops
     - 102 data bits: 1R1W 3 fakeregfile_32x46, or two alternating single-port banks of 3 fakeram7_64x28 and 1 fakeram7_64x21
     - 247 (1R1W), 564 plus 102 hold flops per bank (single port), against 238 / 595 for the data bits in flops
     - kept, smaller at full size only with the 1R1W wrapper
   * - Row operand skew (mld_chk_row ``delay_q``), lanes of step s wait 2s cycles, 4 lanes (128 bits) per step
     - 256 / 7,168
     - 75 / 2,090
     - one delay line per step (2 to 14 stages at full size), one write and one read per cycle at a known distance
     - 1R1W: 3 fakeregfile_32x46 per step (247). Single port in two banks: 688 per step
     - 989 for steps 4 to 7, against 1,642 in flops
     - kept, smaller at full size only with the 1R1W wrapper for steps 4 to 7
   * - Walk sideband (mld_chk_tend ``side_q``, ``side_tail_q``), 2 walks x 9 stages of 78 bits
     - 1,404 / 1,404
     - 409 / 409
     - a delay line read at stage 4 and at stage 9, with the valid bit
     - two 1R1W copies of 2 fakeregfile_32x46 per walk
     - 659
     - kept
   * - Row result delay (mld_chk ``row_delay_*``), 20 stages of 18 bits at full size
     - 144 / 360
     - 42 / 105
     - control flags of every row (valid, end, slot), reset
     - none
     - none
     - kept, control state

Two delay lines of mld_chk_row are the only other stores where a macro set
could be smaller, and only at the full size and only with the 1R1W wrapper.
Moving the data bits of the row sum carry and steps 4 to 7 of the operand
skew behind ``mld_ram_dp`` would save about 350 um2 and 650 um2 of the
36,481 um2 of the mld_chk shell, less the pointers and any output register
of the wrapper. With ``mld_ram_sp`` they are larger, because a delay line
takes a write and a read in every cycle, so the single-port choice needs two
banks in alternate phases, and each bank is as wide as the line.

The block figures below come from ``make synth-chk_shell`` (full size, lanes
left as black boxes, area from ``cells.rpt`` with the macros counted). The
timing step of the run before the change was killed when the machine ran
out of memory, so its netlist was timed again with the same ``sta.tcl``.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
   * - mld_chk shell, column words in flops
     - ``0d50f8ace339``
     - 255,122
     - 38,610
     - 36,481
     - 78
   * - mld_chk shell, column words in macros
     - ``15e85f211af0``
     - 244,981 (5 of them macros)
     - 36,629
     - 35,142 (868 of it macros)
     - 110

The move takes 1,339 um2 (3.7 percent) and 10,141 cells off the shell. That
is more than the 397 um2 the storage alone saves (597 um2 of flops against
200 um2 of macros and wrapper flops), because the write enables of the 2,048
flops and their 32-way read multiplexers go with them. The worst path is
in the plan derivation before and after (``plan_total_q``), and none of the
ten worst endpoints after the change is in the dump.

The move was checked at the full size by ``make test-chk_full`` on commit
``15e85f211af0``, which compares 169 dump words of three dumped tiles
(INT 2x2, FP and FP with a narrowed map) through the behavioural model of
``mld_ram_sp``, and at the reduced size, where the words stay in flops, by
``make test-chk_unit``. Three faults applied by hand to a copy of the
RAM path (the highest matching lane written, the two halves of the word
swapped at the output, the write address taken from the read side) each
fail ``make test-chk_full``. At the reduced size ``make test-top_smoke_2x2``,
``make test-top_repair`` and ``make test-top_repair_columns`` pass. The
macro build of the wrapper and a full-size top-level run with a dumped tile
were not simulated.

Store findings in other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists the stores of 2,048 bits or more in mld_vpu, mld_acc,
mld_cse and mld_pea that the other tables of this chapter do not cover, as findings for
the owners of those units. The result and dump queues have since moved into
``mld_fifo_ram`` (Checker and dump queue stores), and the table keeps their
figures as they were found. No other store was changed. Sizes come from a Yosys
elaboration of mld_vpu, mld_acc, mld_saf and mld_rcv at both sizes, of
mld_cse and mld_pea at the reduced size and of mld_pea_col at the full size.
The full-size mld_cse figures are read from the declarations, because its
full-size elaboration was stopped for memory. Stores already behind
``mld_ram_sp`` (the input buffer of mld_vpu, the bank RAMs of mld_acc and
mld_spm) are left out. mld_saf, mld_rcv and the mld_spm shell have no store
of 2,048 bits or more in flops (the largest is the read beat queue of the
mld_saf shadow, 4 x 287 bits), and mld_spm was elaborated at the reduced
size only.

.. list-table::
   :header-rows: 1

   * - Store
     - Bits, reduced / full
     - Flop area at full size (um2)
     - Accesses per cycle, read latency
     - Macro choice at full size
     - Macro area (um2)
     - Finding
   * - Result queue (mld_vpu_result ``u_res``, ``mld_fifo``), 16 x (DCOLS x 32 + 11)
     - 4,272 / 16,560
     - 4,829
     - one push and one pop per cycle, the head read in the same cycle
     - RAM-backed FIFO on 1R1W: 23 fakeregfile_32x46 (6 at the reduced size) and a flop output queue
     - 1,895 (494 at the reduced size)
     - smaller in macros at both sizes, moved
   * - Dump queue (mld_vpu_dump ``u_dump``, ``mld_fifo``), 16 x 521
     - 8,336 / 8,336
     - 2,431
     - one push and one pop per cycle, the head read in the same cycle
     - RAM-backed FIFO on 1R1W: 12 fakeregfile_32x46 and a flop output queue
     - 989
     - smaller in macros, moved
   * - Result rows (mld_vpu_res ``u_rows``, ``mld_fifo``), 4 x (DCOLS x 32 + 2)
     - 1,032 / 4,104
     - 1,197
     - one push and one pop per cycle
     - 1R1W: 23 fakeregfile_32x46
     - 1,895
     - flops smaller, 4 entries
   * - Channel parameters (mld_vpu_param ``bias_q``, ``scale_q``, ``shift_q``), 4 slots x DCOLS
     - 2,240 / 8,960
     - 2,613
     - every slot's words go to the lanes in parallel, so the store is read whole
     - none
     - none
     - flops
   * - Write queues (mld_acc ``u_wq``), 2 banks x 2 entries of 744 / 2,328 bits
     - 2,976 / 9,312
     - 2,715
     - every entry is probed in the same cycle for a row still queued
     - none (one bank alone: 51 fakeregfile_32x46, 4,203)
     - none
     - flops
   * - Weight row delay line (mld_cse ``dl_row``), chain c of four columns read at stage 3c
     - 420 / 7,728 live (2,184 / 20,832 declared)
     - 2,253
     - one delay line per chain (84 bits, 0 to 21 stages), one write and one read per cycle at a known distance. Odd depths rule out two alternating single-port banks
     - 1R1W: 2 fakeregfile_32x46 per chain (165)
     - 824 for chains 3 to 7, against 1,837 in flops
     - smaller at full size with the 1R1W wrapper for chains 3 to 7
   * - Weight sum queue (mld_cse ``u_wsum_queue``, ``mld_fifo``), 2 x (2 x (DCOLS + 2) x 32 + 3)
     - 1,286 / 4,358
     - 1,271
     - one push and one pop per cycle, 2 entries
     - 1R1W: 48 fakeregfile_32x46
     - 3,956
     - flops smaller
   * - Weight load pipeline (mld_pea_col ``lp_weight_q``), 23 / 95 stages of 21 bits (37 in a wide column) per column
     - 483 / 1,995 per narrow column, 851 / 3,515 per wide column (75,905 in the array at full size)
     - 22,134 in the array
     - shifts every cycle, and every PE row takes its weight from its own stage, so a column reads 32 stages in one cycle
     - none
     - none
     - flops

Feed read data queues
---------------------

Each of the three streams of mld_feed (weight loader ``u_wld``, row unit
``u_row`` and window stream ``u_win``) keeps its scratchpad responses in a
read data queue ``u_data`` of 8 words of 528 bits. The queue takes one write
from the scratchpad response and one read to the stream in the same cycle,
and a word pushed into the empty queue must be at its output in the next
cycle, so a single-port fakeram7 macro does not serve it. The queue is an
``mld_fifo_ram`` (doc/feed.rst), which keeps the head word and the word behind
it in flops and the other six words in an ``mld_ram_dp``. In the ASAP7 build
``mld_ram_dp`` places ``ceil(WIDTH/46)`` fakeregfile_32x46 macros side by side
for up to 32 words, and fakeregfile_64x64 or fakeregfile_128x64 slices of 64
bits for up to 64 or 128 words. Each queue holds 12 fakeregfile_32x46, and
each macro instance is at ``u_data.u_ram.g_32x46.g_slice[i].u_macro``.

The table compares the storage of one queue, counted as in the table above
(DFFHQNx1_ASAP7_75t_R at 0.2916 um2 per bit, the liberty ``area`` of each
macro, multiplexers left out).

.. list-table::
   :header-rows: 1

   * - Store
     - Bits
     - Flop area (um2)
     - Accesses per cycle, read latency
     - Macro choice
     - Macro area (um2)
     - Result
   * - Read data queue ``u_data`` of each stream, 8 words of 528 bits (three in mld_feed)
     - 4,224
     - 1,232
     - one write from the scratchpad and one read to the stream, one cycle of read latency covered by the two output flops
     - 12 fakeregfile_32x46 for 6 words (9 fakeregfile_64x64: 2,064, 9 fakeregfile_128x64: 2,477)
     - 989, plus 308 for the 1,056 output flops
     - moved to macros

Counted this way, the macro choice (1,297 um2) is not smaller than the flops
(1,232 um2), because the output flops keep a quarter of the bits. The gain
is in the logic around the store. The flop queue writes any of 8 words and
reads any of 8 through a 528-bit select, while ``mld_fifo_ram`` only shifts
its two output words. Synthesized by module at the reduced size, one queue
went from 18,124 cells, 4,234 flops and 2,856 um2 to 6,498 cells, 1,072 flops
and 867 um2 with 12 macros of 989 um2 (1,856 um2 in all).

The unit figures below were measured with ``make pnr-cells-feed`` at the
reduced size (ROWS 8, DCOLS 8, 64 KiB) on commit ``0d50f8ace339`` for the
queues in flops and on commit ``c79cff3e9b36`` for the queues in macros,
and with ``make synth-feed`` at the full size on commit ``b7a0a6b443c8``,
whose RTL is that of ``c79cff3e9b36``. Area includes the macros.
The full-size figure for the queues in flops is that of the synthesis table
above (commit ``420f62ea2118``), whose feed RTL is the same.

.. list-table::
   :header-rows: 1

   * - mld_feed
     - Cells
     - Flops
     - Area (um2)
   * - Reduced, queues in flops, flat
     - 111,214
     - 20,719
     - 16,099
   * - Reduced, queues in macros, flat
     - 73,958 and 36 macros
     - 11,233
     - 12,961 (2,967 of it macros)
   * - Reduced, queues in flops, by module
     - 122,428
     - 22,181
     - 17,587
   * - Reduced, queues in macros, by module
     - 87,629 and 36 macros
     - 12,695
     - 14,592 (2,967 of it macros)
   * - Full size, queues in flops
     - 309,505
     - not recorded
     - 49,888
   * - Full size, queues in macros
     - 275,881 and 36 macros
     - 66,131
     - 46,908 (2,967 of it macros)

At the full size the queues are the same size as at the reduced size, so
the unit saves about 3,000 um2 at both sizes. The full-size block has a
worst slack of +683 ps and no negative slack at the slow corner (+615 ps in
flops), and its worst path starts in the pass queue of the weight loader,
not in a read data queue. Synthesis took 2,492 s on the loaded machine.

The feed unit tests give the same rates with either queue. ``make
test-feed_unit`` gives 68.0, 64.9, 79.5, 64.9, 16.8 and 16.6 cycles per pass
for its six throughput cases on both commits, and ``make test-feed_win``
gives the same beats per cycle for every tile of its full-rate runs (for
example 0.753 for tile 0 and 1.000 for tile 13) and the same totals of its
full-rate runs (5,227 cycles reduced, 5,026 full). The runs with random
port stalls took 8,788 cycles against 9,065 (reduced) and 8,093 against
9,773 (full). Their stalls come from ``$urandom`` of the simulator, which
the random initial values of the design draw from as well, so a design with
other flops is expected to see another stall sequence. This cause was not
confirmed by a separate run, and these totals are not taken as a rate of the
queue. The flop and RAM queues give the same ``count``, handshake and head
word in every cycle of ``make test-common_fifo``.

Other large flop queues
~~~~~~~~~~~~~~~~~~~~~~~

Every other ``mld_fifo`` of 2,048 bits or more is listed below for its
owner. None of them was changed. Sizes were read from a Yosys elaboration of
mld_top at both sizes on commit ``c79cff3e9b36``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Unit
     - Width, full size
     - Depth, full size
     - Bits, full size
     - Bits, reduced
   * - ``u_feed.u_wld.u_pending``
     - mld_feed
     - 678
     - 32
     - 21,696
     - 1,376 (172 by 8)
   * - ``u_vpu.u_result.u_res``
     - mld_vpu
     - 1,035
     - 16
     - 16,560
     - 4,272 (267 by 16)
   * - ``u_vpu.u_dump.u_dump``
     - mld_vpu
     - 521
     - 16
     - 8,336
     - 8,336
   * - ``u_cse.u_wsum_queue``
     - mld_cse
     - 2,179
     - 2
     - 4,358
     - 1,286 (643 by 2)
   * - ``u_vpu.u_res_rows.u_rows``
     - mld_vpu
     - 1,026
     - 4
     - 4,104
     - 1,032 (258 by 4)
   * - ``u_feed.u_wld.u_wide``
     - mld_feed
     - 74
     - 32
     - 2,368
     - 592 (74 by 8)

``u_feed.u_wld.u_pending`` is the largest. It holds up to ``ROWS``
assembled weight rows of ``DCOLS`` operands until their checksum weights
return from mld_cse, so it grows with ``ROWS * DCOLS``. Its access pattern
is one write and one read per cycle, the same as ``u_data``.

Checker and dump queue stores
-----------------------------

The dump line queue of mld_vpu_dump (``u_dump``) and the result row queue of
mld_vpu_result (``u_res``) are ``mld_fifo_ram`` instances of 16 words. Each
keeps its head word and the word behind it in flops and the other 14 words
in an ``mld_ram_dp``, which the ASAP7 build places as fakeregfile_32x46
slices side by side. In every cycle the count and the handshake are those
of the ``mld_fifo`` that each queue replaces, and so is the head word
whenever the queue holds one. The bound
assertions of ``mld_fifo_ram`` (``a_handshake``, ``a_count_split``) check
this in every test that binds them, and ``make test-common_fifo`` compares
both queues at depth 16 with one queue model. The dump words still reach
``dp_data`` only on the cycles of their valid, and the ports of
mld_vpu_dump and mld_vpu_result are unchanged.

Areas are counted as in the tables above (DFFHQNx1_ASAP7_75t_R at 0.2916
um2 per bit, the liberty ``area`` of each macro, multiplexers left out).

.. list-table::
   :header-rows: 1

   * - Store
     - Bits, reduced / full
     - Flop area (um2), reduced / full
     - Macros for 14 words, reduced / full
     - Macro area (um2), reduced / full
     - Output flops, bits and um2, reduced / full
   * - Dump line queue (mld_vpu_dump ``u_dump``), 16 x 521
     - 8,336 / 8,336
     - 2,431 / 2,431
     - 12 / 12 fakeregfile_32x46
     - 989 / 989
     - 1,042 bits, 304
   * - Result row queue (mld_vpu_result ``u_res``), 16 x (DCOLS x 32 + 11)
     - 4,272 / 16,560
     - 1,246 / 4,829
     - 6 / 23 fakeregfile_32x46
     - 494 / 1,895
     - 534 / 2,070 bits, 156 / 604

Both queues had to move for the mld_vpu shell to pass the memory check of
the flow (``SYNTH_MEMORY_MAX_BITS`` of 4,096 bits for an inferred memory).
With only the dump queue moved (commit ``af02ba2``), the netlist pass of
``vpu_shell`` stopped in the same check on the result row queue, which is
4,272 bits at the reduced size. With both moved, the netlist pass completes.
The figures come from ``MLD_LAST_STAGE=netlist make pnr-vpu_shell`` on
commit ``5d6b300`` (reduced size, 26 blocks as black boxes), read from
``synth_stat.txt`` of the netlist pass and from ``mem_dump.py`` of the flow
run again on its ``mem.json``.

.. list-table::
   :header-rows: 1

   * - Figure
     - vpu_shell netlist
   * - Memory check
     - passes, 29 inferred memories, the largest 1,032 bits (the four result rows of mld_vpu_res, 4 x 258)
   * - Cells
     - 154,195, of them 22 macros (18 fakeregfile_32x46, 2 fakeram7_64x256, 2 fakeram7_64x21) and the 26 black-box blocks
   * - Flops
     - 19,101
   * - Area (um2)
     - 24,273 without the blocks, 4,632 of it macros
   * - Run time
     - 294 s of Yosys, 0.73 GB peak

The shell holds more than twice the 60,000 cells that the machine can route,
like ``chk_shell``, so it must be split further before its layout is tried.
The layout stages were not run.

The queues were checked on commit ``5d6b300`` by ``make test-vpu_unit``,
which binds the assertions of ``mld_fifo_ram`` and fills the dump line queue
to 6 of its 16 lines, so the RAM is written and read, and by ``make
test-common_fifo``. At the reduced size the top-level tests with dumped jobs
pass: ``top_smoke_2x2``, ``top_repair_columns``, ``top_dump_spacing``,
``top_witness_past_ncols``, ``top_rand_dump_overlap_last_mtile``,
``top_rand_dump_overlap_one_pass``, ``top_rand_dump_int8_short_k``,
``top_rand_dump_short_k_fatal``, ``top_random_cases`` and the random seeds
101 to 103 and 301 to 308 (seven dumped jobs among them), with
``top_repair``. At the full size ``top_repair_columns_full`` (with a dumped
job), ``top_repair_full`` and ``top_gemm_int8_full`` pass. The behavioural
model of ``mld_ram_dp`` was simulated, not its macro build, and ``make
eqy-vpu_split`` was not run again.

At the full size ``make synth-vpu_shell`` was run on the commit before the
move (``80c3c83a32f3``, whose mld_vpu RTL is that of ``420f62ea2118``) and
after it (``39e1586dd6d1``), one after the other on the loaded machine.

.. list-table::
   :header-rows: 1

   * - mld_vpu shell, full size
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
     - Runtime (s)
   * - Queues in flops
     - 495,530
     - 77,419
     - 90,043
     - 337.6
     - 554
   * - Queues in macros
     - 395,787 (35 of them fakeregfile_32x46)
     - 55,649
     - 77,840 (2,884 of it in the 35 new macros)
     - 299.7
     - 486

The move takes 99,743 cells and 12,203 um2 (13.6 percent) off the shell,
far more than the storage alone, because the 16-way read selects and the
write enables of both queues go with the flops. The worst path is the same
in both runs, from the read pointer of the weight sum queue
(``u_wgt.u_sums.rd_ptr_q``) to the aligner of a lane adder in ``u_wgt``, and
none of the ten worst endpoints is in a queue. The 38 ps between the two
runs are on that unchanged path.

Snapshot banks of the checker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two snapshot banks of mld_chk (427 bits per bank in every lane, 9,394
flops at the reduced size and 29,890 at the full size) stay in flops. Every lane
takes its snapshot from the same registered enable (``lane_take_next``),
because a finished row on ``acc_fin_*`` carries every physical column in
one cycle. All ``PCOLS`` lanes therefore write their bank in the same
cycle. A single-port macro per bank takes one column word per cycle, which
would suit tile ends that reached the lanes in the skew order of the array.
With every column ending together, each lane would need a staging register
of 427 bits to hold its snapshot until its word is written. Consecutive
checked tiles may end at any distance (doc/chk.rst, Tile end), well within
the 11 or 35 cycles that the writes of one bank take, so each bank needs its
own staging register. The staging registers are the flop store as it stands,
and the macros come on top of it. A macro word that holds a whole bank takes
the write in one cycle, but it is 4,697 or 14,945 bits wide.

The table gives both choices. The flop store counts the snapshot flops, a
load select per bit (one AO22x1_ASAP7_75t_R, 0.131 um2) and the walk read
trees (per bank and bit, ``ceil(PCOLS / 3)`` AO222x2_ASAP7_75t_R of 0.175
um2 and a tree of OR4x1_ASAP7_75t_R of 0.102 um2). The multiplexer figures
are estimates from the liberty areas, not synthesis results. Macro areas are
the liberty ``area`` of each macro (fakeram7_64x28 75.2 um2, fakeram7_64x21
56.4, fakeregfile_32x46 82.4, fakeregfile_64x64 229.3, fakeregfile_128x64
275.2, fakeram7_256x32 344.0), and the output register that ``mld_ram_sp``
keeps behind a macro is 427 flops per bank (125 um2).

.. list-table::
   :header-rows: 1

   * - Choice
     - Reduced, PCOLS 11 (um2)
     - Full, PCOLS 35 (um2)
   * - Flops, 2 x PCOLS x 427 bits
     - 2,739 (9,394 bits)
     - 8,716 (29,890 bits)
   * - Load selects
     - 1,233
     - 3,922
   * - Walk read trees
     - 685 (4 AO222x2 and 1 OR4x1 per bit)
     - 2,142 (12 AO222x2 and 4 OR4x1 per bit)
   * - Flop store as built
     - 4,657
     - 14,780
   * - Column words in macros behind staging registers, both banks in one 1R1W set
     - 4,657 + 824 (10 fakeregfile_32x46) = 5,481
     - 14,780 + 1,926 (7 fakeregfile_128x64) = 16,706
   * - Column words in macros behind staging registers, a single-port set per bank
     - 4,657 + 2 x 1,185 (21 fakeram7_64x21) + 249 = 7,276
     - 14,780 + 2 x 1,185 (21 fakeram7_64x21) + 249 = 17,399
   * - Whole-bank words in one 1R1W set, no staging, walk read trees kept
     - 8,489 (103 fakeregfile_32x46) + 685 = 9,173
     - 26,784 (325 fakeregfile_32x46) + 2,142 = 28,926
   * - Whole-bank words in a single-port set per bank, walk read trees kept
     - 2 x 12,641 (168 fakeram7_64x28) + 685 = 25,968
     - 2 x 40,182 (534 fakeram7_64x28) + 2,142 = 82,505

The staging registers replace the walk read trees with a write select of the
same size, so the flop store is carried whole into both column-word rows.
Other shapes are larger for the column words (per bank, 16 fakeram7_64x28
1,204, 7 fakeregfile_64x64 1,605, 14 fakeram7_256x32 4,816 um2). Every macro
choice is larger than the flop store at both sizes, so the RTL of the
checker was not changed. Had the tile ends reached the lanes one column per
cycle, the single-port set per bank would have cost 2,370 um2 with its
output registers 2,619 um2 against the 12,638 um2 of flops and load selects
at the full size.

The banks, their alternation over checked tiles and the walks are
unchanged, so the spacing rule of doc/chk.rst (every other checked tile end
at least ``ROWS + 5`` cycles after the one before) and the bound assertion
``walk_not_cut`` that checks it hold as before. ``make test-chk_unit`` and
``make test-chk_full`` pass with that assertion bound on commit ``5d6b300``.

Unit layout
-----------

Run ``make pnr`` to lay out every unit in ``syn/pnr/units.txt``, or
``make pnr-<unit>`` for one of them. You can run two units at once with
``make -j 2 pnr``. Every unit uses the template ``syn/pnr/config.mk`` with its
own top module, parameters, core utilization and placement density from
``syn/pnr/units.txt``. A dash in the parameter column builds the module with
its own defaults, as for the leaves below. A unit that needs other flow
settings has them in ``syn/pnr/unit_<unit>.mk``, which the template includes
last. The flow runs with ``NUM_CORES=2`` (``MLD_CORES`` sets another count) and writes its work folders to
``build/pnr/<unit>/``. Set ``MLD_LAST_STAGE=grt`` (or ``floorplan``,
``place``, ``cts``) to stop after that stage, for example to read the pin
placement and the congestion report before a long detailed route. Such a
run writes no summary.

After routing, ``syn/pnr/report_unit.tcl`` reads the final database with the
extracted parasitics and reports the setup and hold slack at both corners,
the cell count and area, and any signal net left without wires. The router
DRC count is the last count in the detailed-route log. A unit passes when
every net is routed, the DRC count is zero and no setup or hold slack is
negative at either corner. ``make pnr-summary`` collects
``build/pnr/<unit>/summary.txt`` into ``build/pnr/summary.txt``, and it and
``make pnr`` exit non-zero when a unit has no summary or does not pass.

A unit too large to lay out whole is laid out by its repeated leaf modules,
or by blocks placed in a shell (Units laid out by blocks, below).
About 60,000 cells fill the memory of the shared machine in detailed routing,
and about 30,000 cells route in an hour. The
leaves have no parameters, so they are the same at both sizes.

.. list-table::
   :header-rows: 1

   * - Leaf
     - Unit
     - Count at full size
     - Cells at full size (``make synth`` on ``0e1483ee5063``)
   * - mld_pe_narrow, mld_pe_wide
     - mld_pea
     - 31 and 4 columns of 32
     - 4,242 and 5,393 (laid out)
   * - mld_pea_col (ROWS=8)
     - mld_pea
     - 11 in the reduced build
     - about 26,000 at ROWS=8
   * - mld_chk_lane
     - mld_chk
     - 35
     - 7,115
   * - mld_vpu_lane
     - mld_vpu
     - 33
     - 20,143
   * - mld_vpu_wmac
     - mld_vpu
     - 33
     - 8,063
   * - mld_vpu_wchk
     - mld_vpu
     - 32
     - 3,176
   * - mld_cse_win (a block, not a leaf)
     - mld_cse
     - 1
     - 91,202
   * - mld_cse_cstage
     - mld_cse
     - 32
     - 3,512
   * - mld_cse_wcol
     - mld_cse
     - 34
     - 5,816
   * - mld_cse_alane
     - mld_cse
     - 32
     - 6,205

The shells of mld_chk, mld_vpu and mld_cse place their leaves as blocks,
in the same way as the shells of mld_spm, mld_dma, mld_cmd and mld_feed
(``chk_shell``, ``vpu_shell`` and ``cse_shell``, Units laid out by blocks,
below). None of these three shells has been laid out.

The table below was measured with ``make pnr-<unit>``. Slack is in ps,
area in um2 and runtime is the wall time of the flow on a shared machine.
Hold is the worst hold slack at each corner. Every setup TNS was zero, and
so was every hold TNS but the two given below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - WC WNS
     - BC WNS
     - WC hold
     - BC hold
     - DRC
     - Unrouted
     - Runtime (s)
   * - mld_saf (ROWS=8, DCOLS=8)
     - 11,471
     - 1,426
     - 785
     - 1,468
     - 38
     - 17
     - 0
     - 0
     - 5,503
   * - mld_pe_narrow
     - 4,242
     - 534
     - 547
     - 1,330
     - 2.6
     - 10.9
     - 0
     - 0
     - 3,766
   * - mld_pe_wide
     - 5,393
     - 661
     - 268
     - 1,195
     - 4.9
     - 11.3
     - 0
     - 0
     - 1,512
   * - mld_rcv (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40)
     - 17,305
     - 2,138
     - 350.5
     - 1,100.3
     - 26.8
     - 17.1
     - 0
     - 0
     - 2,014
   * - mld_cse_wcol
     - 7,834
     - 1,020
     - 498.7
     - 1,276.8
     - 38.2
     - 16.2
     - 0
     - 0
     - 1,872
   * - mld_chk_lane
     - 9,940
     - 1,326
     - 541.6
     - 1,568.0
     - 23.7
     - 16.6
     - 0
     - 0
     - 1,527
   * - mld_vpu_wchk
     - 20,077
     - 2,865
     - 254.6
     - 1,181.4
     - 33.4
     - 14.1
     - 0
     - 0
     - 3,094
   * - mld_cse_alane
     - 7,489
     - 983
     - 569.5
     - 1,312.5
     - 28.1
     - 18.1
     - 0
     - 0
     - 745
   * - mld_cse_cstage
     - 4,719
     - 592
     - 576.0
     - 1,333.9
     - 40.5
     - 21.8
     - 0
     - 0
     - 626
   * - mld_vpu_wmac
     - 9,617
     - 1,269
     - 692.1
     - 1,643.1
     - 16.4
     - 17.3
     - 0
     - 0
     - 936
   * - mld_cse_win_lane
     - 23,663
     - 3,098
     - 465.8
     - 947.3
     - 21.4
     - 21.4
     - 0
     - 0
     - 3,575
   * - mld_spm_bank (ROW_W=8)
     - 3,116
     - 3,229
     - 897.5
     - 1,398.8
     - 25.2
     - 14.6
     - 0
     - 0
     - 5,862
   * - mld_pea_col (ROWS=8, L=3)
     - 31,207
     - 4,173
     - 539.3
     - 1,297.5
     - 22.2
     - 14.8
     - 0
     - 0
     - 4,895
   * - mld_vpu_lane
     - 26,598
     - 3,399
     - 463.3
     - 1,554.4
     - 52.8
     - 12.5
     - 0
     - 0
     - 3,170
   * - mld_dma_r (AW=40, SPM_KIB=64)
     - 14,543
     - 2,008
     - 832.6
     - 1,354.0
     - 42.7
     - 15.0
     - 0
     - 0
     - 3,239
   * - mld_dma_stage (AW=40, SPM_KIB=64)
     - 13,471 (20 macros)
     - 3,675
     - 998.6
     - 1,341.7
     - 46.2
     - 14.6
     - 0
     - 0
     - 2,480
   * - mld_cmd_val (DCOLS=8, SPM_KIB=64)
     - 22,934
     - 2,775
     - 519.1
     - 1,307.9
     - 43.3
     - 12.2
     - 0
     - 0
     - 4,004

mld_saf (before its shadows were added) and mld_pe_narrow were laid out from
commit ``1ea2fc4b36f3``, mld_pe_wide from ``c4f921012dcf``, mld_rcv from
``cb28d5302afa`` (its third run), mld_cse_wcol, mld_chk_lane and mld_vpu_wchk from
``ae953b6cf12d``, mld_cse_win_lane from ``4e9e77a94f0d`` (with its registered
add selects), mld_cse_alane from
``e66d04cefc50`` and mld_cse_cstage and mld_vpu_wmac from
``d89ff914c3fd``. The RTL of the last four commits is that of
``420f62ea2118``. mld_spm_bank was laid out from ``9c0d3ec49767``, whose
RTL is that of ``ae953b6cf12d``, and passes (Units laid out by blocks,
below). mld_saf, mld_pe_narrow, mld_pe_wide, mld_cse_wcol, mld_cse_alane,
mld_cse_cstage, mld_vpu_wmac, mld_chk_lane, mld_vpu_wchk, mld_rcv and
mld_cse_win_lane pass. The last eight were laid out with the hold margin
below. mld_chk_lane and mld_vpu_wchk
were laid out before their units' later changes, the W channel valid of
mld_dma and the registered window sum selects of mld_cse_win, neither of
which touches them. The run of
mld_cse_alane was lost in its first detailed-route pass and resumed from
its global route, so its runtime covers only the detailed route and the
report, and the stages before them took 278 s.

mld_pea_col, mld_vpu_lane, mld_dma_r, mld_dma_stage and mld_cmd_val were
laid out from commit ``0d50f8ace339``, whose RTL of these units is that of
the design as it lands, with the template of that commit. That template
routes signals up to M7 and places the power pins on M6, so these runs give
the figures of each unit on its own, and the blocks of mld_dma, mld_cmd and
mld_vpu must be routed again with the block settings before their shells
(Units laid out by blocks). mld_pea_col passed on its second attempt with a
detailed-route peak of 9.0 GB, in 59 minutes of detailed routing.
mld_vpu_lane passed on its fourth run. Its runtime is that of the fourth
run, which started again from synthesis.

The second attempt of mld_rcv (commit ``897351ffc429``, 16,176 cells) and
the first run of mld_cse_wcol (commit ``75e8504653da``, 7,500 cells) were
routed without a DRC violation but failed hold at the fast corner, by 6.1 ps
and 1.2 ps, with a hold TNS of -171.6 ps and -4.0 ps. In both, every
failing path runs from a flop straight to an output port (``rcv_iss_tile``
and ``wc_int_sum``), against the -50 ps minimum output delay. Hold was
repaired after clock tree synthesis and global routing with the
global-route parasitics, and those paths lost up to 6 ps when the extracted
parasitics replaced them. The template now repairs hold with 20 ps to spare
(``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``, from commit
``e66d04cefc50``). With the margin, both meet hold at both corners (+16.2 ps
and +17.1 ps at the fast corner, table above).
The second attempt of mld_rcv took 4,674 s, 1,601 s of it in synthesis,
which took 50 s on the same RTL when the machine was less loaded.

Blocks with the block settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block that a shell places is routed up to M5 with its power pins on M5
(``syn/pnr/config.mk``), so that the shell grid can reach it from M6. The
blocks below pass with these settings (``make pnr-<unit>``). Slack is in ps,
area in um2 and runtime in seconds on the shared machine. The runtime of
mld_dma_stage is that of a run resumed after its detailed route.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area
     - Commit
     - WC WNS
     - BC WNS
     - WC hold
     - BC hold
     - DRC
     - Unrouted
     - Runtime (s)
   * - mld_spm_bank (ROW_W=8)
     - 3,194
     - 3,232.7
     - ``80c3c83a32f3``
     - 915.1
     - 1,376.3
     - 46.4
     - 17.7
     - 0
     - 0
     - 603
   * - mld_dma_r (AW=40, SPM_KIB=64)
     - 14,417
     - 2,000.0
     - ``80c3c83a32f3``
     - 762.3
     - 1,327.8
     - 27.4
     - 11.4
     - 0
     - 0
     - 3,472
   * - mld_dma_stage (AW=40, SPM_KIB=64)
     - 14,197
     - 3,728.9
     - ``80c3c83a32f3``
     - 1,021.1
     - 1,342.2
     - 45.2
     - 3.3
     - 0
     - 0
     - 59
   * - mld_cse_cstage
     - 4,700
     - 590.8
     - ``80c3c83a32f3``
     - 569.0
     - 1,326.7
     - 40.6
     - 18.1
     - 0
     - 0
     - 1,477
   * - mld_cse_wcol
     - 7,380
     - 973.4
     - ``1e1f4bf881c7``
     - 373.3
     - 1,229.0
     - 41.1
     - 16.0
     - 0
     - 0
     - 1,364
   * - mld_cse_alane
     - 7,538
     - 983.7
     - ``1e1f4bf881c7``
     - 474.6
     - 1,266.2
     - 26.0
     - 14.7
     - 0
     - 0
     - 1,312
   * - mld_cmd_val (DCOLS=8, SPM_KIB=64)
     - 22,764
     - 2,761.5
     - ``f4ba7f018a72``
     - 519.5
     - 1,306.4
     - 37.5
     - 12.6
     - 0
     - 0
     - 2,712
   * - mld_chk_lane
     - 9,938
     - 1,326.5
     - ``1e1f4bf881c7``
     - 542.9
     - 1,569.4
     - 23.8
     - 15.0
     - 0
     - 0
     - 1,348
   * - mld_vpu_wmac
     - 9,607
     - 1,267.9
     - ``df76d13d4588``
     - 689.7
     - 1,637.6
     - 37.7
     - 18.7
     - 0
     - 0
     - 1,343
   * - mld_vpu_wchk
     - 4,593
     - 592.9
     - ``1e1f4bf881c7``
     - 413.7
     - 1,249.2
     - 32.6
     - 18.2
     - 0
     - 0
     - 796
   * - mld_cmd_plan (ROWS=8, DCOLS=8, SPM_KIB=64)
     - 39,198
     - 4,833.3
     - ``189fe04dd018``
     - 68.6
     - 1,078.7
     - 41.1
     - 8.6
     - 0
     - 0
     - 7,944

The commit of mld_vpu_wmac is ``df76d13``, whose RTL is that of ``1e1f4bf``.
mld_cmd_plan ran with ``MLD_CORES=4``. Its first detailed-route pass left
9,838 violations, the second 1,256 and the third 831.
mld_cmd_val was routed again on ``f4ba7f0`` with ``MLD_CORES=2`` and gave
the cells, area, slack and DRC figures of its run on ``1e1f4bf``, which took
3,734 s. Its detailed-route passes left
5,068, 477, 235, 3, 1, 1 and 0 violations and peaked at 6.3 GB.

Global routing of the mld_feed blocks overflowed beside their queue macros.
A block routed only up to M5 keeps just M5 over a fakeregfile macro, which
blocks M1 to M4. mld_feed_win (24,094 instances, 12 macros) left 558
overflows at 40% utilization and a placement density of 0.60 (M2 176, M3
178, M4 156, M5 48), and 4 at 30% and 0.50, and mld_feed_row 92 at 30%.
The next attempts of the feed blocks derate the routing layers by 0.10
instead of 0.5 (``syn/pnr/unit_feed_*.mk``).

The attempts below did not finish. Each stopped in detailed or global
routing, and the count is the last one that the router printed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Attempt
     - Commit
     - Stage reached
     - Violations
     - Why it stopped
   * - mld_pea_col (ROWS=8)
     - 1
     - ``420f62ea2118``
     - first detailed-route pass, 70%
     - 2,370
     - killed by the kernel when the shared machine ran out of memory (peak 7.65 GB)
   * - mld_vpu_lane
     - 1
     - ``4e9e77a94f0d``
     - first detailed-route pass, 30%
     - 4,116
     - killed by the kernel when the shared machine ran out of memory
   * - mld_vpu_lane
     - 2
     - ``559def5e7c1d``
     - second pass, 50%
     - 359
     - stopped for time
   * - mld_vpu_lane
     - 3
     - ``0d50f8ace339``
     - first detailed-route pass, 70%
     - 1,727
     - killed by the kernel when the shared machine ran out of memory (peak 6.8 GB)
   * - mld_dma_xchk (AW=40)
     - 1
     - ``0d50f8ace339``
     - first detailed-route pass, 50%
     - 983
     - killed by the kernel when the shared machine ran out of memory (peak 6.2 GB)
   * - mld_dma_xchk (AW=40)
     - 2
     - ``0d50f8ace339``
     - second pass, 90%
     - 1,813 (5,516 after the first pass)
     - stopped for time
   * - mld_cmd_plan (ROWS=8, DCOLS=8, SPM_KIB=64)
     - 1
     - ``0d50f8ace339``
     - second pass, 80%
     - 2,927 (9,879 after the first pass)
     - stopped for time, at 10.8 GB, and passed on its second attempt (above)
   * - mld_rcv
     - 1
     - not recorded
     - second pass
     - 4,706 after the first pass
     - stopped for time
   * - mld_saf (with shadows)
     - 1
     - ``323c62ef36d1``
     - second pass
     - 4,451 after the first pass
     - stopped for time
   * - mld_saf (with shadows)
     - 2
     - ``ba8c2c42cbb3``
     - first detailed-route pass, 60%
     - 2,287
     - stopped for time, at 11.6 GB
   * - mld_saf (rebuilt store beat queue)
     - 2
     - ``f4ba7f018a72``
     - second pass, 60%
     - 3,112 (5,672 after the first pass)
     - killed by the kernel when the shared machine ran out of memory (peak 15.7 GB)
   * - mld_cse_win (DCOLS=8)
     - 1
     - ``1e1f4bf881c7``
     - first detailed-route pass, 50%
     - 1,658
     - killed by the kernel when the shared machine ran out of memory (peak 7.6 GB)
   * - mld_cse_win (DCOLS=8)
     - 2
     - ``df76d13d4588``
     - second pass, 80%
     - 2,845 (8,513 after the first pass)
     - stopped for time
   * - mld_feed_win (ROWS=8, DCOLS=8, SPM_KIB=64, L=3)
     - 1
     - ``1e1f4bf881c7``
     - global routing, 40% utilization
     - 558 overflows
     - congestion beside the queue macros
   * - mld_feed_win (ROWS=8, DCOLS=8, SPM_KIB=64, L=3)
     - 2
     - ``df76d13d4588``
     - global routing, 30% utilization
     - 4 overflows
     - congestion beside the queue macros
   * - mld_feed_row (ROWS=8, DCOLS=8, SPM_KIB=64, L=3)
     - 1
     - ``df76d13d4588``
     - global routing, 30% utilization
     - 92 overflows
     - congestion beside the queue macros
   * - mld_acc (ROWS=8, DCOLS=8)
     - 1
     - ``f4ba7f018a72``
     - second pass, 30%
     - 13,717 (17,875 after the first pass)
     - stopped to free the memory for the regression at 20.0 GB

mld_acc (54,607 instances after global routing, a die of 250.6 um on a
side at 30% utilization) passed clock tree synthesis and global routing with
no overflow on any layer (M2 16%, M3 17%), a clock slack of +1.7 ps at WC
after repair and 217 hold buffers (``make pnr-acc`` with ``MLD_CORES=2``,
log ``5_1_grt.log``). The stages before detailed routing took 2,317 s. The
first detailed-route pass took 36 minutes and peaked at 20.0 GB, and 7,398
of its 17,875 violations were end-of-line keep-outs on M2.

mld_pea_col (31,547 instances, 310 pins) placed at 45% utilization, passed
clock tree synthesis with 14 hold buffers and global routing with 6 more, no
overflow on any layer (M2 28%, M3 24%) and a clock slack of +474 ps
(``make pnr-pea_col``, log ``5_1_grt.log``). Its memory grew to 7.1 GB by 70%
of the first detailed-route pass, so a second attempt needs about 8 GB free
beside the other layouts.

Detailed routing of mld_rcv
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-rcv`` with ``MLD_LAST_STAGE=grt`` and then the full route, on
commit ``abbe2d514257`` (the RTL of ``420f62ea2118``), gave the figures
below. The run was stopped in the second pass.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Die, utilization
     - 68.7 um on a side, 45%, 13,744 instances
   * - Pins
     - 974 on 2,800 slots of M4 and M5 (35%)
   * - Flops
     - 2,007 DFFASRHQNx1, each with its own TIEHI cell on the set pin
   * - Global routing
     - no overflow, M2 38%, M3 32%, M4 10%, M5 3%, clock slack +320.5 ps
   * - First detailed-route pass
     - 4,706 violations in 24 minutes, 4.8 GB

The violations of the first pass by rule and layer were these.

.. list-table::
   :header-rows: 1

   * - Rule
     - M1
     - M2
     - M3
     - M4
     - M5
     - Vias
   * - eolKeepOut
     - 0
     - 1,938
     - 106
     - 49
     - 0
     - 0
   * - Recheck
     - 0
     - 806
     - 474
     - 69
     - 7
     - 0
   * - Short
     - 0
     - 396
     - 56
     - 2
     - 5
     - 4 (V2, V3)
   * - EOL
     - 0
     - 312
     - 36
     - 12
     - 0
     - 0
   * - Metal spacing
     - 93
     - 104
     - 208
     - 8
     - 0
     - 0
   * - Cut spacing
     - 0
     - 0
     - 0
     - 0
     - 0
     - 21 (V3, V4)

Nine in ten violations are on M2 and M3, and the pin layers M4 and M5 have
under 3%. Global routing left every layer below 40%, and the first 20% of
the pass routed without a violation. The violations are therefore local to
the packed rows, where the router must reach the pins of neighbouring cells
on M2 through the ASAP7 end-of-line keep-out, and not a shortage of tracks
or of pin slots. Every flop of mld_rcv has an asynchronous reset and maps to
DFFASRHQNx1, whose unused set pin takes a tie cell placed beside it, so the
rows hold more pins than the cell count suggests.

The second attempt keeps one free site on each side of every cell in
detailed placement and two in global placement
(``syn/pnr/unit_rcv.mk``), and lowers the utilization to 30% and the
placement density to 0.50 to make room for the padding. It was run from
commit ``897351ffc429``, whose RTL is that of ``420f62ea2118``. The passes
of its detailed route ended with the counts below.

.. list-table::
   :header-rows: 1

   * - Pass
     - mld_rcv, padded (violations)
     - mld_cse_wcol, not padded (violations)
   * - 1
     - 3,942
     - 2,054
   * - 2
     - 480
     - 268
   * - 3
     - 252
     - 120
   * - 4
     - 7
     - 11
   * - 5
     - 0
     - 0

The padding lowered the first pass by only 16%, and the M2 keep-out count
hardly moved (1,896 against 1,938). mld_cse_wcol, at 45% without padding,
converged in the same five passes. A first pass with thousands of
violations is therefore normal for these blocks, and the router clears them
in the following passes. The first attempts of mld_rcv and mld_saf were
stopped for time in their second pass. On the loaded machine the first pass
of mld_rcv took 24 minutes unpadded and 15 minutes padded, and its whole
detailed route took 34 minutes and 6.1 GB. The padding is kept, since it
lowers the first pass.

Units laid out by blocks
~~~~~~~~~~~~~~~~~~~~~~~~

mld_spm, mld_dma, mld_cmd and mld_feed do not fit the machine whole, or fit
only at its limit, so each is split into blocks that are routed on their own and a shell that places
them as macros. The split uses the hierarchical option of the stock flow.
A shell names its blocks in ``MLD_BLOCKS`` in its own
``syn/pnr/unit_<shell>.mk``. When ``make pnr-<block>`` has routed a block, it
writes the block abstract with the flow's ``generate_abstract`` step, which
gives a LEF view and a timing model for each corner
(``<top>.lef``, ``<top>_WC.lib`` and ``<top>_BC.lib`` under
``build/pnr/<block>/results/``). A block that was routed before a shell
named it has no abstract, and ``make pnr-abstract-<block>`` writes it from
the routed database in ``build/pnr/<block>/`` without routing it again.
``make pnr-<shell>`` stops at once when an abstract is missing. The template
loads the abstracts with the RAM macros, each timing model in its own
corner. A block is routed up to M5 with ``syn/pnr/block_pdn.tcl``, which
takes the block grid of the platform (``BLOCK_grid_strategy.tcl``, power pins
on M5) and adds a macro grid that joins the M4 power pins of the fakeram
macros to the M5 stripes. Without it the first route of mld_spm_bank with
the block settings failed its final power check (``PSM-0069``, every macro
unconnected on VDD). The shells use the ``BLOCKS_grid_strategy.tcl`` grid, whose M6 straps connect
to those pins. The default grid reaches macro pins on M4 only. You must
route every block of a shell before the shell, for example
``make pnr-spm_bank`` and then ``make pnr-spm_shell``.

The stock synthesis cannot build a shell against the block views. The slang
frontend keeps the parameters of the RTL module on every black-box instance,
and the liberty view of a routed block declares none, so the hierarchy check
at the start of the flow stops with ``Module `mld_spm_bank' referenced in
module `mld_spm' in cell `g_bank[15].u_bank' does not have a parameter named
'lane'``. ``syn/pnr/run_unit.sh`` therefore synthesizes a shell in its own
pass, and no RTL is changed for it:

1. The synthesis of the flow runs in ``build/pnr/<shell>/netlist/`` without
   the block views, with the RTL modules of the blocks as black boxes
   (``SYNTH_BLACKBOXES``).
2. ``syn/pnr/strip_block_params.py`` compares the parameters of every block
   instance with those its block was routed with (``syn/pnr/units.txt``, or
   the RTL default), removes them and writes ``build/pnr/<shell>/shell.v``.
   It fails when a value differs, when a block has no instance or when an
   instance keeps its parameters.
3. The flow of the shell reads ``shell.v`` in place of its own synthesis
   (``SYNTH_NETLIST_FILES``) and loads the block views from the floorplan on.

Set ``MLD_LAST_STAGE=netlist`` to stop after the shell netlist. That stop
needs no routed block, so you can check the synthesis of a shell while its
blocks are still being routed.

The shell netlists were built with ``MLD_LAST_STAGE=netlist make
pnr-<shell>`` from the RTL of commit ``0d50f8ace339``, which the later
commits of the layout scripts leave unchanged. Every block instance had the
parameters that ``syn/pnr/units.txt`` gives its block. Cells and area are
those of the shell's own logic, from the synthesis report of the netlist
pass, without the blocks.

.. list-table::
   :header-rows: 1

   * - Shell
     - Blocks
     - Cells
     - Area (um2)
   * - ``spm_shell``
     - 16 mld_spm_bank
     - 33,945
     - 3,766
   * - ``dma_shell``
     - mld_dma_xchk, mld_dma_stage, mld_dma_r
     - 21,448
     - 3,012
   * - ``cmd_shell``
     - mld_cmd_plan, mld_cmd_val
     - 22,737
     - 3,136
   * - ``feed_shell``
     - mld_feed_wld, mld_feed_row, mld_feed_win
     - 4,858
     - 613

``MLD_LAST_STAGE=place make pnr-spm_shell`` with the routed bank of
``build/pnr/spm_bank`` made a die of 603.8 um on a side at 45%
utilization (359,442 um2 of core, 158,108 um2 of it in the 16 banks and
3,779 um2 in the cells of the shell). The macro placer of the flow clusters
the flat shell netlist before it places anything, and it had not finished
that after 44 minutes (10 minutes of processor time) on the loaded machine.
``syn/pnr/place_spm_banks.tcl`` now places the banks as a fixed 4 by 4
array with channels of 40.4 um between them and around them, so the macro
placer skips them (``MACRO_PLACEMENT_TCL`` in ``unit_spm_shell.mk``).

The power grid then stopped the run with ``[ERROR PDN-0006] VSS on M6 is
blocked by obstructions on M7 for g_bank\[0\].u_bank``. The bank was routed
with the default grid, which puts its power pins on M6, and with signals up
to M7. Its abstract obstructs every layer that the bank uses, M1 to M7, over
the whole bank, so the shell grid cannot reach those pins from any layer.
The hierarchical examples of the flow route a block up to M5 with the block grid
of the platform (``BLOCK_grid_strategy.tcl``, power pins on M5), and the
shell grid connects its M6 straps to those pins. The template now does the
same for every unit that a shell names in ``MLD_BLOCKS``. The bank, the
leaves of mld_chk, mld_vpu and mld_cse, and the blocks of mld_dma, mld_cmd
and mld_feed were routed before this change, so each must be routed again
before its shell can be laid out, and its routing resources shrink from six
to four layers.

To check the shell side of this change, the bank was taken through its
floorplan alone with the block settings (``MLD_LAST_STAGE=floorplan make
pnr-spm_bank``), and its abstract was written from that floorplan
(``ABSTRACT_SOURCE=2_floorplan`` with the flow's ``do-generate_abstract``).
It obstructs M1 to M5, has its power pins on M5 and keeps the size of
99.4 um. With it the shell grid was built without an error, and ``make
pnr-power-spm_shell`` (``syn/pnr/block_power.tcl``) counted at least 748
M5 to M6 vias of each supply net over every bank. The grid step left out
135 VDD vias along the lower edges of three bank rows (PDN-0110). The timing
model of such an abstract has no wire parasitics, so the placement below
checks the flow and not the timing of the shell.

The placement of the shell was then run with that bank
(``MLD_LAST_STAGE=place``, resumed with ``syn/pnr/run_unit.sh spm_shell``
after the floorplan). The global placement without pins took 407
iterations, 1,602 s and 0.70 GB, and grew the cell area of the shell to
4,309 um2. The pin placer put the 2,788 ports on M4 and M5 in 25,092 slots
(11%), with 765,069 um of port net length, because the ports are spread
along the 2.4 mm perimeter of the die and the logic sits in the channels between
the banks. In the second global placement the timing-driven step found a
worst slack of -500 ps, and its trial repair inserted 16,633 buffers on
5,724 nets and grew the shell by 10,971 cells and 1,564 um2 (39% of its
cell area), which shows how long the nets between the die edge, the channels and the
banks are. The run was stopped there for time, after 9 minutes of that
placement, so the repair after placement, the detailed placement, the
congestion and the timing of the shell have not been read.

The full route of ``spm_shell`` has not been run. It is estimated from the
units above, not measured. The shell has 33,945 cells of its own, about as
many as the 31,547 instances of mld_pea_col, whose first detailed-route
pass reached 7.65 GB at 70%. Its cells lie in the channels between the
banks, at 2% of the free core area, so the router meets little congestion,
but the nets are long: each bank takes 128 bits of write data and returns
128 bits of read data to registers of the shell. Plan for about 8 GB and,
at about 30,000 cells an hour, one to two hours of detailed routing on a
quiet machine, with about half an hour for the stages before it. Each bank
must first be routed again with the block settings, which took 5,862 s and
2.5 GB at up to M7.

The shells of mld_chk, mld_vpu and mld_cse take the same route, with their
leaves as blocks. The leaves declare no parameters, so the netlist pass has
nothing to compare, and it strips only the include constants that the
frontend lists on every instance. ``make pnr-abstract-<leaf>`` wrote the
abstracts of the seven routed leaves from copies of their routed databases.
mld_chk_lane, mld_cse_win_lane, mld_vpu_wmac and mld_vpu_wchk obstruct M1
to M7 like the bank, and mld_cse_cstage, mld_cse_wcol and mld_cse_alane
obstruct M1 to M6, and all of them have their power pins on M6. Every leaf
must therefore be routed again with the block settings before its shell.

The table gives the leaves at the reduced size and the die that the
template will make at 45% utilization, the square root of the block and
shell area over 0.45 plus the 2 um margins. This formula gives the
603.8 um of ``spm_shell``. The leaf dies are those of the routed leaves,
which a route up to M5 can change, and that of mld_vpu_lane (86.3 um) is
from the floorplan of an attempt that was not finished.

.. list-table::
   :header-rows: 1

   * - Shell
     - Leaves as blocks
     - Block area (um2)
     - Shell cells
     - Expected die (um)
   * - ``chk_shell``
     - 11 mld_chk_lane
     - 32,184
     - 137,349 (18,797 um2)
     - 341
   * - ``vpu_shell``
     - 9 mld_vpu_lane, 9 mld_vpu_wmac, 8 mld_vpu_wchk
     - 149,560
     - not measured
     - at least 581
   * - ``cse_shell``
     - 8 mld_cse_win_lane, 8 mld_cse_cstage, 10 mld_cse_wcol, 8 mld_cse_alane (measured before the window sums became the one block mld_cse_win, which the shell now places)
     - 118,955
     - 31,330 (4,361 um2)
     - 528

Without the cells of the shell, the die is a lower bound. The netlist pass
of ``chk_shell`` took 43 minutes and 0.77 GB on the loaded machine, after a
first attempt had been stopped by the kernel when the machine ran out of
memory. That of ``cse_shell`` took 417 s and 0.27 GB. The
netlist pass of ``vpu_shell`` first stopped in the memory check of the flow
(``Synthesized memory size 4096 exceeds SYNTH_MEMORY_MAX_BITS``), on the
dump queue of mld_vpu_dump (16 entries of 521 bits in flops) and then on the
result row queue of mld_vpu_result (16 entries of 267 bits). Both queues
are now ``mld_fifo_ram`` (Checker and dump queue stores), and the pass builds
a shell of 154,195 cells with 22 macros. With the identity walk of the window
checks, which is not a block of the layout flow, it holds 166,266 cells on
``0e1483e``, more than twice what the machine routes, so ``vpu_shell`` must be split further, as ``chk_shell`` must.

The mld_chk shell holds 137,349 cells of its own at the reduced size, more
than twice the 60,000 cells that fill the memory of the machine in detailed
routing, so ``chk_shell`` cannot be routed here as it stands, even with
routed lanes. It has to be split further before the shell route is tried. Its
submodules mld_chk_row, the two mld_chk_walk and mld_chk_dump are the
candidates, and their sizes at the reduced size have not been measured.


``make pnr-cells-<unit>`` synthesizes a unit twice at the slow corner, once
flat, as the layout flow does, and once with every module mapped on its
own, and lists the cells of each instance. A module mapped on its own is
not optimized across its ports, so the count by module can differ from the
flat count, by 15% for mld_cmd. The table gives the flat count, with the
macros, and the largest parts of each unit by module, measured with
``make pnr-cells-<unit>`` on commit ``ae953b6cf12d`` (mld_feed on
``c79cff3e9b36``). The flat counts of
mld_spm, mld_dma, mld_cmd and mld_acc are those of ``make gls-<unit>`` in
the layout table of README.md, because their flat runs did not finish on
the loaded machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, flat
     - Cells by module
     - Largest parts (cells by module)
     - Laid out
   * - mld_spm
     - 63,202
     - 62,517
     - 16 banks of 2,050 to 2,066 cells and 8 macros each (32,920), the shell's own logic (28,987)
     - by bank (``spm_bank``) and shell (``spm_shell``)
   * - mld_dma
     - 56,717
     - 60,569
     - transfer check ``u_xchk`` (18,485), store staging ``u_stage`` with the 20 macros (11,797), read channel ``u_r`` (11,202), two address generators (3,461 each), transfer slots (4,887), W channel (4,264)
     - by ``dma_xchk``, ``dma_stage``, ``dma_r`` and shell ``dma_shell``
   * - mld_cmd
     - 60,131
     - 69,343
     - planner ``u_plan`` (30,254: store 10,756, load 8,567, region 6,480, issue 4,437), descriptor check ``u_val`` (17,042), job sequencer ``u_job`` (11,732), fetch (6,460), registers (2,465)
     - by ``cmd_plan``, ``cmd_val`` and shell ``cmd_shell``
   * - mld_acc
     - 49,366
     - 48,013
     - 11 FP32 adders ``mld_acc_fadd`` (1,897 each, 20,867 in all), own logic (13,136), two write queues (7,400)
     - whole (``acc``)
   * - mld_feed
     - 73,958 and 36 macros
     - 87,629
     - weight loader ``u_wld`` (41,666), row stream ``u_row`` (23,448), window stream ``u_win`` (18,666), sequencer (2,946)
     - by ``feed_wld``, ``feed_row``, ``feed_win`` and shell ``feed_shell``

The causes of size differ by unit.

* mld_spm holds 16 banks of four 39-bit SECDED lanes. No fakeram macro is
  39 bits wide and 256 words deep, so ``mld_ram_sp`` builds each lane from
  two fakeram7_256x32 and the unit holds 128 macros. The SECDED encoders and
  decoders take about 1,080 cells of each bank. The shell keeps the request
  selects of five clients and the scrubber for every bank, with 128 bits of
  write data each, and registers three 512-bit responses and one 256-bit
  response behind their bank selects.
* mld_dma keeps its queues in flops. The transfer check holds two 2-entry
  queues of 416-bit transfers (7,258 cells with their read selects) and
  forms the extent of every transfer with six 16-by-16 products. The read
  channel holds a 4-beat queue of 284 bits (5,434 cells), and the store
  staging holds a 256-bit read-ahead queue (4,904 cells) in front of the W
  channel.
* mld_cmd has no repeated module. Its size is spread over the planner, the
  descriptor check and the job sequencer, and the unit holds 11,174 flops
  by module.
* mld_acc is dominated by its 11 lane adders. It is laid out whole, and its
  detailed routing peaked at 20.0 GB at this size.
* mld_feed holds a read data queue of 8 words of 528 bits (``u_data``) in
  each of its three streams. The queues were 54,372 cells by module in flops
  (18,124 each), and they are now 19,494 cells and 36 fakeregfile_32x46
  macros (Feed read data queues, above), measured on commit
  ``c79cff3e9b36``. The unit went from 111,214 to 73,958 cells flat. The
  other flop queues of its streams take 20,205 cells by module, 14,050 of them in the
  weight loader, whose pending weight rows (``u_pending``, 172 by 8 at this
  size) are the largest. The weight loader comes to 41,666 cells by module.

The blocks of mld_dma, mld_cmd and mld_feed are not repeated, and each is
laid out once. mld_dma_r, mld_dma_stage, mld_cmd_val and mld_cmd_plan pass,
mld_dma_xchk missed after two attempts, and no block
of mld_feed had been laid out before this table was written. No shell has
been laid out.
mld_acc is laid out whole with ``make pnr-acc`` and missed its first
attempt (Blocks with the block settings, the attempts that did not finish).

mld_spm_bank takes ``ROW_W=8`` at the reduced size, 256 rows of one 128-bit
word. At the full size (``ROW_W=11``) every lane is one fakeram7_2048x39,
so the bank holds four macros instead of eight.

``make pnr-spm_bank`` passes at both corners with no DRC violation (table
above). The flow made a die of 99.4 um on a side at 35% utilization, in
which the eight fakeram7_256x32 take 2,809 of the 3,229 um2. Its 281 signal
pins include the 128-bit write and read data. The detailed route ended its
passes with 388, 23, 6, 1, 1 and 0 violations and peaked at 2.5 GB. The
flow took 5,862 s, 4,090 s of it in detailed routing. Its processes were
niced on a machine loaded about 20 deep and got a small share of it. The
abstract (``mld_spm_bank.lef``, ``mld_spm_bank_WC.lib`` and
``mld_spm_bank_BC.lib``) was written with it. Sixteen banks take 158,100
um2 in the shell, so the shell die would be about 600 um on a side at 45%
utilization.

Safety monitor layout
---------------------

mld_saf at the reduced size has about 4,100 input pins, the state taps of the
units it shadows, and most of them reach a flop through a few gates. Its die
is therefore sized by its pins (20% utilization in ``syn/pnr/units.txt``),
and the clock tree spans the whole die. ``make pnr-saf`` on commit
``323c62ef36d1`` builds a tree of 143 buffers to 2,058 sinks, with a network
latency of 159 to 288 ps (``make pnr-hold-saf``).

With the port delays taken from the ideal clock edge, every such input missed
hold by about that latency, and the earlier layout stopped when hold repair
reached its limit of 4,020 buffers. With the delays taken from a register
clock pin (Constraints), clock tree synthesis finds 18 hold endpoints and
inserts 18 buffers.

``make pnr-hold-saf`` times the netlist after clock tree synthesis both ways,
with placement parasitics, and gives the results below. The figures are for
mld_saf as it is on commit ``323c62ef36d1``, before its ports change for the
new duplicated valids and abort-drain bounds.

.. list-table::
   :header-rows: 1

   * - Port delays from
     - Hold endpoints
     - WC hold WNS (ps)
     - BC hold WNS (ps)
   * - register clock pin
     - 0
     - 15.0
     - 0.2
   * - ideal clock edge
     - 2,330
     - -236.5
     - -155.2

On commit ``323c62ef36d1`` the flow found no setup or hold violation after
global routing, with a clock slack of +545.6 ps (``make pnr-saf``, log
``5_1_grt.log``). Detailed routing had finished its first pass with 4,451
violations and was stopped for time, so mld_saf with its shadows has no
routed figures yet.

With the duplicated valids and drain bounds, mld_saf has 5,411 pins, and
3,224 of them reach no cell after synthesis removes the taps that no shadow
reads. At 20% utilization the die is 128 um on a side with 5,268 pin slots at
the default spacing of two tracks on M4 and M5, so pin placement stops
(PPL-0024). ``make pnr-saf`` with ``MLD_LAST_STAGE`` on commit
``abbe2d514257`` and 12% utilization gave the figures below.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Die, utilization
     - 164 um on a side, 12%, 23,189 instances
   * - Pins
     - 5,411 on 6,768 slots of M4 and M5 (80%), 2,187 of them with a load
   * - Tie cells
     - 2,687 TIEHI, most of them on the set pins of reset flops
   * - Global routing
     - no overflow, M2 10%, M3 9%, M4 4%, M5 2%
   * - Pin net wirelength (HPWL)
     - 122.5 mm, against 10.1 mm for the 974 pins of mld_rcv

Global routing has tracks to spare on every layer, and the pin layers carry
little of the demand. mld_saf has the same packed rows of reset flops and
tie cells as mld_rcv, so the second attempt uses the same padding
(``syn/pnr/unit_saf.mk``) at 12% utilization, which gives the pins their
slots, and a placement density of 0.45. It was run from commit
``ba8c2c42cbb3``, whose RTL is that of ``420f62ea2118``.

The second attempt passed clock tree synthesis with 33 hold buffers and
global routing with one more, no overflow (M2 15%, M3 16%) and a clock slack
of +471.4 ps. Its detailed route had reached 60% of the first pass with
2,287 violations after 32 minutes when the run was lost with the shell that
started it, at 00:00 UTC, and it was not started again for lack of time.
The count is in line with other units at the same point of the first pass
(1,809 for the first mld_rcv attempt at 60%, 2,370 for mld_pea_col at 70%),
and the routes of mld_rcv and mld_cse_wcol cleared such counts in five
passes. The die of 164 um on a side took 11.6 GB by then, against 10.5 GB
at half of the first pass without padding. The next attempt needs the machine to itself, or pins on
M6 and M7 as well, so that the die can shrink back to about 128 um.

The store beat queue was then rebuilt, which adds the input ``m_axi_wlast``.
A first run of that RTL was stopped in placement, and the second was run
from commit ``f4ba7f018a72`` with the same settings and ``MLD_CORES=3``.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Die, utilization
     - 27,707 um2 of core, 12%, 25,011 instances from synthesis
   * - Pins
     - 5,413, 2,197 of them with a load
   * - Cells after placement
     - 28,806, with 2,894 TIEHI and 11 TIELO
   * - Clock tree synthesis
     - 226 clock buffers, 324 hold buffers for 313 hold endpoints
   * - Global routing
     - no overflow, M2 13.5%, M3 11.7%, one more hold buffer, clock slack +479.8 ps
   * - Detailed routing
     - 5,672 violations after the first pass (15 minutes, 14.2 GB), 3,112 at 60% of the second
   * - End
     - killed by the kernel for lack of memory at 15.7 GB, 2,915 s after the start, beside another layout

Most violations of the first pass were M2 end-of-line keep-outs (2,532).
The router takes about 14 GB in the first pass and keeps it, so the next
attempt needs about 16 GB free for its whole detailed route.

Gate-level reset check
----------------------

Run ``make gate-level`` to start the synthesized safety monitor
(``build/synth/saf/mld_saf.v``) from X in Icarus Verilog with the ASAP7 cell
models. The testbench holds every input unknown and then idle while
``rst_n`` is asserted, releases reset and checks on every cycle that the
valid, fatal, nonfatal, cause and alarm outputs are known. It also checks that
the idle monitor raises no alarm. It ends with ``TEST PASSED`` only when every
sample passes. On commit ``f4ba7f0`` the check passes on the full-size
netlist (20,783 cells), with all 80 control bits known in each of the 37
samples. With ``rst_n`` never asserted, the same testbench fails on every
sample. The testbench declares the tap widths of mld_saf again, so a changed
tap width in ``rtl/saf/mld_saf.v`` must be followed in
``syn/synth/mld_saf_gl_tb.v``. Otherwise Icarus pads the port and the run
stops on the port mismatch.

Gate-level simulation of the units
----------------------------------

Run ``make gls-<unit>`` to synthesize one unit of the reduced build to ASAP7
cells and run its own unit testbench against the netlist in Verilator, with
every flop starting from a random value. The same netlist is also started
from X in Icarus Verilog for a reset check. ``make gls`` runs every unit in
``syn/gls/units.txt`` and the top level (Top level on netlists, below), prints
pass or fail with the summary line of every run, and fails when any run
fails, was not run or ran without its reset check. The SECDED and FIFO runs
take a few minutes each and are also part of ``make test``
(``gls_common_secded`` and ``gls_common_fifo``). The other units run only on
request. The results are written to ``build/gls/<unit>/``, with one line in
``summary.txt``.

These variables change a run:

.. list-table::
   :header-rows: 1

   * - Variable
     - Effect
   * - ``GLS_REUSE=1``
     - Keeps the netlists of an earlier run whose synthesis script is the
       same, and synthesizes the others.
   * - ``GLS_RESET_CHECK=0``
     - Leaves out the reset check. The summary then says ``reset="not
       run"`` and ``make gls`` counts the run as failed.
   * - ``GLS_NETLIST_ONLY=1``
     - Stops after the netlists and their reset check.
   * - ``GLS_SUMMARY=<file>``
     - Writes the summary to another file in ``build/gls/<unit>/``, so a
       reset check run on its own keeps the summary of the full run.
   * - ``GLS_FLAT=0``
     - Builds against the cell models instead of the cells written as
       logic.
   * - ``GLS_OPT``, ``GLS_MEM_MB``, ``GLS_TIMEOUT``
     - C++ optimization level, virtual memory cap of the Verilator build
       and simulation time limit.

A unit passes only when all of the following hold:

* Its testbench prints its own ``TEST PASSED`` line in Verilator and exits
  without error.
* No control output of any of its netlists is X after reset in Icarus.
* Where its testbench compiles in Icarus (SECDED, FIFO and the mld_cse
  adder, marked in the last column of ``syn/gls/units.txt``), it also passes
  there.

A unit whose testbench cannot be built, whose ports do not match, or whose
simulation times out (``GLS_TIMEOUT``, 3,600 s by default) fails. Every
process of the Verilator build is limited to ``GLS_MEM_MB`` of virtual
memory (8,000 MB by default), and a build that runs out fails with that
reason.

Netlists
~~~~~~~~

``syn/gls/gls_unit.sh`` synthesizes each module of the unit at the
parameters its testbench uses (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40), with the
Yosys steps and slow-corner libraries of ``make synth``. Modules that a
testbench instantiates beside the unit (``mld_acc_fadd``, ``mld_chk_cmp``
and ``mld_saf_sh_slot``) are synthesized too, so no RTL is left in the
simulation. The fakeram and fakeregfile macros stay black boxes, and
``scripts/gls_fakeram.py`` writes their simulation models. A model drives X
on its read data in every cycle without a read, which becomes a random value
in Verilator. The fakeregfile model writes the bits set in ``wmask_in`` on
``wclk`` and reads on ``rclk``. The platform model of these macros is not
used, because it does not compile and ORs the write data into the word.

A module written ``+NAME:SETS`` in the module column stays a black box in
the first module of the row and is synthesized on its own at each set, with
``/`` between the parameters of a set. The shim of the first module keeps
only the parameters of the black box that select a set, because synthesis
also writes its local parameters on the instance. This is how mld_pea is
built from its columns, in ``make gls-pea`` and in the top-level run. Yosys
cuts the pins of a black box to the port widths of one parameter set when it
checks the hierarchy, so the narrow and wide columns of mld_pea would share
the 84-bit candidate port of the narrow column and a wide column would lose
64 bits of its 148. The shell of such a row is therefore read with
``hierarchy -keep_portwidths`` and synthesized with ``synth -run
coarse:check``, which leaves out the two hierarchy checks of ``synth``.

``scripts/gls_shim.py`` renames each netlist and writes a module with the RTL
name that picks the netlist by its parameters. It stops the simulation when a testbench asks for parameters that no netlist was
built for. The shim delays every output by 10 ps, as a clock-to-output time,
so a testbench that samples on the clock edge sees the value from before the
edge, as it does in RTL.

Cells written as logic
~~~~~~~~~~~~~~~~~~~~~~

Verilator does not build the cell instances of a netlist.
``scripts/gls_flatten.py`` writes every ASAP7 cell as the logic of its
liberty cell, with one ``assign`` per output pin from its ``function`` and
one ``always`` block per flop from its ``ff`` group (``clocked_on``,
``next_state``, ``clear``, ``preset`` and ``clear_preset_var1``). The file
is written beside the netlist as ``<netlist>.flat.v``. A flop control that
is tied off, directly or through a tie cell, is left out of the sensitivity
list, so the 10,896 flops of dma fall into two event lists only
(``posedge clk``, and ``posedge clk`` with ``negedge rst_n``). Macro
instances and every net name of the netlist are kept, so the shims, probes
and RAM models connect as before. The run stops on a cell without a liberty
function, on a latch cell and on a flop control that is not a single pin.
None of the netlists written out so far (dma, cmd, chk, rcv, saf, the
FIFOs, mld_feed, mld_cse and its adder, both PEs, and the mld_pea shell with
its seven columns) has any of them.

A flop with both its set and its reset driven by nets also triggers when one
control is released while the other stays asserted, as its liberty state
table requires. Those netlists have no such flop either, as every
``DFFASRHQNx1`` in them has one control tied high.

Before any netlist is written out, the script writes the flop chain check
below as a netlist, writes its cells as logic and checks that the pulse
moves exactly one stage per clock. The netlists are not changed for this,
and the Icarus reset check still runs them with the PDK cell models.

The written-out netlists build far faster than the cell instances, because
Verilator no longer creates a scope for each of 50,000 to 200,000 cells and
merges their flops into a few event lists. Set ``GLS_FLAT=0`` to build
against the cell models instead (below).

Cell models for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``GLS_FLAT=0``, Verilator reads cell models that
``scripts/gls_cell_models.py`` generates from the same liberty files with
Yosys (``read_liberty -ignore_miss_func``, then ``write_verilog``). They are
written to ``build/gls/<unit>/cells/asap7_cells.v`` on every run and are not
committed. Yosys also removes (``opt_clean``) the complementary state that
each liberty ``ff`` group declares (``IQNN``) but no pin reads, because
Verilator would otherwise update two registers for every flop. Before any
unit uses them, the script builds a chain of 64 flops (alternately
``DFFASRHQNx1`` and ``DFFHQNx1``, each followed by an inverter) and checks
that one pulse moves exactly one stage per clock. The chain runs on every
unit run, whichever way the cells are built.

The PDK models (``platforms/asap7/verilog/stdcell``) are not used in
Verilator. Verilator 5.052 builds them with ``--timing``, accepting their UDP
tables and ignoring their specify blocks, but their flops do not behave as
flops there. In the chain check, the pulse moves two stages per clock,
passing through every ``DFFASRHQNx1``. With the PDK models the rcv testbench
failed with 2,137 errors, and it passed on the same netlist with the liberty
models. Each of the 44 cell types of the rcv netlist agreed with its liberty
model when driven alone, so the fault shows only where one flop feeds
another on the same clock edge, as in the chain check. Icarus keeps the PDK models, because only their UDPs give X.

Random start
~~~~~~~~~~~~

The testbench is built with ``--x-assign unique`` and ``--x-initial
unique`` and run with ``+verilator+rand+reset+2`` and the seed of its RTL
unit test, so every flop and every fakeram word starts from a random value.
Verilator has two states, so it cannot show X. That is left to the reset
check in Icarus.

Build options and run time
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit builds its C++ at ``-O0`` (``OPT_FAST`` and ``OPT_SLOW``), split
into files of about 20,000 lines (``--output-split``) and compiled two at a
time (``JOBS``, 2 by default), without tracing. Set ``GLS_OPT`` to choose
another level. ``--x-initial unique`` only draws the start values, so it
costs nothing per cycle, and ``--x-assign unique`` is kept because the RAM
models drive X on their read data in every cycle without a read. Threads
were not tried, because a run may take only two cores.

The cmd testbench runs for about 167,000 cycles (418 us), far longer than
the other unit tests. Before the cells were written as logic, a 40 s
``perf`` profile of its netlist run (cell instances at ``-O0``, commit
``a9da259``) had 61% of its samples in the model of ``DFFASRHQNx1`` and 24%
in C++ helpers that ``-O0`` leaves as calls, which is why its build then
used ``-O1``. The written-out netlist has neither, so cmd now builds at
``-O0`` like the others.

The simulation runs under ``stdbuf -oL``, so ``build/gls/<unit>/sim.log``
shows the progress of a long run.

Signals inside a unit
~~~~~~~~~~~~~~~~~~~~~

Several testbenches read or write signals inside the unit, which a flat
netlist does not have under those names. ``syn/gls/probes.txt`` lists them
per unit, and they are brought out as follows:

* A signal that is read is kept through synthesis (the ``keep`` attribute,
  set after flattening). The shim rebuilds its scope, for example
  ``u_shadow.sh_job_state``, and drives it from the netlist wire with the
  same 10 ps delay as an output. Keeping the probes changes what synthesis
  can merge, so the cell count moves. On ``f4ba7f0`` the rcv netlist has
  12,059 cells with its six probes and 12,442 without them.
* For ``rams`` (spm and acc, whose testbenches flip stored bits), the shim
  moves every fakeram macro out of the netlist, leaving its pins as ports. It
  then rebuilds each ``mld_ram_sp`` as one model at the RTL path (for
  example ``g_bank[1].u_ram``) whose ``mem`` holds the whole word, so a bit
  flipped by the testbench is the bit the netlist reads. A word split over
  several macros is rebuilt from all of them, and the run stops when the
  macros of one word are not driven alike. The Icarus reset check uses the
  netlist with its macros in place.

An array such as ``u_job.index`` of cmd is written ``PATH:WORDS`` in
``syn/gls/probes.txt``. Synthesis flattens an array declared
``[0:WORDS-1]`` into one wire in declaration order, with word 0 in the high
bits, and the shim splits it back into words. A shim that takes word 0 from
the low bits swaps the two jobs of cmd, so that its testbench checks each
tile against the other job and fails from the first tiles on.

The spm and dma testbenches also bind RTL checkers into the unit
(``dv/spm/mld_spm_chk.sv`` and ``dv/dma/mld_dma_chk.sv``). Their
assertions read signals inside the RTL modules, including modules such as
``mld_dma_stage`` that no longer exist in a flat netlist, so both files are
left out of the netlist runs and their assertions are not checked there.
The AXI protocol checker of dma reads only ports, but it shares its file
with the others and is left out with them.

Top level on netlists
~~~~~~~~~~~~~~~~~~~~~

Run ``make gls-top`` to build the top-level testbench on mld_top of the
reduced size with all eleven units replaced by their netlists, and to run
``smoke_2x2`` on seed 11 as ``top_smoke_2x2`` does. ``syn/gls/gls_top.sh``
synthesizes each unit at the parameters that mld_top passes it, from the
rows of ``syn/gls/top_units.txt`` (``L=3`` on mld_feed, mld_pea, mld_vpu
and mld_saf). mld_pea is built from its columns (``+mld_pea_col`` in its
row). The eleven columns of the reduced array take seven parameter sets,
three narrow (``CAND_USE`` 1, 3 and 7) and four wide (``CAND_USE`` and
``CAND_MAG`` 15 and 0, 15 and 8, 7 and 1, 6 and 2), so seven column
netlists of about 26,000 cells replace one flat netlist of about 290,000.
The netlists of mld_cmd, mld_dma and mld_chk are the same as in their unit
runs (``top_cmd`` keeps the probes of cmd for that reason), so you can copy
them into ``build/gls/top_<unit>/`` and set ``GLS_REUSE=1`` to skip their
synthesis. The reset check
runs only when you set ``GLS_RESET_CHECK=1``, because the unit runs check
the same netlists. mld_feed, mld_cse, mld_pea and mld_vpu have no unit run,
so their netlists are checked out of reset only in that case. mld_top itself and
the modules it holds beside the units (the reset synchronizer) stay RTL.
Verilator may use 7,000 MB of virtual memory here (``GLS_MEM_MB``). The
reset testbench cannot load the column black boxes of the mld_pea netlist,
so that netlist is left out of the check and its summary says which. The
column netlists are checked on their own.

The top-level testbench reaches into the design in these places:

.. list-table::
   :header-rows: 1

   * - Reach-in
     - In the netlist build
   * - Reads and forces on the wires of mld_top (``dut.rcv_iss_valid``,
       ``dut.spm_act_rsp_poison``, ``dut.feed_win_data``) and the bound
       cycle account ``mld_top_acct``
     - kept, as mld_top is RTL
   * - Forces on ``dut.u_pea.pea_res_data``
     - kept, as these are ports of the mld_pea shim
   * - ``dut.u_spm.u_scrub.word_q`` and the scratchpad RAM words
     - kept through the probes of ``top_spm``
   * - ``dut.u_acc.bank_write``, ``dut.u_acc.bank_addr`` and the
       accumulator RAM words
     - kept through the probes of ``top_acc``
   * - ``dv/top/mld_top_saf_force.sv``, which forces 56 signals inside
       the units for ``top_saf_force``
     - left out, because those registers have no name in a flat netlist
   * - ``dv/top/mld_top_cases_force.sv``, which forces the weight buffers
       of one PE (``u_pea.g_col[2].u_col.g_pe[3]``) and the read data of
       the accumulator RAMs for the fault cases
     - left out, because the PE registers have no name in the column
       netlist and the RAM read data is a macro pin there

Leaving out these two files only stops the tests that apply their faults
(``top_saf_force`` and the forced fault cases), which would wait for a fault
that is never applied. ``smoke_2x2`` uses neither.

Port checks
~~~~~~~~~~~

The run stops when a cell model contains an initial statement, when a
netlist contains an initial block, a register initial value or an unmapped
generic cell, when an input of the unit is left open, when Yosys resized a
cell port (``Resizing cell port`` in its log), and when Verilator reports a
width mismatch on a pin connection inside the netlists, as between the
mld_pea shell and a column. An output that the testbench leaves open is
allowed, as in the RTL test. Netlist ports keep their RTL widths, so a testbench signal of another width (``saf_cause`` of
cmd, 8 bits on a 32-bit port) is the same in the RTL test. It is reported in
the run log but does not stop the run.

Reset check in Icarus
~~~~~~~~~~~~~~~~~~~~~

Every netlist with ``clk`` and ``rst_n`` also runs a reset check, written by
``scripts/gls_reset_tb.py``, in Icarus with the PDK cell models and
``-gno-specify``. Every flop of those models is a UDP without an initial
statement, so it reads X until it is reset or loaded. All inputs are held at
zero, reset is asserted for 8 cycles and the netlist then idles for 2,000
cycles. The check fails when a one-bit control output (a name containing
valid, ready, err, alarm, fatal, done, busy, irq, abort, grant, stall or
_dup) is X in any cycle after reset. It also reports how many flops are
still X and which wider outputs are X. These counts are for information,
because data registers without reset are allowed.

The FIFO testbench compares ``count``, ``out_valid`` and ``in_ready`` with
``!=``, which lets an X pass in Icarus. The shim therefore also checks the
outputs named in the ``known outputs`` column of ``syn/gls/units.txt`` on
every clock edge with ``rst_n`` high, and the Icarus run fails on any X.

Results
~~~~~~~

The table below was measured with ``make gls-<unit>`` on the shared machine,
which was heavily loaded, so wall times vary by a factor of ten between
runs. Cells and flops are for all netlists of the unit, probes included.
Times are wall time. Memory is the peak resident size of the Verilator build.
The rows on ``0d50f8a`` and later commits were built with the cells written
as logic, and the older rows against the cell models.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Synthesis (s)
     - Verilator build (s / MB)
     - Simulation (s)
     - Unit testbench in Verilator
     - Reset check in Icarus
     - RTL commit
   * - common_secded
     - 263
     - 0
     - 10
     - 28 / 306
     - 4
     - pass
     - none (no flops)
     - a9da259
   * - common_fifo
     - 1,453
     - 315
     - 12
     - 34 / 305
     - 2
     - pass
     - pass
     - a9da259
   * - rcv
     - 12,059
     - 2,006
     - 25
     - 46 / 517
     - 1
     - pass
     - pass
     - f4ba7f0
   * - saf
     - 22,162
     - 2,947
     - 25
     - 48 / 466
     - 2
     - pass
     - pass
     - f4ba7f0
   * - acc
     - 51,347
     - 6,998
     - 53
     - 657 / 1,449
     - 29
     - pass
     - pass
     - a9da259
   * - spm
     - 63,266
     - 7,086
     - 188
     - 600 / 1,861
     - 453
     - pass
     - pass
     - a9da259
   * - dma
     - 56,953
     - 10,896
     - 64
     - 349 / 481
     - 17
     - pass
     - pass
     - 0d50f8a
   * - cmd
     - 60,055
     - 10,391
     - 84
     - 103 / 835
     - 56
     - pass
     - pass
     - f4ba7f0
   * - chk
     - 213,671
     - 32,694
     - 245
     - 219 / 1,782
     - 6
     - pass
     - pass
     - f4ba7f0
   * - cse_fadd
     - 3,322
     - 416
     - 5
     - 12 / 306
     - 1
     - pass
     - pass
     - 1e1f4bf
   * - feed
     - 249,175
     - 37,361
     - 307
     - 206 / 1,868
     - 24
     - pass
     - pass
     - 1e1f4bf
   * - pea_pe
     - 7,445
     - 770
     - 8
     - 15 / 306
     - 2
     - pass
     - none (no reset)
     - 1e1f4bf
   * - pea
     - 217,914
     - 28,660
     - 192
     - 245 / 2,297
     - 0
     - pass
     - columns only
     - 1e1f4bf
   * - vpu
     - 424,473
     - 59,553
     - 1,867
     - 25 / 2,737
     - not run
     - fail, not built
     - pass
     - 1e1f4bf

The dma testbench passes without its bound checkers, as described above. It
completed 123 transfers with 304 checks and no error in 12,319 cycles. The
dma run reads the netlist after the W channel change (``7499174``), 236
cells more than the netlist of ``5322930``. Its build time is a wall time at
``nice -n 10`` under a load of 15 to 28 on 8 cores, where a run got 15 to
35% of a core, and the build took 99 s of CPU (85 s user). Before the cells
were written as logic, the cmd build had not compiled its C++ 71 minutes
after it started, and the chk build was still inside Verilator after 107
minutes at 3,827 MB.

The rows on ``f4ba7f0`` are the first on the RTL with the rebuilt store
beat queue of mld_saf (and its ``m_axi_wlast`` input) and the mended
pixel-run count of the planner. They were measured two runs at a time at
``nice -n 10``, with one build job each, beside a coverage run and other
tests at a load of about 15. Each unit ran its reset check in the same run.

* The saf testbench ran all its cases, the store beat cases among them
  (bursts of a stopped tag, a dropped, duplicated or extra W beat, a burst
  from another transfer slot, status writes beside stores), and passed
  every case. The reset check watched the 8 control outputs, with 52 flops
  still unknown after 2,000 idle cycles.
* The cmd testbench ran its 418 us (about 167,000 cycles) with 3,262,757
  checks and no error, at 7.5 us of simulated time per second. Its build
  took 84 s of CPU (79 s user), and its reset check left no flop unknown.
  The testbench has no input row of 64 KiB, so the run does not reach the
  mended pixel-run count.
* The rcv testbench reads ``do_diag`` and ``diag_narrow`` in the case that
  offers a tile in the decision cycle of an own-map diagnosis, so both are
  probes of rcv. It checked 543 maps on issue with no error.
* The chk testbench checked 42 verdicts and 73 dump words with no error,
  and 19,995 comparisons of its threshold comparator, in 200 us of
  simulated time. Its build took 216 s of CPU (208 s user). The reset check
  found the four control outputs of mld_chk and the one of mld_chk_cmp
  known on every cycle, with 16,618 data flops of mld_chk still unknown
  after 2,000 idle cycles. The dump column words go into RAM macros only
  from 16 columns up, so the reduced netlist keeps them in flops and its
  run does not reach the macro path.

The fakeregfile models were checked on the register file FIFO of a branch
that keeps the mld_feed read data queues in ``mld_ram_dp`` (``c79cff3``),
from a copy of that branch with these scripts. Its FIFO testbench runs the
flop FIFO and ``mld_fifo_ram`` side by side at depths 3, 4, 8 and 16, so the
``common_fifo`` row of ``syn/gls/units.txt`` there needs the ``DEPTH=8``
set of mld_fifo and the module ``mld_fifo_ram:WIDTH=12/DEPTH=3;...`` with
its four sets. With that row the run passed in Verilator and in Icarus,
with about 600,000 checks and no error, and every netlist passed the reset
check (2,854 cells, 569 flops, one ``fakeregfile_32x46`` per RAM FIFO). The
same run with the model returning bit 0 of every read inverted failed in
both simulators, so the FIFO comparison reaches the macro data. The feed
reset check on that branch (``top_feed`` with ``GLS_RESET_CHECK=1``) was
not run for lack of time, as the feed netlist is about 111,000 cells.

The regression runs of the two common units (``make test-gls_common_secded``
and ``make test-gls_common_fifo``) pass with the cells written as logic on
``0d50f8a``, in 264 s and 367 s of wall time. Their table rows above are
older.

The rows on ``1e1f4bf`` were measured with the scripts of this section on
that RTL, at ``nice -n 10`` with two build jobs under a load of 11 to 14.

mld_cse has no unit testbench of its own. Its netlist runs beside the
mld_feed netlist in ``make gls-feed``, and its FP32 adder runs alone in
``make gls-cse_fadd`` under ``mld_cse_fadd_tb``. The feed run goes through
``scripts/gls_feed.py``, which writes the reduced case sets of
``feed_unit`` (``dv/feed/run_feed.py``), runs the netlist testbench on each
and checks every stream against the same reference model. All ten sets
passed (GEMM, three convolution sets and six throughput sets). The mld_feed
netlist has 74,242 cells and 11,233 flops, and the mld_cse netlist 174,933
cells and 26,128 flops. Both passed the reset check, with the 17 control
outputs of mld_feed and the 6 of mld_cse known in every cycle. The adder run
checked 20,000 sums in each rounding mode with no error, in Verilator and in
Icarus.

The window stream testbench (``mld_feed_win_tb``, the ``feed_win`` test) has
no gate-level run. It reads 13 signals inside mld_feed and one inside mld_cse
(``u_cse.u_win.state_q``), and its ``collide`` mode forces the row poison
report inside mld_feed. Probes reach only the first module of a row, and a
force on a probe does not reach the netlist, so this testbench cannot run on
the netlists as the flow stands.

``make gls-pea`` runs the legal program of ``pea_unit`` (60 passes, 380
rows, 4,180 result words) on the shell and the seven column netlists, which
the shell instantiates eleven times, 322,394 cells and 42,632 flops in all.
The table counts each netlist once. The two hazard programs of ``pea_unit``
are left out, because they test the bound checker ``mld_pea_chk.sv``, which
reads registers that the column netlists do not have. ``make gls-pea_pe``
runs the PE testbench (``mld_pea_pe_tb``, 40,000 vectors for each PE) on the
netlists of ``mld_pe_narrow`` (3,231 cells) and ``mld_pe_wide`` (4,214
cells). It checked 80,068 results with no mismatch. The PEs have no reset,
so the reset check has nothing to watch there.

The first pea run failed with 209 of its 4,180 result words wrong, while
``make test-pea_unit`` passed on the same RTL and program. Every wrong word
came from a wide column (7, 9 and 10) with FP operands and candidate select 2
or 3. Yosys had cut the ``col_wld_cand`` pin of the four wide columns from
148 to 84 bits in the shell (``Resizing cell port`` in its log), so
candidates 2 and 3 lost their upper bits and most of those weights read as
zero. INT weights sit in the low bits and were not affected. The PE netlists
passed on their own, so the fault lay outside the PEs. It was in the netlist
flow and not in the RTL. ``make gls-top`` synthesizes its mld_pea
shell the same way, so a top-level mld_pea netlist built before the fix has
the same fault. With the port widths kept (Netlists, above) the run passes,
and the flow now stops on such a warning.

``make gls-vpu`` fails. The mld_vpu netlist has 421,294 cells and 59,057
flops, and the mld_saf_sh_tend netlist beside it 3,179 cells. Synthesis took
1,867 s and the reset check 435 s, with all 8 control outputs known. The
testbench is then not built, because it reads 15 signals inside mld_vpu
(``dut.u_dump.dq_count`` and ``dut.u_wwalk.cmp_valid``, for example) and,
for its fault cases, forces ``dut.u_rchk.check_result`` and the window MAC
inputs of one lane (``u_lanes.g_lane[k].u_wmac.weight_in`` and
``data_in``). Probes can rebuild the signals it reads, but not the lane
generate scopes, and a force must reach the netlist logic, which the
shims cannot do yet.

The reset check covers less of pea than of the other units. A column has no
one-bit control output, only its 32-bit result, so the check of each column
watches no output, and 1,693 to 1,965 of its data flops are still unknown
after 2,000 idle cycles. The shell holds ``pea_res_valid`` and
``pea_res_valid_dup`` but cannot be loaded in the reset testbench with its
column black boxes, so it is left out. Its summary says ``reset="passed
without mld_pea__gl0"``, which ``make gls`` counts as a pass.

``GLS_MEM_MB=18000 JOBS=8 GLS_REUSE=1 make gls-top`` passed on commit
``4649723``, whose RTL is that of the design as it lands, on a machine with
nothing else running. Its netlists were synthesized on ``1e1f4bf`` with the
same RTL and reused, except the mld_pea shell, which was synthesized again
with the port widths kept.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Unit netlists
     - 1,352,782 cells and 196,855 flops (mld_vpu 421,294, mld_pea 217,914 in its shell and seven column netlists, mld_chk 204,406, mld_cse 174,933, mld_feed 74,242, mld_spm 61,333, mld_cmd 60,053, mld_dma 56,953, mld_acc 49,366, mld_saf 19,846, mld_rcv 12,442)
   * - Verilator build
     - 992 s (117 s elaboration, 645 s conversion, 125 s C++ on 8 jobs), peak 10,831 MB
   * - Simulation
     - ``top_smoke_2x2``, seed 11, from random flop values, passes in 17 s

The run starts every flop at a random value and checks the results against
the model, as ``top_smoke_2x2`` does on the RTL. It makes no reset check
from X, which the unit runs make.

Not run
-------

The following was not run or did not finish:

* Whole-design synthesis in one run was not attempted. The blocks add up to
  about 7.1 million cells, which would not fit in the memory of the shared
  machine.
* No shell has been routed, and mld_saf with its shadows and mld_dma_xchk
  did not finish (Unit layout). On the shared machine a
  5,000-cell unit takes 25 to 90 minutes.
