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
buffers the reset and times it like any other input.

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
synthesized as a block of its own. The results are written to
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

The whole design is too large to synthesize flat on the shared machine, so
it is split at repeated modules. ``syn/synth/blocks.txt`` lists the 22
blocks, their parameters, the modules they leave as black boxes and how many
times each occurs in the design (35 checker lanes, 33 post-processor lanes,
33 window MACs, 32 window checks, 32 window sum lanes, 32 checksum chain
stages, 34 weight sum columns, 32 check row lanes, 31 narrow and 4 wide
array columns). The top-level shell holds ``mld_top``
with every unit left as a black box, so the blocks cover the whole design. A
unit shell is the unit with its repeated module left as a black box. Paths
into and out of a black box are not timed in the shell, so they appear only
in the leaf block.

mld_cse and the mld_vpu shell are split at their window modules, because
flat they did not finish. The 32 window sum lanes of mld_cse come to about
720,000 cells (22,487 cells each in ``make syn-unit``), and the window MACs
and window checks add about 830,000 cells to the mld_vpu shell (7,822 and
17,842 cells each). The read port of a window sum
lane runs straight from the mld_cse inputs to its outputs, so the leaf block
times it with the full port budgets.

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

The mld_vpu shell needed no change. It comes to 516,537 cells, 77,681 of
them flops, and took 82 minutes on the loaded machine. An earlier attempt had been stopped after
about 15 minutes, still in generic mapping.

You can rerun one block with ``make synth-<block>``. Each block copies the
RTL of its commit into ``build/synth/src-<commit>``, so two blocks of
different commits can run at once.

The table below was measured block by block with ``make synth-<block>``
(slow corner, 2500 ps) on the commits given. Between those commits the
checker and accumulator RTL changed only by an unused wire, and
``e2aa82f45b65`` merges newer mld_rcv, mld_spm, mld_dma and mld_top sources.
``dba201bd2f77`` holds mld_saf with its shadows and their record and count compares, ``6eef4511e7b5`` splits
mld_vpu into its tile table, lanes and row checks, ``b79bda779754`` splits the
FP datapaths out of mld_cse and ``7ddc33cbb24f`` pipelines its integer weight
sum. None of the runs used resource sharing.
Cells and area are per block, and area
includes the fakeram macros. Slack is the worst setup slack of one block.
The runtime is the wall time of synthesis and timing on the loaded machine.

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
     - ``dba201bd2f77``
     - 19,324
     - 2,691
     - 413
     - 0
     - not recorded
   * - mld_rcv
     - 1
     - ``e2aa82f45b65``
     - 14,478
     - 2,175
     - 850
     - 0
     - 44
   * - mld_cmd
     - 1
     - ``e2aa82f45b65``
     - 45,312
     - 6,754
     - 122
     - 0
     - 218
   * - mld_dma
     - 1
     - ``e2aa82f45b65``
     - 86,659
     - 13,036
     - 449
     - 0
     - 142
   * - mld_spm
     - 1
     - ``e2aa82f45b65``
     - 58,350
     - 222,870
     - 718
     - 0
     - 156
   * - mld_feed
     - 1
     - ``e2aa82f45b65``
     - 244,926
     - 40,991
     - 706
     - 0
     - 1,869
   * - mld_acc
     - 1
     - ``807f61360c4a``
     - 153,576
     - 54,427
     - 156
     - 0
     - 894
   * - mld_chk shell
     - 1
     - ``e46ebf0d9be6``
     - 255,618
     - 36,477
     - 156
     - 0
     - 2,741
   * - mld_chk_lane
     - 35
     - ``e46ebf0d9be6``
     - 7,115
     - 1,052
     - 344
     - 0
     - 11
   * - mld_vpu_lane
     - 33
     - ``e2aa82f45b65``
     - 15,840
     - 2,163
     - 538
     - 0
     - 571
   * - mld_cse_win_lane
     - 32
     - ``32fa8c48c0ef``
     - 22,487
     - 2,897
     - 425
     - 0
     - 108
   * - mld_cse shell
     - 1
     - ``7ddc33cbb24f``
     - 81,163
     - 13,087
     - 742
     - 0
     - 795
   * - mld_cse_cstage
     - 32
     - ``b79bda779754``
     - 3,500
     - 457
     - 345
     - 0
     - 150
   * - mld_cse_wcol
     - 34
     - ``b79bda779754``
     - 5,837
     - 826
     - 525
     - 0
     - 113
   * - mld_cse_alane
     - 32
     - ``b79bda779754``
     - 6,081
     - 821
     - 381
     - 0
     - 36
   * - mld_vpu shell
     - 1
     - ``6eef4511e7b5``
     - 516,537
     - 92,143
     - 284
     - 0
     - 4,968
   * - mld_vpu_wmac
     - 33
     - ``32fa8c48c0ef``
     - 8,063
     - 1,093
     - 337
     - 0
     - 39
   * - mld_vpu_wchk
     - 32
     - ``32fa8c48c0ef``
     - 18,533
     - 2,624
     - 339
     - 0
     - 94
   * - mld_pea shell
     - 1
     - ``e2aa82f45b65``
     - 8,095
     - 2,374
     - 1808
     - 0
     - 22
   * - mld_pea_col, narrow
     - 31
     - ``e2aa82f45b65``
     - 105,406
     - 14,218
     - 242
     - 0
     - 377
   * - mld_pea_col, wide
     - 4
     - ``e2aa82f45b65``
     - 138,059
     - 18,424
     - 60
     - 0
     - 1,484
   * - mld_top shell
     - 1
     - ``e2aa82f45b65``
     - 17
     - 1
     - 2321
     - 0
     - 14

With every block multiplied by its count, the 22 blocks came to about 7.37
million cells and 1.27 mm2 (1.01 mm2 without the fakeram macros of mld_spm,
mld_acc and the post-processor input buffer) with the checker rows of
``807f61360c4a`` and ``6ec5a951d8b6``, which gave the checker about 1.30
million cells. The shared tile-end work of the checker (below) takes about
0.80 million cells and 0.10 mm2 off those totals, and the checker is now
about 0.50 million cells. mld_cse is about 1.31 million cells, and the
array alone about 3.83 million. Every block that finished meets 400 MHz
before placement. The worst slack of the design is +60 ps, in the wide
mld_pea_col.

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
before placement. The table lists the runs of this work, in order. The three
lane runs used resource sharing.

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
   * - mld_chk_lane
     - ``e46ebf0d9be6``
     - 344
     - ``operand_q`` through the first stage of the running adder
   * - mld_chk shell
     - ``e46ebf0d9be6``
     - 156
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``
   * - mld_acc
     - ``807f61360c4a``
     - 156
     - ``take_sum_lane_p2`` of one lane through its adder's first stage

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

Window sum timing
-----------------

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
the new lane runs from ``add_index_b`` through an adder's alignment.

Window sum and weight stores
----------------------------

The window sums (``sum_q`` and ``abs_q`` of mld_cse_win_lane, 73,728 flops
at the full size) and the depthwise weight store (``raw_q`` of mld_vpu_wgt,
18,432 flops) are read at one index across all lanes, so each could be one
wide memory. They stay in flops, because a single-port macro serves one
access per cycle and both stores take more:

* A window sum lane reads two partial sums and writes the adder result in
  the same cycle while it combines the partial sums of a tap, and mld_vpu
  reads a finished sum through the read port at any time.
* The weight store takes a response row, and in the same cycle the window
  stream reads one tap row and the tap sum adder reads another. The stream
  read is combinational, where a macro gives its data one cycle later.

The table compares the storage area of both choices. The flop area counts
DFFHQNx1_ASAP7_75t_R (0.2916 um2) per bit without the write and read
multiplexers. The macro area is the ``area`` of the fakeram liberty file,
with one copy of the store per access in a cycle. For the weight store a
copy per slot also works, because a slot's rows are written and summed
before its stream starts.

.. list-table::
   :header-rows: 1

   * - Store
     - Flops
     - Flop area (um2)
     - Macro choice
     - Macro area (um2)
   * - Window sums, 36 entries of 2,048 bits
     - 73,728
     - 21,499
     - four copies of 74 fakeram7_64x28 (or 8 fakeram7_64x256)
     - 22,273 (48,557)
   * - Depthwise weights, 36 rows of 512 bits
     - 18,432
     - 5,375
     - one copy of 19 fakeram7_64x28 (or 2 fakeram7_64x256) per slot
     - 5,719 (12,139)

The smallest macros are 64 words deep, so a store of 36 entries or of 9 rows
per slot leaves most of each macro unused. The flop stores are the cheaper
choice and are kept.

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
23,008 cycles for the BF16 job.

Unit layout
-----------

Run ``make pnr`` to lay out every unit in ``syn/pnr/units.txt``, or
``make pnr-<unit>`` for one of them. You can run two units at once with
``make -j 2 pnr``. Every unit uses the template ``syn/pnr/config.mk`` with its
own top module, parameters, core utilization and placement density from
``syn/pnr/units.txt``. The flow runs with ``NUM_CORES=2`` and writes its
work folders to ``build/pnr/<unit>/``.

After routing, ``syn/pnr/report_unit.tcl`` reads the final database with the
extracted parasitics and reports the setup and hold slack at both corners,
the cell count and area, and any signal net left without wires. The router
DRC count is the last count in the detailed-route log. A unit passes when
every net is routed, the DRC count is zero and no setup or hold slack is
negative at either corner. ``make pnr-summary`` collects
``build/pnr/<unit>/summary.txt`` into ``build/pnr/summary.txt``.

The array is laid out by its PE (mld_pe_narrow and mld_pe_wide). The column
(mld_pea_col at ROWS=8, about 26,000 cells) is in the unit list, but it has
not been laid out yet.

The table below was measured with ``make pnr-<unit>``. Slack is in ps,
area in um2 and runtime is the wall time of the flow on a shared machine.
Hold is the worst hold slack at each corner, and every TNS was zero.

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

All three units pass. mld_saf and mld_pe_narrow were laid out from commit
``1ea2fc4b36f3`` and mld_pe_wide from ``c4f921012dcf``.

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

After global routing the flow found no setup or hold violation, with a clock
slack of +545.6 ps (``make pnr-saf``, log ``5_1_grt.log``). Detailed routing
had finished its first pass with 4,451 violations and was still running when
the work ended, so mld_saf with its shadows has no routed figures yet.

Gate-level reset check
----------------------

Run ``make gate-level`` to start the synthesized safety monitor
(``build/synth/saf/mld_saf.v``) from X in Icarus Verilog with the ASAP7 cell
models. The testbench holds every input unknown and then idle while
``rst_n`` is asserted, releases reset and checks on every cycle that the
valid, fatal, nonfatal, cause and alarm outputs are known. It also checks that
the idle monitor raises no alarm. It ends with ``TEST PASSED`` only when every
sample passes. The check passes on the full-size netlist, with all 23 control
bits known in each of the 36 samples. The same testbench fails on every
sample when ``rst_n`` is never asserted.

Gate-level simulation of the units
----------------------------------

Run ``make gls-<unit>`` to synthesize one unit of the reduced build to ASAP7
cells and run its own unit testbench against the netlist in Icarus Verilog,
with every flop starting at X. ``make gls`` runs every unit in
``syn/gls/units.txt`` and prints their summaries. The SECDED and FIFO runs
take under a minute each and are also part of ``make test``
(``gls_common_secded`` and ``gls_common_fifo``). The other units take minutes
to synthesize and run only on request. Set ``GLS_REUSE=1`` to simulate the
netlists of an earlier run again without synthesis. The results are written
to ``build/gls/<unit>/``, with one line in ``summary.txt``.

``syn/gls/gls_unit.sh`` synthesizes each module of the unit at the
parameters its testbench uses (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40), with the
Yosys steps and libraries of ``make synth``. The fakeram macros stay black boxes,
and ``scripts/gls_fakeram.py`` writes their simulation models. A model drives X
on its read data in every cycle without a read, so logic that uses an idle
macro output is caught. ``scripts/gls_shim.py`` renames each netlist and
writes a module with the RTL name that picks the netlist by its parameters.
It stops the simulation when a testbench asks for parameters that no netlist
was built for. The shim delays every output by 10 ps, as a clock-to-output
time, so a testbench that samples on the clock edge sees the value from
before the edge, as it does in RTL. The testbench is then compiled with the
ASAP7 RVT cell models of the flow (``platforms/asap7/verilog/stdcell``) and
``-gno-specify``. The unit passes only when its testbench prints its own
``TEST PASSED`` line and both checks below pass.

Icarus is a four-state simulator without random initialization, and the flop
of every cell model is a UDP without an initial statement, so every flop
reads X until it is reset or loaded. The reset check below shows it, as
every flop without a reset still reads X after four cycles in reset (16,518
of the 17,302 flops of mld_dma, for example). The run stops when a cell model contains
an initial statement, when a netlist contains an initial block, a register
initial value or an unmapped generic cell, and when a port of the testbench
is left unconnected or changes width.

The FIFO testbench compares ``count``, ``out_valid`` and ``in_ready`` with
``!=``, which lets an X pass. In a run by hand with ``rst_n`` held high from
time zero, it still printed ``TEST PASSED`` on the netlists. The shim
therefore also checks the outputs named in the last column of ``syn/gls/units.txt`` on every clock
edge with ``rst_n`` high, and the run fails on any X. With ``rst_n`` held high
this check flagged all four FIFOs from the first edge. In another run by hand,
one AND2 cell of the 16-entry FIFO changed to an OR2 made the testbench fail
with 782 errors.

Every netlist with ``clk`` and ``rst_n`` also runs a reset check,
written by ``scripts/gls_reset_tb.py``. All inputs are held at zero, reset is
asserted for 8 cycles and the netlist then idles for 2,000 cycles. The check
fails when a one-bit control output (a name containing valid, ready, err,
alarm, fatal, done, busy, irq, abort, grant, stall or _dup) is X in any
cycle after reset. It also reports how many flops are still X and which
wider outputs are X. These counts are for information, because data
registers without reset are allowed.

The table below was measured with ``make gls-<unit>`` on the shared machine,
with the RTL of commit ``1e9488f``. Cells and flops are for all netlists of
the unit. The FIFO test uses four netlists (12 bits wide, depths 1, 3, 4 and
16) and the SECDED test two (encoder and decoder). Times are wall time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Synthesis (s)
     - Reset check (s)
     - Testbench (s)
     - Unit testbench
     - Reset check
     - Flops X after reset and idle
   * - common_secded
     - 263
     - 0
     - 6
     - none
     - 8
     - pass
     - none (no flops)
     - 0
   * - common_fifo
     - 1,453
     - 315
     - 9
     - 0
     - 19
     - pass
     - pass
     - 288 (FIFO data)
   * - dma
     - 85,838
     - 17,302
     - 56
     - 83
     - not run
     - does not compile
     - pass
     - 16,524
   * - spm
     - 63,202
     - 7,085
     - 145
     - 39
     - not run
     - does not compile
     - pass
     - 1,848
   * - rcv
     - 12,361
     - 2,006
     - 39
     - 9
     - not run
     - does not compile
     - pass
     - 0
   * - cmd
     - 60,131
     - 10,393
     - 134
     - 340
     - not run
     - does not compile
     - pass
     - 0
   * - chk
     - 476,232
     - 56,422
     - 874
     - 549
     - not run
     - does not compile
     - pass
     - 49,233
   * - acc
     - 49,366
     - 6,892
     - 121
     - 44
     - not run
     - does not compile
     - pass
     - 4,464
   * - saf
     - 19,866
     - 2,732
     - 56
     - 92
     - not run
     - does not compile
     - pass
     - 44 (FIFO data)

The reset check passed on every clocked netlist, with all of its control
outputs known in every cycle after reset. mld_rcv and mld_cmd reset every
flop. In mld_chk the count of unknown flops grows by 8,609 while it idles,
because registers without reset load from registers that are still X. Its
four control outputs stay known. The 44 unknown flops of mld_saf are the
entries of two FIFOs in its DMA shadows. In mld_dma one bit of ``dma_wr_state``
stays X, the drop flag of the W job queue head, which the DMA testbench
already leaves out of its reset check as payload.

Only the SECDED and FIFO testbenches compile in Icarus 13. The others use
SystemVerilog that Icarus does not support, and their runs fail at compile
time with the messages below. For acc and saf only the reset check has
results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Unsupported in Icarus 13
   * - dma
     - concurrent assertions with implication in ``mld_dma_chk``, unpacked structs, ``automatic`` variables in static blocks, an unpacked array parameter
   * - spm
     - concurrent assertions in ``mld_spm_chk``, unpacked structs, unpacked array parameters, ``automatic`` variables in static blocks
   * - chk
     - unpacked structs (one holds a ``string``)
   * - rcv
     - unpacked structs, ``automatic`` variables in static blocks
   * - cmd
     - unpacked structs, ``automatic`` variables in static blocks, a ``foreach`` over two dimensions
   * - acc
     - an unpacked struct, a part-select of a function result
   * - saf
     - an ``automatic`` variable in a static block

Three testbenches also reach into the design, which a flat netlist does not
allow. The spm testbench flips bits in
``dut.g_bank[*].u_bank.g_lane[*].u_ram.mem`` and reads ``dut.u_scrub.word_q``
and ``dut.scrub_sweep_done``, the acc testbench counts ``dut.queue_push``,
and the saf testbench takes the shadow states from ``dut.u_shadow`` and the
shadow modules. To run these units, each testbench and checker needs an
Icarus version without those constructs (packed structs with the ``string``
fields moved out, static variables, procedural twins of the concurrent
assertions). These three also need their internal signals brought out to
ports, or their error injection moved to the fakeram models. A four-state
simulator with full SystemVerilog support would run the dma, chk, rcv and
cmd testbenches as they are.

The top-level smoke and repair tests were not run at the gate level. The
top-level testbench calls its memory model, scoreboard and reference model
through DPI-C and is built from classes with virtual interfaces, none of
which Icarus supports. The reduced mld_top was not synthesized flat
for this reason. For scale, its checker alone comes to 476,232 cells, for
which Yosys took 874 s and 2 GB.

Not run
-------

The following was not run or did not finish:

* Whole-design synthesis in one run was not attempted. The blocks add up to
  about 7.4 million cells, which would not fit in the memory of the shared
  machine.
* The layout of mld_rcv, mld_pea_col and every larger unit was not run. On
  the shared machine a 5,000-cell unit takes 25 to 90 minutes.
